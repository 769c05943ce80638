// Proof harness of lst_dedup on a free stream of framed events.
module lst_dedup_fv
  import lst_pkg::*;
#(
    parameter bit DEDUP_EN = 1'b1,
    parameter bit ORDER = 1'b0,  // prove the output order as well
    parameter int unsigned CANDS = CFG_FORMAL.cand_count
) (
    input logic           clk,
    input lst_dedup_tab_t tab_shadow,
    input ver_t           tab_shadow_version,
    input logic           tab_force,
    input logic           in_valid,
    input lst_item_t      in
);

  function automatic lst_cfg_t formal_cfg(input bit dedup_en);
    lst_cfg_t cfg;
    cfg = CFG_FORMAL;
    cfg.dedup_en = dedup_en;
    cfg.cand_count = CANDS;
    return cfg;
  endfunction

  localparam lst_cfg_t CFG = formal_cfg(DEDUP_EN);
  localparam int unsigned N = CFG.cand_count;
  localparam int unsigned CW = $clog2(N + 1);
  localparam int unsigned OWED_W = $clog2(DEDUP_BUFFERS + 1) + 1;
  localparam int unsigned AGE_W = $clog2(2 * N + 8) + 1;  // holds 2N + 5 and more

  // RESET
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;

  assign rst_n = !init_q;

  // DUPLICATE REMOVAL
  logic      out_valid;
  lst_item_t out;
  logic      ev_emitted;
  ver_t      tab_version;

  lst_dedup #(
      .CFG   (CFG),
      .item_t(lst_item_t)
  ) u_dedup (
      .clk               (clk),
      .rst_n             (rst_n),
      .tab_shadow        (tab_shadow),
      .tab_shadow_version(tab_shadow_version),
      .tab_force         (tab_force),
      .tab_version       (tab_version),
      .in_valid          (in_valid),
      .in                (in),
      .out_valid         (out_valid),
      .out               (out),
      .ev_emitted        (ev_emitted)
  );

  // INPUT STREAM
  // Each engine sends START, its candidates and END. Events do not overlap,
  // because the sequencer starts an event only after both engines have
  // finished the previous one and the fitter's latency is fixed. An event
  // starts only after the event three back has been emitted.
  lst_dedup_emit_check #(
      .CFG   (CFG),
      .item_t(lst_item_t),
      .AGE_W (AGE_W)
  ) u_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in        (in),
      .out_valid (out_valid),
      .out       (out),
      .ev_emitted(ev_emitted)
  );

  always_comb begin
    if (!rst_n) begin
      assume (!in_valid);
    end else if (in_valid) begin
      assume (u_check.in_start || u_check.in_cand || u_check.in_end);
      if (u_check.in_start) assume (u_check.start_ok);
      if (u_check.in_cand || u_check.in_end) assume (u_check.item_ok);
    end
  end

  // INVARIANTS
  // They tie the checker's slots and ages to the buffer states and the
  // emission steps of lst_dedup, so that k-induction closes. Slots and
  // buffers are taken in the same order. The input register makes the
  // design one cycle behind the checker on the input side, and the output
  // register one cycle ahead of it on the output side.
  localparam logic [1:0] BUF_FREE = 2'd0;  // buf_state_e of lst_dedup
  localparam logic [1:0] BUF_COLLECT = 2'd1;
  localparam logic [1:0] BUF_FULL = 2'd2;
  localparam logic [1:0] BUF_EMIT = 2'd3;
  localparam logic [2:0] EM_IDLE = 3'd0;  // em_state_e of lst_dedup
  localparam logic [2:0] EM_HEAD = 3'd1;
  localparam logic [2:0] EM_RANK = 3'd2;
  localparam logic [2:0] EM_DRAIN = 3'd3;
  localparam logic [2:0] EM_OUT = 3'd4;
  localparam logic [2:0] EM_FLUSH = 3'd5;
  localparam logic [2:0] EM_TAIL = 3'd6;
  localparam int unsigned BUFS = DEDUP_BUFFERS;
  localparam int unsigned PW = $clog2(BUFS);

  typedef logic [AGE_W-1:0] age_t;

  logic [BUFS-1:0][   1:0] buf_state;
  logic [BUFS-1:0][CW-1:0] held;  // candidates in each buffer
  logic [  PW-1:0]         col;
  logic [  PW-1:0]         em;
  logic [     2:0]         em_state;
  logic [  CW-1:0]         step;
  logic                    pend_start;
  logic                    pend_cand;
  logic                    pend_end;
  logic                    pend_engine;
  logic                    closing;  // the pending END closes the event
  logic                    busy;  // past the header step, before the trailer
  logic [  CW-1:0]         n;
  age_t                    age;  // cycles since the header, 0 in its cycle
  age_t                    out_at;  // age of the first output step
  logic                    all_held;
  logic [  PW-1:0]         span;  // buffers from em up to col

  function automatic logic [PW-1:0] next_slot(input logic [PW-1:0] s);
    return (s == PW'(BUFS - 1)) ? '0 : s + 1'b1;
  endfunction

  always_comb begin
    for (int b = 0; b < int'(BUFS); b++) begin
      buf_state[b] = u_dedup.buf_state[b];
      held[b]      = u_dedup.count_a[b] + u_dedup.count_b[b];
    end
  end

  assign col = u_dedup.col_sel;
  assign em = u_dedup.em_sel;
  assign em_state = u_dedup.em_state;
  assign step = u_dedup.step;
  assign pend_start = u_dedup.in_q_valid && (u_dedup.in_q.kind == ITEM_START);
  assign pend_cand = u_dedup.in_q_valid && (u_dedup.in_q.kind == ITEM_CAND);
  assign pend_end = u_dedup.in_q_valid && (u_dedup.in_q.kind == ITEM_END);
  assign pend_engine = u_dedup.in_q.cand.engine;
  assign closing = pend_end && (buf_state[col] == BUF_COLLECT) && u_dedup.ends[col][!pend_engine];
  assign busy = !(em_state inside {EM_IDLE, EM_HEAD});
  assign n = u_check.em_count;
  assign age = u_check.header ? '0 : u_check.body_age;
  assign out_at = DEDUP_EN ? age_t'(n) + age_t'(2) : '0;
  assign all_held = buf_state[col] inside {BUF_FULL, BUF_EMIT};
  assign span = (col >= em) ? col - em : PW'(BUFS) + col - em;

  always_comb begin
    if (rst_n) begin
      assert ((col < PW'(BUFS)) && (em < PW'(BUFS)) && (em_state <= EM_TAIL));
      assert ((u_check.in_slot < PW'(BUFS)) && (u_check.em_slot < PW'(BUFS)));

      // buffers in order, em first
      for (int b = 0; b < int'(BUFS); b++) begin
        logic [PW-1:0] ahead;
        ahead = (PW'(b) >= em) ? PW'(b) - em : PW'(BUFS) + PW'(b) - em;
        assert (held[b] <= CW'(N));
        assert ((buf_state[b] != BUF_EMIT) || (PW'(b) == em));
        if (all_held) begin
          assert (buf_state[b] inside {BUF_FULL, BUF_EMIT});
        end else if (ahead < span) begin
          assert (buf_state[b] inside {BUF_FULL, BUF_EMIT});
        end else if (ahead > span) begin
          assert (buf_state[b] == BUF_FREE);
        end
        assert ((ahead == '0) || (buf_state[b] != BUF_EMIT));
      end
      assert (!all_held || (col == em));

      // input side
      assert (u_check.in_slot == (closing ? next_slot(col) : col));
      assert (!(pend_cand || pend_end) || (buf_state[col] == BUF_COLLECT));
      assert (!pend_start || (buf_state[col] inside {BUF_FREE, BUF_COLLECT}));
      assert (!all_held || (!u_check.open && !u_dedup.in_q_valid));
      if (buf_state[col] == BUF_FREE) begin
        assert (u_check.open == pend_start);
        assert (!u_check.open || ((u_check.stored == '0) && (u_check.ended == '0)));
      end
      if ((buf_state[col] == BUF_COLLECT) && !closing) begin
        assert (u_check.open);
        assert (u_check.ended == (u_dedup.ends[col] | ((pend_end ? 2'b01 : 2'b00) << pend_engine)));
        assert (u_check.stored == held[col] + CW'(pend_cand && (held[col] < CW'(N))));
      end
      assert (!u_check.open || ((u_check.started != '0)
          && ((u_check.ended & ~u_check.started) == '0)));
      assert (!closing || !u_check.open);
      assert (u_check.owed == OWED_W'(buf_state[0] != BUF_FREE) + OWED_W'(buf_state[1] != BUF_FREE)
          + OWED_W'(buf_state[2] != BUF_FREE) + OWED_W'(pend_start && (buf_state[col] == BUF_FREE))
          + OWED_W'(ev_emitted));
      for (int s = 0; s < int'(BUFS); s++) begin
        assert (u_check.closed[s] == ((buf_state[s] inside {BUF_FULL, BUF_EMIT})
            || (closing && (PW'(s) == col)) || (u_check.trailer && (PW'(s) == u_check.em_slot))));
        if ((buf_state[s] inside {BUF_FULL, BUF_EMIT}) || (closing && (PW'(s) == col))) begin
          assert (u_check.count[s] == held[s]);
        end
        assert (!(closing && (PW'(s) == col)) || (u_check.close_age[s] == age_t'(1)));
        assert ((buf_state[s] != BUF_FULL) || (u_check.close_age[s] >= age_t'(2)));
        assert (!u_check.closed[s] || (u_check.close_age[s] != '0));
      end

      // output side
      assert (em == (u_check.trailer ? next_slot(u_check.em_slot) : u_check.em_slot));
      assert (busy == ((u_check.in_body || u_check.header) && !u_check.trailer));
      assert (!u_check.trailer || (em_state == EM_IDLE));
      assert (!u_check.in_body || (u_check.body_age != '0));
      assert (u_check.since_trailer != '0);
      assert (!(busy || (em_state == EM_HEAD)) || (buf_state[em] == BUF_EMIT));
      assert ((em_state != EM_IDLE) || (buf_state[em] != BUF_EMIT));
      assert (!busy || (n == held[em]));
      assert (!((em_state == EM_IDLE) && (buf_state[em] == BUF_FULL))
          || (u_check.close_age[em] == age_t'(2)) || u_check.trailer);
      if (em_state == EM_HEAD) begin
        assert (u_check.closed[em] && (u_check.close_age[em] >= age_t'(3)));
        assert ((u_check.close_age[em] == age_t'(3)) || (u_check.since_trailer == age_t'(1)));
      end

      // emission steps
      if (em_state == EM_RANK) begin
        assert (DEDUP_EN && (age == age_t'(step)) && ((step < n) || (step == '0)));
      end
      if (em_state == EM_DRAIN) begin
        assert (DEDUP_EN);
        assert (age == age_t'(n) + age_t'(!u_dedup.survive_busy));
      end
      if (em_state == EM_OUT) begin
        assert ((age == out_at + age_t'(step)) && ((step < n) || (step == '0)));
      end
      if (em_state == EM_FLUSH) begin
        assert (age == out_at + age_t'(n) + age_t'(!u_dedup.o1_valid));
      end
      if (em_state == EM_TAIL) begin
        assert (age == out_at + age_t'(n) + age_t'(2));
      end
      assert (u_dedup.survive_busy == (((em_state == EM_RANK) && (step != '0))
          || ((em_state == EM_DRAIN) && (age == age_t'(n)))));
      assert (u_dedup.o1_valid == (((em_state == EM_OUT) && (step != '0))
          || ((em_state == EM_FLUSH) && (age == out_at + age_t'(n)))));
      assert (!u_dedup.o2_valid || ((em_state == EM_OUT) && (step > CW'(1)))
          || (em_state == EM_FLUSH));
      assert ((em_state != EM_HEAD) || !u_check.in_body);
    end
  end

  // OUTPUT ORDER
  // A settled entry's position counts the stored entries ahead of it: a
  // smaller key (engine, seed index, item number), or the same key and an
  // earlier arrival. Engine A fills from slot 0 up and B from the top down,
  // so slots give the arrival order. An entry stored last cycle has not yet
  // bumped the others, and one stored two cycles ago still waits for its
  // own count.
  if (ORDER) begin : g_order
    localparam int unsigned KEY_W = 1 + CNT_W + ITEM_W;
    localparam int unsigned IW = $clog2(N);

    typedef logic [KEY_W-1:0] key_t;

    logic [BUFS-1:0][N-1:0]         stored;
    key_t [BUFS-1:0][N-1:0]         key;
    logic [BUFS-1:0][N-1:0][IW-1:0] pos;
    logic [BUFS-1:0][N-1:0]         fresh;  // stored last cycle
    logic [BUFS-1:0][N-1:0]         settling;  // stored two cycles ago
    logic [BUFS-1:0][N-1:0][CW-1:0] ahead_count;

    function automatic logic ahead(input key_t key_i, input key_t key_j, input int i, input int j);
      return (key_i < key_j) || ((key_i == key_j) && (key_j[KEY_W-1] ? (i > j) : (i < j)));
    endfunction

    always_comb begin
      for (int b = 0; b < int'(BUFS); b++) begin
        for (int j = 0; j < int'(N); j++) begin
          stored[b][j] = u_dedup.valid[b][j];
          key[b][j] = u_dedup.entry[b][j].key;
          pos[b][j] = u_dedup.pos[b][j];
          fresh[b][j]    = u_dedup.pc1_valid && (u_dedup.pc1_buf == PW'(b))
              && (u_dedup.pc1_slot == IW'(j));
          settling[b][j] = u_dedup.pc2_valid && (u_dedup.pc2_buf == PW'(b))
              && (u_dedup.pc2_slot == IW'(j));
        end
      end
      for (int b = 0; b < int'(BUFS); b++) begin
        for (int j = 0; j < int'(N); j++) begin
          ahead_count[b][j] = '0;
          for (int i = 0; i < int'(N); i++) begin
            if ((i != j) && stored[b][i] && !fresh[b][i] && ahead(key[b][i], key[b][j], i, j)) begin
              ahead_count[b][j] = ahead_count[b][j] + 1'b1;
            end
          end
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        // slots and engines
        for (int b = 0; b < int'(BUFS); b++) begin
          assert (int'(u_dedup.count_a[b]) + int'(u_dedup.count_b[b]) <= int'(N));
          for (int j = 0; j < int'(N); j++) begin
            assert (stored[b][j] == ((j < int'(u_dedup.count_a[b]))
                || (j >= int'(N) - int'(u_dedup.count_b[b]))));
            assert (!stored[b][j] || (key[b][j][KEY_W-1] == (j >= int'(u_dedup.count_a[b]))));
          end
        end

        // the order pipeline
        assert (!u_dedup.pc1_valid || ((u_dedup.pc1_buf == col)
            && (buf_state[col] == BUF_COLLECT)));
        assert (!u_dedup.pc2_valid || ((u_dedup.pc2_buf < PW'(BUFS))
            && (buf_state[u_dedup.pc2_buf] inside {BUF_COLLECT, BUF_FULL})));
        assert (!(u_dedup.pc1_valid && u_dedup.pc2_valid && (u_dedup.pc1_buf == u_dedup.pc2_buf))
            || (u_dedup.pc1_slot != u_dedup.pc2_slot));
        if (u_dedup.pc1_valid) begin
          assert (stored[col][u_dedup.pc1_slot]);
          for (int i = 0; i < int'(N); i++) begin
            assert (u_dedup.pc1_seen[i] == (stored[col][i] && (IW'(i) != u_dedup.pc1_slot)));
            assert (u_dedup.pc1_pos[i] == (u_dedup.pc1_seen[i]
                && (key[col][i] <= key[col][u_dedup.pc1_slot])));
          end
        end
        if (u_dedup.pc2_valid) begin
          assert (stored[u_dedup.pc2_buf][u_dedup.pc2_slot]);
        end

        // positions
        for (int b = 0; b < int'(BUFS); b++) begin
          for (int j = 0; j < int'(N); j++) begin
            if (stored[b][j] && (fresh[b][j] || settling[b][j])) begin
              assert (pos[b][j] == '0);
            end
            if (stored[b][j] && settling[b][j]) begin
              assert (u_dedup.pos_total == ahead_count[b][j]);
            end
            if (stored[b][j] && !fresh[b][j] && !settling[b][j]) begin
              assert (CW'(pos[b][j]) == ahead_count[b][j]);
            end
          end
        end

        // the output step reads the entry at its position
        if (u_dedup.o1_valid) begin
          for (int j = 0; j < int'(N); j++) begin
            assert (u_dedup.o1_hit[j] == (stored[em][j] && (CW'(pos[em][j]) == step - 1'b1)));
          end
        end

        // Entries of the emitting event are placed in output order, each at a
        // position below the event's count
        for (int i = 0; i < int'(N); i++) begin
          for (int j = 0; j < int'(N); j++) begin
            assert (!((buf_state[em] == BUF_EMIT) && stored[em][i] && stored[em][j] && (i != j)
                && ahead(key[em][i], key[em][j], i, j)) || (pos[em][i] < pos[em][j]));
          end
          assert (!((buf_state[em] == BUF_EMIT) && stored[em][i]) || (CW'(pos[em][i]) < held[em]));
        end
      end
    end
  end

  // PROPERTIES
  // The checker's concurrent assertions, one expression each
  always_comb begin
    if (rst_n) begin
      assert (!u_check.head_due || u_check.header);
      assert (!u_check.header || u_check.head_due);
      assert (!(u_check.in_body && (u_check.body_age >= u_check.tail_due)) || u_check.trailer);
      assert (!u_check.trailer || (u_check.in_body && (u_check.body_age == u_check.tail_due)));
      assert (!u_check.in_body || (u_check.body_age <= u_check.tail_due));
      assert (!u_check.track || u_check.in_body);
      assert (ev_emitted == u_check.trailer);
    end
  end

  // An event with candidates, an empty one, and a header held back by the
  // previous trailer
  always_comb begin
    if (rst_n) begin
      cover (u_check.trailer && (u_check.em_count == CW'(2)));
      cover (u_check.trailer && (u_check.em_count == '0));
      cover (u_check.header && (u_check.since_trailer == AGE_W'(2))
          && (u_check.close_age[u_check.em_slot] > AGE_W'(4)));
    end
  end

endmodule
