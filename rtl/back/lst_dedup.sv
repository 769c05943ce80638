// Event candidate buffer, output ordering and duplicate removal.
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
  localparam int unsigned RAM_W = 64;
  localparam int unsigned PAY_W = ROAD_W + 3 * BIN_W + $bits(lst_par_t);
  localparam int unsigned RAMS = (PAY_W + RAM_W - 1) / RAM_W;
  localparam int unsigned GROUP = 16;  // popcount group of the rank pipeline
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

  // Fields compared in one cycle, kept in flops
  typedef struct packed {
    logic                 engine;
    cnt_t                 seed;
    logic [CHI_W-1:0]     chi2;
    logic [LAYERS-1:0]    mask;
    hit_id_t [LAYERS-1:0] id;
  } entry_t;

  // Fields read only for output, kept in RAM
  typedef struct packed {
    logic [ROAD_W-1:0] road;
    bin_t              ka;
    bin_t              kb;
    bin_t              kc;
    lst_par_t          par;
  } payload_t;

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
  buf_state_e                 buf_state     [2];
  logic       [CW-1:0]        count_a       [2];
  logic       [CW-1:0]        count_b       [2];
  logic       [   1:0]        ends          [2];
  logic                       trunc         [2];
  logic       [   1:0]        trunc_seen    [2];
  cnt_t       [   1:0]        trunc_prefix  [2];
  lst_mark_t                  mark          [2];
  logic       [   2:0]        dup_n         [2];
  ver_t                       dup_version   [2];
  logic       [   1:0]        latch_pending;
  logic                       col_sel;
  logic                       em_sel;

  // Entry flops of both buffers, and the view of the emitting one
  entry_t     [   1:0][N-1:0] entry;
  logic       [   1:0][N-1:0] valid;
  entry_t     [ N-1:0]        em_entry;
  logic       [ N-1:0]        em_valid;

  assign em_entry = entry[em_sel];
  assign em_valid = valid[em_sel];

  // COLLECTION
  logic              col_start;
  logic              col_cand;
  logic              col_end;
  logic              room;
  logic              store;
  logic     [IW-1:0] store_slot;
  logic              in_engine;
  cnt_t              in_seed;
  logic              other_end;
  entry_t            in_entry;
  payload_t          in_payload;
  cnt_t              end_prefix;

  assign in_engine = in_q.cand.engine;
  assign in_seed = in_q.cand.seed_idx;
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

  assign in_entry.engine = in_engine;
  assign in_entry.seed = in_seed;
  assign in_entry.chi2 = in_q.cand.chi2;
  assign in_entry.mask = in_q.cand.mask;
  assign in_entry.id = in_q.cand.id;

  assign in_payload.road = in_q.cand.road;
  assign in_payload.ka = in_q.cand.ka;
  assign in_payload.kb = in_q.cand.kb;
  assign in_payload.kc = in_q.cand.kc;
  assign in_payload.par = in_q.cand.par;

  // EMISSION CONTROL
  em_state_e          em_state;
  logic      [CW-1:0] em_count;
  logic      [CW-1:0] step;
  logic      [ N-1:0] eligible;
  logic      [ N-1:0] kept;
  logic               rank_busy;
  logic               survive_busy;
  logic               out_busy;
  logic               em_head;
  logic               em_tail;
  cnt_t      [   1:0] em_prefix;
  lst_mark_t          em_mark;

  assign em_count  = count_a[em_sel] + count_b[em_sel];
  assign em_head   = (em_state == EM_HEAD);
  assign em_tail   = (em_state == EM_TAIL);
  assign em_prefix = mark[em_sel].prefix;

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
          if (buf_state[em_sel] == BUF_FULL && !rank_busy) em_state <= EM_HEAD;
        end
        EM_HEAD: begin
          step <= '0;
          if (em_count == '0) em_state <= EM_TAIL;
          else if (CFG.dedup_en) em_state <= EM_RANK;
          else em_state <= EM_OUT;
        end
        EM_RANK: begin
          step <= step + 1'b1;
          if (step == em_count - 1'b1) em_state <= EM_DRAIN;
        end
        EM_DRAIN: begin
          step <= '0;
          if (!survive_busy) em_state <= EM_OUT;
        end
        EM_OUT: begin
          step <= step + 1'b1;
          if (step == em_count - 1'b1) em_state <= EM_FLUSH;
        end
        EM_FLUSH: begin
          if (!out_busy) em_state <= EM_TAIL;
        end
        EM_TAIL: begin
          em_state <= EM_IDLE;
        end
        default: em_state <= EM_IDLE;
      endcase
    end
  end

  // PREFIX FILTER
  always_ff @(posedge clk) begin
    if (em_head) begin
      for (int j = 0; j < N; j++) begin
        eligible[j] <= em_valid[j] && (em_entry[j].seed < em_prefix[em_entry[j].engine]);
      end
    end
  end

  // BUFFER BOOKKEEPING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < 2; b++) begin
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
      valid         <= '0;
      latch_pending <= '0;
      col_sel       <= 1'b0;
      em_sel        <= 1'b0;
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

      for (int b = 0; b < 2; b++) begin
        if (latch_pending[b]) begin
          dup_n[b]       <= tab.dup_n;
          dup_version[b] <= tab_version;
        end
      end

      for (int b = 0; b < 2; b++) begin
        for (int j = 0; j < N; j++) begin
          if (col_start && (col_sel == 1'(b))) valid[b][j] <= 1'b0;
          if (store && (col_sel == 1'(b)) && (store_slot == IW'(j))) valid[b][j] <= 1'b1;
        end
      end

      if (store) begin
        if (in_engine) count_b[col_sel] <= count_b[col_sel] + 1'b1;
        else count_a[col_sel] <= count_a[col_sel] + 1'b1;
      end

      // No room: the engine's prefix ends at this seed hit. Seed order makes
      // the first drop of an engine its lowest.
      if (col_cand && !room) begin
        trunc[col_sel] <= 1'b1;
        trunc_seen[col_sel][in_engine] <= 1'b1;
        if (!trunc_seen[col_sel][in_engine]) trunc_prefix[col_sel][in_engine] <= in_seed;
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
        if (other_end) begin
          buf_state[col_sel] <= BUF_FULL;
          col_sel            <= !col_sel;
        end
      end

      if (em_state == EM_IDLE && buf_state[em_sel] == BUF_FULL && !rank_busy) begin
        buf_state[em_sel] <= BUF_EMIT;
      end
      if (em_tail) begin
        buf_state[em_sel] <= BUF_FREE;
        em_sel            <= !em_sel;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      for (int j = 0; j < N; j++) begin
        if (store && (col_sel == 1'(b)) && (store_slot == IW'(j))) entry[b][j] <= in_entry;
      end
    end
  end

  // PAYLOAD RAMS
  // The collecting buffer writes and the emitting one reads, never the same.
  logic [IW-1:0]                 rd_slot;
  logic                          rd_en;
  logic [   1:0][RAMS*RAM_W-1:0] ram_rdata;

  for (genvar b = 0; b < 2; b++) begin : g_buf
    logic          ram_we;
    logic          ram_re;
    logic [IW-1:0] ram_addr;

    assign ram_we   = store && (col_sel == 1'(b));
    assign ram_re   = rd_en && (em_sel == 1'(b));
    assign ram_addr = ram_we ? store_slot : rd_slot;

    for (genvar r = 0; r < RAMS; r++) begin : g_ram
      lst_ram_sp #(
          .WIDTH(RAM_W),
          .DEPTH(N)
      ) u_ram (
          .clk  (clk),
          .en   (ram_we || ram_re),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(RAM_W'((RAMS * RAM_W)'(in_payload) >> (RAM_W * r))),
          .rdata(ram_rdata[b][RAM_W*r+:RAM_W])
      );
    end

`ifndef SYNTHESIS
    a_one_role :
    assert property (@(posedge clk) disable iff (!rst_n) !(ram_we && ram_re));
`endif
  end

  // RANK AND SURVIVAL
  if (CFG.dedup_en) begin : g_dedup
    // Each entry keeps its rank among the stored candidates, lower chi-square
    // first and output order on a tie. An arrival counts the entries ranked
    // before it over two pipelined cycles and bumps every entry ranked after.
    logic   [       1:0][ N-1:0][IW-1:0] rank;
    logic   [     N-1:0][IW-1:0]         em_rank;
    entry_t [     N-1:0]                 col_entry;
    logic   [     N-1:0]                 col_valid;
    logic   [     N-1:0]                 ahead;
    logic                                pc1_valid;
    logic                                pc1_buf;
    logic   [    IW-1:0]                 pc1_slot;
    logic   [     N-1:0]                 pc1_vec;
    logic                                pc2_valid;
    logic                                pc2_buf;
    logic   [    IW-1:0]                 pc2_slot;
    logic   [GROUPS-1:0][GW-1:0]         pc2_part;
    logic   [GROUPS-1:0][GW-1:0]         part;
    logic   [    CW-1:0]                 pc_total;

    assign col_entry = entry[col_sel];
    assign col_valid = valid[col_sel];

    always_comb begin
      for (int j = 0; j < N; j++) begin
        // a tie ranks an A arrival before every stored B entry
        ahead[j] = col_valid[j] && ((col_entry[j].chi2 < in_q.cand.chi2)
            || ((col_entry[j].chi2 == in_q.cand.chi2) && !(!in_engine && col_entry[j].engine)));
      end
    end

    always_comb begin
      for (int g = 0; g < GROUPS; g++) begin
        part[g] = '0;
        for (int i = 0; i < GROUP; i++) begin
          if (g * GROUP + i < N) part[g] = part[g] + GW'(pc1_vec[g*GROUP+i]);
        end
      end
      pc_total = '0;
      for (int g = 0; g < GROUPS; g++) begin
        pc_total = pc_total + CW'(pc2_part[g]);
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
      pc1_buf  <= col_sel;
      pc1_slot <= store_slot;
      pc1_vec  <= ahead;
      pc2_buf  <= pc1_buf;
      pc2_slot <= pc1_slot;
      pc2_part <= part;

      for (int b = 0; b < 2; b++) begin
        for (int j = 0; j < N; j++) begin
          if (store && (col_sel == 1'(b)) && (store_slot == IW'(j))) begin
            rank[b][j] <= '0;
          end else begin
            rank[b][j] <= rank[b][j]
                + IW'(store && (col_sel == 1'(b)) && valid[b][j] && !ahead[j])
                + ((pc2_valid && (pc2_buf == 1'(b)) && (pc2_slot == IW'(j))) ? IW'(pc_total) : '0);
          end
        end
      end
    end

    assign em_rank   = rank[em_sel];

    assign rank_busy = (pc1_valid && (pc1_buf == em_sel)) || (pc2_valid && (pc2_buf == em_sel));

    // SURVIVAL IN RANK ORDER
    // Stage 1 finds the entry of rank step, stage 2 marks the kept entries
    // sharing at least N hits with it, stage 3 keeps it if none is marked.
    logic                 sv1_valid;
    logic    [     N-1:0] sv1_sel;
    logic                 sv1_elig;
    logic    [LAYERS-1:0] sv1_mask;
    hit_id_t [LAYERS-1:0] sv1_id;
    logic                 sv2_valid;
    logic    [     N-1:0] sv2_sel;
    logic                 sv2_elig;
    logic    [     N-1:0] sv2_dup;
    logic    [     N-1:0] match;
    logic    [LAYERS-1:0] match_mask;
    hit_id_t [LAYERS-1:0] match_id;
    logic    [     N-1:0] dup;
    logic    [       2:0] threshold;

    assign threshold = dup_n[em_sel];

    always_comb begin
      match_mask = '0;
      match_id   = '0;
      for (int j = 0; j < N; j++) begin
        match[j] = em_valid[j] && (em_rank[j] == IW'(step));
        if (match[j]) begin
          match_mask = match_mask | em_entry[j].mask;
          match_id   = match_id | em_entry[j].id;
        end
      end
    end

    always_comb begin
      for (int j = 0; j < N; j++) begin
        logic [2:0] shared;
        shared = '0;
        for (int l = 0; l < LAYERS; l++) begin
          shared = shared
              + 3'(em_entry[j].mask[l] && sv1_mask[l] && (em_entry[j].id[l] == sv1_id[l]));
        end
        dup[j] = (threshold != '0) && (shared >= threshold);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sv1_valid <= 1'b0;
        sv2_valid <= 1'b0;
      end else begin
        sv1_valid <= (em_state == EM_RANK);
        sv2_valid <= sv1_valid;
      end
    end

    always_ff @(posedge clk) begin
      sv1_sel  <= match;
      sv1_elig <= |(match & eligible);
      sv1_mask <= match_mask;
      sv1_id   <= match_id;
      sv2_sel  <= sv1_sel;
      sv2_elig <= sv1_elig;
      sv2_dup  <= dup;

      if (em_head) begin
        kept <= '0;
      end else if (sv2_valid && sv2_elig && !(|(sv2_dup & kept))) begin
        kept <= kept | sv2_sel;
      end
    end

    assign survive_busy = sv1_valid || sv2_valid;

`ifndef SYNTHESIS
    a_rank_unique :
    assert property (@(posedge clk) disable iff (!rst_n) em_state == EM_RANK |-> $onehot(match));
`endif
  end else begin : g_keep_all
    logic unused_dup;  // no removal in this build, the threshold is not read

    assign unused_dup = ^{dup_n[0], dup_n[1]};
    assign rank_busy    = 1'b0;
    assign survive_busy = 1'b0;

    assign kept = eligible;
  end

  // OUTPUT ORDER
  // A from the bottom up, then B from the top down.
  logic              o1_valid;
  logic              o1_kept;
  logic              o1_sel;
  entry_t            o1_entry;
  payload_t          o1_payload;
  logic     [IW-1:0] out_slot;

  assign rd_en = (em_state == EM_OUT);
  assign out_slot = (step < count_a[em_sel]) ? IW'(step) :
      IW'(CW'(N - 1) - (step - count_a[em_sel]));
  assign rd_slot = out_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o1_valid <= 1'b0;
    end else begin
      o1_valid <= rd_en;
    end
  end

  always_ff @(posedge clk) begin
    o1_kept  <= kept[out_slot];
    o1_entry <= em_entry[out_slot];
    o1_sel   <= em_sel;
  end

  assign o1_payload = payload_t'(ram_rdata[o1_sel][PAY_W-1:0]);
  assign out_busy   = o1_valid;

  // OUTPUT REGISTER
  item_t out_next;

  always_comb begin
    out_next               = '0;
    out_next.kind          = ITEM_CAND;
    out_next.cand.engine   = o1_entry.engine;
    out_next.cand.seed_idx = o1_entry.seed;
    out_next.cand.road     = o1_payload.road;
    out_next.cand.ka       = o1_payload.ka;
    out_next.cand.kb       = o1_payload.kb;
    out_next.cand.kc       = o1_payload.kc;
    out_next.cand.par      = o1_payload.par;
    out_next.cand.chi2     = o1_entry.chi2;
    out_next.cand.mask     = o1_entry.mask;
    out_next.cand.id       = o1_entry.id;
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
      out_valid  <= em_head || em_tail || (o1_valid && o1_kept);
      ev_emitted <= em_tail;
    end
  end

  always_ff @(posedge clk) begin
    out <= out_next;
  end

  logic unused_ram;  // pad bits of the last payload RAM

  assign unused_ram = ^{ram_rdata[0][RAMS*RAM_W-1:PAY_W], ram_rdata[1][RAMS*RAM_W-1:PAY_W]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_in |-> buf_state[col_sel] == BUF_FREE || buf_state[col_sel] == BUF_COLLECT);
  a_items_in_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_q_valid && in_q.kind != ITEM_START |-> buf_state[col_sel] == BUF_COLLECT);
  a_seed_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_cand && !room && trunc_seen[col_sel][in_engine]
    |-> in_seed >= trunc_prefix[col_sel][in_engine]);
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
  a_emitted_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_emitted |-> out_valid && out.kind == ITEM_END);
`endif

endmodule
