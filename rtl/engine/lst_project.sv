// Projection of seeds into the three other layers over P ways, one result a cycle out.
module lst_project
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG    = CFG_DEFAULT,
    parameter bit       ENGINE = 1'b0,
    parameter type      req_t  = lst_rdreq_t,
    parameter type      rsp_t  = lst_rdrsp_t
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  flush,
    input lst_eng_tab_t                          tab,
    input logic         [2:0][CFG.bin_count-1:0] bitmap,

    input  logic      [CFG.proj_ways-1:0] in_valid,
    output logic      [CFG.proj_ways-1:0] in_ready,
    input  lst_trip_t [CFG.proj_ways-1:0] in,

    // readers per way, projection layers ascending
    output logic [CFG.proj_ways-1:0][2:0] rd_req_valid,
    input  logic [CFG.proj_ways-1:0][2:0] rd_req_ready,
    output req_t [CFG.proj_ways-1:0][2:0] rd_req,
    input  logic [CFG.proj_ways-1:0][2:0] rd_rsp_valid,
    output logic [CFG.proj_ways-1:0][2:0] rd_rsp_ready,
    input  rsp_t [CFG.proj_ways-1:0][2:0] rd_rsp,

    output logic      out_valid,
    input  logic      out_ready,
    output lst_cand_t out,

    // a seed hit whose work has left this unit, in the order of its last item
    output logic seed_done,
    output cnt_t seed_done_idx,
    output logic minhit_drop
);

  localparam int unsigned WAYS = CFG.proj_ways;

  if (WAYS < 1) begin : g_bad_size
    $error("lst_project: needs at least one way");
  end

  // WAYS
  logic      [WAYS-1:0] way_valid;
  logic      [WAYS-1:0] way_ready;
  lst_cand_t [WAYS-1:0] way_out;
  logic      [WAYS-1:0] way_cand;
  logic      [WAYS-1:0] way_drop;
  logic      [WAYS-1:0] way_last;

  // OUTPUT STAGE
  logic      [WAYS-1:0] grant;
  logic                 stage_load;
  logic                 stage_take;
  logic                 stage_valid;
  logic                 stage_cand;
  logic                 stage_drop;
  logic                 stage_last;
  lst_cand_t            stage;
  lst_cand_t            pick;
  logic                 pick_cand;
  logic                 pick_drop;
  logic                 pick_last;

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    lst_project_way #(
        .CFG   (CFG),
        .ENGINE(ENGINE),
        .req_t (req_t),
        .rsp_t (rsp_t)
    ) u_way (
        .clk         (clk),
        .rst_n       (rst_n),
        .flush       (flush),
        .tab         (tab),
        .bitmap      (bitmap),
        .in_valid    (in_valid[w]),
        .in_ready    (in_ready[w]),
        .in          (in[w]),
        .rd_req_valid(rd_req_valid[w]),
        .rd_req_ready(rd_req_ready[w]),
        .rd_req      (rd_req[w]),
        .rd_rsp_valid(rd_rsp_valid[w]),
        .rd_rsp_ready(rd_rsp_ready[w]),
        .rd_rsp      (rd_rsp[w]),
        .out_valid   (way_valid[w]),
        .out_ready   (way_ready[w]),
        .out         (way_out[w]),
        .out_cand    (way_cand[w]),
        .out_drop    (way_drop[w]),
        .out_last    (way_last[w])
    );
  end

  // WAY ARBITER
  // A result without a candidate takes its turn like one, so a way's
  // completions and drops stay in order with its candidates.
  if (WAYS > 1) begin : g_arb
    lst_rr_arb #(
        .N(WAYS)
    ) u_arb (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (way_valid),
        .take (stage_load),
        .grant(grant)
    );
  end else begin : g_single
    assign grant = way_valid;
  end

  always_comb begin
    pick      = '0;
    pick_cand = 1'b0;
    pick_drop = 1'b0;
    pick_last = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      if (grant[w]) begin
        pick      = way_out[w];
        pick_cand = way_cand[w];
        pick_drop = way_drop[w];
        pick_last = way_last[w];
      end
    end
  end

  assign stage_load = !stage_valid || out_ready;
  assign stage_take = stage_load && (way_valid != '0);
  assign way_ready  = stage_load ? grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_cand  <= 1'b0;
      stage_drop  <= 1'b0;
      stage_last  <= 1'b0;
    end else if (flush) begin
      stage_valid <= 1'b0;
      stage_cand  <= 1'b0;
      stage_drop  <= 1'b0;
      stage_last  <= 1'b0;
    end else if (stage_load) begin
      stage_valid <= stage_take;
      stage_cand  <= stage_take && pick_cand;
      stage_drop  <= stage_take && pick_drop;
      stage_last  <= stage_take && pick_last;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_take) stage <= pick;
  end

  // Items that carry no candidate still wait for out_ready, so that a
  // completion is reported only in a cycle in which the next stage takes
  // items.
  assign out_valid     = stage_valid && stage_cand;
  assign out           = stage;
  assign seed_done     = stage_valid && stage_last && out_ready;
  assign seed_done_idx = stage.seed_idx;
  assign minhit_drop   = stage_valid && stage_drop && out_ready;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_way_ready_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(way_ready));
  a_stage_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    stage_valid && !out_ready |=> stage_valid && $stable(
      {stage, stage_cand, stage_drop, stage_last}
  ));
  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_valid && minhit_drop));
`endif

endmodule
