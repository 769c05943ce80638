// Last-event snapshot and saturating totals of the register block.
module lst_csr_counters
  import lst_pkg::*;
  import lst_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register access
    input  logic        clear,
    input  logic [ 5:0] index,
    output logic [31:0] ev_word,
    output logic [31:0] tot_word,

    // event statistics and drop strobes
    input logic                     stat_valid,
    input lst_evstat_t              stat,
    input logic        [LAYERS-1:0] window_drop,
    input logic        [LAYERS-1:0] frame_drop,
    input logic                     chi_drop,
    input drop_count_t [       1:0] minhit_drop
);

  // Snapshot register indices
  localparam int unsigned EV_SEEDS = 6;
  localparam int unsigned EV_HALTS = 8;
  localparam int unsigned EV_NOROAD = 10;
  localparam int unsigned EV_CANDS = 12;
  localparam int unsigned EV_TRACKS = 13;
  localparam int unsigned EV_INFO = 14;
  localparam int unsigned EV_PREFIX = 15;
  localparam int unsigned EV_LOOP = 16;

  // Total register indices
  localparam int unsigned TOT_EVENTS = 0;
  localparam int unsigned TOT_MALFORMED = 1;
  localparam int unsigned TOT_CUT = 2;
  localparam int unsigned TOT_TRUNC = 3;
  localparam int unsigned TOT_DROPPED = 4;
  localparam int unsigned TOT_WINDOW = 5;
  localparam int unsigned TOT_FRAME = 6;
  localparam int unsigned TOT_CHI = 7;
  localparam int unsigned TOT_MINHIT = 8;
  localparam int unsigned TOT_SEEDS = 9;
  localparam int unsigned TOT_LOOP = 11;

  localparam int unsigned MINHIT_SUM_W = MINHIT_DROP_W + 1;

  logic [31:0] ev_q           [ EV_REGS];
  logic [31:0] tot_q          [TOT_REGS];
  logic [ 2:0] window_count_q;
  logic [ 2:0] frame_count_q;
  logic        chi_count_q;

  function automatic logic [2:0] count_ones(input logic [LAYERS-1:0] bits);
    logic [2:0] sum;
    sum = '0;
    for (int l = 0; l < LAYERS; l++) sum = sum + 3'(bits[l]);
    return sum;
  endfunction

  function automatic logic [31:0] sat_add(input logic [31:0] total, input logic [31:0] step);
    logic [32:0] sum;
    sum = {1'b0, total} + {1'b0, step};
    return sum[32] ? '1 : sum[31:0];
  endfunction

  // DROP STROBES
  logic [MINHIT_SUM_W-1:0] minhit_count_q;  // drops of both engines

  // Drop strobes are counted one cycle late to keep the adders short
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count_q <= '0;
      frame_count_q  <= '0;
      chi_count_q    <= 1'b0;
      minhit_count_q <= '0;
    end else begin
      window_count_q <= count_ones(window_drop);
      frame_count_q  <= count_ones(frame_drop);
      chi_count_q    <= chi_drop;
      minhit_count_q <= MINHIT_SUM_W'(minhit_drop[0]) + MINHIT_SUM_W'(minhit_drop[1]);
    end
  end

  // EVENT SNAPSHOT
  logic       ev_cut;
  logic       ev_trunc;
  logic [7:0] ev_flags;

  assign ev_cut = stat.mark.ctx.cut || stat.mark.flags.cut;
  assign ev_trunc = stat.mark.flags.cand_trunc || stat.mark.flags.egr_trunc
                    || stat.mark.flags.item_trunc || (|stat.mark.ctx.layer_trunc);
  assign ev_flags = {
    1'b0,
    stat.mark.flags.item_trunc,
    stat.dropped,
    |stat.mark.ctx.layer_trunc,
    stat.mark.flags.egr_trunc,
    stat.mark.flags.cand_trunc,
    ev_cut,
    stat.mark.ctx.malformed
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < EV_REGS; r++) ev_q[r] <= '0;
    end else if (clear) begin
      for (int r = 0; r < EV_REGS; r++) ev_q[r] <= '0;
    end else if (stat_valid) begin
      for (int l = 0; l < LAYERS; l++) ev_q[l] <= 32'(stat.mark.ctx.hits[l]);
      for (int e = 0; e < 2; e++) begin
        ev_q[EV_SEEDS+e]  <= 32'(stat.mark.seeds[e]);
        ev_q[EV_HALTS+e]  <= 32'(stat.mark.halts[e]);
        ev_q[EV_NOROAD+e] <= 32'(stat.mark.noroad[e]);
        ev_q[EV_LOOP+e]   <= 32'(stat.mark.loop_cycles[e]);
      end
      ev_q[EV_CANDS]  <= 32'(stat.mark.cands);
      ev_q[EV_TRACKS] <= 32'(stat.mark.tracks);
      ev_q[EV_INFO]   <= {8'd0, ev_flags, stat.mark.ctx.version, stat.mark.ctx.tag};
      ev_q[EV_PREFIX] <= {16'd0, stat.mark.prefix[1], stat.mark.prefix[0]};
    end
  end

  // SATURATING TOTALS
  logic [TOT_REGS-1:0][31:0] tot_step;

  always_comb begin
    tot_step                = '0;
    tot_step[TOT_EVENTS]    = 32'(stat_valid);
    tot_step[TOT_MALFORMED] = 32'(stat_valid && stat.mark.ctx.malformed);
    tot_step[TOT_CUT]       = 32'(stat_valid && ev_cut);
    tot_step[TOT_TRUNC]     = 32'(stat_valid && ev_trunc);
    tot_step[TOT_DROPPED]   = 32'(stat_valid && stat.dropped);
    tot_step[TOT_WINDOW]    = 32'(window_count_q);
    tot_step[TOT_FRAME]     = 32'(frame_count_q);
    tot_step[TOT_CHI]       = 32'(chi_count_q);
    tot_step[TOT_MINHIT]    = 32'(minhit_count_q);
    for (int e = 0; e < 2; e++) begin
      tot_step[TOT_SEEDS+e] = stat_valid ? 32'(stat.mark.seeds[e]) : '0;
      tot_step[TOT_LOOP+e]  = stat_valid ? 32'(stat.mark.loop_cycles[e]) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < TOT_REGS; r++) tot_q[r] <= '0;
    end else if (clear) begin
      for (int r = 0; r < TOT_REGS; r++) tot_q[r] <= '0;
    end else begin
      for (int r = 0; r < TOT_REGS; r++) tot_q[r] <= sat_add(tot_q[r], tot_step[r]);
    end
  end

  // READ DATA
  assign ev_word  = ev_q[index[4:0]];
  assign tot_word = tot_q[index[3:0]];

  logic unused;
  assign unused = ^{stat.mark.ctx.buf_sel, stat.mark.ctx.layer_bad, index[5]};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [TOT_REGS-1:0][31:0] tot_image;

  always_comb begin
    for (int r = 0; r < TOT_REGS; r++) tot_image[r] = tot_q[r];
  end

  for (genvar r = 0; r < TOT_REGS; r++) begin : g_total_check
    a_total_never_falls :
    assert property (@(posedge clk) disable iff (!rst_n) !clear |=> tot_image[r] >= $past(
        tot_image[r]
    ));
  end

  a_clear_zeroes_totals :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> tot_image == '0);
`endif

endmodule
