// Event candidate buffers, seed-order emission and duplicate removal.
module lst_dedup
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG = CFG_DEFAULT,
    parameter type item_t = lst_item_t
) (
    input logic clk,
    input logic rst_n,

    input  lst_dedup_tab_t tab_shadow,
    input  ver_t           tab_shadow_version,
    input  logic           tab_force,
    output ver_t           tab_version,

    input logic  in_valid,
    input item_t in,

    // START is the header, CAND a track, END the trailer
    output logic  out_valid,
    output item_t out,

    output logic ev_emitted
);

  localparam int unsigned N = CFG.cand_count;
  localparam int unsigned IW = $clog2(N);
  localparam int unsigned CW = $clog2(N + 1);
  localparam int unsigned BUFS = DEDUP_BUFFERS;
  localparam int unsigned BW = $clog2(BUFS);
  localparam int unsigned GROUP = 16;  // popcount group of the order pipeline
  localparam int unsigned GROUPS = (N + GROUP - 1) / GROUP;
  localparam int unsigned GW = $clog2(GROUP + 1);

  typedef enum logic [1:0] {
    BUF_FREE,
    BUF_COLLECT,
    BUF_FULL,  // both END markers in, waiting for emission
    BUF_EMIT
  } buf_state_e;

  typedef enum logic [2:0] {
    EM_IDLE,
    EM_HEAD,
    EM_RANK,
    EM_DRAIN,
    EM_OUT,
    EM_FLUSH,
    EM_TAIL
  } em_state_e;

  // Output order, compared as one number with engine A first
  typedef struct packed {
    logic           engine;
    cnt_t           seed;
    lst_pkg::item_t item;    // the type parameter item_t hides the package's
  } key_t;

  // Fields compared across the buffer, kept in flops
  typedef struct packed {
    key_t             key;
    logic [CHI_W-1:0] chi2;
  } entry_t;

  // Fields read one candidate at a time, kept in RAM
  typedef struct packed {
    logic [ROAD_W-1:0]    road;
    bin_t                 ka;
    bin_t                 kb;
    bin_t                 kc;
    lst_par_t             par;
    logic [LAYERS-1:0]    mask;
    hit_id_t [LAYERS-1:0] id;
  } payload_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);
  localparam int unsigned PAY_W = $bits(payload_t);

  function automatic logic [BW-1:0] next_buffer(input logic [BW-1:0] b);
    return (b == BW'(BUFS - 1)) ? '0 : b + 1'b1;
  endfunction

  // INPUT REGISTER
  logic  in_q_valid;
  item_t in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_q_valid <= 1'b0;
    end else begin
      in_q_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    in_q <= in;
  end

  // TABLE
  lst_dedup_tab_t tab;
  logic           start_in;

  assign start_in = in_q_valid && (in_q.kind == ITEM_START);

  lst_tab_reg #(
      .T(lst_dedup_tab_t)
  ) u_tab (
      .clk           (clk),
      .rst_n         (rst_n),
      .shadow        (tab_shadow),
      .shadow_version(tab_shadow_version),
      .boundary      (start_in),
      .event_version (in_q.mark.ctx.version),
      .force_load    (tab_force),
      .active        (tab),
      .version       (tab_version)
  );

  // BUFFER STATE
  buf_state_e                               buf_state     [BUFS];
  logic       [  CW-1:0]                    count_a       [BUFS];
  logic       [  CW-1:0]                    count_b       [BUFS];
  logic       [     1:0]                    ends          [BUFS];
  logic                                     trunc         [BUFS];
  logic       [     1:0]                    trunc_seen    [BUFS];
  cnt_t       [     1:0]                    trunc_prefix  [BUFS];
  lst_mark_t                                mark          [BUFS];
  logic       [     2:0]                    dup_n         [BUFS];
  ver_t                                     dup_version   [BUFS];
  logic       [BUFS-1:0]                    latch_pending;
  logic       [  BW-1:0]                    col_sel;
  logic       [  BW-1:0]                    em_sel;

  // Views of every buffer, and of the collecting and the emitting one
  logic       [BUFS-1:0][    N-1:0]         valid;
  entry_t     [BUFS-1:0][    N-1:0]         entry;
  logic       [BUFS-1:0][    N-1:0][IW-1:0] rank;
  logic       [BUFS-1:0][    N-1:0][IW-1:0] pos;
  logic       [BUFS-1:0][PAY_W-1:0]         rd_payload;
  logic       [   N-1:0]                    col_valid;
  entry_t     [   N-1:0]                    col_entry;
  logic       [   N-1:0]                    em_valid;
  entry_t     [   N-1:0]                    em_entry;
  logic       [   N-1:0][   IW-1:0]         em_rank;
  logic       [   N-1:0][   IW-1:0]         em_pos;

  assign col_valid = valid[col_sel];
  assign col_entry = entry[col_sel];
  assign em_valid  = valid[em_sel];
  assign em_entry  = entry[em_sel];
  assign em_rank   = rank[em_sel];
  assign em_pos    = pos[em_sel];

  // COLLECTION
  logic              col_start;
  logic              col_cand;
  logic              col_end;
  logic              room;
  logic              store;
  logic     [IW-1:0] store_slot;
  logic              in_engine;
  cnt_t              in_seed;
  key_t              in_key;
  logic              other_end;
  entry_t            in_entry;
  payload_t          in_payload;
  cnt_t              end_prefix;
  logic              drop_lowest;

  assign in_engine = in_q.cand.engine;
  assign in_seed = in_q.cand.seed_idx;
  assign in_key = '{engine: in_engine, seed: in_seed, item: in_q.cand.item};
  assign col_start = start_in && (buf_state[col_sel] == BUF_FREE);
  assign col_cand = in_q_valid && (in_q.kind == ITEM_CAND) && (buf_state[col_sel] == BUF_COLLECT);
  assign col_end = in_q_valid && (in_q.kind == ITEM_END) && (buf_state[col_sel] == BUF_COLLECT);
  assign room = (count_a[col_sel] + count_b[col_sel]) < CW'(N);
  assign store = col_cand && room;
  assign store_slot = in_engine ? IW'(CW'(N - 1) - count_b[col_sel]) : IW'(count_a[col_sel]);
  assign other_end = ends[col_sel][!in_engine];
  assign end_prefix = (trunc_seen[col_sel][in_engine]
      && (trunc_prefix[col_sel][in_engine] < in_q.mark.prefix[in_engine])) ?
      trunc_prefix[col_sel][in_engine] : in_q.mark.prefix[in_engine];
  // Seed hits arrive out of order, so the prefix ends at the lowest dropped one
  assign drop_lowest = !trunc_seen[col_sel][in_engine]
      || (in_seed < trunc_prefix[col_sel][in_engine]);

  assign in_entry.key = in_key;
  assign in_entry.chi2 = in_q.cand.chi2;

  assign in_payload.road = in_q.cand.road;
  assign in_payload.ka = in_q.cand.ka;
  assign in_payload.kb = in_q.cand.kb;
  assign in_payload.kc = in_q.cand.kc;
  assign in_payload.par = in_q.cand.par;
  assign in_payload.mask = in_q.cand.mask;
  assign in_payload.id = in_q.cand.id;

  // ORDER OF AN ARRIVAL
  // Output order is the key (engine, seed index, item number). Rank is
  // chi-square, then output order. Stage 1 compares the arrival with every
  // stored entry, stage 2 counts the entries before it in groups, and the
  // buffer adds the sum in stage 3. A buffer is full one cycle after its
  // last store at the earliest and the header takes one more, so the order
  // is settled before the first step reads it. A stored entry with the
  // arrival's own key counts as ahead of it, which keeps positions distinct
  // should a key ever repeat.
  logic [     N-1:0]         pos_ahead;
  logic [     N-1:0]         rank_ahead;
  logic                      pc1_valid;
  logic [    BW-1:0]         pc1_buf;
  logic [    IW-1:0]         pc1_slot;
  logic [     N-1:0]         pc1_seen;
  logic [     N-1:0]         pc1_pos;
  logic [     N-1:0]         pc1_rank;
  logic                      pc2_valid;
  logic [    BW-1:0]         pc2_buf;
  logic [    IW-1:0]         pc2_slot;
  logic [GROUPS-1:0][GW-1:0] pos_part;
  logic [GROUPS-1:0][GW-1:0] rank_part;
  logic [GROUPS-1:0][GW-1:0] pc2_pos_part;
  logic [GROUPS-1:0][GW-1:0] pc2_rank_part;
  logic [    CW-1:0]         pos_total;
  logic [    CW-1:0]         rank_total;
  logic [  BUFS-1:0]         settling;

  always_comb begin
    for (int j = 0; j < N; j++) begin
      pos_ahead[j] = col_valid[j] && (col_entry[j].key <= in_key);
      rank_ahead[j] = col_valid[j] && ((col_entry[j].chi2 < in_q.cand.chi2)
          || ((col_entry[j].chi2 == in_q.cand.chi2) && pos_ahead[j]));
    end
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      pos_part[g]  = '0;
      rank_part[g] = '0;
      for (int i = 0; i < GROUP; i++) begin
        if (g * GROUP + i < N) begin
          pos_part[g]  = pos_part[g] + GW'(pc1_pos[g*GROUP+i]);
          rank_part[g] = rank_part[g] + GW'(pc1_rank[g*GROUP+i]);
        end
      end
    end
    pos_total  = '0;
    rank_total = '0;
    for (int g = 0; g < GROUPS; g++) begin
      pos_total  = pos_total + CW'(pc2_pos_part[g]);
      rank_total = rank_total + CW'(pc2_rank_part[g]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc1_valid <= 1'b0;
      pc2_valid <= 1'b0;
    end else begin
      pc1_valid <= store;
      pc2_valid <= pc1_valid;
    end
  end

  always_ff @(posedge clk) begin
    pc1_buf       <= col_sel;
    pc1_slot      <= store_slot;
    pc1_seen      <= col_valid;
    pc1_pos       <= pos_ahead;
    pc1_rank      <= rank_ahead;
    pc2_buf       <= pc1_buf;
    pc2_slot      <= pc1_slot;
    pc2_pos_part  <= pos_part;
    pc2_rank_part <= rank_part;
  end

  always_comb begin
    for (int b = 0; b < BUFS; b++) begin
      settling[b] = (pc1_valid && (pc1_buf == BW'(b))) || (pc2_valid && (pc2_buf == BW'(b)));
    end
  end

  // EMISSION CONTROL
  em_state_e          em_state;
  logic      [CW-1:0] em_count;
  logic      [CW-1:0] step;
  logic      [ N-1:0] eligible;
  logic      [ N-1:0] kept;
  logic               survive_busy;
  logic               em_head;
  logic               em_tail;
  logic               em_begin;
  logic               em_out;
  logic               step_live;  // step names a stored candidate
  logic               pass_done;
  cnt_t      [   1:0] em_prefix;
  lst_mark_t          em_mark;
  logic               o1_valid;

  assign em_count = count_a[em_sel] + count_b[em_sel];
  assign em_head = (em_state == EM_HEAD);
  assign em_tail = (em_state == EM_TAIL);
  assign em_out = (em_state == EM_OUT);
  assign step_live = step < em_count;
  assign pass_done = (step + CW'(1)) >= em_count;
  assign em_prefix = mark[em_sel].prefix;
  assign em_begin = (em_state == EM_IDLE) && (buf_state[em_sel] == BUF_FULL);

  always_comb begin
    em_mark                  = mark[em_sel];
    em_mark.cands            = cnt_t'(em_count);
    em_mark.tracks           = '0;
    em_mark.flags.cand_trunc = mark[em_sel].flags.cand_trunc || trunc[em_sel];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_state <= EM_IDLE;
      step     <= '0;
    end else begin
      unique case (em_state)
        EM_IDLE: begin
          if (em_begin) em_state <= EM_HEAD;
        end
        // An empty event still spends one cycle in each pass, so that
        // the trailer follows the header after 2n + 5 cycles for every n.
        EM_HEAD: begin
          step <= '0;
          if (CFG.dedup_en) em_state <= EM_RANK;
          else em_state <= EM_OUT;
        end
        EM_RANK: begin
          step <= step + 1'b1;
          if (pass_done) em_state <= EM_DRAIN;
        end
        EM_DRAIN: begin
          step <= '0;
          if (!survive_busy) em_state <= EM_OUT;
        end
        EM_OUT: begin
          step <= step + 1'b1;
          if (pass_done) em_state <= EM_FLUSH;
        end
        EM_FLUSH: begin
          if (!o1_valid) em_state <= EM_TAIL;
        end
        EM_TAIL: begin
          em_state <= EM_IDLE;
        end
        default: em_state <= EM_IDLE;
      endcase
    end
  end

  // PREFIX FILTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible <= '0;
    end else if (em_head) begin
      for (int j = 0; j < N; j++) begin
        eligible[j] <= em_valid[j] && (em_entry[j].key.seed < em_prefix[em_entry[j].key.engine]);
      end
    end
  end

  // BUFFER BOOKKEEPING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BUFS; b++) begin
        buf_state[b]    <= BUF_FREE;
        count_a[b]      <= '0;
        count_b[b]      <= '0;
        ends[b]         <= '0;
        trunc[b]        <= 1'b0;
        trunc_seen[b]   <= '0;
        trunc_prefix[b] <= '0;
        mark[b]         <= '0;
        dup_n[b]        <= '0;
        dup_version[b]  <= '0;
      end
      latch_pending <= '0;
      col_sel       <= '0;
      em_sel        <= '0;
    end else begin
      latch_pending <= '0;

      // A new event claims the free buffer and latches its table
      if (col_start) begin
        buf_state[col_sel]     <= BUF_COLLECT;
        count_a[col_sel]       <= '0;
        count_b[col_sel]       <= '0;
        ends[col_sel]          <= '0;
        trunc[col_sel]         <= 1'b0;
        trunc_seen[col_sel]    <= '0;
        mark[col_sel]          <= '0;
        mark[col_sel].ctx      <= in_q.mark.ctx;
        latch_pending[col_sel] <= 1'b1;
      end

      for (int b = 0; b < BUFS; b++) begin
        if (latch_pending[b]) begin
          dup_n[b]       <= tab.dup_n;
          dup_version[b] <= tab_version;
        end
      end

      if (store) begin
        if (in_engine) count_b[col_sel] <= count_b[col_sel] + 1'b1;
        else count_a[col_sel] <= count_a[col_sel] + 1'b1;
      end

      // No room: the engine's prefix ends at this seed hit
      if (col_cand && !room) begin
        trunc[col_sel] <= 1'b1;
        trunc_seen[col_sel][in_engine] <= 1'b1;
        if (drop_lowest) trunc_prefix[col_sel][in_engine] <= in_seed;
      end

      if (col_end) begin
        ends[col_sel][in_engine] <= 1'b1;
        mark[col_sel].prefix[in_engine] <= end_prefix;
        mark[col_sel].seeds[in_engine] <= in_q.mark.seeds[in_engine];
        mark[col_sel].halts[in_engine] <= in_q.mark.halts[in_engine];
        mark[col_sel].noroad[in_engine] <= in_q.mark.noroad[in_engine];
        mark[col_sel].loop_cycles[in_engine] <= in_q.mark.loop_cycles[in_engine];
        mark[col_sel].flags.cut <= mark[col_sel].flags.cut || in_q.mark.flags.cut;
        mark[col_sel].flags.cand_trunc          <= mark[col_sel].flags.cand_trunc
            || in_q.mark.flags.cand_trunc;
        mark[col_sel].flags.item_trunc          <= mark[col_sel].flags.item_trunc
            || in_q.mark.flags.item_trunc;
        if (other_end) begin
          buf_state[col_sel] <= BUF_FULL;
          col_sel            <= next_buffer(col_sel);
        end
      end

      if (em_begin) buf_state[em_sel] <= BUF_EMIT;
      if (em_tail) begin
        buf_state[em_sel] <= BUF_FREE;
        em_sel            <= next_buffer(em_sel);
      end
    end
  end

  // EVENT BUFFERS
  // The survivor pass and the output pass read the emitting buffer's RAM in
  // turn, never in the same cycle.
  logic              rd_en;
  logic     [IW-1:0] rd_slot;
  logic              survive_rd_en;
  logic     [IW-1:0] survive_rd_slot;
  logic              o1_rd_en;
  logic     [IW-1:0] o1_rd_slot;
  payload_t          rd_data;

  assign rd_en   = survive_rd_en || o1_rd_en;
  assign rd_slot = survive_rd_en ? survive_rd_slot : o1_rd_slot;

  for (genvar b = 0; b < BUFS; b++) begin : g_buf
    lst_dedup_buffer #(
        .CFG    (CFG),
        .ENTRY_W(ENTRY_W),
        .PAY_W  (PAY_W),
        .RANKED (CFG.dedup_en)
    ) u_buffer (
        .clk          (clk),
        .rst_n        (rst_n),
        .clear        (col_start && (col_sel == BW'(b))),
        .store        (store && (col_sel == BW'(b))),
        .store_slot   (store_slot),
        .store_entry  (in_entry),
        .store_payload(in_payload),
        .bump_valid   (pc1_valid && (pc1_buf == BW'(b))),
        .rank_bump    (pc1_seen & ~pc1_rank),
        .pos_bump     (pc1_seen & ~pc1_pos),
        .settle_valid (pc2_valid && (pc2_buf == BW'(b))),
        .settle_slot  (pc2_slot),
        .rank_before  (IW'(rank_total)),
        .pos_before   (IW'(pos_total)),
        .rd_en        (rd_en && (em_sel == BW'(b))),
        .rd_slot      (rd_slot),
        .rd_payload   (rd_payload[b]),
        .valid        (valid[b]),
        .entry        (entry[b]),
        .rank         (rank[b]),
        .pos          (pos[b])
    );
  end

  assign rd_data = payload_t'(rd_payload[em_sel]);

  // SURVIVAL
  if (CFG.dedup_en) begin : g_dedup
    lst_dedup_survive #(
        .CFG(CFG)
    ) u_survive (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (em_head),
        .step_valid((em_state == EM_RANK) && step_live),
        .step      (IW'(step)),
        .valid     (em_valid),
        .eligible  (eligible),
        .rank      (em_rank),
        .threshold (dup_n[em_sel]),
        .rd_en     (survive_rd_en),
        .rd_slot   (survive_rd_slot),
        .rd_mask   (rd_data.mask),
        .rd_id     (rd_data.id),
        .kept      (kept),
        .busy      (survive_busy)
    );
  end else begin : g_keep_all
    // No removal in this build, so thresholds and ranks are not read
    logic [BUFS-1:0] unused_dup;
    logic            unused_rank;

    for (genvar b = 0; b < BUFS; b++) begin : g_unused
      assign unused_dup[b] = ^dup_n[b];
    end

    assign unused_rank     = ^{em_rank, rank_total};
    assign survive_busy    = 1'b0;
    assign survive_rd_en   = 1'b0;
    assign survive_rd_slot = '0;
    assign kept            = eligible;
  end

  // OUTPUT ORDER
  // Stage 1 finds the entry at output position step, stage 2 reads its
  // payload and hits from RAM and its fields from flops, stage 3 registers
  // the item.
  logic           o1_kept_read;
  logic   [N-1:0] o1_hit;
  logic           o2_valid;
  logic           o2_kept;
  entry_t         o2_entry;
  entry_t         o1_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o1_valid <= 1'b0;
      o2_valid <= 1'b0;
    end else begin
      o1_valid <= em_out && step_live;
      o2_valid <= o1_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < N; j++) o1_hit[j] <= em_valid[j] && (em_pos[j] == IW'(step));
  end

  always_comb begin
    o1_rd_slot   = '0;
    o1_entry     = '0;
    o1_kept_read = 1'b0;
    for (int j = 0; j < N; j++) begin
      if (o1_hit[j]) begin
        o1_rd_slot   = o1_rd_slot | IW'(j);
        o1_entry     = o1_entry | em_entry[j];
        o1_kept_read = o1_kept_read | kept[j];
      end
    end
  end

  assign o1_rd_en = o1_valid;

  always_ff @(posedge clk) begin
    o2_kept  <= o1_kept_read;
    o2_entry <= o1_entry;
  end

  // OUTPUT REGISTER
  item_t out_next;

  always_comb begin
    out_next               = '0;
    out_next.kind          = ITEM_CAND;
    out_next.cand.engine   = o2_entry.key.engine;
    out_next.cand.seed_idx = o2_entry.key.seed;
    out_next.cand.item     = o2_entry.key.item;
    out_next.cand.road     = rd_data.road;
    out_next.cand.ka       = rd_data.ka;
    out_next.cand.kb       = rd_data.kb;
    out_next.cand.kc       = rd_data.kc;
    out_next.cand.par      = rd_data.par;
    out_next.cand.chi2     = o2_entry.chi2;
    out_next.cand.mask     = rd_data.mask;
    out_next.cand.id       = rd_data.id;
    if (em_head || em_tail) begin
      out_next      = '0;
      out_next.kind = em_head ? ITEM_START : ITEM_END;
      out_next.mark = em_mark;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      ev_emitted <= 1'b0;
    end else begin
      out_valid  <= em_head || em_tail || (o2_valid && o2_kept);
      ev_emitted <= em_tail;
    end
  end

  always_ff @(posedge clk) begin
    out <= out_next;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_in |-> buf_state[col_sel] == BUF_FREE || buf_state[col_sel] == BUF_COLLECT);
  a_items_in_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_q_valid && in_q.kind != ITEM_START |-> buf_state[col_sel] == BUF_COLLECT);
  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n) col_end |-> !ends[col_sel][in_engine]);
  a_same_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_in && buf_state[col_sel] == BUF_COLLECT |-> in_q.mark.ctx.tag == mark[col_sel].ctx.tag);
  a_count_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
    count_a[col_sel] + count_b[col_sel] <= CW'(N));
  a_version_latched :
  assert property (@(posedge clk) disable iff (!rst_n)
    em_head |-> dup_version[em_sel] == mark[em_sel].ctx.version);
  a_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    em_state inside {EM_RANK, EM_OUT} |-> !settling[em_sel]);
  a_position_unique :
  assert property (@(posedge clk) disable iff (!rst_n) o1_valid |-> $onehot(o1_hit));
  a_one_item :
  assert property (@(posedge clk) disable iff (!rst_n)
    (em_head || em_tail) |-> !(o2_valid && o2_kept));
  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(survive_rd_en && o1_rd_en));

  // Keys are unique in an event, because a lane numbers each item of its
  // seed hit once and the engines differ. Equal keys would still get
  // distinct positions, by arrival.
  logic [N-1:0] key_taken;

  always_comb begin
    for (int j = 0; j < N; j++) key_taken[j] = col_valid[j] && (col_entry[j].key == in_key);
  end

  a_key_unique :
  assert property (@(posedge clk) disable iff (!rst_n) store |-> key_taken == '0);

  // Every stored candidate, kept or not, is stepped in ascending key order
  logic order_seen;
  key_t order_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_seen <= 1'b0;
    end else if (em_head) begin
      order_seen <= 1'b0;
    end else if (o2_valid) begin
      order_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (o2_valid) order_last <= o2_entry.key;
  end

  a_key_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    o2_valid && order_seen |-> o2_entry.key > order_last);

  // OUTPUT FRAMING
  // Each event leaves as START, its candidates and END, with no more
  // candidates than reached the buffer and END carrying START's tag
  logic out_open;
  cnt_t out_cands;
  tag_t out_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_open  <= 1'b0;
      out_cands <= '0;
      out_tag   <= '0;
    end else if (out_valid) begin
      unique case (out.kind)
        ITEM_START: begin
          out_open  <= 1'b1;
          out_cands <= '0;
          out_tag   <= out.mark.ctx.tag;
        end
        ITEM_END: out_open <= 1'b0;
        default:  out_cands <= out_cands + 1'b1;
      endcase
    end
  end

  a_out_framed :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> (out.kind == ITEM_START) != out_open);
  a_out_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out.kind == ITEM_END |-> out_cands <= out.mark.cands && out.mark.ctx.tag == out_tag);
  a_emitted_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_emitted == (out_valid && out.kind == ITEM_END));
`endif

endmodule
