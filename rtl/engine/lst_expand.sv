// Bin read-back of matched roads, triplets, R-z filter and seed parameters.
module lst_expand
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG    = CFG_DEFAULT,
    parameter type      req_t  = lst_rdreq_t,
    parameter type      rsp_t  = lst_rdrsp_t,
    // verilator lint_off UNUSEDPARAM
    // Both engines expand alike; the parameter keeps the unit ports uniform
    parameter bit       ENGINE = 1'b0
    // verilator lint_on UNUSEDPARAM
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             flush,
    // verilator lint_off UNUSEDSIGNAL
    // Expand reads the map, alignment, seed and R-z parts of the table only
    input lst_eng_tab_t                     tab,
    // verilator lint_on UNUSEDSIGNAL
    input logic         [CFG.bin_count-1:0] bitmap_x,
    input logic         [CFG.bin_count-1:0] bitmap_y,

    input  logic      in_valid,
    output logic      in_ready,
    input  lst_road_t in,

    // readers: X at index 0, Y at 1
    output logic [1:0] rd_req_valid,
    input  logic [1:0] rd_req_ready,
    output req_t [1:0] rd_req,
    input  logic [1:0] rd_rsp_valid,
    output logic [1:0] rd_rsp_ready,
    input  rsp_t [1:0] rd_rsp,

    output logic      out_valid,
    input  logic      out_ready,
    output lst_trip_t out
);

  localparam int unsigned BIN_IDX_W = $clog2(CFG.bin_count);
  localparam int unsigned HALF_ROADS = CFG.road_count / 2;
  localparam int unsigned ENTRY_W = $clog2(HALF_ROADS);
  localparam int unsigned WIN_MAX = CFG.window_size - 1;
  localparam int unsigned SLOTS = 4;  // bins per road and layer
  localparam int unsigned REQS = 2;  // bin reads per road and layer
  localparam int unsigned SPAN_W = 14;  // signed bin arithmetic
  localparam int unsigned HIT_AW = $clog2(CFG.hit_count);
  localparam int unsigned HIT_CW = $clog2(CFG.hit_count + 1);
  localparam int unsigned LANES = 2;  // Y hits replayed per cycle
  localparam int unsigned BANK_AW = HIT_AW;  // half and row inside one bank
  localparam int unsigned BUF_W = 64;
  localparam int unsigned HIT_W = $bits(lst_hit_t);
  localparam int unsigned PLAN_DEPTH = 8;  // roads between request and replay
  localparam int unsigned REQ_DEPTH = 4;
  localparam int unsigned XHIT_DEPTH = 4;
  localparam int unsigned PHI_PROD_W = COEF_W + PHI_W + 1;
  localparam int unsigned SUM_W = PHI_PROD_W + 2;
  localparam int unsigned DZ_W = Z_W + 1;
  localparam int unsigned RZ_PROD_W = DZ_W + 16;
  localparam int unsigned RZ_DIFF_W = RZ_PROD_W + 1;
  localparam int unsigned LAYER_X = 0;
  localparam int unsigned LAYER_Y = 1;
  localparam int PAR_MAX = (1 << (PAR_W - 1)) - 1;

  typedef logic signed [SPAN_W-1:0] span_t;

  typedef struct packed {
    logic [1:0]      count;
    req_t [REQS-1:0] req;
  } req_plan_t;

  typedef struct packed {
    lst_seed_t         seed;
    logic [ROAD_W-1:0] road;
    logic              last;
    bin_t              ka;
    bin_t              kc;
    logic [1:0]        nreq_x;
    logic [1:0]        nreq_y;
  } road_info_t;

  typedef struct packed {
    logic [LANES-1:0]  trip;      // per lane, a Y hit is read for this token
    logic              seed_end;  // last token of the seed hit
    cnt_t              seed_idx;
    logic [ROAD_W-1:0] road;
    lst_hit_t          hit_s;
    lst_hit_t          hit_x;
    bin_t              ka;
    bin_t              kb;
    bin_t              kc;
  } token_t;

  // ROAD DECODE
  // Stage 1 names the four bins of each layer in ascending order, stage 2
  // checks them in the bitmaps and pairs adjacent ones into K/K-1 reads.
  logic dec_valid;
  lst_road_t dec_road;
  logic dec_load;

  logic slot_valid;
  lst_road_t slot_road;
  logic [1:0][SLOTS-1:0] slot_ok;
  span_t [1:0] slot_low;
  bin_t [1:0] slot_first;
  logic slot_load;

  logic plan_valid;
  road_info_t plan_info;
  req_plan_t [1:0] plan_req;
  logic plan_load;
  logic plan_push;

  logic [ENTRY_W-1:0] entry_idx;
  logic road_neg;
  // verilator lint_off UNUSEDSIGNAL
  lst_map_entry_t entry;  // enables already applied by coinc
  // verilator lint_on UNUSEDSIGNAL
  logic [1:0][SLOTS-1:0] next_slot_ok;
  span_t [1:0] next_slot_low;
  bin_t [1:0] next_slot_first;
  logic [1:0][SLOTS-1:0] slot_occ;
  req_plan_t [1:0] next_plan;

  // REQUEST QUEUES
  logic [1:0] req_q_in_valid;
  logic [1:0] req_q_in_ready;
  logic [1:0] req_q_out_valid;
  logic [1:0] req_q_out_ready;
  req_plan_t [1:0] req_q_head;

  logic info_in_ready;
  logic info_valid;
  logic info_pop;
  road_info_t info;
  logic ycnt_in_valid;
  logic ycnt_in_ready;
  logic ycnt_valid;
  logic ycnt_pop;
  logic [1:0] ycnt;

  // X HITS
  logic xhit_valid;
  logic xhit_pop;
  rsp_t xhit;

  // Y BUFFER
  logic [1:0] half_full;
  logic [1:0][HIT_CW-1:0] half_count;
  logic fill_half;
  logic [HIT_AW-1:0] fill_idx;
  logic [1:0] fill_lasts;
  logic fill_take;
  logic fill_done;
  logic replay_half;
  logic [HIT_AW-1:0] replay_idx;
  logic [1:0] replay_lasts;
  logic buf_re;
  logic [BANK_AW-1:0] buf_raddr;
  // verilator lint_off UNUSEDSIGNAL
  logic [LANES-1:0][BUF_W-1:0] buf_rdata;  // hit in the low bits, rest padding
  // verilator lint_on UNUSEDSIGNAL
  logic [BUF_W-1:0] buf_wdata;
  logic [BANK_AW-1:0] buf_waddr;

  // REPLAY CONTROL
  logic need_y;
  logic y_ready;
  logic [HIT_CW-1:0] y_count;
  logic second_y;  // lane 1 holds a Y hit this cycle
  logic replay_go;
  logic x_done;
  logic road_done;
  logic half_free;
  token_t token;
  logic token_valid;

  // ARITHMETIC PIPELINE
  logic tok_valid;
  token_t tok;
  logic tok_load;

  logic trip_valid;
  token_t trip_tok;
  lst_hit_t [LANES-1:0] trip_y;
  logic signed [DZ_W-1:0] trip_dzx;
  logic signed [DZ_W-1:0] trip_dzy[LANES];
  logic trip_load;

  // S and X products are shared by the lanes, Y products are per lane
  logic prod_valid;
  token_t prod_tok;
  lst_hit_t [LANES-1:0] prod_y;
  logic signed [PHI_PROD_W-1:0] prod_sx[4][2];
  logic signed [PHI_PROD_W-1:0] prod_py[LANES][4];
  logic signed [RZ_PROD_W-1:0] prod_rzx;
  logic signed [RZ_PROD_W-1:0] prod_rzy[LANES];
  logic prod_load;

  logic sum_valid;
  token_t sum_tok;
  lst_hit_t [LANES-1:0] sum_y;
  logic signed [SUM_W-1:0] sum_par[LANES][4];
  // verilator lint_off UNUSEDSIGNAL
  logic signed [RZ_DIFF_W-1:0] sum_rz[LANES];  // unused without the R-z filter
  // verilator lint_on UNUSEDSIGNAL
  logic sum_load;

  logic res_valid;
  logic [LANES-1:0] res_emit;
  lst_trip_t [LANES-1:0] res;
  logic res_load;
  logic res_pop;
  logic [LANES-1:0] next_emit;
  lst_trip_t [LANES-1:0] next_res;
  logic [LANES-1:0] pass;

  logic [3:0][1:0][PHI_W:0] par_sx;
  logic [LANES-1:0][3:0][PHI_W:0] par_y;
  logic [LANES-1:0] rz_pass;

  // STAGE 0: ROAD REGISTER
  assign plan_push = plan_valid && info_in_ready
      && (plan_req[LAYER_X].count == '0 || req_q_in_ready[LAYER_X])
      && (plan_req[LAYER_Y].count == '0 || (req_q_in_ready[LAYER_Y] && ycnt_in_ready));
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

  // STAGE 1: ROAD BINS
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

  // STAGE 2: OCCUPANCY AND READ PLAN
  for (genvar l = 0; l < 2; l++) begin : g_layer_plan
    logic [CFG.bin_count-1:0] bitmap;
    logic [          SLOTS:0] occ_pad;

    assign bitmap = (l == LAYER_X) ? bitmap_x : bitmap_y;

    for (genvar j = 0; j < SLOTS; j++) begin : g_occ
      logic [BIN_IDX_W-1:0] bin_idx;
      assign bin_idx = BIN_IDX_W'(slot_low[l] + span_t'(j));
      assign slot_occ[l][j] = slot_ok[l][j] && bitmap[bin_idx];
    end

    assign occ_pad = {1'b0, slot_occ[l]};

    // Greedy pairing from the lowest bin gives at most two reads
    always_comb begin
      logic paired;
      logic [1:0] count;
      next_plan[l] = '0;
      paired = 1'b0;
      count = 2'd0;
      for (int j = 0; j < SLOTS; j++) begin
        if (paired) begin
          paired = 1'b0;
        end else if (occ_pad[j]) begin
          paired = occ_pad[j+1];
          next_plan[l].req[count[0]].bin = bin_t'(slot_low[l] + span_t'(j) + span_t'(paired));
          next_plan[l].req[count[0]].rd_k = 1'b1;
          next_plan[l].req[count[0]].rd_km1 = paired;
          count = count + 2'd1;
        end
      end
      next_plan[l].count = count;
    end
  end

  always_ff @(posedge clk) begin
    if (plan_load && slot_valid) begin
      plan_info.seed   <= slot_road.ctx.seed;
      plan_info.road   <= slot_road.road;
      plan_info.last   <= slot_road.last;
      plan_info.ka     <= slot_first[LAYER_X];
      plan_info.kc     <= slot_first[LAYER_Y];
      plan_info.nreq_x <= next_plan[LAYER_X].count;
      plan_info.nreq_y <= next_plan[LAYER_Y].count;
      plan_req         <= next_plan;
    end
  end

  // READ ISSUE
  // verilator lint_off PINCONNECTEMPTY
  // No queue in this unit needs its fill level
  // Each layer issues its reads in order, one per cycle. The replay side
  // keeps the road list and the Y fill side the number of Y reads per road.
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

  assign ycnt_in_valid = plan_push && (plan_req[LAYER_Y].count != '0);

  lst_fifo #(
      .T    (road_info_t),
      .DEPTH(PLAN_DEPTH)
  ) u_info_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (plan_push),
      .in_ready (info_in_ready),
      .in_data  (plan_info),
      .out_valid(info_valid),
      .out_ready(info_pop),
      .out_data (info),
      .count    ()
  );

  lst_fifo #(
      .T    (logic [1:0]),
      .DEPTH(PLAN_DEPTH)
  ) u_ycnt_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (ycnt_in_valid),
      .in_ready (ycnt_in_ready),
      .in_data  (plan_req[LAYER_Y].count),
      .out_valid(ycnt_valid),
      .out_ready(ycnt_pop),
      .out_data (ycnt),
      .count    ()
  );

  // X HIT QUEUE
  lst_fifo #(
      .T    (rsp_t),
      .DEPTH(XHIT_DEPTH)
  ) u_xhit_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (rd_rsp_valid[LAYER_X]),
      .in_ready (rd_rsp_ready[LAYER_X]),
      .in_data  (rd_rsp[LAYER_X]),
      .out_valid(xhit_valid),
      .out_ready(xhit_pop),
      .out_data (xhit),
      .count    ()
  );

  // verilator lint_on PINCONNECTEMPTY

  // Y BUFFER FILL
  // One road's Y hits go into one half, the next road's into the other.
  assign rd_rsp_ready[LAYER_Y] = ycnt_valid && !half_full[fill_half];
  assign fill_take = rd_rsp_valid[LAYER_Y] && rd_rsp_ready[LAYER_Y];
  assign fill_done = fill_take && rd_rsp[LAYER_Y].last && (fill_lasts + 2'd1 == ycnt);
  assign ycnt_pop = fill_done;
  assign buf_wdata = BUF_W'(rd_rsp[LAYER_Y].hit);
  assign buf_waddr = {fill_half, fill_idx[HIT_AW-1:1]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_half  <= 1'b0;
      fill_idx   <= '0;
      fill_lasts <= '0;
      half_full  <= '0;
      half_count <= '0;
    end else if (flush) begin
      fill_half  <= 1'b0;
      fill_idx   <= '0;
      fill_lasts <= '0;
      half_full  <= '0;
      half_count <= '0;
    end else begin
      if (fill_take) begin
        fill_idx <= fill_idx + 1'b1;
        if (rd_rsp[LAYER_Y].last) fill_lasts <= fill_lasts + 2'd1;
      end
      if (fill_done) begin
        fill_half <= !fill_half;
        fill_idx <= '0;
        fill_lasts <= '0;
        half_count[fill_half] <= HIT_CW'(fill_idx) + 1'b1;
      end
      for (int h = 0; h < 2; h++) begin
        if (fill_done && (fill_half == 1'(h))) begin
          half_full[h] <= 1'b1;
        end else if (half_free && (replay_half == 1'(h))) begin
          half_full[h] <= 1'b0;
        end
      end
    end
  end

  // Even and odd Y hits go to separate banks, so two are read per cycle
  for (genvar b = 0; b < LANES; b++) begin : g_ybank
    lst_ram_1r1w #(
        .WIDTH(BUF_W),
        .DEPTH(2 ** BANK_AW)
    ) u_ybuf (
        .clk  (clk),
        .re   (buf_re),
        .raddr(buf_raddr),
        .rdata(buf_rdata[b]),
        .we   (fill_take && (fill_idx[0] == 1'(b))),
        .waddr(buf_waddr),
        .wdata(buf_wdata)
    );
  end

  // REPLAY
  // Every X hit of the road meets every buffered Y hit, X in the outer loop.
  assign need_y    = (info.nreq_y != '0);
  assign y_ready   = !need_y || half_full[replay_half];
  assign y_count   = need_y ? half_count[replay_half] : '0;
  assign second_y  = (HIT_CW'(replay_idx) + HIT_CW'(1) < y_count);
  assign replay_go = info_valid && y_ready && tok_load && ((info.nreq_x == '0) || xhit_valid);

  always_comb begin
    x_done    = 1'b0;
    road_done = 1'b0;
    buf_re    = 1'b0;
    if (replay_go) begin
      if (info.nreq_x == '0) begin
        road_done = 1'b1;
      end else begin
        buf_re = (y_count != '0);
        x_done = (y_count == '0) || !second_y || (HIT_CW'(replay_idx) + HIT_CW'(2) == y_count);
        road_done = x_done && xhit.last && (replay_lasts + 2'd1 == info.nreq_x);
      end
    end
  end

  assign buf_raddr = {replay_half, replay_idx[HIT_AW-1:1]};
  assign xhit_pop  = x_done;
  assign info_pop  = road_done;
  assign half_free = road_done && need_y;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_half  <= 1'b0;
      replay_idx   <= '0;
      replay_lasts <= '0;
    end else if (flush) begin
      replay_half  <= 1'b0;
      replay_idx   <= '0;
      replay_lasts <= '0;
    end else begin
      if (buf_re) replay_idx <= x_done ? '0 : replay_idx + HIT_AW'(LANES);
      if (x_done && xhit.last) replay_lasts <= replay_lasts + 2'd1;
      if (road_done) begin
        replay_lasts <= '0;
        if (need_y) replay_half <= !replay_half;
      end
    end
  end

  always_comb begin
    token          = '0;
    token.trip     = {buf_re && second_y, buf_re};
    token.seed_end = road_done && info.last;
    token.seed_idx = info.seed.seed_idx;
    token.road     = info.road;
    token.hit_s    = info.seed.hit;
    token.hit_x    = xhit.hit;
    token.ka       = info.ka;
    token.kb       = info.seed.hit.bin;
    token.kc       = info.kc;
  end

  assign token_valid = replay_go && (token.trip[0] || token.seed_end);

  // STAGE F: TOKEN, Y HIT FROM THE BUFFER
  // The result stage holds both lanes and sends them out one at a time
  assign res_pop = out_valid && out_ready;
  assign res_load = !res_valid || (res_emit == '0) || (res_pop && (res_emit != '1));
  assign sum_load = !sum_valid || res_load;
  assign prod_load = !prod_valid || sum_load;
  assign trip_load = !trip_valid || prod_load;
  assign tok_load = !tok_valid || trip_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_valid  <= 1'b0;
      trip_valid <= 1'b0;
      prod_valid <= 1'b0;
      sum_valid  <= 1'b0;
      res_valid  <= 1'b0;
    end else if (flush) begin
      tok_valid  <= 1'b0;
      trip_valid <= 1'b0;
      prod_valid <= 1'b0;
      sum_valid  <= 1'b0;
      res_valid  <= 1'b0;
    end else begin
      if (tok_load) tok_valid <= token_valid;
      if (trip_load) trip_valid <= tok_valid;
      if (prod_load) prod_valid <= trip_valid;
      if (sum_load) sum_valid <= prod_valid;
      if (res_load) res_valid <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tok_load && token_valid) tok <= token;
  end

  // STAGE A1: TRIPLET AND Z DIFFERENCES
  always_ff @(posedge clk) begin
    if (trip_load && tok_valid) begin
      trip_tok <= tok;
      trip_dzx <= DZ_W'(tok.hit_x.z) - DZ_W'(tok.hit_s.z);
      for (int b = 0; b < LANES; b++) begin
        trip_y[b]   <= lst_hit_t'(buf_rdata[b][HIT_W-1:0]);
        trip_dzy[b] <= DZ_W'(signed'(buf_rdata[b][Z_W-1:0])) - DZ_W'(tok.hit_s.z);
      end
    end
  end

  // STAGE A2: PRODUCTS
  // Inputs S, X, Y are the phi strips for curvature and phi0, z for the rest
  always_comb begin
    for (int j = 0; j < 4; j++) begin
      par_sx[j][0] = (j < 2) ? {1'b0, trip_tok.hit_s.phi} : (PHI_W + 1)'(trip_tok.hit_s.z);
      par_sx[j][1] = (j < 2) ? {1'b0, trip_tok.hit_x.phi} : (PHI_W + 1)'(trip_tok.hit_x.z);
      for (int b = 0; b < LANES; b++) begin
        par_y[b][j] = (j < 2) ? {1'b0, trip_y[b].phi} : (PHI_W + 1)'(trip_y[b].z);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prod_load && trip_valid) begin
      prod_tok <= trip_tok;
      prod_y   <= trip_y;
      for (int j = 0; j < 4; j++) begin
        for (int i = 0; i < 2; i++) begin
          prod_sx[j][i] <= PHI_PROD_W'(tab.seed_coef[j][i]) * PHI_PROD_W'(signed'(par_sx[j][i]));
        end
        for (int b = 0; b < LANES; b++) begin
          prod_py[b][j] <= PHI_PROD_W'(tab.seed_coef[j][2]) * PHI_PROD_W'(signed'(par_y[b][j]));
        end
      end
      prod_rzx <= RZ_PROD_W'(trip_dzx) * RZ_PROD_W'(tab.rz.dry);
      for (int b = 0; b < LANES; b++) begin
        prod_rzy[b] <= RZ_PROD_W'(trip_dzy[b]) * RZ_PROD_W'(tab.rz.drx);
      end
    end
  end

  // STAGE A3: SUMS
  always_ff @(posedge clk) begin
    if (sum_load && prod_valid) begin
      sum_tok <= prod_tok;
      sum_y   <= prod_y;
      for (int b = 0; b < LANES; b++) begin
        for (int j = 0; j < 4; j++) begin
          sum_par[b][j] <= SUM_W'(prod_sx[j][0]) + SUM_W'(prod_sx[j][1]) + SUM_W'(prod_py[b][j])
              + SUM_W'(2048);
        end
        sum_rz[b] <= RZ_DIFF_W'(prod_rzy[b]) - RZ_DIFF_W'(prod_rzx);
      end
    end
  end

  // STAGE A4: ROUNDING, SATURATION AND R-Z TEST
  // The seed's end rides on the lane of the last pair, as an empty item if
  // that pair fails, to keep the item stream of the one-lane replay
  assign next_emit[0] = pass[0] || (sum_tok.seed_end && !sum_tok.trip[1]);
  assign next_emit[1] = pass[1] || (sum_tok.seed_end && sum_tok.trip[1]);

  for (genvar b = 0; b < LANES; b++) begin : g_lane
    if (CFG.rz_en) begin : g_rz
      logic [RZ_DIFF_W-1:0] rz_abs;
      assign rz_abs = sum_rz[b][RZ_DIFF_W-1] ? RZ_DIFF_W'(-sum_rz[b]) : RZ_DIFF_W'(sum_rz[b]);
      assign rz_pass[b] = (32'(rz_abs) <= tab.rz.tol);
    end else begin : g_no_rz
      assign rz_pass[b] = 1'b1;
    end

    assign pass[b] = sum_tok.trip[b] && rz_pass[b];

    always_comb begin
      next_res[b]          = '0;
      next_res[b].seed_idx = sum_tok.seed_idx;
      next_res[b].none     = !pass[b];
      next_res[b].last     = sum_tok.seed_end && ((b == 1) || !sum_tok.trip[1]);
      if (pass[b]) begin
        next_res[b].road     = sum_tok.road;
        next_res[b].hit_s    = sum_tok.hit_s;
        next_res[b].hit_x    = sum_tok.hit_x;
        next_res[b].hit_y    = sum_y[b];
        next_res[b].ka       = sum_tok.ka;
        next_res[b].kb       = sum_tok.kb;
        next_res[b].kc       = sum_tok.kc;
        next_res[b].par.curv = saturate(sum_par[b][0]);
        next_res[b].par.phi0 = saturate(sum_par[b][1]);
        next_res[b].par.z0   = saturate(sum_par[b][2]);
        next_res[b].par.tanl = saturate(sum_par[b][3]);
      end
    end
  end


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_emit <= '0;
    end else if (flush) begin
      res_emit <= '0;
    end else if (res_load) begin
      res_emit <= sum_valid ? next_emit : '0;
    end else if (res_pop) begin
      res_emit[0] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (res_load && sum_valid) res <= next_res;
  end

  function automatic par_t saturate(input logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-1:0] shifted;
    shifted = sum >>> COEF_FRAC;
    if (shifted > SUM_W'(PAR_MAX)) return par_t'(PAR_MAX);
    if (shifted < -SUM_W'(PAR_MAX) - 1) return par_t'(-PAR_MAX - 1);
    return par_t'(shifted);
  endfunction

  assign out_valid = res_valid && (res_emit != '0);
  assign out       = res_emit[0] ? res[0] : res[1];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    out_valid && !out_ready |=> out_valid && $stable(
      out
  ));
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    rd_req_valid[0] && !rd_req_ready[0] |=> rd_req_valid[0] && $stable(
      rd_req[0]
  ));
  a_req_stable_y :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    rd_req_valid[1] && !rd_req_ready[1] |=> rd_req_valid[1] && $stable(
      rd_req[1]
  ));
  a_fill_fits :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    fill_take && !fill_done |-> fill_idx != '1);
  a_fill_free_half :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    fill_take |-> !half_full[fill_half]);
  a_replay_full_half :
  assert property (@(posedge clk) disable iff (!rst_n || flush) buf_re |-> half_full[replay_half]);
  a_named_bins_set :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    rd_req_valid[0] |-> (!rd_req[0].rd_k || bitmap_x[BIN_IDX_W'(rd_req[0].bin)])
      && (!rd_req[0].rd_km1 || bitmap_x[BIN_IDX_W'(rd_req[0].bin - 1'b1)]));
  a_named_bins_set_y :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    rd_req_valid[1] |-> (!rd_req[1].rd_k || bitmap_y[BIN_IDX_W'(rd_req[1].bin)])
      && (!rd_req[1].rd_km1 || bitmap_y[BIN_IDX_W'(rd_req[1].bin - 1'b1)]));
  a_none_is_last :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out.none |-> out.last);
`endif

endmodule
