// Completion checks of one engine, bound into lst_engine in simulation.
module lst_engine_complete_check
  import lst_pkg::*;
#(
    parameter lst_cfg_t    CFG       = CFG_DEFAULT,
    parameter int unsigned CUT_BOUND = 7,
    parameter int unsigned GAP_BOUND = 8
) (
    input logic clk,
    input logic rst_n,

    input logic ev_start,
    input logic ev_cut,
    input logic ev_done,
    input cnt_t seed_total,

    // work crossing the engine's unit boundaries and store ports
    input logic                                     seed_rd_en,
    input logic                                     disp_take,
    input logic                                     noroad,
    input logic [CFG.road_count-1:0]                coinc_roads,
    input logic [     CFG.lanes-1:0]                lane_out_valid,
    input logic [     CFG.lanes-1:0]                lane_out_ready,
    input logic [               1:0][CFG.lanes-1:0] xy_req_valid,
    input logic [               1:0][CFG.lanes-1:0] xy_req_ready,
    input logic [               1:0][CFG.lanes-1:0] xy_rsp_valid,
    input logic [               1:0][CFG.lanes-1:0] xy_rsp_ready,
    input logic [ CFG.proj_ways-1:0]                par_valid,
    input logic [ CFG.proj_ways-1:0]                par_ready,
    input logic [ CFG.proj_ways-1:0]                trip_valid,
    input logic [ CFG.proj_ways-1:0]                trip_ready,
    input logic [ CFG.proj_ways-1:0][          2:0] proj_req_valid,
    input logic [ CFG.proj_ways-1:0][          2:0] proj_req_ready,
    input logic [ CFG.proj_ways-1:0][          2:0] proj_rsp_valid,
    input logic [ CFG.proj_ways-1:0][          2:0] proj_rsp_ready,
    input logic                                     project_out_valid,
    input logic                                     settle_valid,
    input logic                                     project_out_ready,
    input logic                                     cand_pop,
    input logic                                     out_valid,
    input logic                                     out_ready
);

  localparam int unsigned COUNT_W = 32;

  typedef logic [COUNT_W-1:0] count_t;

  // EVENT STATE
  logic running;  // started, end marker not yet taken
  logic cut_seen;
  logic moves;

  // Inside the lanes: roads into and out of the road queue, roads into the
  // hit buffer, replay steps and triplet tokens. These and the projection's
  // job queue are reached through the engine's hierarchy.
  logic [CFG.lanes-1:0] lane_moves;

  for (genvar i = 0; i < CFG.lanes; i++) begin : g_lane
    assign lane_moves[i] =
        (lst_engine.g_lane[i].u_lane.pse_out_valid && lst_engine.g_lane[i].u_lane.pse_out_ready)
        || (lst_engine.g_lane[i].u_lane.road_valid && lst_engine.g_lane[i].u_lane.road_ready)
        || (lst_engine.g_lane[i].u_lane.u_expand.road_valid
            && lst_engine.g_lane[i].u_lane.u_expand.road_ready)
        || lst_engine.g_lane[i].u_lane.u_expand.u_hits.walk_go
        || (lst_engine.g_lane[i].u_lane.u_expand.tok_valid
            && lst_engine.g_lane[i].u_lane.u_expand.tok_ready);
  end

  // Inside projection: jobs into the layer queues and results into the
  // output stage
  logic [CFG.proj_ways-1:0] way_moves;

  for (genvar w = 0; w < CFG.proj_ways; w++) begin : g_way
    assign way_moves[w] = lst_engine.u_project.g_way[w].u_way.job_push
        || (lst_engine.u_project.way_valid[w] && lst_engine.u_project.way_ready[w]);
  end

  assign moves = seed_rd_en || disp_take || (lane_moves != '0)
      || ((lane_out_valid & lane_out_ready) != '0)
      || ((xy_req_valid & xy_req_ready) != '0) || ((xy_rsp_valid & xy_rsp_ready) != '0)
      || ((par_valid & par_ready) != '0) || ((trip_valid & trip_ready) != '0) || (way_moves != '0)
      || ((proj_req_valid & proj_req_ready) != '0) || ((proj_rsp_valid & proj_rsp_ready) != '0)
      || ((project_out_valid || settle_valid) && project_out_ready)
      || cand_pop || (out_valid && out_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running  <= 1'b0;
      cut_seen <= 1'b0;
    end else if (ev_start) begin
      running  <= 1'b1;
      cut_seen <= 1'b0;
    end else begin
      if (ev_done) running <= 1'b0;
      if (ev_cut && running) cut_seen <= 1'b1;
    end
  end

  // WORK OF THE EVENT
  count_t age;
  count_t roads;
  count_t items;
  count_t xy_hits;
  count_t proj_hits;
  count_t steps;  // replay steps of the lanes
  count_t bound;
  logic [CFG.lanes-1:0] lane_steps;

  for (genvar i = 0; i < CFG.lanes; i++) begin : g_steps
    assign lane_steps[i] = lst_engine.g_lane[i].u_lane.u_expand.u_hits.walk_go;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age       <= '0;
      roads     <= '0;
      items     <= '0;
      xy_hits   <= '0;
      proj_hits <= '0;
      steps     <= '0;
    end else if (ev_start) begin
      age       <= '0;
      roads     <= '0;
      items     <= '0;
      xy_hits   <= '0;
      proj_hits <= '0;
      steps     <= '0;
    end else if (running) begin
      age <= age + 1'b1;
      if (disp_take && !noroad) roads <= roads + count_t'($countones(coinc_roads));
      items <= items + count_t'($countones(trip_valid & trip_ready));
      xy_hits   <= xy_hits + count_t'($countones(xy_rsp_valid & xy_rsp_ready));
      proj_hits <= proj_hits + count_t'($countones(proj_rsp_valid & proj_rsp_ready));
      steps     <= steps + count_t'($countones(lane_steps));
    end
  end

  // Every move is one of these units of work, so an event that never
  // stands still longer than GAP_BOUND cycles ends within this
  assign bound = count_t'(GAP_BOUND + 1) * (count_t'(3) + 2 * count_t'(seed_total) + 8 * roads
      + 2 * steps + 33 * items + xy_hits + proj_hits);

  // ASSERTIONS
  a_cut_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_cut && running |-> ##[0:CUT_BOUND] ev_done);

  a_engine_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
    running && !cut_seen |-> ##[0:GAP_BOUND] (moves || !running || cut_seen));

  a_ends_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n) running && !cut_seen |-> age <= bound);

  c_cut_while_running :
  cover property (@(posedge clk) disable iff (!rst_n) ev_cut && running);

endmodule
