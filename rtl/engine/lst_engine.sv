// Seeding engine: seed loop, align, coinc, encoder lanes, project and their queues.
module lst_engine
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG    = CFG_DEFAULT,
    parameter bit       ENGINE = 1'b0,         // 0 A, 1 B
    parameter type      req_t  = lst_rdreq_t,
    parameter type      rsp_t  = lst_rdrsp_t,
    parameter type      pair_t = lst_rdpair_t,
    parameter type      item_t = lst_item_t
) (
    input logic clk,
    input logic rst_n,

    // tables
    input  lst_eng_tab_t tab_shadow,
    input  ver_t         tab_shadow_version,
    input  logic         tab_force,
    output ver_t         tab_version,

    // event control
    input  logic       ev_start,
    input  lst_evctx_t ev_ctx,
    input  logic       ev_cut,
    output logic       ev_done,

    // seed list of the seed layer
    input  cnt_t     seed_count,
    output logic     seed_rd_en,
    output hit_id_t  seed_rd_idx,
    input  lst_hit_t seed_rd_hit,

    // bitmaps: X, Y, then the three projection layers
    input logic [4:0][CFG.bin_count-1:0] bitmap,

    // expand readers per layer and lane, X layer at index 0
    output logic [1:0][CFG.lanes-1:0] xy_req_valid,
    input  logic [1:0][CFG.lanes-1:0] xy_req_ready,
    output req_t [1:0][CFG.lanes-1:0] xy_req,
    input  logic [1:0][CFG.lanes-1:0] xy_rsp_valid,
    output logic [1:0][CFG.lanes-1:0] xy_rsp_ready,
    input  rsp_t [1:0][CFG.lanes-1:0] xy_rsp,

    // projection readers per way in ascending layer order
    output logic [CFG.proj_ways-1:0][2:0] proj_req_valid,
    input  logic [CFG.proj_ways-1:0][2:0] proj_req_ready,
    output req_t [CFG.proj_ways-1:0][2:0] proj_req,
    input  logic [CFG.proj_ways-1:0][2:0] proj_rsp_valid,
    output logic [CFG.proj_ways-1:0][2:0] proj_rsp_ready,
    input  pair_t [CFG.proj_ways-1:0][2:0] proj_rsp,

    // candidates and markers to the fitter
    output logic  out_valid,
    input  logic  out_ready,
    output item_t out,

    // candidates dropped under the minimum hit count this cycle
    output drop_count_t minhit_drop
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned WAYS = CFG.proj_ways;
  localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  // Open seed hits. With four slots a way, lanes of the default build waited
  // for a slot on heavy events and the slowest sample event took 186 cycles
  // instead of 165.
  localparam int unsigned SLOTS = LANES + 8 * WAYS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned BACKLOG_W = $clog2(CFG.seed_fifo_depth) + 3;  // par stage and seed queue
  localparam int unsigned SEEDS = CFG.hit_count;
  localparam int unsigned SEED_W = $clog2(SEEDS);
  localparam int unsigned GROUP = (SEEDS < 16) ? SEEDS : 16;  // seed hits per prefix group
  localparam int unsigned GROUPS = SEEDS / GROUP;
  localparam int unsigned PREFIX_WAIT = 2;  // cycles from a settled bitmap to the prefix

  if (WAYS < 1 || SEEDS != GROUPS * GROUP) begin : g_bad_size
    $error("lst_engine: needs a way and a hit count that is a multiple of the prefix group");
  end

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_START,
    ST_RUN,
    ST_PREFIX,
    ST_END
  } state_e;

  // Candidate queue entry. A completion rides with the candidate that
  // leaves its seed hit's last, or travels alone when a drop or a bare end
  // marker was last.
  typedef struct packed {
    logic      has_cand;
    logic      cand_done;  // the candidate's seed hit is complete with it
    logic      done;       // a seed hit settled without a candidate
    logic      done_over;  // that seed hit passed the item limit, never complete
    cnt_t      done_idx;
    lst_cand_t cand;
  } cand_entry_t;

  // EVENT STATE
  state_e                             state;
  lst_evctx_t                         ctx;
  logic                               skip;  // malformed or cut before start
  logic                               cut_seen;
  logic                               flush;
  logic                               loop_arm;  // loads the seed count next cycle
  logic                               loop_on;
  logic                               loop_started;
  cnt_t                               seed_total;
  cnt_t                               seed_next;
  cnt_t                               settled_count;  // complete, or drained after an overflow
  logic         [          SEEDS-1:0] done;
  cnt_t                               end_prefix;
  logic         [                1:0] prefix_wait;
  logic         [         HALT_W-1:0] halt_count;
  cnt_t                               noroad_count;
  logic         [               15:0] loop_cycles;
  logic                               loop_run;  // the first seed hit has left coinc
  logic                               loop_timed;
  logic                               all_settled;
  logic                               item_trunc;
  cnt_t                               trunc_low;  // lowest seed index past the item limit
  logic                               trunc_any;
  cnt_t                               trunc_next;
  logic                               start_taken;
  logic                               end_taken;

  lst_eng_tab_t                       tab;
  logic                               tab_load_force;

  // SEED READ
  logic                               pend_valid;
  cnt_t                               pend_idx;
  logic                               hold_valid;
  lst_seed_t                          hold;
  logic                               align_in_valid;
  logic                               align_in_ready;
  lst_seed_t                          align_in;
  logic                               align_take;

  // ALIGN AND COINC
  logic                               align_out_valid;
  logic                               align_out_ready;
  lst_seedctx_t                       align_ctx;
  logic         [CFG.window_size-1:0] win_x;
  logic         [CFG.window_size-1:0] win_y;
  logic                               coinc_out_valid;
  logic                               coinc_out_ready;
  lst_seedctx_t                       coinc_ctx;
  logic         [ CFG.road_count-1:0] coinc_roads;

  // DISPATCH
  logic                               noroad;
  logic         [          LANES-1:0] lane_free;
  logic         [          LANES-1:0] lane_pick;
  logic         [          LANES-1:0] lane_load;
  logic                               disp_take;  // taken by a lane or dropped for no road
  logic                               disp_last;  // the event's last seed hit

  // LANES AND DEAL
  logic         [          LANES-1:0] lane_halt;
  logic         [          LANES-1:0] lane_out_valid;
  logic         [          LANES-1:0] lane_out_ready;
  lst_triplet_t [          LANES-1:0] lane_out;
  logic         [          LANES-1:0] lane_take;
  logic         [          LANES-1:0] lane_bare;  // a bare end marker, taken without a way
  logic         [          LANES-1:0] lane_req;  // offers an item to the ways
  logic         [          LANES-1:0] lane_dealt;
  int unsigned                        lane_order [LANES];  // place among the offering lanes
  logic         [         LANE_W-1:0] lane_next;  // round-robin start
  logic         [         LANE_W-1:0] lane_next_d;
  logic         [           WAYS-1:0][BACKLOG_W-1:0] backlog;  // items between deal and project
  logic         [           WAYS-1:0][    WAY_W-1:0] way_rank;  // 0 least loaded, a cycle late
  int unsigned                        way_pos    [ WAYS];  // place among the ready ways by rank
  logic         [           WAYS-1:0][    LANES-1:0] way_grant;  // lane dealt to each way
  logic         [           WAYS-1:0] merge_valid;
  logic         [           WAYS-1:0] merge_ready;
  lst_triplet_t [           WAYS-1:0] merge;
  logic         [           WAYS-1:0] par_valid;
  logic         [           WAYS-1:0] par_ready;
  lst_trip_t    [           WAYS-1:0] par_out;
  logic         [           WAYS-1:0] trip_valid;
  logic         [           WAYS-1:0] trip_ready;
  lst_trip_t    [           WAYS-1:0] trip;

  // SEED HIT TABLE
  logic         [          LANES-1:0] lane_held;  // the lane holds a slot for its seed hit
  logic         [          LANES-1:0][SLOT_W-1:0] lane_slot;
  logic         [          LANES-1:0] lane_closing;  // gives up its slot this cycle
  logic         [          LANES-1:0] lane_need;
  logic         [          LANES-1:0] lane_alloc;
  logic                               alloc_any;
  logic         [         SLOT_W-1:0] alloc_slot;
  logic         [          SLOTS-1:0] slot_busy;
  logic         [          SLOTS-1:0] slot_named;  // seed index known, its items can leave
  cnt_t         [          SLOTS-1:0] slot_seed;
  logic         [          SLOTS-1:0] slot_closed;  // closing item or marker taken
  logic         [          SLOTS-1:0] slot_over;  // closed past the item limit
  logic         [          SLOTS-1:0][ITEM_W-1:0] slot_count;  // items inside projection
  logic         [          SLOTS-1:0][ITEM_W-1:0] slot_deal;  // dealt this cycle
  logic         [          SLOTS-1:0][ITEM_W-1:0] slot_drop;  // dropped this cycle
  logic         [          SLOTS-1:0] slot_cand;  // the candidate out of projection is of this slot
  logic         [          SLOTS-1:0] slot_close;
  logic         [          SLOTS-1:0] slot_close_over;
  logic         [          SLOTS-1:0] slot_ride;  // that candidate is the slot's last item
  logic         [          SLOTS-1:0] slot_settled;  // closed with nothing inside
  logic         [          SLOTS-1:0] slot_free;
  logic                               settle_valid;
  logic         [         SLOT_W-1:0] settle_slot;
  logic                               settle_push;

  // PROJECT AND OUTPUT
  logic                               project_out_valid;
  logic                               project_out_ready;
  lst_cand_t                          project_out;
  logic                               cand_take;  // a candidate leaves projection
  logic         [           WAYS-1:0] drop_valid;
  cnt_t         [           WAYS-1:0] drop_seed;
  cand_entry_t                        cand_in;
  logic                               cand_valid;
  logic                               cand_pop;
  cand_entry_t                        cand_head;
  logic                               cand_complete;  // a popped candidate completes its seed hit
  logic                               settle_complete;
  logic                               settle_leave;  // complete or drained after an overflow

  // PREFIX PIPELINE
  logic         [         GROUPS-1:0] group_full;
  cnt_t         [         GROUPS-1:0] group_lead;
  cnt_t                               lead_count;

  // TABLES
  // A forced load outside an event keeps every event under one version.
  assign tab_load_force = tab_force && (state == ST_IDLE) && !ev_start;

  lst_tab_reg #(
      .T(lst_eng_tab_t)
  ) u_tab (
      .clk           (clk),
      .rst_n         (rst_n),
      .shadow        (tab_shadow),
      .shadow_version(tab_shadow_version),
      .boundary      (ev_start),
      .event_version (ev_ctx.version),
      .force_load    (tab_load_force),
      .active        (tab),
      .version       (tab_version)
  );

  // EVENT CONTROL
  assign flush        = ev_cut && ((state == ST_START) || (state == ST_RUN));
  assign start_taken  = (state == ST_START) && out_ready;
  assign end_taken    = (state == ST_END) && out_ready;
  assign all_settled  = loop_started && (settled_count == seed_total);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= ST_IDLE;
      skip        <= 1'b0;
      cut_seen    <= 1'b0;
      ev_done     <= 1'b0;
      prefix_wait <= '0;
    end else begin
      ev_done <= end_taken;
      case (state)
        ST_IDLE: begin
          if (ev_start) begin
            state    <= ST_START;
            skip     <= ev_ctx.malformed || ev_ctx.cut;
            cut_seen <= 1'b0;
          end
        end
        ST_START: begin
          if (flush) cut_seen <= 1'b1;
          prefix_wait <= 2'(PREFIX_WAIT);
          if (start_taken) begin
            if (skip) state <= ST_END;
            else if (flush || cut_seen) state <= ST_PREFIX;
            else state <= ST_RUN;
          end
        end
        ST_RUN: begin
          prefix_wait <= 2'(PREFIX_WAIT);
          if (flush) begin
            cut_seen <= 1'b1;
            state    <= ST_PREFIX;
          end else if (all_settled) begin
            state <= ST_END;
          end
        end
        ST_PREFIX: begin
          prefix_wait <= prefix_wait - 1'b1;
          if (prefix_wait == '0) state <= ST_END;
        end
        ST_END:  if (end_taken) state <= ST_IDLE;
        default: state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_IDLE && ev_start) ctx <= ev_ctx;
  end

  // SEED LOOP
  // A read is issued only when its hit will find the holding register
  // free, so align can stall without a skid buffer in front of it.
  assign align_in_valid = pend_valid || hold_valid;
  assign align_in.seed_idx = hold_valid ? hold.seed_idx : pend_idx;
  assign align_in.hit = hold_valid ? hold.hit : seed_rd_hit;
  assign align_take = align_in_valid && align_in_ready;
  assign seed_rd_en = loop_on && (seed_next < seed_total) && !flush
      && !(align_in_valid && !align_take);
  assign seed_rd_idx = hit_id_t'(seed_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_arm     <= 1'b0;
      loop_on      <= 1'b0;
      loop_started <= 1'b0;
      seed_total   <= '0;
      seed_next    <= '0;
      pend_valid   <= 1'b0;
      pend_idx     <= '0;
      hold_valid   <= 1'b0;
    end else if (flush) begin
      loop_arm   <= 1'b0;
      loop_on    <= 1'b0;
      pend_valid <= 1'b0;
      hold_valid <= 1'b0;
    end else begin
      if (state == ST_IDLE && ev_start) begin
        loop_arm     <= !(ev_ctx.malformed || ev_ctx.cut);
        loop_on      <= 1'b0;
        loop_started <= 1'b0;
        seed_next    <= '0;
      end
      if (loop_arm) begin
        loop_arm     <= 1'b0;
        loop_on      <= 1'b1;
        loop_started <= 1'b1;
        seed_total   <= seed_count;
      end
      if (seed_rd_en) seed_next <= seed_next + 1'b1;
      if (loop_on && !seed_rd_en && (seed_next == seed_total)) loop_on <= 1'b0;
      pend_valid <= seed_rd_en;
      pend_idx   <= seed_next;
      hold_valid <= align_in_valid && !align_take;
    end
  end

  always_ff @(posedge clk) begin
    if (pend_valid && !hold_valid) begin
      hold.seed_idx <= pend_idx;
      hold.hit      <= seed_rd_hit;
    end
  end

  // ALIGN, COINC
  lst_align #(
      .CFG(CFG)
  ) u_align (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .tab      (tab.align),
      .bitmap_x (bitmap[0]),
      .bitmap_y (bitmap[1]),
      .in_valid (align_in_valid),
      .in_ready (align_in_ready),
      .in_seed  (align_in),
      .out_valid(align_out_valid),
      .out_ready(align_out_ready),
      .out_ctx  (align_ctx),
      .win_x    (win_x),
      .win_y    (win_y)
  );

  lst_coinc #(
      .CFG(CFG)
  ) u_coinc (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .map      (tab.map),
      .in_valid (align_out_valid),
      .in_ready (align_out_ready),
      .in_ctx   (align_ctx),
      .win_x    (win_x),
      .win_y    (win_y),
      .out_valid(coinc_out_valid),
      .out_ready(coinc_out_ready),
      .out_ctx  (coinc_ctx),
      .roads    (coinc_roads)
  );

  // DISPATCH
  // The lane choice uses only the lanes' registered free flags. The road
  // test reaches the ready back into coinc and the lane's valid bit, never
  // the load enable of the lane's wide input register.
  assign noroad = (coinc_roads == '0);

  always_comb begin
    lane_pick = '0;
    for (int i = LANES - 1; i >= 0; i--) begin
      if (lane_free[i]) lane_pick = LANES'(1) << i;
    end
  end

  assign lane_load       = coinc_out_valid ? lane_pick : '0;
  assign coinc_out_ready = noroad || (lane_free != '0);
  assign disp_take       = coinc_out_valid && coinc_out_ready;
  assign disp_last       = (coinc_ctx.seed.seed_idx + 1'b1 == seed_total);

  // LANES
  for (genvar i = 0; i < LANES; i++) begin : g_lane
    lst_lane #(
        .CFG   (CFG),
        .ENGINE(ENGINE),
        .req_t (req_t),
        .rsp_t (rsp_t)
    ) u_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .flush       (flush),
        .tab         (tab),
        .bitmap_x    (bitmap[0]),
        .bitmap_y    (bitmap[1]),
        .free        (lane_free[i]),
        .load        (lane_load[i]),
        .load_valid  (!noroad),
        .load_ctx    (coinc_ctx),
        .load_roads  (coinc_roads),
        .rd_req_valid({xy_req_valid[1][i], xy_req_valid[0][i]}),
        .rd_req_ready({xy_req_ready[1][i], xy_req_ready[0][i]}),
        .rd_req      ({xy_req[1][i], xy_req[0][i]}),
        .rd_rsp_valid({xy_rsp_valid[1][i], xy_rsp_valid[0][i]}),
        .rd_rsp_ready({xy_rsp_ready[1][i], xy_rsp_ready[0][i]}),
        .rd_rsp      ({xy_rsp[1][i], xy_rsp[0][i]}),
        .out_valid   (lane_out_valid[i]),
        .out_ready   (lane_out_ready[i]),
        .out         (lane_out[i]),
        .halt        (lane_halt[i])
    );
  end

  // DEAL
  // Up to P items a cycle, each to its own ready way. The k-th offering
  // lane from the round-robin pointer gets the k-th ready way in a ranking
  // of the backlogs, least loaded first, whatever the seed hit. The ranking
  // is registered and so lags the backlog by a cycle. A lane offers only
  // while it holds a slot of the seed hit table, and a bare end marker is
  // taken then without a way.
  for (genvar i = 0; i < LANES; i++) begin : g_lane_item
    assign lane_bare[i] = lane_out[i].none;
  end

  assign lane_req  = lane_out_valid & lane_held & ~lane_bare;
  assign lane_take = lane_out_valid & lane_out_ready;

  function automatic int unsigned lane_distance(input int unsigned lane,
                                                input logic [LANE_W-1:0] start);
    return (lane >= int'(start)) ? lane - int'(start) : lane + LANES - int'(start);
  endfunction

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      way_pos[w] = 0;
      for (int v = 0; v < WAYS; v++) begin
        if (merge_ready[v] && way_rank[v] < way_rank[w]) way_pos[w]++;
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
      assign way_grant[w][i] = merge_ready[w] && lane_req[i] && (lane_order[i] == way_pos[w]);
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
          backlog[w] <= backlog[w] + BACKLOG_W'(merge_valid[w] && merge_ready[w])
              - BACKLOG_W'(trip_valid[w] && trip_ready[w]);
        end
        lane_next <= lane_next_d;
      end
    end
  end

  // SEED HIT TABLE
  // A lane takes a free slot ahead of its next seed hit and gives it up with
  // the closing item or marker. The slot counts the seed hit's items inside
  // projection, from the deal to the candidate handshake out of lst_project
  // or the minimum-hit drop, and leave events find it by seed index. A lane
  // without a slot stalls. One slot is handed out a cycle, to a lane without
  // one or to a lane that closes its seed hit in that cycle, so that a lane
  // can go on with its next seed hit without a gap.
  assign slot_free = ~slot_busy;

  for (genvar i = 0; i < LANES; i++) begin : g_lane_closing
    assign lane_closing[i] = lane_take[i] && lane_out[i].last;
  end

  assign lane_need = (~lane_held | lane_closing) & {LANES{alloc_any}};

  always_comb begin
    alloc_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_free[s]) alloc_slot = SLOT_W'(s);
    end
    settle_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_settled[s]) settle_slot = SLOT_W'(s);
    end
  end

  assign alloc_any    = (slot_free != '0);
  assign settle_valid = (slot_settled != '0);

  if (LANES > 1) begin : g_alloc_arb
    lst_rr_arb #(
        .N(LANES)
    ) u_alloc_arb (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (lane_need),
        .take (alloc_any),
        .grant(lane_alloc)
    );
  end else begin : g_alloc_single
    assign lane_alloc = lane_need;
  end

  assign cand_take = project_out_valid && project_out_ready;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    always_comb begin
      slot_deal[s]       = '0;
      slot_close[s]      = 1'b0;
      slot_close_over[s] = 1'b0;
      for (int i = 0; i < LANES; i++) begin
        if (lane_take[i] && lane_held[i] && (lane_slot[i] == SLOT_W'(s))) begin
          slot_deal[s] = slot_deal[s] + ITEM_W'(!lane_bare[i]);
          if (lane_out[i].last) begin
            slot_close[s]      = 1'b1;
            slot_close_over[s] = lane_out[i].overflow;
          end
        end
      end
      slot_drop[s] = '0;
      for (int w = 0; w < WAYS; w++) begin
        if (drop_valid[w] && slot_named[s] && (slot_seed[s] == drop_seed[w])) begin
          slot_drop[s] = slot_drop[s] + 1'b1;
        end
      end
    end

    assign slot_cand[s] = project_out_valid && slot_named[s]
        && (slot_seed[s] == project_out.seed_idx);
    assign slot_ride[s] = slot_cand[s] && slot_closed[s] && !slot_over[s]
        && (slot_count[s] == slot_drop[s] + 1'b1);
    assign slot_settled[s] = slot_busy[s] && slot_closed[s] && (slot_count[s] == '0);
  end

  assign settle_push = settle_valid && project_out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy  <= '0;
      slot_named <= '0;
      lane_held  <= '0;
    end else if (flush) begin
      slot_busy  <= '0;
      slot_named <= '0;
      lane_held  <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_count[s] <= slot_count[s] + slot_deal[s] - slot_drop[s]
            - ITEM_W'(slot_cand[s] && cand_take);
        if (slot_close[s]) begin
          slot_closed[s] <= 1'b1;
          slot_over[s]   <= slot_close_over[s];
        end
        if ((slot_ride[s] && cand_take) || (settle_push && settle_slot == SLOT_W'(s))) begin
          slot_busy[s]  <= 1'b0;
          slot_named[s] <= 1'b0;
        end
        if (alloc_any && (lane_alloc != '0) && (alloc_slot == SLOT_W'(s))) begin
          slot_busy[s]   <= 1'b1;
          slot_named[s]  <= 1'b0;
          slot_closed[s] <= 1'b0;
          slot_over[s]   <= 1'b0;
          slot_count[s]  <= '0;
        end
      end
      for (int i = 0; i < LANES; i++) begin
        if (lane_take[i]) begin
          slot_named[lane_slot[i]] <= 1'b1;
          slot_seed[lane_slot[i]]  <= lane_out[i].seed_idx;
          if (lane_closing[i]) lane_held[i] <= 1'b0;
        end
        if (lane_alloc[i]) begin
          lane_held[i] <= 1'b1;
          lane_slot[i] <= alloc_slot;
        end
      end
    end
  end

  // SEED PARAMETERS
  lst_expand_par #(
      .CFG (CFG),
      .WAYS(WAYS)
  ) u_expand_par (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .coef     (tab.seed_coef),
      .in_valid (merge_valid),
      .in_ready (merge_ready),
      .in       (merge),
      .out_valid(par_valid),
      .out_ready(par_ready),
      .out      (par_out)
  );

  // verilator lint_off PINCONNECTEMPTY
  // No queue in this unit needs its fill level
  for (genvar w = 0; w < WAYS; w++) begin : g_seed_q
    lst_fifo #(
        .T    (lst_trip_t),
        .DEPTH(CFG.seed_fifo_depth)
    ) u_seed_q (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (par_valid[w]),
        .in_ready (par_ready[w]),
        .in_data  (par_out[w]),
        .out_valid(trip_valid[w]),
        .out_ready(trip_ready[w]),
        .out_data (trip[w]),
        .count    ()
    );
  end

  // PROJECT
  lst_project #(
      .CFG   (CFG),
      .ENGINE(ENGINE),
      .req_t (req_t),
      .rsp_t (pair_t)
  ) u_project (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .tab          (tab),
      .bitmap       (bitmap[4:2]),
      .in_valid     (trip_valid),
      .in_ready     (trip_ready),
      .in           (trip),
      .rd_req_valid (proj_req_valid),
      .rd_req_ready (proj_req_ready),
      .rd_req       (proj_req),
      .rd_rsp_valid (proj_rsp_valid),
      .rd_rsp_ready (proj_rsp_ready),
      .rd_rsp       (proj_rsp),
      .out_valid    (project_out_valid),
      .out_ready    (project_out_ready),
      .out          (project_out),
      .drop_valid   (drop_valid),
      .drop_seed    (drop_seed),
      .minhit_drop  (minhit_drop)
  );

  // A seed hit counts as complete only once its completion leaves this
  // queue, so a cut never counts a candidate that it discards.
  assign cand_in.has_cand  = project_out_valid;
  assign cand_in.cand_done = (slot_ride != '0);
  assign cand_in.done      = settle_valid;
  assign cand_in.done_over = slot_over[settle_slot];
  assign cand_in.done_idx  = slot_seed[settle_slot];
  assign cand_in.cand      = project_out;

  lst_fifo #(
      .T    (cand_entry_t),
      .DEPTH(CFG.cand_fifo_depth)
  ) u_cand_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (project_out_valid || settle_valid),
      .in_ready (project_out_ready),
      .in_data  (cand_in),
      .out_valid(cand_valid),
      .out_ready(cand_pop),
      .out_data (cand_head),
      .count    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // OUTPUT
  assign cand_pop        = (state == ST_RUN) && cand_valid && (!cand_head.has_cand || out_ready);
  assign cand_complete   = cand_pop && cand_head.has_cand && cand_head.cand_done;
  assign settle_leave    = cand_pop && cand_head.done;
  assign settle_complete = settle_leave && !cand_head.done_over;

  always_comb begin
    out_valid = 1'b0;
    out       = '0;
    case (state)
      ST_START: begin
        out_valid    = 1'b1;
        out.kind     = ITEM_START;
        out.mark.ctx = ctx;
      end
      ST_RUN: begin
        out_valid = cand_valid && cand_head.has_cand;
        out.kind  = ITEM_CAND;
        out.cand  = cand_head.cand;
      end
      ST_END: begin
        out_valid                    = 1'b1;
        out.kind                     = ITEM_END;
        out.mark.ctx                 = ctx;
        out.mark.prefix[ENGINE]      = end_prefix;
        out.mark.seeds[ENGINE]       = seed_next;
        out.mark.halts[ENGINE]       = halt_count;
        out.mark.noroad[ENGINE]      = noroad_count;
        out.mark.loop_cycles[ENGINE] = loop_cycles;
        out.mark.flags.cut           = cut_seen;
        out.mark.flags.item_trunc    = item_trunc;
      end
      default: ;
    endcase
  end

  // LEADING COMPLETE SEED HITS
  // The first stage finds the complete groups and the lead inside each
  // group, the second the first incomplete group. Only a cut reads the
  // result, once the bitmap has stopped changing and PREFIX_WAIT cycles
  // have passed.
  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      group_full[g] <= &done[g*GROUP+:GROUP];
      group_lead[g] <= cnt_t'(GROUP);
      for (int b = GROUP - 1; b >= 0; b--) begin
        if (!done[g*GROUP+b]) group_lead[g] <= cnt_t'(b);
      end
    end
  end

  always_ff @(posedge clk) begin
    lead_count <= cnt_t'(SEEDS);
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (!group_full[g]) lead_count <= cnt_t'(g * GROUP) + group_lead[g];
    end
  end

  // COMPLETION AND COUNTERS
  // A closing marker past the item limit ends the prefix at its seed hit.
  // That seed hit never counts as complete, so lead_count stops there too.
  always_comb begin
    trunc_any  = 1'b0;
    trunc_next = trunc_low;
    for (int i = 0; i < LANES; i++) begin
      if (lane_take[i] && lane_out[i].last && lane_out[i].overflow) begin
        trunc_any = 1'b1;
        if (lane_out[i].seed_idx < trunc_next) trunc_next = lane_out[i].seed_idx;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done           <= '0;
      settled_count  <= '0;
      item_trunc     <= 1'b0;
      trunc_low      <= '1;
      noroad_count   <= '0;
      halt_count     <= '0;
      loop_cycles    <= '0;
      loop_run       <= 1'b0;
      loop_timed     <= 1'b0;
      end_prefix     <= '0;
    end else if (state == ST_IDLE) begin
      if (ev_start) begin
        done           <= '0;
        settled_count  <= '0;
        item_trunc     <= 1'b0;
        trunc_low      <= '1;
        noroad_count   <= '0;
        halt_count     <= '0;
        loop_cycles    <= '0;
        loop_run       <= 1'b0;
        loop_timed     <= 1'b0;
        end_prefix     <= '0;
      end
    end else begin
      if (disp_take && noroad) begin
        done[SEED_W'(coinc_ctx.seed.seed_idx)] <= 1'b1;
        noroad_count <= noroad_count + 1'b1;
      end
      if (cand_complete) done[SEED_W'(cand_head.cand.seed_idx)] <= 1'b1;
      if (settle_complete) done[SEED_W'(cand_head.done_idx)] <= 1'b1;
      settled_count <= settled_count + cnt_t'(disp_take && noroad) + cnt_t'(cand_complete)
          + cnt_t'(settle_leave);
      if (trunc_any && !flush) begin
        item_trunc <= 1'b1;
        trunc_low  <= trunc_next;
      end
      halt_count <= halt_count + HALT_W'($countones(lane_halt));

      // Loop time runs from the first seed hit leaving coinc to the last,
      // both cycles counted. The seed read is a fixed five cycles earlier.
      if (disp_take) loop_run <= 1'b1;
      if ((loop_run || disp_take) && !loop_timed && loop_cycles != '1) begin
        loop_cycles <= loop_cycles + 1'b1;
      end
      if ((disp_take && disp_last) || flush) loop_timed <= 1'b1;

      if (state == ST_RUN && all_settled) end_prefix <= item_trunc ? trunc_low : seed_total;
      if (state == ST_PREFIX) end_prefix <= lead_count;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ev_start |-> state == ST_IDLE);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    out_valid && !out_ready |=> out_valid && $stable(
      out
  ));
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!cand_complete || !done[SEED_W'(cand_head.cand.seed_idx)])
      && (!settle_complete || !done[SEED_W'(cand_head.done_idx)]));
  a_noroad_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    disp_take && noroad |-> !done[SEED_W'(coinc_ctx.seed.seed_idx)]);
  a_done_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!(disp_take && noroad && cand_complete) || coinc_ctx.seed.seed_idx != cand_head.cand.seed_idx)
      && (!(disp_take && noroad && settle_leave) || coinc_ctx.seed.seed_idx != cand_head.done_idx)
      && (!(cand_complete && settle_leave) || cand_head.cand.seed_idx != cand_head.done_idx));
  a_hold_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(pend_valid && hold_valid));
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ev_done |=> !ev_done);
  a_settled_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    loop_started |-> settled_count <= seed_total);
  a_prefix_trunc :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == ST_END && item_trunc |-> end_prefix <= trunc_low);
  a_load_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_load));
  a_take_is_load :
  assert property (@(posedge clk) disable iff (!rst_n) disp_take && !noroad |-> lane_load != '0);
  a_seed_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    disp_take |-> coinc_ctx.seed.seed_idx < seed_total);

  // DEAL CHECKS
  // Each way takes at most one item a cycle and only when ready, each lane
  // item goes to at most one way, and every item taken from a lane enters a
  // way, bare end markers aside.
  for (genvar w = 0; w < WAYS; w++) begin : g_way_check
    a_backlog_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      backlog[w] != '1 && !(backlog[w] == '0 && trip_valid[w] && trip_ready[w]));
    a_way_one_item :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(way_grant[w]));
    a_way_ready :
    assert property (@(posedge clk) disable iff (!rst_n) merge_valid[w] |-> merge_ready[w]);
    // A ready way left out is never less loaded than a way dealt to
    for (genvar v = 0; v < WAYS; v++) begin : g_other
      a_least_loaded :
      assert property (@(posedge clk) disable iff (!rst_n)
        merge_valid[w] && merge_ready[v] && !merge_valid[v] |-> way_rank[w] < way_rank[v]);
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
    a_lane_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_held[i] |-> slot_busy[lane_slot[i]] && !slot_closed[lane_slot[i]]);
    a_lane_take_held :
    assert property (@(posedge clk) disable iff (!rst_n) lane_take[i] |-> lane_held[i]);
    for (genvar j = 0; j < i; j++) begin : g_other
      a_lane_slots_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
        lane_held[i] && lane_held[j] |-> lane_slot[i] != lane_slot[j]);
    end
  end

  a_deal_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    $countones(lane_take & ~lane_bare) == $countones(merge_valid & merge_ready));
  a_deal_fills :
  assert property (@(posedge clk) disable iff (!rst_n)
    $countones(merge_valid) == (($countones(lane_req) < $countones(merge_ready)) ? $countones(
      lane_req
  ) : $countones(
      merge_ready
  )));

  // OPEN SEED HIT CHECKS
  // A seed index is open in one slot at most, and every item that leaves
  // projection finds its slot.
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_check
    a_named_busy :
    assert property (@(posedge clk) disable iff (!rst_n) slot_named[s] |-> slot_busy[s]);
    a_count_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_busy[s] |-> 32'(slot_drop[s]) + 32'(slot_cand[s] && cand_take) <= 32'(slot_count[s]));
    a_closed_no_deal :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_busy[s] && slot_closed[s] |-> slot_deal[s] == '0 && !slot_close[s]);
    for (genvar t = 0; t < s; t++) begin : g_other
      a_seed_one_slot :
      assert property (@(posedge clk) disable iff (!rst_n)
        slot_named[s] && slot_named[t] |-> slot_seed[s] != slot_seed[t]);
    end
  end

  for (genvar w = 0; w < WAYS; w++) begin : g_drop_check
    logic [SLOTS-1:0] drop_slots;

    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      assign drop_slots[s] = slot_named[s] && (slot_seed[s] == drop_seed[w]);
    end

    a_drop_slot :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      drop_valid[w] |-> $onehot(drop_slots));
  end

  a_cand_slot :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    project_out_valid |-> $onehot(slot_cand));

  // COMPLETION CHECKS
  // Items of each seed index inside projection, counted from the deal and
  // the leave handshakes alone. No completion may enter the queue while
  // one of them is left, or before the closing item or marker.
  int unsigned in_flight      [SEEDS];
  int unsigned in_flight_next [SEEDS];
  bit          closing_seen[SEEDS];

  always_comb begin
    for (int s = 0; s < SEEDS; s++) in_flight_next[s] = in_flight[s];
    for (int w = 0; w < WAYS; w++) begin
      if (merge_valid[w] && merge_ready[w]) begin
        in_flight_next[SEED_W'(merge[w].seed_idx)] = in_flight_next[SEED_W'(merge[w].seed_idx)] + 1;
      end
      if (drop_valid[w]) begin
        in_flight_next[SEED_W'(drop_seed[w])] = in_flight_next[SEED_W'(drop_seed[w])] - 1;
      end
    end
    if (cand_take) begin
      in_flight_next[SEED_W'(project_out.seed_idx)] = in_flight_next[SEED_W'(project_out.seed_idx)] - 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SEEDS; s++) begin
        in_flight[s]       <= 0;
        closing_seen[s] <= 1'b0;
      end
    end else if (flush) begin
      for (int s = 0; s < SEEDS; s++) begin
        in_flight[s]       <= 0;
        closing_seen[s] <= 1'b0;
      end
    end else begin
      for (int s = 0; s < SEEDS; s++) in_flight[s] <= in_flight_next[s];
      if (state == ST_IDLE && ev_start) begin
        for (int s = 0; s < SEEDS; s++) closing_seen[s] <= 1'b0;
      end
      for (int i = 0; i < LANES; i++) begin
        if (lane_take[i] && lane_out[i].last) closing_seen[SEED_W'(lane_out[i].seed_idx)] <= 1'b1;
      end
    end
  end

  a_ride_complete :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    cand_take && cand_in.cand_done |-> in_flight_next[SEED_W'(project_out.seed_idx)] == 0
      && closing_seen[SEED_W'(project_out.seed_idx)]);
  a_settle_complete :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    settle_push |-> in_flight_next[SEED_W'(slot_seed[settle_slot])] == 0
      && closing_seen[SEED_W'(slot_seed[settle_slot])]);
  a_done_empty :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    (!cand_complete || in_flight[SEED_W'(cand_head.cand.seed_idx)] == 0)
      && (!settle_leave || in_flight[SEED_W'(cand_head.done_idx)] == 0));
  a_inside_range :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    (!cand_take || in_flight[SEED_W'(project_out.seed_idx)] != 0));

  a_align_in_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    align_in_valid && !align_in_ready |=> align_in_valid && $stable(
      align_in
  ));
  a_tab_steady :
  assert property (@(posedge clk) disable iff (!rst_n) state != ST_IDLE |=> $stable(tab));
  // The END marker leaves only once nothing of its event is left in the
  // loop, the lanes' outputs or the queues, so that the next start can
  // switch the tables.
  a_end_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == ST_END |-> !(pend_valid || hold_valid || align_out_valid || coinc_out_valid
      || (merge_valid != '0) || (par_valid != '0) || (trip_valid != '0) || cand_valid || loop_arm
      || loop_on) && (lane_free == '1) && (slot_named == '0));
`endif

endmodule
