// Survivor pass of lst_dedup over one event buffer, one candidate per cycle in rank order.
module lst_dedup_survive
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned N = CFG.cand_count,
    localparam int unsigned IW = $clog2(N)
) (
    input logic clk,
    input logic rst_n,

    input logic          clear,
    input logic          step_valid,
    input logic [IW-1:0] step,        // rank taken this cycle

    input logic [N-1:0]         valid,
    input logic [N-1:0]         eligible,
    input logic [N-1:0][IW-1:0] rank,
    input logic [  2:0]         threshold,

    // hits of the candidate of this rank, from the buffer RAM a cycle later
    output logic                 rd_en,
    output logic    [    IW-1:0] rd_slot,
    input  logic    [LAYERS-1:0] rd_mask,
    input  hit_id_t [LAYERS-1:0] rd_id,

    output logic [N-1:0] kept,
    output logic         busy   // a decision is still on its way to kept
);

  // STAGE 1: SLOT OF THIS RANK
  logic [N-1:0] match;
  logic         sv1_valid;
  logic [N-1:0] sv1_sel;
  logic         sv1_elig;

  always_comb begin
    rd_slot = '0;
    for (int j = 0; j < N; j++) begin
      match[j] = valid[j] && (rank[j] == step);
      if (match[j]) rd_slot = rd_slot | IW'(j);
    end
  end

  assign rd_en = step_valid;

  // HIT TABLE
  // Each slot's hits are copied from the RAM as the pass reaches the slot.
  // Only kept slots are compared, and a slot is kept only after its copy,
  // so older contents never count.
  logic    [N-1:0][LAYERS-1:0] table_mask;
  hit_id_t [N-1:0][LAYERS-1:0] table_id;

  always_ff @(posedge clk) begin
    for (int j = 0; j < N; j++) begin
      if (sv1_valid && sv1_sel[j]) begin
        table_mask[j] <= rd_mask;
        table_id[j]   <= rd_id;
      end
    end
  end

  // STAGE 2: SLOTS SHARING ENOUGH HITS
  // The candidate one rank ahead is in the table already, and its decision
  // reaches kept before stage 3 reads it.
  logic [N-1:0] dup;
  logic         sv2_valid;
  logic [N-1:0] sv2_sel;
  logic         sv2_elig;
  logic [N-1:0] sv2_dup;

  always_comb begin
    for (int j = 0; j < N; j++) begin
      logic [2:0] shared;
      shared = '0;
      for (int l = 0; l < LAYERS; l++) begin
        shared = shared + 3'(table_mask[j][l] && rd_mask[l] && (table_id[j][l] == rd_id[l]));
      end
      dup[j] = (threshold != '0) && (shared >= threshold);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sv1_valid <= 1'b0;
      sv2_valid <= 1'b0;
    end else begin
      sv1_valid <= step_valid;
      sv2_valid <= sv1_valid;
    end
  end

  always_ff @(posedge clk) begin
    sv1_sel  <= match;
    sv1_elig <= |(match & eligible);
    sv2_sel  <= sv1_sel;
    sv2_elig <= sv1_elig;
    sv2_dup  <= dup;
  end

  // STAGE 3: KEEP UNLESS A KEPT ENTRY SHARES
  // Every earlier decision is already in kept, so this is the loop of the pass.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept <= '0;
    end else if (clear) begin
      kept <= '0;
    end else if (sv2_valid && sv2_elig && !(|(sv2_dup & kept))) begin
      kept <= kept | sv2_sel;
    end
  end

  assign busy = sv1_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rank_unique :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid |-> $onehot(match));
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !sv1_valid && !sv2_valid);
  a_kept_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) (kept & ~eligible) == '0);
  a_kept_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) sv1_valid |-> (kept & sv1_sel) == '0);
`endif

endmodule
