// Projection of seeds into the three other layers over P ways, one candidate a cycle out.
module lst_project
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG    = CFG_DEFAULT,
    parameter bit       ENGINE = 1'b0,
    parameter type      req_t  = lst_rdreq_t,
    parameter type      rsp_t  = lst_rdpair_t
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

    // minimum-hit drops, which leave their ways at once
    output logic        [CFG.proj_ways-1:0] drop_valid,
    output cnt_t        [CFG.proj_ways-1:0] drop_seed,
    output drop_count_t                     minhit_drop  // drops this cycle
);

  localparam int unsigned WAYS = CFG.proj_ways;

  if (WAYS < 1 || WAYS >= 2 ** MINHIT_DROP_W) begin : g_bad_size
    $error("lst_project: needs at least one way and a drop count that holds every way");
  end

  // WAYS
  logic      [WAYS-1:0] way_valid;
  logic      [WAYS-1:0] way_ready;
  lst_cand_t [WAYS-1:0] way_out;
  logic      [WAYS-1:0] way_drop;
  logic      [WAYS-1:0] way_req;

  // OUTPUT STAGE
  logic      [WAYS-1:0] grant;
  logic                 stage_load;
  logic                 stage_take;
  logic                 stage_valid;
  lst_cand_t            stage;
  lst_cand_t            pick;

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
        .out_drop    (way_drop[w])
    );
  end

  // WAY ARBITER
  // Drops leave every way at once and never enter the stage, so that they
  // do not hold the ways to one result a cycle. Candidates take turns.
  assign way_req = way_valid & ~way_drop;

  if (WAYS > 1) begin : g_arb
    lst_rr_arb #(
        .N(WAYS)
    ) u_arb (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (way_req),
        .take (stage_load),
        .grant(grant)
    );
  end else begin : g_single
    assign grant = way_req;
  end

  always_comb begin
    pick = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (grant[w]) pick = way_out[w];
    end
  end

  assign stage_load = !stage_valid || out_ready;
  assign stage_take = stage_load && (way_req != '0);
  assign way_ready  = way_drop | (stage_load ? grant : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else if (flush) begin
      stage_valid <= 1'b0;
    end else if (stage_load) begin
      stage_valid <= stage_take;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_take) stage <= pick;
  end

  assign out_valid  = stage_valid;
  assign out        = stage;

  // DROPS
  assign drop_valid = way_valid & way_drop;

  always_comb begin
    minhit_drop = '0;
    for (int w = 0; w < WAYS; w++) begin
      drop_seed[w] = way_out[w].seed_idx;
      minhit_drop  = minhit_drop + MINHIT_DROP_W'(drop_valid[w]);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_stage_ready_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(way_ready & ~way_drop));
  a_stage_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    stage_valid && !out_ready |=> stage_valid && $stable(
      stage
  ));
`endif

endmodule
