// Deal of the lanes' items to the projection ways, least loaded way first.
module lst_deal
  import lst_pkg::*;
#(
    parameter lst_cfg_t    CFG  = CFG_DEFAULT,
    parameter int unsigned ROOM = 4 + CFG.seed_fifo_depth  // lst_expand_par registers and seed queue
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // lane outputs; a lane offers only while it holds a seed hit slot
    input  logic         [CFG.lanes-1:0] lane_out_valid,
    output logic         [CFG.lanes-1:0] lane_out_ready,
    input  lst_triplet_t [CFG.lanes-1:0] lane_out,
    input  logic         [CFG.lanes-1:0] lane_held,

    // items into the seed-parameter stage of each way; the ready is only checked
    output logic         [CFG.proj_ways-1:0]                merge_valid,
    input  logic         [CFG.proj_ways-1:0]                merge_ready,
    output lst_triplet_t [CFG.proj_ways-1:0]                merge,
    output logic         [CFG.proj_ways-1:0][CFG.lanes-1:0] way_grant,    // lane dealt to each way

    // items taken by each way from its seed queue
    input logic [CFG.proj_ways-1:0] trip_valid,
    input logic [CFG.proj_ways-1:0] trip_ready
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned WAYS = CFG.proj_ways;
  localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned BACKLOG_W = $clog2(ROOM + 1);

  logic [LANES-1:0] lane_bare;  // a bare end marker, taken without a way
  logic [LANES-1:0] lane_req;  // offers an item to the ways
  logic [LANES-1:0] lane_take;
  logic [LANES-1:0] lane_dealt;
  int unsigned lane_order[LANES];  // place among the offering lanes
  logic [LANE_W-1:0] lane_next;  // round-robin start
  logic [LANE_W-1:0] lane_next_d;
  logic [WAYS-1:0][BACKLOG_W-1:0] backlog;  // items between deal and project
  logic [WAYS-1:0] way_open;  // backlog below ROOM
  logic [WAYS-1:0][WAY_W-1:0] way_rank;  // 0 least loaded, a cycle late
  int unsigned way_pos[WAYS];  // place among the ready ways by rank

  // DEAL
  // Up to P items a cycle, each to its own open way. The k-th offering
  // lane from the round-robin pointer gets the k-th open way in a ranking
  // of the backlogs, least loaded first, whatever the seed hit. The ranking
  // is registered and so lags the backlog by a cycle. A lane offers only
  // while it holds a slot of the seed hit table, and a bare end marker is
  // taken then without a way.
  //
  // A way is open while its backlog is below ROOM, the registers of its
  // seed-parameter stage plus its seed queue. That stage is ready exactly
  // then, so the deal never reads merge_ready and no valid here waits on
  // the seed queue count behind the stage.
  for (genvar i = 0; i < LANES; i++) begin : g_lane_item
    assign lane_bare[i] = lane_out[i].none;
  end

  assign lane_req  = lane_out_valid & lane_held & ~lane_bare;
  assign lane_take = lane_out_valid & lane_out_ready;

  for (genvar w = 0; w < WAYS; w++) begin : g_way_open
    assign way_open[w] = (backlog[w] < BACKLOG_W'(ROOM));
  end

  function automatic int unsigned lane_distance(input int unsigned lane,
                                                input logic [LANE_W-1:0] start);
    return (lane >= int'(start)) ? lane - int'(start) : lane + LANES - int'(start);
  endfunction

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      way_pos[w] = 0;
      for (int v = 0; v < WAYS; v++) begin
        if (way_open[v] && way_rank[v] < way_rank[w]) way_pos[w]++;
      end
    end
    for (int i = 0; i < LANES; i++) begin
      lane_order[i] = 0;
      for (int j = 0; j < LANES; j++) begin
        if (lane_req[j] && lane_distance(j, lane_next) < lane_distance(i, lane_next)) begin
          lane_order[i]++;
        end
      end
    end
  end

  for (genvar w = 0; w < WAYS; w++) begin : g_deal
    for (genvar i = 0; i < LANES; i++) begin : g_lane
      assign way_grant[w][i] = way_open[w] && lane_req[i] && (lane_order[i] == way_pos[w]);
    end

    always_comb begin
      merge[w] = '0;
      for (int i = 0; i < LANES; i++) begin
        if (way_grant[w][i]) merge[w] = lane_out[i];
      end
    end

    assign merge_valid[w] = (way_grant[w] != '0);
  end

  always_comb begin
    lane_dealt = '0;
    for (int w = 0; w < WAYS; w++) lane_dealt |= way_grant[w];
    lane_out_ready = lane_dealt | (lane_bare & lane_held);
    lane_next_d = lane_next;
    for (int d = 0; d < LANES; d++) begin
      int unsigned i;
      i = int'(lane_next) + d;
      if (i >= LANES) i -= LANES;
      if (lane_dealt[i]) lane_next_d = (i + 1 == LANES) ? '0 : LANE_W'(i + 1);
    end
  end

  // Rank of each way, ties to the lower way
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog   <= '0;
      lane_next <= '0;
      for (int w = 0; w < WAYS; w++) way_rank[w] <= WAY_W'(w);
    end else begin
      for (int w = 0; w < WAYS; w++) begin
        int unsigned rank;
        rank = 0;
        for (int v = 0; v < WAYS; v++) begin
          if (backlog[v] < backlog[w] || (backlog[v] == backlog[w] && v < w)) rank++;
        end
        way_rank[w] <= WAY_W'(rank);
      end
      if (flush) begin
        backlog   <= '0;
        lane_next <= '0;
      end else begin
        for (int w = 0; w < WAYS; w++) begin
          backlog[w] <= backlog[w] + BACKLOG_W'(merge_valid[w])
              - BACKLOG_W'(trip_valid[w] && trip_ready[w]);
        end
        lane_next <= lane_next_d;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // DEAL CHECKS
  // Each way takes at most one item a cycle and only when ready, each lane
  // item goes to at most one way, and every item taken from a lane enters a
  // way, bare end markers aside. The open flag must match the stage's ready
  // in both directions, or the deal loses items or rate.
  for (genvar w = 0; w < WAYS; w++) begin : g_way_check
    a_backlog_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      backlog[w] <= BACKLOG_W'(ROOM) && !(backlog[w] == '0 && trip_valid[w] && trip_ready[w]));
    a_way_one_item :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(way_grant[w]));
    a_way_ready :
    assert property (@(posedge clk) disable iff (!rst_n) merge_valid[w] |-> merge_ready[w]);
    a_way_open :
    assert property (@(posedge clk) disable iff (!rst_n) way_open[w] == merge_ready[w]);
    // An open way left out is never less loaded than a way dealt to
    for (genvar v = 0; v < WAYS; v++) begin : g_other
      a_least_loaded :
      assert property (@(posedge clk) disable iff (!rst_n)
        merge_valid[w] && way_open[v] && !merge_valid[v] |-> way_rank[w] < way_rank[v]);
      if (v < w) begin : g_apart
        a_rank_apart :
        assert property (@(posedge clk) disable iff (!rst_n) way_rank[w] != way_rank[v]);
      end
    end
  end

  for (genvar i = 0; i < LANES; i++) begin : g_lane_check
    logic [WAYS-1:0] lane_ways;

    for (genvar w = 0; w < WAYS; w++) begin : g_way
      assign lane_ways[w] = way_grant[w][i];
    end

    a_lane_one_way :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_ways));
    a_lane_item_held :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      lane_out_valid[i] && !lane_out_ready[i] |=> lane_out_valid[i] && $stable(
        lane_out[i]
    ));
    a_lane_take_held :
    assert property (@(posedge clk) disable iff (!rst_n) lane_take[i] |-> lane_held[i]);
  end

  a_deal_whole :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      lane_take & ~lane_bare
  ) == $countones(
      merge_valid & merge_ready
  ));
  a_deal_fills :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      merge_valid
  ) == (($countones(
      lane_req
  ) < $countones(
      way_open
  )) ? $countones(
      lane_req
  ) : $countones(
      way_open
  )));
`endif

endmodule
