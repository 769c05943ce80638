// One event buffer of lst_dedup: entries, their rank and output position, and the payload.
module lst_dedup_buffer
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned ENTRY_W = 35,
    parameter int unsigned PAY_W = 154,
    parameter bit RANKED = 1'b1,  // keep chi-square ranks
    localparam int unsigned N = CFG.cand_count,
    localparam int unsigned IW = $clog2(N)
) (
    input logic clk,
    input logic rst_n,

    // collection
    input logic               clear,
    input logic               store,
    input logic [     IW-1:0] store_slot,
    input logic [ENTRY_W-1:0] store_entry,
    input logic [  PAY_W-1:0] store_payload,

    // later arrivals that go before an entry move it back by one
    input logic          bump_valid,
    input logic [ N-1:0] rank_bump,
    input logic [ N-1:0] pos_bump,
    // an arrival gets the count of entries before it two cycles later
    input logic          settle_valid,
    input logic [IW-1:0] settle_slot,
    input logic [IW-1:0] rank_before,
    input logic [IW-1:0] pos_before,

    // emission
    input  logic             rd_en,
    input  logic [   IW-1:0] rd_slot,
    output logic [PAY_W-1:0] rd_payload,

    output logic [N-1:0]              valid,
    output logic [N-1:0][ENTRY_W-1:0] entry,
    output logic [N-1:0][     IW-1:0] rank,
    output logic [N-1:0][     IW-1:0] pos
);

  localparam int unsigned RAM_W = 64;
  localparam int unsigned RAMS = (PAY_W + RAM_W - 1) / RAM_W;

  logic [N-1:0] hit;  // the slot being stored

  always_comb begin
    for (int j = 0; j < N; j++) hit[j] = store && (store_slot == IW'(j));
  end

  // ENTRIES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else if (clear) begin
      valid <= '0;
    end else begin
      valid <= valid | hit;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < N; j++) begin
      if (hit[j]) entry[j] <= store_entry;
    end
  end

  // ORDER
  // A stored entry starts at 0 and collects its count two cycles later,
  // while the bumps of the arrivals in between already apply.
  always_ff @(posedge clk) begin
    for (int j = 0; j < N; j++) begin
      if (hit[j]) begin
        pos[j] <= '0;
      end else begin
        pos[j] <= pos[j] + IW'(bump_valid && pos_bump[j])
            + ((settle_valid && (settle_slot == IW'(j))) ? pos_before : '0);
      end
    end
  end

  if (RANKED) begin : g_rank
    always_ff @(posedge clk) begin
      for (int j = 0; j < N; j++) begin
        if (hit[j]) begin
          rank[j] <= '0;
        end else begin
          rank[j] <= rank[j] + IW'(bump_valid && rank_bump[j])
              + ((settle_valid && (settle_slot == IW'(j))) ? rank_before : '0);
        end
      end
    end
  end else begin : g_no_rank
    logic unused_rank;

    assign unused_rank = ^{rank_bump, rank_before};
    assign rank = '0;
  end

  // PAYLOAD RAMS
  logic [RAMS*RAM_W-1:0] ram_rdata;
  logic [RAMS*RAM_W-1:0] ram_wdata;
  logic [        IW-1:0] ram_addr;

  assign ram_wdata = (RAMS * RAM_W)'(store_payload);
  assign ram_addr  = store ? store_slot : rd_slot;

  for (genvar r = 0; r < RAMS; r++) begin : g_ram
    lst_ram_sp #(
        .WIDTH(RAM_W),
        .DEPTH(N)
    ) u_ram (
        .clk  (clk),
        .en   (store || rd_en),
        .we   (store),
        .addr (ram_addr),
        .wdata(ram_wdata[RAM_W*r+:RAM_W]),
        .rdata(ram_rdata[RAM_W*r+:RAM_W])
    );
  end

  assign rd_payload = ram_rdata[PAY_W-1:0];

  if (RAMS * RAM_W > PAY_W) begin : g_pad
    logic unused_pad;

    assign unused_pad = ^ram_rdata[RAMS*RAM_W-1:PAY_W];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The collecting buffer writes and the emitting one reads, never the same
  a_one_role :
  assert property (@(posedge clk) disable iff (!rst_n) !(store && rd_en));
  a_store_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) store |-> !valid[store_slot]);
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !store && !bump_valid && !settle_valid);
`endif

endmodule
