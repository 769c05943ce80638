// Way binding checks of one engine, from the lane outputs to the projection ways.
module lst_way_check
  import lst_pkg::*;
#(
    parameter  lst_cfg_t    CFG   = CFG_DEFAULT,
    localparam int unsigned WAY_W = (CFG.proj_ways > 1) ? $clog2(CFG.proj_ways) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic ev_start,

    input logic         [CFG.lanes-1:0]            lane_out_valid,
    input logic         [CFG.lanes-1:0]            lane_out_ready,
    input lst_triplet_t [CFG.lanes-1:0]            lane_out,
    input logic         [CFG.lanes-1:0]            lane_bound,
    input logic         [CFG.lanes-1:0][WAY_W-1:0] lane_way,

    input logic         [CFG.proj_ways-1:0]                merge_valid,
    input logic         [CFG.proj_ways-1:0]                merge_ready,
    input lst_triplet_t [CFG.proj_ways-1:0]                merge,
    input logic         [CFG.proj_ways-1:0][CFG.lanes-1:0] way_grant,

    input logic      [CFG.proj_ways-1:0] trip_valid,
    input logic      [CFG.proj_ways-1:0] trip_ready,
    input lst_trip_t [CFG.proj_ways-1:0] trip
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned WAYS = CFG.proj_ways;
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned PAR_STAGES = 4;  // registers of one way of lst_expand_par
  localparam int unsigned COUNT_W = $clog2(PAR_STAGES + CFG.seed_fifo_depth + 1) + 1;

  typedef logic [COUNT_W-1:0] count_t;

  // A seed-parameter item is the lane item followed by the parameters
  if ($bits(lst_trip_t) != $bits(lst_triplet_t) + $bits(lst_par_t)) begin : g_bad_item
    $error("lst_way_check: lst_trip_t no longer extends lst_triplet_t");
  end

  function automatic lst_triplet_t without_par(input lst_trip_t t);
    return t[$bits(lst_trip_t)-1-:$bits(lst_triplet_t)];
  endfunction

  // TRACKED ITEM
  // Neither register is reset, so a proof takes each as a free constant: one
  // seed hit of the event and one position in its item stream. Simulation
  // starts from random values and moves on at every event start.
  cnt_t   track_seed;
  count_t track_index;

  always_ff @(posedge clk) begin
    track_seed  <= track_seed;
    track_index <= track_index;
`ifndef SYNTHESIS
    if (ev_start) begin
      track_seed  <= cnt_t'((32'(track_seed) + 1) % CFG.hit_count);
      track_index <= count_t'((32'(track_index) + 1) % 4);
    end
`endif
  end

  // HANDSHAKES
  // Work taken in a flush cycle is discarded with the rest of the event.
  logic [LANES-1:0] lane_take;
  logic [LANES-1:0] lane_hit;
  logic [LANES-1:0] lane_offer;  // offers an item of the tracked seed hit
  logic [ WAYS-1:0] merge_hit;
  logic [ WAYS-1:0] arrive;
  logic [ WAYS-1:0] arrive_hit;
  logic             restart;

  // Free lanes may hold items across a start, so only the flush ends their
  // item stream there.
`ifdef LST_LANES_FREE
  assign restart = flush;
`else
  assign restart = flush || ev_start;
`endif

  for (genvar i = 0; i < LANES; i++) begin : g_lane_take
    assign lane_take[i]  = lane_out_valid[i] && lane_out_ready[i] && !flush;
    assign lane_offer[i] = lane_out_valid[i] && (lane_out[i].seed_idx == track_seed);
    assign lane_hit[i]   = lane_take[i] && lane_offer[i];
  end

  for (genvar w = 0; w < WAYS; w++) begin : g_way_take
    assign merge_hit[w]  = merge_valid[w] && merge_ready[w] && !flush
        && (merge[w].seed_idx == track_seed);
    assign arrive[w] = trip_valid[w] && trip_ready[w] && !flush;
    assign arrive_hit[w] = arrive[w] && (trip[w].seed_idx == track_seed);
  end

  // TRACKED SEED HIT
  count_t                   produced;
  count_t                   produced_base;  // items of this event before this cycle
  count_t                   arrived;
  count_t                   in_flight;
  logic                     way_valid;
  logic         [WAY_W-1:0] way_sel;
  logic                     last_made;  // the last item has left its lane
  logic                     last_done;  // the last item has reached its way
  logic                     rec_valid;
  lst_triplet_t             rec;  // item number track_index as produced
  lst_triplet_t             lane_item;
  logic         [WAY_W-1:0] merge_way;
  lst_trip_t                arrive_item;

  assign in_flight     = produced - arrived;
  assign produced_base = restart ? '0 : produced;

  always_comb begin
    lane_item = '0;
    for (int i = 0; i < LANES; i++) begin
      if (lane_hit[i]) lane_item = lane_out[i];
    end
    merge_way = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (merge_hit[w]) merge_way = WAY_W'(w);
    end
    arrive_item = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (arrive_hit[w]) arrive_item = trip[w];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      produced  <= '0;
      arrived   <= '0;
      way_valid <= 1'b0;
      way_sel   <= '0;
      last_made <= 1'b0;
      last_done <= 1'b0;
      rec_valid <= 1'b0;
      rec       <= '0;
    end else begin
      produced  <= produced_base + count_t'(lane_hit != '0);
      arrived   <= (restart ? '0 : arrived) + count_t'(arrive_hit != '0);
      way_valid <= (way_valid && !restart) || (merge_hit != '0);
      if (!way_valid || restart) way_sel <= merge_way;
      last_made <= (last_made && !restart) || ((lane_hit != '0) && lane_item.last);
      last_done <= (last_done && !restart) || ((arrive_hit != '0) && arrive_item.last);
      rec_valid <= (rec_valid && !restart) || ((lane_hit != '0) && (produced_base == track_index));
      if ((lane_hit != '0) && (produced_base == track_index)) rec <= lane_item;
    end
  end

  // OCCUPANCY OF THE TRACKED WAY
  // Items between the merge and the projection input, counted over the
  // slots of each way below
  logic   [WAYS-1:0][COUNT_W-1:0] occupancy;
  count_t                         held;

  assign held = way_valid ? occupancy[way_sel] : '0;

  // LANE CONTRACT
  // Every lane holds an offered item until it is taken, and keeps one seed
  // hit until its last item; only one lane carries a seed hit in an event.
  logic         [ LANES-1:0] wait_q;
  lst_triplet_t [ LANES-1:0] wait_item;
  logic         [ LANES-1:0] open;  // inside a seed hit
  cnt_t         [ LANES-1:0] open_seed;
  logic                      owner_valid;
  logic         [LANE_W-1:0] owner;
  logic         [ LANES-1:0] lane_held;
  logic         [ LANES-1:0] lane_same_seed;
  logic         [ LANES-1:0] lane_owner;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q      <= '0;
      open        <= '0;
      owner_valid <= 1'b0;
      owner       <= '0;
    end else begin
      for (int i = 0; i < LANES; i++) begin
        wait_q[i] <= lane_out_valid[i] && !lane_out_ready[i] && !flush;
        if (restart) open[i] <= 1'b0;
        else if (lane_take[i]) open[i] <= !lane_out[i].last;
      end
      owner_valid <= (owner_valid && !restart) || (lane_hit != '0);
      for (int i = 0; i < LANES; i++) begin
        if ((!owner_valid || restart) && lane_hit[i]) owner <= LANE_W'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    wait_item <= lane_out;
    for (int i = 0; i < LANES; i++) begin
      if (lane_take[i]) open_seed[i] <= lane_out[i].seed_idx;
    end
  end

  for (genvar i = 0; i < LANES; i++) begin : g_contract
    assign lane_held[i] = !wait_q[i] || (lane_out_valid[i] && (lane_out[i] == wait_item[i]));
    assign lane_same_seed[i] = !(open[i] && lane_out_valid[i])
        || (lane_out[i].seed_idx == open_seed[i]);
    assign lane_owner[i] = !lane_offer[i] || ((!owner_valid || (owner == LANE_W'(i)))
        && !last_made && ((lane_offer & ~(LANES'(1) << i)) == '0));
  end

  // A proof with the lanes cut free assumes these instead (a_lane_*)
  for (genvar i = 0; i < LANES; i++) begin : g_lane_rule
    a_lane_held :
    assert property (@(posedge clk) disable iff (!rst_n) lane_held[i]);
    a_lane_same_seed :
    assert property (@(posedge clk) disable iff (!rst_n) lane_same_seed[i]);
    a_lane_owner :
    assert property (@(posedge clk) disable iff (!rst_n) lane_owner[i]);
  end

  // WAY PROPERTIES
  // Each lane item goes to one way.
  for (genvar i = 0; i < LANES; i++) begin : g_one_way
    logic [WAYS-1:0] grants;
    logic            one_way;

    for (genvar w = 0; w < WAYS; w++) begin : g_grant
      assign grants[w] = way_grant[w][i];
    end

    assign one_way = ((grants & (grants - 1'b1)) == '0)
        && (!(lane_out_valid[i] && lane_out_ready[i]) || (grants != '0));

    a_one_way :
    assert property (@(posedge clk) disable iff (!rst_n) one_way);
  end

  // Every item of the seed hit enters and leaves the way of its first item
  logic merge_one_way;

  assign merge_one_way = ((merge_hit & (merge_hit - 1'b1)) == '0)
      && (!way_valid || ((merge_hit & ~(WAYS'(1) << way_sel)) == '0));

  a_merge_way :
  assert property (@(posedge clk) disable iff (!rst_n) merge_one_way);

  a_arrive_way :
  assert property (@(posedge clk) disable iff (!rst_n)
    (arrive_hit == '0) || (way_valid && (arrive_hit == (WAYS'(1) << way_sel))));

  // Nothing arrives that was not produced, and nothing produced is lost
  a_arrive_produced :
  assert property (@(posedge clk) disable iff (!rst_n) (arrive_hit == '0) || (in_flight != '0));

  a_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= held);

  // Item number track_index arrives as it was produced
  lst_triplet_t arrive_triplet;

  assign arrive_triplet = without_par(arrive_item);

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (arrive_hit == '0) || (arrived != track_index) || (rec_valid && (arrive_triplet == rec)));

  // The last item arrives after every other one, and nothing follows it
  logic last_in_order;

  assign last_in_order = !last_done
      && (!arrive_item.last || (last_made && (in_flight == count_t'(1))));

  a_last :
  assert property (@(posedge clk) disable iff (!rst_n) (arrive_hit == '0) || last_in_order);

  // COVERS
  c_third_last :
  cover property (@(posedge clk) disable iff (!rst_n)
    (arrive_hit != '0) && arrive_item.last && (arrived == 2) && (way_sel == WAY_W'(WAYS - 1)));
  c_order_checked :
  cover property (@(posedge clk) disable iff (!rst_n)
    (arrive_hit != '0) && (arrived == track_index) && (track_index == 2));
  c_shared_way :
  cover property (@(posedge clk) disable iff (!rst_n)
    way_valid && (in_flight != '0) && merge_valid[way_sel] && merge_ready[way_sel] && !flush
      && (merge[way_sel].seed_idx != track_seed));

  // INDUCTION INVARIANTS
  // Every item of the tracked seed hit not yet arrived sits in its way, in
  // production order, and the lane that carries the seed hit stays bound to
  // that way until its last item. The slots of a way are the seed queue
  // entries and the four stages of the seed-parameter way, each with its
  // age, oldest first.
  localparam int unsigned DEPTH = CFG.seed_fifo_depth;
  localparam int unsigned SLOTS = DEPTH + PAR_STAGES;
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  for (genvar w = 0; w < WAYS; w++) begin : g_inv_way
    logic         [SLOTS-1:0] slot_valid;
    lst_triplet_t [SLOTS-1:0] slot_item;
    count_t       [SLOTS-1:0] slot_age;
    logic         [SLOTS-1:0] slot_hit;
    count_t       [SLOTS-1:0] slot_rank;  // position in the seed hit's item stream
    logic         [SLOTS-1:0] slot_order;
    logic         [SLOTS-1:0] slot_last;
    count_t                   hits;
    logic         [PTR_W-1:0] rd_ptr;
    logic         [PTR_W-1:0] wr_ptr;
    count_t                   queued;
    logic                     queue_shape;

    assign rd_ptr = lst_engine.g_seed_q[w].u_seed_q.rd_ptr;
    assign wr_ptr = lst_engine.g_seed_q[w].u_seed_q.wr_ptr;
    assign queued = count_t'(lst_engine.g_seed_q[w].u_seed_q.count);
    assign queue_shape = (queued <= count_t'(DEPTH))
        && (32'(wr_ptr) == (32'(rd_ptr) + 32'(queued)) % DEPTH);

    for (genvar e = 0; e < DEPTH; e++) begin : g_entry
      assign slot_age[e]   = count_t'((e + DEPTH - 32'(rd_ptr)) % DEPTH);
      assign slot_valid[e] = slot_age[e] < queued;
      assign slot_item[e]  = without_par(lst_engine.g_seed_q[w].u_seed_q.mem[e]);
    end

    assign slot_age[DEPTH]     = count_t'(DEPTH);
    assign slot_valid[DEPTH]   = lst_engine.u_expand_par.g_way[w].res_valid;
    assign slot_item[DEPTH]    = without_par(lst_engine.u_expand_par.g_way[w].res);
    assign slot_age[DEPTH+1]   = count_t'(DEPTH + 1);
    assign slot_valid[DEPTH+1] = lst_engine.u_expand_par.g_way[w].sum_valid;
    assign slot_item[DEPTH+1]  = lst_engine.u_expand_par.g_way[w].sum_item;
    assign slot_age[DEPTH+2]   = count_t'(DEPTH + 2);
    assign slot_valid[DEPTH+2] = lst_engine.u_expand_par.g_way[w].prod_valid;
    assign slot_item[DEPTH+2]  = lst_engine.u_expand_par.g_way[w].prod_item;
    assign slot_age[DEPTH+3]   = count_t'(DEPTH + 3);
    assign slot_valid[DEPTH+3] = lst_engine.u_expand_par.g_way[w].hold_valid;
    assign slot_item[DEPTH+3]  = lst_engine.u_expand_par.g_way[w].hold;

    for (genvar p = 0; p < SLOTS; p++) begin : g_slot
      assign slot_hit[p] = slot_valid[p] && (slot_item[p].seed_idx == track_seed);

      always_comb begin
        slot_rank[p] = arrived;
        for (int q = 0; q < SLOTS; q++) begin
          if (slot_hit[q] && (slot_age[q] < slot_age[p])) slot_rank[p] += 1'b1;
        end
      end

      assign slot_order[p] = !(slot_hit[p] && (slot_rank[p] == track_index))
          || (rec_valid && (slot_item[p] == rec));
      assign slot_last[p] = !(slot_hit[p] && slot_item[p].last)
          || (last_made && (slot_rank[p] + 1'b1 == produced));

      a_slot_order :
      assert property (@(posedge clk) disable iff (!rst_n) slot_order[p]);
      a_slot_last :
      assert property (@(posedge clk) disable iff (!rst_n) slot_last[p]);
    end

    always_comb begin
      hits = '0;
      for (int p = 0; p < SLOTS; p++) hits += count_t'(slot_hit[p]);
    end

    assign occupancy[w] = count_t'($countones(slot_valid));

    a_queue_shape :
    assert property (@(posedge clk) disable iff (!rst_n) queue_shape);
    a_way_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      hits == ((way_valid && (way_sel == WAY_W'(w))) ? in_flight : '0));
  end

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    way_valid || ((produced == '0) && (arrived == '0) && !last_made && !last_done && !rec_valid
      && !owner_valid));
  a_way_range :
  assert property (@(posedge clk) disable iff (!rst_n) !way_valid || (32'(way_sel) < WAYS));
  a_owner_way :
  assert property (@(posedge clk) disable iff (!rst_n) way_valid == owner_valid);
  a_done_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    !last_done || (last_made && (in_flight == '0)));
  a_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    !way_valid || last_made || (open[owner] && (open_seed[owner] == track_seed)
      && lane_bound[owner] && (lane_way[owner] == way_sel)));

  for (genvar i = 0; i < LANES; i++) begin : g_inv_lane
    a_bound_state :
    assert property (@(posedge clk) disable iff (!rst_n) lane_bound[i] == (open[i] || wait_q[i]));
    a_open_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(open[i] && (open_seed[i] == track_seed))
        || (way_valid && !last_made && (owner == LANE_W'(i))));
    a_wait_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(wait_q[i] && (wait_item[i].seed_idx == track_seed))
        || (!last_made && (!way_valid || ((owner == LANE_W'(i)) && (lane_way[i] == way_sel)))));
  end

endmodule
