// Fill and clear path of the hit store: bitmaps, hit counts and the fill write stage.
module lst_store_fill
  import lst_pkg::*;
#(
    parameter  lst_cfg_t    CFG  = CFG_DEFAULT,
    localparam int unsigned BINS = CFG.bin_count,
    localparam int unsigned BW   = $clog2(BINS)
) (
    input logic clk,
    input logic rst_n,

    input logic      fill_valid,
    input lst_fill_t fill,
    input logic      clear_valid,
    input logic      clear_buf,

    // per buffer
    output logic [1:0][BINS-1:0] bitmaps,
    output cnt_t [1:0]           counts,

    // table row read of the fill, one cycle ahead of its write stage
    output logic [     1:0] fill_now,   // per buffer
    output logic            fill_bank,
    output logic [BW-2:0]   fill_row,

    // write stage
    output logic      stage_valid,
    output lst_fill_t stage,
    output logic      stage_first  // first hit of its bin since the clear
);

  typedef logic [BW-1:0] bin_index_t;

  // FILL DECODE
  bin_index_t fill_bin;
  logic [1:0] clear_now;
  logic       fill_first;

  logic [1:0][BINS-1:0] bitmap_q;
  cnt_t [1:0] hits_q;

  assign fill_bin  = bin_index_t'(fill.bin);
  assign fill_bank = fill_bin[0];
  assign fill_row  = fill_bin[BW-1:1];

  for (genvar b = 0; b < 2; b++) begin : g_role
    assign clear_now[b] = clear_valid && (clear_buf == 1'(b));
    assign fill_now[b]  = fill_valid && (fill.buf_sel == 1'(b));
  end

  assign fill_first = clear_now[fill.buf_sel] || !bitmap_q[fill.buf_sel][fill_bin];

  // BITMAPS AND HIT COUNTS
  // A clear and a fill of one buffer in one cycle keep the new hit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bitmap_q <= '0;
      hits_q   <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (clear_now[b]) begin
          bitmap_q[b] <= '0;
        end
        if (fill_now[b]) begin
          bitmap_q[b][fill_bin] <= 1'b1;
        end
        hits_q[b] <= (clear_now[b] ? '0 : hits_q[b]) + cnt_t'(fill_now[b]);
      end
    end
  end

  assign bitmaps = bitmap_q;
  assign counts  = hits_q;

  // WRITE STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= fill_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid) begin
      stage       <= fill;
      stage_first <= fill_first;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilog_format: off
  a_fill_bin : assert property (@(posedge clk) disable iff (!rst_n)
    fill_valid |-> 32'(fill.bin) < BINS);
  a_fill_id : assert property (@(posedge clk) disable iff (!rst_n)
    fill_valid |-> (32'(fill.id) < CFG.hit_count)
      && (CNT_W'(fill.id) == (clear_now[fill.buf_sel] ? '0 : hits_q[fill.buf_sel])));
  // verilog_format: on
`endif

endmodule
