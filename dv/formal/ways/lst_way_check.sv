// Item deal and completion checks of one engine, from the lane outputs through projection.
module lst_way_check
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG    = CFG_DEFAULT,
    parameter bit       ENGINE = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic ev_start,

    input logic         [CFG.lanes-1:0] lane_out_valid,
    input logic         [CFG.lanes-1:0] lane_out_ready,
    input lst_triplet_t [CFG.lanes-1:0] lane_out,

    input logic         [CFG.proj_ways-1:0]                merge_valid,
    input logic         [CFG.proj_ways-1:0]                merge_ready,
    input lst_triplet_t [CFG.proj_ways-1:0]                merge,
    input logic         [CFG.proj_ways-1:0][CFG.lanes-1:0] way_grant,

    input logic      [CFG.proj_ways-1:0] trip_valid,
    input logic      [CFG.proj_ways-1:0] trip_ready,
    input lst_trip_t [CFG.proj_ways-1:0] trip,

    input logic      project_out_valid,
    input logic      project_out_ready,
    input lst_cand_t project_out,
    input logic [CFG.proj_ways-1:0] drop_valid,
    input cnt_t [CFG.proj_ways-1:0] drop_seed,

    input logic                         disp_take,
    input logic                         noroad,
    input lst_seedctx_t                 coinc_ctx,
    input logic         [CFG.hit_count-1:0] done,

    input logic      out_valid,
    input logic      out_ready,
    input lst_item_t out
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned WAYS = CFG.proj_ways;
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam int unsigned SEED_W = $clog2(CFG.hit_count);
  localparam int unsigned PAR_STAGES = 4;  // registers of one way of lst_expand_par
  localparam int unsigned COUNT_W = ITEM_W + 2;

  // Cycles, output stalls aside, from a closed seed hit's last leave to its
  // report: one settled seed hit is queued a cycle, lowest slot first, and
  // the completion then waits behind the candidate queue.
  localparam int unsigned REPORT_BOUND = LANES + 4 * WAYS + CFG.cand_fifo_depth + 2;
  localparam int unsigned WAIT_W = $clog2(REPORT_BOUND + 2);

  typedef logic [COUNT_W-1:0] count_t;

  // A seed-parameter item is the lane item followed by the parameters
  if ($bits(lst_trip_t) != $bits(lst_triplet_t) + $bits(lst_par_t)) begin : g_bad_item
    $error("lst_way_check: lst_trip_t no longer extends lst_triplet_t");
  end

  function automatic lst_triplet_t without_par(input lst_trip_t t);
    return t[$bits(lst_trip_t)-1-:$bits(lst_triplet_t)];
  endfunction

  function automatic logic is_item(input lst_triplet_t t, input cnt_t seed, input item_t item);
    return !t.none && (t.seed_idx == seed) && (t.item == item);
  endfunction

  // TRACKED ITEM
  // Neither register is reset, so a proof takes each as a free constant: one
  // seed hit of the event and one item number. Simulation starts from random
  // values and moves on at every event start.
  cnt_t  track_seed;
  item_t track_item;

  always_ff @(posedge clk) begin
    track_seed <= track_seed;
    track_item <= track_item;
`ifndef SYNTHESIS
    if (ev_start) begin
      track_seed <= cnt_t'((32'(track_seed) + 1) % CFG.hit_count);
      track_item <= item_t'((32'(track_item) + 1) % 4);
    end
`endif
  end

  // HANDSHAKES
  // Work taken in a flush cycle is discarded with the rest of the event.
  logic [LANES-1:0] lane_take;
  logic [LANES-1:0] lane_offer;  // offers an item or marker of the tracked seed hit
  logic [LANES-1:0] lane_hit;
  logic [LANES-1:0] lane_item_hit;  // takes the tracked item
  logic [ WAYS-1:0] merge_take;
  logic [ WAYS-1:0] merge_hit;
  logic [ WAYS-1:0] merge_item_hit;
  logic [ WAYS-1:0] arrive_hit;
  logic [ WAYS-1:0] arrive_item_hit;
  logic             restart;

  // Free lanes may hold items across a start, so only the flush ends their
  // item stream there.
`ifdef LST_LANES_FREE
  assign restart = flush;
`else
  assign restart = flush || ev_start;
`endif

  for (genvar i = 0; i < LANES; i++) begin : g_lane_take
    assign lane_take[i]     = lane_out_valid[i] && lane_out_ready[i] && !flush;
    assign lane_offer[i]    = lane_out_valid[i] && (lane_out[i].seed_idx == track_seed);
    assign lane_hit[i]      = lane_take[i] && lane_offer[i];
    assign lane_item_hit[i] = lane_take[i] && is_item(lane_out[i], track_seed, track_item);
  end

  for (genvar w = 0; w < WAYS; w++) begin : g_way_take
    assign merge_take[w] = merge_valid[w] && merge_ready[w] && !flush;
    assign merge_hit[w] = merge_take[w] && (merge[w].seed_idx == track_seed);
    assign merge_item_hit[w] = merge_take[w] && is_item(merge[w], track_seed, track_item);
    assign arrive_hit[w] = trip_valid[w] && trip_ready[w] && !flush
        && (trip[w].seed_idx == track_seed);
    assign arrive_item_hit[w] = arrive_hit[w]
        && is_item(without_par(trip[w]), track_seed, track_item);
  end

  // TRACKED SEED HIT
  // made counts the seed hit's items taken from its lane, bare markers
  // aside, and entered and arrived count them per way.
  count_t                              made;
  count_t                              made_base;  // items made before this cycle
  logic                                closed;  // the closing item or marker has left its lane
  logic                                closed_over;  // that marker closed an overflow
  count_t       [WAYS-1:0]             entered;
  count_t       [WAYS-1:0]             arrived;
  count_t       [WAYS-1:0]             in_flight;
  lst_triplet_t                        lane_item;
  logic                                lane_last;
  logic                                lane_over;
  logic                                lane_real;

  assign made_base = restart ? '0 : made;

  always_comb begin
    lane_item = '0;
    for (int i = 0; i < LANES; i++) begin
      if (lane_hit[i]) lane_item = lane_out[i];
    end
  end

  assign lane_last = (lane_hit != '0) && lane_item.last;
  assign lane_over = (lane_hit != '0) && lane_item.overflow;
  assign lane_real = (lane_hit != '0) && !lane_item.none;

  for (genvar w = 0; w < WAYS; w++) begin : g_flight
    assign in_flight[w] = entered[w] - arrived[w];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      made        <= '0;
      closed      <= 1'b0;
      closed_over <= 1'b0;
      entered     <= '0;
      arrived     <= '0;
    end else begin
      made        <= made_base + count_t'(lane_real);
      closed      <= (closed && !restart) || lane_last;
      closed_over <= (closed_over && !restart) || lane_over;
      for (int w = 0; w < WAYS; w++) begin
        entered[w] <= (restart ? '0 : entered[w]) + count_t'(merge_hit[w]);
        arrived[w] <= (restart ? '0 : arrived[w]) + count_t'(arrive_hit[w]);
      end
    end
  end

  // Where the tracked item went and what it was
  logic                     taken;
  logic                     reached;
  logic         [WAY_W-1:0] way_sel;
  lst_triplet_t             rec;
  logic         [WAY_W-1:0] merge_way;

  always_comb begin
    merge_way = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (merge_item_hit[w]) merge_way = WAY_W'(w);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken   <= 1'b0;
      reached <= 1'b0;
      way_sel <= '0;
      rec     <= '0;
    end else begin
      taken   <= (taken && !restart) || (lane_item_hit != '0);
      reached <= (reached && !restart) || (arrive_item_hit != '0);
      if (lane_item_hit != '0) begin
        way_sel <= merge_way;
        rec     <= lane_item;
      end
    end
  end

  // LANE CONTRACT
  // Every lane holds an offered item until it is taken, keeps one seed hit
  // until its closing item and numbers that seed hit's items from 0; only
  // one lane carries a seed hit in an event, and it closes the seed hit
  // once. A bare marker carries the count of items made, or ITEM_LIMIT
  // when it closes an overflow.
  logic         [ LANES-1:0] wait_q;
  lst_triplet_t [ LANES-1:0] wait_item;
  logic         [ LANES-1:0] open;  // inside a seed hit
  cnt_t         [ LANES-1:0] open_seed;
  logic                      owner_valid;
  logic         [LANE_W-1:0] owner;
  logic         [ LANES-1:0] lane_held;
  logic         [ LANES-1:0] lane_same_seed;
  logic         [ LANES-1:0] lane_owner;
  logic         [ LANES-1:0] lane_number;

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

  function automatic logic numbered(input lst_triplet_t t, input count_t count);
    if (t.overflow) return t.none && t.last && (t.item == item_t'(ITEM_LIMIT))
        && (count == count_t'(ITEM_LIMIT));
    return (count_t'(t.item) == count) && (t.none ? t.last : (t.item != item_t'(ITEM_LIMIT)));
  endfunction

  for (genvar i = 0; i < LANES; i++) begin : g_contract
    assign lane_held[i] = !wait_q[i] || (lane_out_valid[i] && (lane_out[i] == wait_item[i]));
    assign lane_same_seed[i] = !(open[i] && lane_out_valid[i])
        || (lane_out[i].seed_idx == open_seed[i]);
    assign lane_owner[i] = !lane_offer[i] || ((!owner_valid || (owner == LANE_W'(i)))
        && !closed && ((lane_offer & ~(LANES'(1) << i)) == '0));
    assign lane_number[i] = !lane_offer[i] || flush || numbered(lane_out[i], made_base);
  end

  // A proof with the lanes cut free assumes these instead (a_lane_*)
  for (genvar i = 0; i < LANES; i++) begin : g_lane_rule
    a_lane_held :
    assert property (@(posedge clk) disable iff (!rst_n) lane_held[i]);
    a_lane_same_seed :
    assert property (@(posedge clk) disable iff (!rst_n) lane_same_seed[i]);
    a_lane_owner :
    assert property (@(posedge clk) disable iff (!rst_n) lane_owner[i]);
    a_lane_number :
    assert property (@(posedge clk) disable iff (!rst_n) lane_number[i]);
  end

  // DEAL
  // A taken lane item enters exactly one way, a bare marker at most one,
  // each way takes one lane's item a cycle, and what enters a way is what
  // its lane offered.
  for (genvar i = 0; i < LANES; i++) begin : g_one_way
    logic [WAYS-1:0] grants;
    logic            one_way;

    for (genvar w = 0; w < WAYS; w++) begin : g_grant
      assign grants[w] = way_grant[w][i];
    end

    assign one_way = ((grants & (grants - 1'b1)) == '0)
        && ((lane_out_valid[i] && lane_out_ready[i]) ? (lane_out[i].none || (grants != '0))
                                                      : (grants == '0));

    a_one_way :
    assert property (@(posedge clk) disable iff (!rst_n) one_way);
  end

  for (genvar w = 0; w < WAYS; w++) begin : g_way_take_one
    logic       one_lane;
    logic [LANES-1:0] grant;

    assign grant = way_grant[w];
    always_comb begin
      one_lane = ((grant & (grant - 1'b1)) == '0)
          && ((merge_valid[w] && merge_ready[w]) == (grant != '0));
      for (int i = 0; i < LANES; i++) begin
        if (grant[i] && (merge[w] != lane_out[i])) one_lane = 1'b0;
      end
    end

    a_way_one_lane :
    assert property (@(posedge clk) disable iff (!rst_n) one_lane);
  end

  // TRACKED ITEM PROPERTIES
  // The tracked item enters one way once, reaches that way's projection
  // input once and unchanged, and nothing of its seed hit reaches a way's
  // projection input that did not enter that way.
  a_item_enters_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (merge_item_hit == '0) || (!taken && ((merge_item_hit & (merge_item_hit - 1'b1)) == '0)
      && (lane_item_hit != '0)));

  a_item_arrives :
  assert property (@(posedge clk) disable iff (!rst_n)
    (arrive_item_hit == '0) || (taken && !reached && (arrive_item_hit == (WAYS'(1) << way_sel))
      && (without_par(trip[way_sel]) == rec)));

  for (genvar w = 0; w < WAYS; w++) begin : g_arrive_entered
    a_arrive_entered :
    assert property (@(posedge clk) disable iff (!rst_n) !arrive_hit[w] || (in_flight[w] != '0));
  end

  // COVERS
  logic [WAYS-1:0] items_in;

  for (genvar w = 0; w < WAYS; w++) begin : g_items_in
    assign items_in[w] = in_flight[w] != '0;
  end

  c_item_last_way :
  cover property (@(posedge clk) disable iff (!rst_n)
    (arrive_item_hit != '0) && (way_sel == WAY_W'(WAYS - 1)) && (track_item == item_t'(1)));
  c_seed_over_ways :
  cover property (@(posedge clk) disable iff (!rst_n) (items_in == '1) && (WAYS > 1) && !closed);
  c_two_dealt :
  cover property (@(posedge clk) disable iff (!rst_n)
    ((merge_take & (merge_take - 1'b1)) != '0) && (merge_hit != '0));

  // INDUCTION INVARIANTS
  // Every item or marker of the tracked seed hit that entered a way and has
  // not arrived sits in that way, and the tracked item sits in the way it
  // entered, unchanged. The slots of a way are the seed queue entries and
  // the four stages of the seed-parameter way.
  localparam int unsigned DEPTH = CFG.seed_fifo_depth;
  localparam int unsigned SLOTS = DEPTH + PAR_STAGES;
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WAYS-1:0] item_held;  // the way holds the tracked item
  logic [WAYS-1:0] item_right;  // every copy of it in the way is as taken

  for (genvar w = 0; w < WAYS; w++) begin : g_inv_way
    logic         [SLOTS-1:0] slot_valid;
    lst_triplet_t [SLOTS-1:0] slot_item;
    logic         [SLOTS-1:0] slot_hit;
    logic         [SLOTS-1:0] slot_item_hit;
    count_t                   hits;
    logic         [PTR_W-1:0] rd_ptr;
    logic         [PTR_W-1:0] wr_ptr;
    count_t                   queued;
    logic                     queue_shape;
    count_t                   backlog;

    assign rd_ptr = lst_engine.g_seed_q[w].u_seed_q.rd_ptr;
    assign wr_ptr = lst_engine.g_seed_q[w].u_seed_q.wr_ptr;
    assign queued = count_t'(lst_engine.g_seed_q[w].u_seed_q.count);
    assign queue_shape = (queued <= count_t'(DEPTH))
        && (32'(wr_ptr) == (32'(rd_ptr) + 32'(queued)) % DEPTH);

    for (genvar e = 0; e < DEPTH; e++) begin : g_entry
      assign slot_valid[e] = count_t'((e + DEPTH - 32'(rd_ptr)) % DEPTH) < queued;
      assign slot_item[e]  = without_par(lst_engine.g_seed_q[w].u_seed_q.mem[e]);
    end

    assign slot_valid[DEPTH]   = lst_engine.u_expand_par.g_way[w].res_valid;
    assign slot_item[DEPTH]    = without_par(lst_engine.u_expand_par.g_way[w].res);
    assign slot_valid[DEPTH+1] = lst_engine.u_expand_par.g_way[w].sum_valid;
    assign slot_item[DEPTH+1]  = lst_engine.u_expand_par.g_way[w].sum_item;
    assign slot_valid[DEPTH+2] = lst_engine.u_expand_par.g_way[w].prod_valid;
    assign slot_item[DEPTH+2]  = lst_engine.u_expand_par.g_way[w].prod_item;
    assign slot_valid[DEPTH+3] = lst_engine.u_expand_par.g_way[w].hold_valid;
    assign slot_item[DEPTH+3]  = lst_engine.u_expand_par.g_way[w].hold;

    for (genvar p = 0; p < SLOTS; p++) begin : g_slot
      assign slot_hit[p] = slot_valid[p] && (slot_item[p].seed_idx == track_seed);
      assign slot_item_hit[p] = slot_valid[p] && is_item(slot_item[p], track_seed, track_item);
    end

    always_comb begin
      hits = '0;
      for (int p = 0; p < SLOTS; p++) hits += count_t'(slot_hit[p]);
      item_right[w] = 1'b1;
      for (int p = 0; p < SLOTS; p++) begin
        if (slot_item_hit[p] && (slot_item[p] != rec)) item_right[w] = 1'b0;
      end
    end

    assign item_held[w] = slot_item_hit != '0;

    // The deal opens a way from its backlog alone, so the backlog must count
    // the way's slots exactly
    assign backlog = count_t'(lst_engine.u_deal.backlog[w]);

    a_way_backlog :
    assert property (@(posedge clk) disable iff (!rst_n) backlog == count_t'($countones(slot_valid)));
    a_queue_shape :
    assert property (@(posedge clk) disable iff (!rst_n) queue_shape);
    a_way_count :
    assert property (@(posedge clk) disable iff (!rst_n) hits == in_flight[w]);
    a_item_single :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((slot_item_hit & (slot_item_hit - 1'b1)) == '0) && item_right[w]);
  end

  // The tracked item is inside exactly the way it entered until it arrives
  a_item_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    item_held == ((taken && !reached) ? (WAYS'(1) << way_sel) : '0));
  a_way_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(way_sel) < WAYS);
  a_taken_made :
  assert property (@(posedge clk) disable iff (!rst_n)
    (taken == (made > count_t'(track_item))) && (!reached || taken)
      && (made <= count_t'(ITEM_LIMIT)) && (!closed_over || closed));
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    owner_valid || ((made == '0) && !closed && (entered == '0) && (arrived == '0)));

  for (genvar i = 0; i < LANES; i++) begin : g_inv_lane
    a_open_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(open[i] && (open_seed[i] == track_seed)) || (owner_valid && !closed && (owner == LANE_W'(i))));
    a_wait_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(wait_q[i] && (wait_item[i].seed_idx == track_seed))
        || (!closed && (!owner_valid || (owner == LANE_W'(i)))));
  end

`ifndef LST_LANES_FREE
  // COMPLETION
  // An item is inside projection from the merge until it leaves lst_project
  // as a candidate or is dropped under the minimum hit count; a bare marker
  // is not an item. A completion is reported only for a seed hit without a
  // road or a closed seed hit with nothing inside, never for an overflowed
  // one, and a closed seed hit with nothing inside is reported within
  // REPORT_BOUND cycles.
  logic [  WAYS:0] leave_hit;  // drops per way, then the candidate out
  logic [WAYS-1:0] enter_item;
  count_t          items_inside;
  logic            noroad_hit;
  logic            noroad_seen;
  logic            reported;
  logic            reported_q;
  logic            report_new;
  logic            over_seen;  // the tracked seed hit overflowed in this event
  logic            any_over;  // some seed hit overflowed in this event
  logic [LANES-1:0] lane_over_any;
  logic [WAIT_W-1:0] wait_count;
  logic            end_out;

  for (genvar w = 0; w < WAYS; w++) begin : g_leave
    assign enter_item[w] = merge_hit[w] && !merge[w].none;
    assign leave_hit[w]  = drop_valid[w] && !flush && (drop_seed[w] == track_seed);
  end

  assign leave_hit[WAYS] = project_out_valid && project_out_ready && !flush
      && (project_out.seed_idx == track_seed);

  for (genvar i = 0; i < LANES; i++) begin : g_over
    assign lane_over_any[i] = lane_take[i] && lane_out[i].overflow;
  end

  assign noroad_hit = disp_take && noroad && (coinc_ctx.seed.seed_idx == track_seed);
  assign reported   = (32'(track_seed) < CFG.hit_count) && done[SEED_W'(track_seed)];
  assign report_new = reported && !reported_q;
  assign end_out    = out_valid && (out.kind == ITEM_END);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      items_inside      <= '0;
      noroad_seen <= 1'b0;
      reported_q  <= 1'b0;
      over_seen   <= 1'b0;
      any_over    <= 1'b0;
      wait_count  <= '0;
    end else begin
      items_inside <= (restart ? '0 : items_inside) + count_t'($countones(enter_item))
          - count_t'($countones(leave_hit));
      noroad_seen <= (noroad_seen && !restart) || noroad_hit;
      reported_q <= reported;
      over_seen <= (over_seen && !ev_start) || lane_over;
      any_over <= (any_over && !ev_start) || (lane_over_any != '0);
      if (restart || reported || !closed || closed_over || (items_inside != '0)) begin
        wait_count <= '0;
      end else if (!(out_valid && !out_ready) && (wait_count != '1)) begin
        wait_count <= wait_count + 1'b1;
      end
    end
  end

  a_leave_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    count_t'($countones(leave_hit)) <= items_inside);
  a_report_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    !report_new || noroad_seen || (closed && !closed_over && (items_inside == '0)));
  a_report_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_count <= WAIT_W'(REPORT_BOUND));
  a_over_not_reported :
  assert property (@(posedge clk) disable iff (!rst_n) !(reported && over_seen));
  a_over_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
    !end_out || ((out.mark.flags.item_trunc == any_over)
      && (!over_seen || (out.mark.prefix[ENGINE] <= track_seed))));

  // The tracked item leaves projection once, after it arrived, as a drop
  // or as a candidate that keeps its number, road, bins and seed hits.
  localparam int unsigned SEED_LAYER = ENGINE ? 5 : 2;
  localparam int unsigned X_LAYER = ENGINE ? 3 : 0;
  localparam int unsigned Y_LAYER = ENGINE ? 4 : 1;

  logic [WAYS:0] leave_item;
  logic          left;
  logic          cand_same;

  for (genvar w = 0; w < WAYS; w++) begin : g_leave_item
    assign leave_item[w] = leave_hit[w] && (lst_engine.u_project.way_out[w].item == track_item);
  end

  assign leave_item[WAYS] = leave_hit[WAYS] && (project_out.item == track_item);
  assign cand_same = (project_out.road == rec.road) && (project_out.ka == rec.ka)
      && (project_out.kb == rec.kb) && (project_out.kc == rec.kc)
      && (project_out.engine == ENGINE)
      && (project_out.id[SEED_LAYER] == rec.hit_s.id) && (project_out.id[X_LAYER] == rec.hit_x.id)
      && (project_out.id[Y_LAYER] == rec.hit_y.id)
      && (project_out.mask[SEED_LAYER] && project_out.mask[X_LAYER] && project_out.mask[Y_LAYER]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) left <= 1'b0;
    else left <= (left && !restart) || (leave_item != '0);
  end

  a_item_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
    (leave_item == '0) || (reached && !left && ((leave_item & (leave_item - 1'b1)) == '0)
      && (!leave_item[WAYS] || cand_same)));

  c_reported_after_ways :
  cover property (@(posedge clk) disable iff (!rst_n) report_new && (made > count_t'(1)));
`endif

endmodule
