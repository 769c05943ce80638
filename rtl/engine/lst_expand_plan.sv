// Road bins, bin reads shared by the roads of a seed hit, and read issue.
module lst_expand_plan
  import lst_pkg::*;
#(
    parameter  lst_cfg_t    CFG   = CFG_DEFAULT,
    parameter  type         req_t = lst_rdreq_t,
    localparam int unsigned IDX_W = $clog2(CFG.window_size)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             flush,
    // verilator lint_off UNUSEDSIGNAL
    // Only the map and the reverse bits are read here
    input lst_eng_tab_t                     tab,
    // verilator lint_on UNUSEDSIGNAL
    input logic         [CFG.bin_count-1:0] bitmap_x,
    input logic         [CFG.bin_count-1:0] bitmap_y,

    input  logic      in_valid,
    output logic      in_ready,
    input  lst_road_t in,

    output logic [1:0] rd_req_valid,
    input  logic [1:0] rd_req_ready,
    output req_t [1:0] rd_req,

    // planned roads, in input order
    output logic                              road_valid,
    input  logic                              road_ready,
    output lst_seed_t                         road_seed,
    output logic      [ROAD_W-1:0]            road_num,
    output logic                              road_last,
    output bin_t                              road_ka,
    output bin_t                              road_kc,
    output logic      [       1:0][IDX_W-1:0] road_index,   // table index of slot 0
    output logic      [       1:0][      3:0] road_occ,
    output logic      [       1:0][      3:0] road_fresh,   // read by this road
    output logic      [       1:0][      3:0] road_second,  // upper bin of a paired read
    output logic      [       1:0][      3:0] road_rec,     // second read of this road
    output logic      [       1:0][      1:0] road_reads
);

  localparam int unsigned BIN_IDX_W = $clog2(CFG.bin_count);
  localparam int unsigned HALF_ROADS = CFG.road_count / 2;
  localparam int unsigned ENTRY_W = $clog2(HALF_ROADS);
  localparam int unsigned WIN = CFG.window_size;
  localparam int unsigned WIN_MAX = WIN - 1;
  localparam int unsigned SLOTS = 4;  // bins per road and layer
  localparam int unsigned REQS = 2;  // bin reads per road and layer
  localparam int unsigned SPAN_W = 14;  // signed bin arithmetic
  localparam int unsigned REQ_DEPTH = 4;
  // The round trip through an idle store holds 7 roads at one road per cycle,
  // and the rest covers a wait for a bank that other readers share
  localparam int unsigned ROAD_DEPTH = 12;
  localparam int unsigned LAYER_X = 0;
  localparam int unsigned LAYER_Y = 1;

  typedef logic signed [SPAN_W-1:0] span_t;

  typedef struct packed {
    logic [1:0]      count;
    req_t [REQS-1:0] req;
  } req_plan_t;

  typedef struct packed {
    lst_seed_t             seed;
    logic [ROAD_W-1:0]     road;
    logic                  last;
    bin_t                  ka;
    bin_t                  kc;
    logic [1:0][IDX_W-1:0] index;
    logic [1:0][SLOTS-1:0] occ;
    logic [1:0][SLOTS-1:0] fresh;
    logic [1:0][SLOTS-1:0] second;
    logic [1:0][SLOTS-1:0] rec;
    logic [1:0][1:0]       reads;
  } plan_t;

  // ROAD DECODE
  logic dec_valid;
  lst_road_t dec_road;
  logic dec_load;

  logic slot_valid;
  lst_road_t slot_road;
  logic [1:0][SLOTS-1:0] slot_ok;
  span_t [1:0] slot_low;
  bin_t [1:0] slot_first;
  logic slot_load;

  logic [ENTRY_W-1:0] entry_idx;
  logic road_neg;
  // verilator lint_off UNUSEDSIGNAL
  lst_map_entry_t entry;  // enables already applied by coinc
  // verilator lint_on UNUSEDSIGNAL
  logic [1:0][SLOTS-1:0] next_slot_ok;
  span_t [1:0] next_slot_low;
  bin_t [1:0] next_slot_first;

  // READ PLAN
  logic seed_open;  // the planned road continues a seed hit
  logic [1:0][WIN-1:0] requested;  // bins read so far for the open seed hit
  logic [1:0][WIN-1:0] marked;
  logic [1:0][SLOTS-1:0][IDX_W-1:0] slot_idx;
  logic [1:0][SLOTS-1:0] occ;
  logic [1:0][SLOTS-1:0] fresh;
  logic [1:0][SLOTS-1:0] second;
  logic [1:0][SLOTS-1:0] rec;
  req_plan_t [1:0] next_plan;

  logic plan_valid;
  plan_t plan;
  req_plan_t [1:0] plan_req;
  logic plan_load;
  logic plan_push;

  // QUEUES
  logic road_in_ready;
  plan_t road_head;
  logic [1:0] req_q_in_valid;
  logic [1:0] req_q_in_ready;
  logic [1:0] req_q_out_valid;
  logic [1:0] req_q_out_ready;
  req_plan_t [1:0] req_q_head;

  // PIPELINE CONTROL
  assign plan_push = plan_valid && road_in_ready
      && (plan_req[LAYER_X].count == '0 || req_q_in_ready[LAYER_X])
      && (plan_req[LAYER_Y].count == '0 || req_q_in_ready[LAYER_Y]);
  assign plan_load = !plan_valid || plan_push;
  assign slot_load = !slot_valid || plan_load;
  assign dec_load = !dec_valid || slot_load;
  assign in_ready = dec_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid  <= 1'b0;
      slot_valid <= 1'b0;
      plan_valid <= 1'b0;
    end else if (flush) begin
      dec_valid  <= 1'b0;
      slot_valid <= 1'b0;
      plan_valid <= 1'b0;
    end else begin
      if (dec_load) dec_valid <= in_valid;
      if (slot_load) slot_valid <= dec_valid;
      if (plan_load) plan_valid <= slot_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_load && in_valid) dec_road <= in;
  end

  // ROAD BINS
  // The four bins of each layer are named in ascending order
  assign entry_idx = dec_road.road[ENTRY_W-1:0];
  assign road_neg  = dec_road.road[ENTRY_W];
  assign entry     = tab.map[entry_idx];

  for (genvar l = 0; l < 2; l++) begin : g_layer_bins
    logic  [POS_W-1:0] first;
    logic  [      3:0] mask;
    base_t             base;
    logic              reverse;
    logic              descend;
    span_t             pos0;
    span_t             bin0;
    logic  [      1:0] low_bit;

    assign first   = (l == LAYER_X) ? entry.first_x : entry.first_y;
    assign mask    = (l == LAYER_X) ? entry.mask_x : entry.mask_y;
    assign base    = (l == LAYER_X) ? dec_road.ctx.base_x : dec_road.ctx.base_y;
    assign reverse = tab.align[l].reverse;

    // Bins fall with the mask bit when exactly one of reverse and neg holds
    assign descend = reverse ^ road_neg;
    assign pos0    = road_neg ? span_t'(WIN_MAX) - span_t'(first) : span_t'(first);
    assign bin0    = reverse ? span_t'(base) - pos0 : span_t'(base) + pos0;

    always_comb begin
      low_bit = 2'd0;
      for (int i = SLOTS - 1; i >= 0; i--) begin
        if (mask[i]) low_bit = 2'(i);
      end
    end

    assign next_slot_low[l] = descend ? bin0 - span_t'(SLOTS - 1) : bin0;
    assign next_slot_first[l] = descend ? bin_t'(bin0 - span_t'(low_bit)) :
        bin_t'(bin0 + span_t'(low_bit));

    for (genvar j = 0; j < SLOTS; j++) begin : g_slot
      localparam int unsigned I_UP = j;
      localparam int unsigned I_DOWN = SLOTS - 1 - j;
      logic            used;
      logic  [POS_W:0] pos_sum;
      span_t           bin;

      assign used = descend ? mask[I_DOWN] : mask[I_UP];
      assign pos_sum = descend ? {1'b0, first} + (POS_W + 1)'(I_DOWN) :
          {1'b0, first} + (POS_W + 1)'(I_UP);
      assign bin = next_slot_low[l] + span_t'(j);
      assign next_slot_ok[l][j] = used && (32'(pos_sum) <= WIN_MAX) && (bin >= 0)
          && (bin < span_t'(CFG.bin_count));
    end
  end

  always_ff @(posedge clk) begin
    if (slot_load && dec_valid) begin
      slot_road  <= dec_road;
      slot_ok    <= next_slot_ok;
      slot_low   <= next_slot_low;
      slot_first <= next_slot_first;
    end
  end

  // READ PLAN
  // Every bin of one seed hit lies inside its window, so the bin modulo the
  // window width names it uniquely. A bin that an earlier road of the seed
  // hit has read is not read again, and the bins left are paired into
  // K/K-1 reads from the lowest one up.
  for (genvar l = 0; l < 2; l++) begin : g_layer_plan
    logic [CFG.bin_count-1:0] bitmap;
    logic [          SLOTS:0] fresh_pad;

    assign bitmap = (l == LAYER_X) ? bitmap_x : bitmap_y;

    for (genvar j = 0; j < SLOTS; j++) begin : g_occ
      logic [BIN_IDX_W-1:0] bin_idx;

      assign bin_idx = BIN_IDX_W'(slot_low[l] + span_t'(j));
      assign slot_idx[l][j] = bin_idx[IDX_W-1:0];
      assign occ[l][j] = slot_ok[l][j] && bitmap[bin_idx];
      assign fresh[l][j] = occ[l][j] && !(seed_open && requested[l][slot_idx[l][j]]);
    end

    assign fresh_pad = {1'b0, fresh[l]};

    always_comb begin
      logic paired;
      logic [1:0] count;
      next_plan[l] = '0;
      second[l] = '0;
      rec[l] = '0;
      paired = 1'b0;
      count = 2'd0;
      for (int j = 0; j < SLOTS; j++) begin
        if (paired) begin
          paired = 1'b0;
          second[l][j] = 1'b1;
          rec[l][j] = count[1];
        end else if (fresh_pad[j]) begin
          paired = fresh_pad[j+1];
          rec[l][j] = count[0];
          next_plan[l].req[count[0]].bin = bin_t'(slot_low[l] + span_t'(j) + span_t'(paired));
          next_plan[l].req[count[0]].rd_k = 1'b1;
          next_plan[l].req[count[0]].rd_km1 = paired;
          count = count + 2'd1;
        end
      end
      next_plan[l].count = count;
    end

    always_comb begin
      marked[l] = '0;
      for (int j = 0; j < SLOTS; j++) begin
        if (fresh[l][j]) marked[l][slot_idx[l][j]] = 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        requested[l] <= '0;
      end else if (flush) begin
        requested[l] <= '0;
      end else if (plan_load && slot_valid) begin
        requested[l] <= (seed_open ? requested[l] : '0) | marked[l];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_open <= 1'b0;
    end else if (flush) begin
      seed_open <= 1'b0;
    end else if (plan_load && slot_valid) begin
      seed_open <= !slot_road.last;
    end
  end

  always_ff @(posedge clk) begin
    if (plan_load && slot_valid) begin
      plan.seed   <= slot_road.ctx.seed;
      plan.road   <= slot_road.road;
      plan.last   <= slot_road.last;
      plan.ka     <= slot_first[LAYER_X];
      plan.kc     <= slot_first[LAYER_Y];
      plan.occ    <= occ;
      plan.fresh  <= fresh;
      plan.second <= second;
      plan.rec    <= rec;
      for (int l = 0; l < 2; l++) begin
        plan.index[l] <= slot_idx[l][0];
        plan.reads[l] <= next_plan[l].count;
      end
      plan_req <= next_plan;
    end
  end

  // ROAD QUEUE
  // verilator lint_off PINCONNECTEMPTY
  // No queue here needs its fill level
  lst_fifo #(
      .T    (plan_t),
      .DEPTH(ROAD_DEPTH)
  ) u_road_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (plan_push),
      .in_ready (road_in_ready),
      .in_data  (plan),
      .out_valid(road_valid),
      .out_ready(road_ready),
      .out_data (road_head),
      .count    ()
  );

  assign road_seed   = road_head.seed;
  assign road_num    = road_head.road;
  assign road_last   = road_head.last;
  assign road_ka     = road_head.ka;
  assign road_kc     = road_head.kc;
  assign road_index  = road_head.index;
  assign road_occ    = road_head.occ;
  assign road_fresh  = road_head.fresh;
  assign road_second = road_head.second;
  assign road_rec    = road_head.rec;
  assign road_reads  = road_head.reads;

  // READ ISSUE
  // Each layer issues its reads in order, one per cycle
  for (genvar l = 0; l < 2; l++) begin : g_issue
    logic sel;  // second read of the head plan

    assign req_q_in_valid[l] = plan_push && (plan_req[l].count != '0);

    lst_fifo #(
        .T    (req_plan_t),
        .DEPTH(REQ_DEPTH)
    ) u_req_q (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (req_q_in_valid[l]),
        .in_ready (req_q_in_ready[l]),
        .in_data  (plan_req[l]),
        .out_valid(req_q_out_valid[l]),
        .out_ready(req_q_out_ready[l]),
        .out_data (req_q_head[l]),
        .count    ()
    );

    assign rd_req_valid[l] = req_q_out_valid[l];
    assign rd_req[l] = req_q_head[l].req[sel];
    assign req_q_out_ready[l] = rd_req_ready[l] && (2'(sel) + 2'd1 == req_q_head[l].count);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sel <= 1'b0;
      end else if (flush) begin
        sel <= 1'b0;
      end else if (rd_req_valid[l] && rd_req_ready[l]) begin
        sel <= !req_q_out_ready[l];
      end
    end
  end
  // verilator lint_on PINCONNECTEMPTY

  // ASSERTIONS
`ifndef SYNTHESIS
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    in_valid && !in_ready |=> in_valid && $stable(
      in
  ));
  a_road_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    road_valid && !road_ready |=> road_valid && $stable(
      road_head
  ));

  for (genvar l = 0; l < 2; l++) begin : g_check
    logic [CFG.bin_count-1:0] bitmap;
    assign bitmap = (l == LAYER_X) ? bitmap_x : bitmap_y;

    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      rd_req_valid[l] && !rd_req_ready[l] |=> rd_req_valid[l] && $stable(
        rd_req[l]
    ));
    a_req_names_set_bins :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      rd_req_valid[l] |-> rd_req[l].rd_k && bitmap[BIN_IDX_W'(rd_req[l].bin)]
        && (!rd_req[l].rd_km1 || bitmap[BIN_IDX_W'(rd_req[l].bin - 1'b1)]));
    // The two reads of one road name disjoint bins, the lower ones first
    a_reads_apart :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      plan_valid && plan_req[l].count == 2'd2 |->
        plan_req[l].req[1].bin - bin_t'(plan_req[l].req[1].rd_km1) > plan_req[l].req[0].bin);
    a_plan_reads :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      plan_valid |-> plan_req[l].count == plan.reads[l]
        && 32'($countones(
        plan.fresh[l] & ~plan.second[l]
    )) == 32'(plan.reads[l]));
  end
`endif

endmodule
