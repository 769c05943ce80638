// Open seed hits of an engine: slots, items inside projection, completion and the cut prefix.
module lst_seed_table
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG = CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic ev_begin,  // an event starts in an idle engine
    input logic ev_active, // the engine has an event

    // lanes
    input  logic         [CFG.lanes-1:0] lane_take,
    input  logic         [CFG.lanes-1:0] lane_closing,  // closing item or marker taken
    input  lst_triplet_t [CFG.lanes-1:0] lane_out,
    output logic         [CFG.lanes-1:0] lane_held,     // the lane holds a slot for its seed hit

    // items leaving projection
    input logic                     project_out_valid,
    input logic                     project_out_ready,
    input cnt_t                     project_seed,
    input logic [CFG.proj_ways-1:0] drop_valid,
    input cnt_t [CFG.proj_ways-1:0] drop_seed,

    // completions into the candidate queue
    output logic cand_done,     // the candidate out of projection completes its seed hit
    output logic settle_valid,  // a seed hit settled without a candidate
    output logic settle_over,   // that seed hit passed the item limit
    output cnt_t settle_seed,

    // completions out of the candidate queue
    input logic noroad_take,
    input cnt_t noroad_seed,
    input logic cand_complete,
    input cnt_t cand_seed,
    input logic settle_leave,
    input logic settle_complete,
    input cnt_t settle_leave_seed,

    output logic [CFG.hit_count-1:0] done,
    output cnt_t                     settled_count,  // complete, or drained after an overflow
    output logic                     item_trunc,
    output cnt_t                     trunc_low,      // lowest seed index past the item limit
    output cnt_t                     lead_count      // leading complete seed hits
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned WAYS = CFG.proj_ways;
  // Open seed hits. With four slots a way, lanes of the default build waited
  // for a slot on heavy events and the slowest sample event took 186 cycles
  // instead of 165.
  localparam int unsigned SLOTS = LANES + 8 * WAYS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned SEEDS = CFG.hit_count;
  localparam int unsigned SEED_W = $clog2(SEEDS);
  localparam int unsigned GROUP = (SEEDS < 16) ? SEEDS : 16;  // seed hits per prefix group
  localparam int unsigned GROUPS = SEEDS / GROUP;

  if (SEEDS != GROUPS * GROUP) begin : g_bad_size
    $error("lst_seed_table: needs a hit count that is a multiple of the prefix group");
  end

  // SLOTS
  logic [ LANES-1:0]             lane_bare;
  logic [ LANES-1:0][SLOT_W-1:0] lane_slot;
  logic [ LANES-1:0]             lane_need;
  logic [ LANES-1:0]             lane_alloc;
  logic                          alloc_any;
  logic [SLOT_W-1:0]             alloc_slot;
  logic [ SLOTS-1:0]             slot_busy;
  logic [ SLOTS-1:0]             slot_named;  // seed index known, its items can leave
  cnt_t [ SLOTS-1:0]             slot_seed;
  logic [ SLOTS-1:0]             slot_closed;  // closing item or marker taken
  logic [ SLOTS-1:0]             slot_over;  // closed past the item limit
  logic [ SLOTS-1:0][ITEM_W-1:0] slot_count;  // items inside projection
  logic [ SLOTS-1:0][ITEM_W-1:0] slot_deal;  // dealt this cycle
  logic [ SLOTS-1:0][ITEM_W-1:0] slot_drop;  // dropped this cycle
  logic [ SLOTS-1:0]             slot_cand;  // the candidate out of projection is of this slot
  logic [ SLOTS-1:0]             slot_close;
  logic [ SLOTS-1:0]             slot_close_over;
  logic [ SLOTS-1:0]             slot_ride;  // that candidate is the slot's last item
  logic [ SLOTS-1:0]             slot_settled;  // closed with nothing inside
  logic [ SLOTS-1:0]             slot_free;
  logic [SLOT_W-1:0]             settle_slot;
  logic                          settle_push;
  logic                          cand_take;  // a candidate leaves projection

  // COMPLETION
  logic                          trunc_any;
  cnt_t                          trunc_next;
  logic [GROUPS-1:0]             group_full;
  cnt_t [GROUPS-1:0]             group_lead;

  // SEED HIT TABLE
  // A lane takes a free slot ahead of its next seed hit and gives it up with
  // the closing item or marker. The slot counts the seed hit's items inside
  // projection, from the deal to the candidate handshake out of lst_project
  // or the minimum-hit drop, and leave events find it by seed index. A lane
  // without a slot stalls. One slot is handed out a cycle, to a lane without
  // one or to a lane that closes its seed hit in that cycle, so that a lane
  // can go on with its next seed hit without a gap.
  assign slot_free = ~slot_busy;

  for (genvar i = 0; i < LANES; i++) begin : g_lane_item
    assign lane_bare[i] = lane_out[i].none;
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

    assign slot_cand[s] = project_out_valid && slot_named[s] && (slot_seed[s] == project_seed);
    assign slot_ride[s] = slot_cand[s] && slot_closed[s] && !slot_over[s]
        && (slot_count[s] == slot_drop[s] + 1'b1);
    assign slot_settled[s] = slot_busy[s] && slot_closed[s] && (slot_count[s] == '0);
  end

  assign settle_push = settle_valid && project_out_ready;
  assign cand_done   = (slot_ride != '0);
  assign settle_over = slot_over[settle_slot];
  assign settle_seed = slot_seed[settle_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy   <= '0;
      slot_named  <= '0;
      slot_seed   <= '0;
      slot_closed <= '0;
      slot_over   <= '0;
      slot_count  <= '0;
      lane_held   <= '0;
      lane_slot   <= '0;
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

  // LEADING COMPLETE SEED HITS
  // The first stage finds the complete groups and the lead inside each
  // group, the second the first incomplete group. Only a cut reads the
  // result, once the bitmap has stopped changing and a fixed number of
  // cycles have passed.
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

  // COMPLETION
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
      done          <= '0;
      settled_count <= '0;
      item_trunc    <= 1'b0;
      trunc_low     <= '1;
    end else if (!ev_active) begin
      if (ev_begin) begin
        done          <= '0;
        settled_count <= '0;
        item_trunc    <= 1'b0;
        trunc_low     <= '1;
      end
    end else begin
      if (noroad_take) done[SEED_W'(noroad_seed)] <= 1'b1;
      if (cand_complete) done[SEED_W'(cand_seed)] <= 1'b1;
      if (settle_complete) done[SEED_W'(settle_leave_seed)] <= 1'b1;
      settled_count <= settled_count + cnt_t'(noroad_take) + cnt_t'(cand_complete)
          + cnt_t'(settle_leave);
      if (trunc_any && !flush) begin
        item_trunc <= 1'b1;
        trunc_low  <= trunc_next;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!cand_complete || !done[SEED_W'(cand_seed)])
      && (!settle_complete || !done[SEED_W'(settle_leave_seed)]));
  a_noroad_once :
  assert property (@(posedge clk) disable iff (!rst_n) noroad_take |-> !done[SEED_W'(noroad_seed)]);
  a_done_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!(noroad_take && cand_complete) || noroad_seed != cand_seed)
      && (!(noroad_take && settle_leave) || noroad_seed != settle_leave_seed)
      && (!(cand_complete && settle_leave) || cand_seed != settle_leave_seed));

  for (genvar i = 0; i < LANES; i++) begin : g_lane_check
    a_lane_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_held[i] |-> slot_busy[lane_slot[i]] && !slot_closed[lane_slot[i]]);
    for (genvar j = 0; j < i; j++) begin : g_other
      a_lane_slots_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
        lane_held[i] && lane_held[j] |-> lane_slot[i] != lane_slot[j]);
    end
  end

  // OPEN SEED HIT CHECKS
  // A seed index is open in one slot at most, and every item that leaves
  // projection finds its slot.
  // An idle engine leaves no seed hit open
  a_idle_unnamed :
  assert property (@(posedge clk) disable iff (!rst_n) !ev_active |-> slot_named == '0);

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
    assert property (@(posedge clk) disable iff (!rst_n || flush) drop_valid[w] |-> $onehot(
        drop_slots
    ));
  end

  a_cand_slot :
  assert property (@(posedge clk) disable iff (!rst_n || flush) project_out_valid |-> $onehot(
      slot_cand
  ));
`endif

endmodule
