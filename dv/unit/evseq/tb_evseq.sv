// Testbench of the six ingest units and the event sequencer against a behavioral model.
module tb_evseq;
  import lst_pkg::*;

  localparam lst_cfg_t CFG = CFG_DEFAULT;
  localparam int unsigned QUEUE_DEPTH = 4;  // events waiting to start
  localparam int DEDUP_EVENTS = 3;  // started events the output stage holds before emission
  localparam int WATCHDOG = 200_000;
  localparam int OLD_TAGS = 16;  // tags this far behind an owner are old
  localparam int DRAIN_LIMIT = 20_000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // DEVICE UNDER TEST
  logic         [LAYERS-1:0]       s_tvalid;
  logic         [LAYERS-1:0]       s_tready;
  logic         [LAYERS-1:0][63:0] s_tdata;
  logic         [LAYERS-1:0]       hdr_accept;
  ver_t         [LAYERS-1:0]       layer_version;
  logic         [LAYERS-1:0]       hdr_grant;
  logic         [LAYERS-1:0]       fill_valid;
  lst_fill_t    [LAYERS-1:0]       fill;
  logic         [LAYERS-1:0]       clear_valid;
  logic         [LAYERS-1:0]       clear_buf;
  logic         [LAYERS-1:0]       evt_valid;
  lst_ing_evt_t [LAYERS-1:0]       evt;
  logic         [LAYERS-1:0]       window_drop;
  logic         [LAYERS-1:0]       frame_drop;
  ver_t         [       1:0]       buf_version;
  logic                            proc_valid;
  logic                            proc_buf;
  logic                            rd_flush;
  logic                            ev_start;
  lst_evctx_t                      ev_ctx;
  logic                            ev_cut;
  logic         [       1:0]       ev_done;
  logic                            ev_emitted;
  logic                            commit_bind;
  logic                            idle;

  // register block stub
  lst_ing_tab_t [LAYERS-1:0]       shadow;
  ver_t                            tab_version;
  ver_t                            shadow_version;
  logic                            commit_pending;
  logic                            commit_req;
  logic                            tab_force;

  lst_evseq_dut #(
      .CFG(CFG)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_tvalid          (s_tvalid),
      .s_tready          (s_tready),
      .s_tdata           (s_tdata),
      .hdr_accept        (hdr_accept),
      .tab_shadow        (shadow),
      .tab_shadow_version(shadow_version),
      .tab_force         (tab_force),
      .layer_version     (layer_version),
      .commit_pending    (commit_pending),
      .tab_version       (tab_version),
      .commit_bind       (commit_bind),
      .hdr_grant         (hdr_grant),
      .evt_valid         (evt_valid),
      .evt               (evt),
      .buf_version       (buf_version),
      .fill_valid        (fill_valid),
      .fill              (fill),
      .clear_valid       (clear_valid),
      .clear_buf         (clear_buf),
      .window_drop       (window_drop),
      .frame_drop        (frame_drop),
      .proc_valid        (proc_valid),
      .proc_buf          (proc_buf),
      .rd_flush          (rd_flush),
      .ev_start          (ev_start),
      .ev_ctx            (ev_ctx),
      .ev_cut            (ev_cut),
      .ev_done           (ev_done),
      .ev_emitted        (ev_emitted),
      .idle              (idle)
  );

  // REGISTER BLOCK STUB
  // The commit is pending from the cycle after the request and binds to
  // the first event created while pending, or applies at once when idle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_version    <= '0;
      commit_pending <= 1'b0;
    end else begin
      if (commit_pending && (commit_bind || tab_force)) begin
        tab_version    <= tab_version + 1'b1;
        commit_pending <= 1'b0;
      end
      if (commit_req) commit_pending <= 1'b1;
    end
  end

  assign tab_force      = commit_pending && idle;
  assign shadow_version = tab_version + ver_t'(commit_pending);

  // BUFFER EXCLUSION
  for (genvar j = 0; j < LAYERS; j++) begin : g_exclusion
    a_fill_not_proc :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(fill_valid[j] && proc_valid && (fill[j].buf_sel == proc_buf)));
    a_clear_not_proc :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(clear_valid[j] && proc_valid && (clear_buf[j] == proc_buf)));
    // The store writes a fill into its hit RAM a cycle later
    a_stage_not_proc :
    assert property (@(posedge clk) disable iff (!rst_n)
      $past(fill_valid[j]) && proc_valid |-> $past(fill[j].buf_sel) != proc_buf);
  end

  // BEHAVIORAL MODEL
  class event_c;
    tag_t              tag     = '0;
    ver_t              version = '0;
    logic              buf_sel = 1'b0;
    bit                cut;
    bit   [LAYERS-1:0] joined;
    bit   [LAYERS-1:0] closed;
    bit   [LAYERS-1:0] bad;
    bit   [LAYERS-1:0] trunc;
    cnt_t [LAYERS-1:0] hits    = '0;  // layers that never close report 0
    int                opened_at;  // model step of the first header
    bit                first;  // opened by a layer with no header accepted since reset

    function lst_evctx_t context_of();
      lst_evctx_t c;
      c.tag         = tag;
      c.version     = version;
      c.buf_sel     = buf_sel;
      c.malformed   = (bad != '0);
      c.cut         = cut;
      c.layer_bad   = bad;
      c.layer_trunc = trunc;
      c.hits        = hits;
      return c;
    endfunction
  endclass

  class events_model;
    // layer state
    bit                        layer_open                                                  [LAYERS];
    tag_t                      layer_tag                                                   [LAYERS];
    int                        layer_hits                                                  [LAYERS];
    bit                        layer_trunc                                                 [LAYERS];
    bit                        layer_seen                                                  [LAYERS];
    bit                        layer_received                                              [LAYERS];
    tag_t                      layer_last                                                  [LAYERS];
    bit                        layer_rej_valid                                             [LAYERS];
    tag_t                      layer_rej_tag                                               [LAYERS];
    lst_ing_tab_t              layer_tab                                                   [LAYERS];
    ver_t                      layer_ver                                                   [LAYERS];
    event_c                    layer_event                                                 [LAYERS];

    // sequencer state
    event_c                    owner                                                       [     2];
    event_c                    order                                                       [     $];
    event_c                    running;
    bit           [       1:0] engine_open;
    int                        emit_open;

    // inputs of one cycle
    bit                        in_valid                                                    [LAYERS];
    logic         [      63:0] in_word                                                     [LAYERS];
    bit           [       1:0] in_done;
    bit                        in_emitted;
    ver_t                      in_tab_version;
    bit                        in_pending;
    bit                        in_force;
    ver_t                      in_shadow_version;
    lst_ing_tab_t              in_shadow                                                   [LAYERS];

    // expected registered outputs
    bit                        exp_fill_valid                                              [LAYERS];
    lst_fill_t                 exp_fill                                                    [LAYERS];
    bit                        exp_clear_valid                                             [LAYERS];
    bit                        exp_clear_buf                                               [LAYERS];
    bit                        exp_evt_valid                                               [LAYERS];
    lst_ing_evt_t              exp_evt                                                     [LAYERS];
    bit                        exp_window_drop                                             [LAYERS];
    bit                        exp_frame_drop                                              [LAYERS];
    bit                        exp_start;
    lst_evctx_t                exp_ctx;
    bit                        exp_cut;
    bit                        start_due;  // the head starts at the end of this cycle
    bit                        reserved;  // the last place is kept for the head's buffer
    bit                        no_head;  // nothing waits after this cycle's start
    bit                        reserved_buf;
    int                        reserve_refusals;  // headers refused for the kept place
    int                        version_refusals;  // headers refused for an older version
    int                        old_refusals;  // headers 1 to OLD_TAGS behind the owner
    int                        far_refusals;  // far headers against a filled owner in use
    int                        far_takes;  // far headers past the buffer rule
    int                        unconfirmed_takes;  // other tags past an owner no other layer joined

    // expected outputs of the cycle of the step
    bit           [LAYERS-1:0] exp_grant;
    bit                        exp_bind;
    bit                        exp_take;  // a header opened a new event
    event_c                    opened                                                      [     $];
    bit                        behind_owner;  // an event opened this cycle is not ahead of an owner
    bit                        owned_before                                                [     2];
    event_c                    owner_start                                                 [     2];
    bit                        filled_start                                                [     2];
    bit                        in_use_start                                                [     2];
    tag_t                      owner_tag_before                                            [     2];
    bit                        idle_before;  // nothing in flight at the start of the cycle
    int                        now;  // model steps since the start of the run

    function new();
      reset();
    endfunction

    function void reset();
      for (int j = 0; j < LAYERS; j++) begin
        layer_open[j]      = 0;
        layer_tag[j]       = '0;
        layer_hits[j]      = 0;
        layer_trunc[j]     = 0;
        layer_seen[j]      = 0;
        layer_received[j]  = 0;
        layer_last[j]      = '0;
        layer_rej_valid[j] = 0;
        layer_rej_tag[j]   = '0;
        layer_tab[j]       = '0;
        layer_ver[j]       = '0;
        layer_event[j]     = null;
        exp_fill_valid[j]  = 0;
        exp_fill[j]        = '0;
        exp_clear_valid[j] = 0;
        exp_clear_buf[j]   = 0;
        exp_evt_valid[j]   = 0;
        exp_evt[j]         = '0;
        exp_window_drop[j] = 0;
        exp_frame_drop[j]  = 0;
        in_valid[j]        = 0;
        in_word[j]         = '0;
      end
      owner[0] = null;
      owner[1] = null;
      order.delete();
      running     = null;
      engine_open = '0;
      emit_open   = 0;
      exp_start   = 0;
      exp_ctx     = '0;
      exp_cut     = 0;
      exp_grant   = '0;
      exp_bind    = 0;
      exp_take    = 0;
      idle_before = 1;
    endfunction

    function bit all_closed(event_c e);
      return e.closed == '1;
    endfunction

    function bit waiting_now(event_c e);
      foreach (order[n]) if (order[n] == e) return 1;
      return 0;
    endfunction

    // Ahead of the owning tag, or more than OLD_TAGS behind it
    function bit newer(tag_t t, tag_t owning);
      tag_t behind = owning - t;
      return t != owning && !(behind >= 1 && int'(behind) <= OLD_TAGS);
    endfunction

    function bit unconfirmed(event_c e);
      return e.first && $countones(e.joined) == 1;
    endfunction

    // Buffer check of a header that passed the tag check
    function bit judge(int j, tag_t t);
      event_c e = owner[t[0]];
      event_c last = layer_event[j];
      int     waiting;
      if (e != null && e.tag == t) begin
        if (e.joined[j]) return 0;
        // Versions of events opened in this cycle are set after all headers,
        // and such an event is never older than the layer's last one
        if (last != null && e.opened_at < last.opened_at && e.version != last.version) begin
          version_refusals++;
          return 0;
        end
        e.joined[j] = 1;
        return 1;
      end
      // An unconfirmed owner is taken by any other layer at any distance.
      // Otherwise an old tag is refused, and so is a far one whose layer
      // joined the owner while it was filled and in use at the cycle start.
      if (e != null && !(unconfirmed(e) && !e.joined[j])) begin
        tag_t behind = e.tag - t;
        if (!newer(t, e.tag)) begin
          old_refusals++;
          return 0;
        end
        if (int'(behind) > OLD_TAGS && int'(behind) <= 128) begin
          if (e == owner_start[t[0]] && e.joined[j] && filled_start[t[0]] &&
              in_use_start[t[0]]) begin
            far_refusals++;
            return 0;
          end
          far_takes++;
        end
      end else if (e != null) begin
        unconfirmed_takes++;
      end
      waiting = order.size() - int'(start_due);
      if (waiting >= QUEUE_DEPTH) return 0;
      if (reserved && t[0] != reserved_buf && waiting >= QUEUE_DEPTH - 1) begin
        reserve_refusals++;
        return 0;
      end
      if (no_head) begin
        no_head      = 0;
        reserved     = 1;
        reserved_buf = t[0];
      end else if (t[0] == reserved_buf) begin
        reserved = 0;
      end
      if (e != null) begin
        if (e == running) begin
          exp_cut = 1;
          running = null;
        end else if (waiting_now(e)) begin
          e.cut = 1;
        end
      end
      e              = new();
      e.tag          = t;
      e.buf_sel      = t[0];
      e.joined[j]    = 1;
      e.opened_at    = now;
      e.first        = !layer_seen[j];
      owner[t[0]]    = e;
      order.push_back(e);
      opened.push_back(e);
      for (int b = 0; b < 2; b++) begin
        if (owned_before[b] && !newer(t, owner_tag_before[b])) behind_owner = 1;
      end
      exp_take = 1;
      return 1;
    endfunction

    // A close counts for the owner of its buffer at this point of the
    // cycle, so a header of a lower layer that took the buffer first wins.
    function void close_layer(int j, lst_ing_evt_e kind);
      event_c e = owner[layer_tag[j][0]];
      exp_evt_valid[j]     = 1;
      exp_evt[j].kind      = kind;
      exp_evt[j].tag       = layer_tag[j];
      exp_evt[j].hits      = cnt_t'(layer_hits[j]);
      exp_evt[j].truncated = layer_trunc[j];
      layer_open[j]        = 0;
      if (e != null && e.tag == layer_tag[j] && e.joined[j] && !e.closed[j]) begin
        e.closed[j] = 1;
        e.bad[j]    = (kind == ING_ABORT);
        e.trunc[j]  = layer_trunc[j];
        e.hits[j]   = cnt_t'(layer_hits[j]);
      end
    endfunction

    function void step();
      bit     [LAYERS-1:0] switched;
      event_c              head;
      bit                  go;

      for (int j = 0; j < LAYERS; j++) begin
        exp_fill_valid[j]  = 0;
        exp_clear_valid[j] = 0;
        exp_evt_valid[j]   = 0;
        exp_window_drop[j] = 0;
        exp_frame_drop[j]  = 0;
      end
      exp_start = 0;
      exp_cut = 0;
      exp_grant = '0;
      exp_bind = 0;
      exp_take = 0;
      idle_before = is_idle();
      switched = '0;
      now++;

      // The start is decided on the state at the beginning of the cycle
      head = (order.size() > 0) ? order[0] : null;
      go = head != null && (engine_open & ~in_done) == '0 &&
          (emit_open - ((in_emitted && emit_open > 0) ? 1 : 0)) < DEDUP_EVENTS &&
          (head.cut || all_closed(head));

      start_due = go;
      for (int b = 0; b < 2; b++) begin
        owner_start[b]  = owner[b];
        filled_start[b] = owner[b] != null && all_closed(owner[b]);
        in_use_start[b] = owner[b] != null && (waiting_now(owner[b]) || owner[b] == running);
      end
      begin
        event_c next = go ? ((order.size() > 1) ? order[1] : null) : head;
        no_head = next == null;
        reserved = next != null && !next.cut && !all_closed(next);
        reserved_buf = (next != null) ? next.buf_sel : 1'b0;
      end

      // engine and output releases (the event keeps owning its buffer)
      engine_open = engine_open & ~in_done;
      if (in_emitted && emit_open > 0) emit_open--;
      if (running != null && engine_open == '0) running = null;

      // owners that the events opened in this cycle must be ahead of
      opened.delete();
      behind_owner = 0;
      for (int b = 0; b < 2; b++) begin
        owned_before[b]     = owner[b] != null;
        owner_tag_before[b] = (owner[b] != null) ? owner[b].tag : '0;
      end

      // words in layer order, a header after its own layer's close
      for (int j = 0; j < LAYERS; j++) begin
        lst_word_e kind;
        tag_t      t;
        phi_t      phi;
        z_t        z;
        tag_t      d;
        bit        pass;
        int        scaled;
        if (!in_valid[j]) continue;
        kind = lst_word_e'(in_word[j][63:62]);
        t    = in_word[j][35:28];
        z    = in_word[j][27:16];
        phi  = in_word[j][15:0];
        case (kind)
          WORD_HEADER: begin
            if (layer_open[j]) close_layer(j, ING_ABORT);
            d = t - layer_last[j];
            pass = !layer_received[j] || (layer_seen[j] && d >= 1 && d <= 4) ||
                (layer_rej_valid[j] && t == tag_t'(layer_rej_tag[j] + 8'd1));
            layer_received[j] = 1;
            if (pass && judge(j, t)) begin
              exp_grant[j]       = 1;
              layer_open[j]      = 1;
              layer_tag[j]       = t;
              layer_hits[j]      = 0;
              layer_trunc[j]     = 0;
              layer_seen[j]      = 1;
              layer_last[j]      = t;
              layer_rej_valid[j] = 0;
              exp_clear_valid[j] = 1;
              exp_clear_buf[j]   = t[0];
              switched[j]        = 1;
            end else begin
              layer_rej_valid[j] = 1;
              layer_rej_tag[j]   = t;
              exp_frame_drop[j]  = 1;
            end
          end
          WORD_HIT: begin
            if (!layer_open[j]) begin
              exp_frame_drop[j] = 1;
            end else if (t != layer_tag[j]) begin
              close_layer(j, ING_ABORT);
            end else begin
              scaled = (int'(phi) - int'(layer_tab[j].phi_low)) >>> layer_tab[j].shift;
              if (phi < layer_tab[j].phi_low || phi > layer_tab[j].phi_high ||
                  scaled >= int'(CFG.bin_count)) begin
                exp_window_drop[j] = 1;
              end else if (layer_hits[j] == int'(CFG.hit_count)) begin
                layer_trunc[j] = 1;
              end else begin
                exp_fill_valid[j]   = 1;
                exp_fill[j].buf_sel = layer_tag[j][0];
                exp_fill[j].bin     = bin_t'(scaled);
                exp_fill[j].id      = hit_id_t'(layer_hits[j]);
                exp_fill[j].phi     = phi;
                exp_fill[j].z       = z;
                layer_hits[j]++;
              end
            end
          end
          WORD_TRAILER: begin
            if (!layer_open[j]) begin
              exp_frame_drop[j] = 1;
            end else begin
              close_layer(j, (t == layer_tag[j]) ? ING_CLOSE : ING_ABORT);
            end
          end
          default: begin
            if (layer_open[j]) close_layer(j, ING_ABORT);
            else exp_frame_drop[j] = 1;
          end
        endcase
      end

      // A layer's last event is the owner of its header's buffer after all
      // headers of the cycle, whose tables it loads
      for (int j = 0; j < LAYERS; j++) if (exp_grant[j]) layer_event[j] = owner[layer_tag[j][0]];

      // A pending commit binds to the events of this cycle only if all of
      // them are ahead of both owners
      exp_bind = in_pending && opened.size() > 0 && !behind_owner;
      foreach (opened[n]) opened[n].version = in_tab_version + ver_t'(exp_bind);

      // table switch, with the versions the buffers hold after all headers
      for (int j = 0; j < LAYERS; j++) begin
        bit load = in_force;
        if (switched[j] && owner[layer_tag[j][0]].version != layer_ver[j]) load = 1;
        if (load) begin
          layer_tab[j] = in_shadow[j];
          layer_ver[j] = in_shadow_version;
        end
      end

      // processing start; a head whose buffer was taken above starts cut
      if (go) begin
        void'(order.pop_front());
        if (!head.cut && head.bad == '0) running = head;
        exp_start   = 1;
        exp_ctx     = head.context_of();
        engine_open = 2'b11;
        emit_open++;
      end
    endfunction

    function bit is_idle();
      return running == null && order.size() == 0 && engine_open == '0 && emit_open == 0;
    endfunction

    function bit proc_holds();
      return running != null;
    endfunction
  endclass

  events_model model;

  // SCOREBOARD
  int passed = 0;
  int failed = 0;
  int cycle = 0;

  // Outcome checks print past the first 40 failures of a run
  function void check(bit ok, string what, bit outcome = 0);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40 || outcome) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  // STIMULUS QUEUES
  typedef struct {
    logic [63:0] word;
    int          at;    // earliest cycle
  } item_t;

  item_t link_queue[LAYERS][$];
  int link_time[LAYERS];  // next free cycle per link

  // stub engines and output stage
  int engine_busy[2];
  int engine_left[2];
  int done_count[2];
  int emitted_count;
  int emit_wait;
  bit engine_hold;  // normal events run until cut
  int engine_cycles;
  int engine_max;  // random processing time when nonzero
  bit emit_hold;
  int emit_credit;  // emissions allowed while held
  bit release_reset;
  int emit_delay;

  // observed
  lst_evctx_t started[$];
  int started_at[$];
  int last_emit_cycle;
  tag_t cut_tags[$];
  lst_evctx_t running_ctx;
  int window_total[LAYERS];
  int frame_total[LAYERS];
  int clear_total[LAYERS];
  int bind_total;
  int held_total;  // cycles in which a pending commit did not bind to an opened event
  lst_fill_t layer_fills[LAYERS][$];
  int link_headers[LAYERS];  // header words taken on each link
  lst_ing_evt_t close_expected[LAYERS][$];
  int header_total = 0;  // header words taken from the links
  int accept_total = 0;
  int refused_headers = 0;  // header words offered in reset

  function automatic logic [63:0] make_word(lst_word_e kind, tag_t tag, phi_t phi = '0, z_t z = '0,
                                            logic [25:0] junk = '0);
    return {kind, junk, tag, z, phi};
  endfunction

  // ONE CYCLE
  // At the falling edge: compare the registered outputs, drive this cycle's
  // inputs, then step the model and compare the same-cycle outputs. The test
  // code runs between cycles and waits for the step through tick().
  int stepped = 0;  // last cycle whose model step is done

  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      failed++;
      finish_test();
    end

    // registered outputs
    if (!rst_n) model.reset();
    for (int j = 0; j < LAYERS; j++) begin
      if (fill_valid[j] || model.exp_fill_valid[j]) begin
        check(
            fill_valid[j] == model.exp_fill_valid[j] &&
              (!fill_valid[j] || fill[j] == model.exp_fill[j]),
            $sformatf(
            "layer %0d fill %0b %h, expected %0b %h",
            j + 1,
            fill_valid[j],
            fill[j],
            model.exp_fill_valid[j],
            model.exp_fill[j]
            ));
      end
      if (clear_valid[j] || model.exp_clear_valid[j]) begin
        check(
            clear_valid[j] == model.exp_clear_valid[j] &&
              (!clear_valid[j] || clear_buf[j] == model.exp_clear_buf[j]),
            $sformatf(
            "layer %0d clear %0b, expected %0b", j + 1, clear_valid[j], model.exp_clear_valid[j]));
      end
      if (window_drop[j] || model.exp_window_drop[j] || frame_drop[j] || model.exp_frame_drop[j]) begin
        check(
            window_drop[j] == model.exp_window_drop[j] && frame_drop[j] == model.exp_frame_drop[j],
            $sformatf(
            "layer %0d drops %0b %0b, expected %0b %0b",
            j + 1,
            window_drop[j],
            frame_drop[j],
            model.exp_window_drop[j],
            model.exp_frame_drop[j]
            ));
      end
      if (layer_version[j] != model.layer_ver[j]) begin
        check(
            0, $sformatf(
            "layer %0d table version %0d, expected %0d", j + 1, layer_version[j], model.layer_ver[j]
            ));
      end
      if (s_tready[j] != rst_n) check(0, $sformatf("layer %0d tready %0b", j + 1, s_tready[j]));
      window_total[j] += int'(window_drop[j]);
      frame_total[j] += int'(frame_drop[j]);
      clear_total[j] += int'(clear_valid[j]);
    end
    if (ev_start || model.exp_start) begin
      check(ev_start == model.exp_start && (!ev_start || ev_ctx == model.exp_ctx), $sformatf(
            "start %0b %p, expected %0b %p", ev_start, ev_ctx, model.exp_start, model.exp_ctx));
    end
    if (ev_cut || model.exp_cut) begin
      check(ev_cut == model.exp_cut && rd_flush == ev_cut, $sformatf(
            "cut %0b flush %0b, expected %0b", ev_cut, rd_flush, model.exp_cut));
    end
    if (proc_valid != model.proc_holds() || (proc_valid && proc_buf != model.running.buf_sel)) begin
      check(0, $sformatf(
            "processing buffer %0b %0b, expected %0b", proc_valid, proc_buf, model.proc_holds()));
    end

    // observe
    if (ev_start) begin
      started.push_back(ev_ctx);
      started_at.push_back(cycle);
      running_ctx = ev_ctx;
    end
    if (ev_cut) cut_tags.push_back(running_ctx.tag);
    for (int j = 0; j < LAYERS; j++) if (fill_valid[j]) layer_fills[j].push_back(fill[j]);

    // stub engines
    for (int e = 0; e < 2; e++) begin
      ev_done[e] = 1'b0;
      if (ev_start) begin
        engine_busy[e] = 1;
        if (ev_ctx.malformed || ev_ctx.cut) engine_left[e] = 1 + e;
        else if (engine_hold) engine_left[e] = 1 << 30;
        else if (engine_max > 0) engine_left[e] = 1 + $urandom_range(engine_max);
        else engine_left[e] = engine_cycles + e;
      end else if (engine_busy[e] != 0) begin
        if (ev_cut && engine_left[e] > 2) engine_left[e] = 2;
        if (engine_left[e] == 0) begin
          ev_done[e]     = 1'b1;
          engine_busy[e] = 0;
          done_count[e]++;
        end else begin
          engine_left[e]--;
        end
      end
    end

    // stub output stage, in event order
    ev_emitted = 1'b0;
    if (emitted_count < done_count[0] && emitted_count < done_count[1] &&
        (!emit_hold || emit_credit > 0)) begin
      if (emit_wait == 0) begin
        ev_emitted = 1'b1;
        emitted_count++;
        emit_wait = emit_delay;
        last_emit_cycle = cycle;
        if (emit_hold) emit_credit--;
      end else begin
        emit_wait--;
      end
    end

    // links
    if (release_reset) begin
      rst_n         = 1'b1;
      release_reset = 0;
    end
    // Idle links carry a word of any type. In reset it is offered as valid,
    // and the ingest unit must not take it. The type comes from the tag draw,
    // so the random streams of the tests stay as they were.
    for (int j = 0; j < LAYERS; j++) begin
      automatic logic [31:0] draw = $urandom;
      s_tvalid[j] = !rst_n;
      s_tdata[j] = make_word(lst_word_e'(draw[9:8]), tag_t'(draw), phi_t'($urandom), z_t'($urandom),
                             26'($urandom));
      if (link_queue[j].size() != 0 && link_queue[j][0].at <= cycle) begin
        s_tvalid[j] = 1'b1;
        s_tdata[j]  = link_queue[j].pop_front().word;
      end
    end

    #1;

    // header acceptance on the links
    for (int j = 0; j < LAYERS; j++) begin
      automatic bit taken = rst_n && s_tvalid[j] && (s_tdata[j][63:62] == 2'(WORD_HEADER));
      if (hdr_accept[j] || taken) begin
        check(hdr_accept[j] == taken, $sformatf(
              "layer %0d header accept %0b, expected %0b (valid %0b, word %h)",
              j + 1,
              hdr_accept[j],
              taken,
              s_tvalid[j],
              s_tdata[j]
              ));
      end
      header_total += int'(taken);
      link_headers[j] += int'(taken);
      accept_total += int'(hdr_accept[j]);
      refused_headers += int'(!rst_n && s_tvalid[j] && (s_tdata[j][63:62] == 2'(WORD_HEADER)));
    end

    // model step on the words taken at the last edge
    model.in_done           = ev_done;
    model.in_emitted        = ev_emitted;
    model.in_tab_version    = tab_version;
    model.in_pending        = commit_pending;
    model.in_force          = tab_force;
    model.in_shadow_version = shadow_version;
    for (int j = 0; j < LAYERS; j++) model.in_shadow[j] = shadow[j];
    if (rst_n) begin
      model.step();
      if (hdr_grant != model.exp_grant || commit_bind != model.exp_bind) begin
        check(0, $sformatf(
              "grant %b bind %0b, expected %b %0b",
              hdr_grant,
              commit_bind,
              model.exp_grant,
              model.exp_bind
              ));
      end
      // nothing in flight and no event opened in this cycle
      if (idle != (model.idle_before && !model.exp_take)) begin
        check(0, $sformatf("idle %0b, expected %0b", idle, model.idle_before && !model.exp_take));
      end
      bind_total += int'(commit_bind);
      held_total += int'(model.in_pending && model.exp_take && !model.exp_bind);
      for (int j = 0; j < LAYERS; j++) begin
        if (model.exp_evt_valid[j]) close_expected[j].push_back(model.exp_evt[j]);
      end
      check_closes();
    end else begin
      model.reset();
      for (int j = 0; j < LAYERS; j++) close_expected[j].delete();
    end
    for (int j = 0; j < LAYERS; j++) begin
      model.in_valid[j] = s_tvalid[j] && rst_n;
      model.in_word[j]  = s_tdata[j];
    end
    stepped = cycle;
  end

  // The specification does not time a close between ingest and the
  // sequencer, so closes are compared in order on each layer only.
  function automatic void check_closes();
    for (int j = 0; j < LAYERS; j++) begin
      if (!evt_valid[j]) continue;
      if (close_expected[j].size() == 0) begin
        check(0, $sformatf("layer %0d close %p, none expected", j + 1, evt[j]));
      end else begin
        lst_ing_evt_t want = close_expected[j].pop_front();
        check(evt[j] == want, $sformatf("layer %0d close %p, expected %p", j + 1, evt[j], want));
      end
    end
  endfunction

  function automatic void check_no_close_due();
    for (int j = 0; j < LAYERS; j++) begin
      if (close_expected[j].size() != 0) begin
        check(0, $sformatf("layer %0d close %p never seen", j + 1, close_expected[j][0]));
        close_expected[j].delete();
      end
    end
  endfunction

  task automatic finish_test();
    check_no_close_due();
    $display("%0d cycles, %0d headers taken, %0d header words offered in reset", cycle,
             header_total, refused_headers);
    check(header_total > 0 && accept_total == header_total && refused_headers > 0,
          "header accepts counted on the links");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_evseq failed");
    $finish;
  endtask

  // TEST PROCEDURES
  // The stimulus helpers, checks and tests are static methods of one class,
  // because a class method is compiled once. A task or function of the
  // module is copied into every call site with its loops unrolled, which
  // took this bench minutes to compile.
  class tests;
    static function void push(int j, logic [63:0] word, int at = -1);
      item_t it;
      it.word = word;
      it.at   = (at < 0) ? link_time[j] : at;
      if (it.at < link_time[j]) it.at = link_time[j];
      link_time[j] = it.at + 1;
      link_queue[j].push_back(it);
    endfunction

    static function phi_t inside_phi(int i);
      return phi_t'(300 + (37 * i) % 1900);
    endfunction

    // Header, hits inside every table used here, trailer
    static function void add_event(int j, tag_t tag, int hits, int at = -1);
      push(j, make_word(WORD_HEADER, tag), at);
      for (int i = 0; i < hits; i++) begin
        push(j, make_word(WORD_HIT, tag, inside_phi(i + j), z_t'(i * 3 - 40)));
      end
      push(j, make_word(WORD_TRAILER, tag));
    endfunction

    static function void add_all(tag_t tag, int hits, int at = -1);
      for (int j = 0; j < LAYERS; j++) add_event(j, tag, hits, at);
    endfunction

    static function void align_links(int gap = 0);
      int latest = cycle;
      for (int j = 0; j < LAYERS; j++) if (link_time[j] > latest) latest = link_time[j];
      for (int j = 0; j < LAYERS; j++) link_time[j] = latest + gap;
    endfunction

    static function bit links_empty();
      for (int j = 0; j < LAYERS; j++) if (link_queue[j].size() != 0) return 0;
      return 1;
    endfunction

    static task tick();
      int next = cycle + 1;
      wait (stepped == next);
    endtask

    static task run(int cycles);
      repeat (cycles) tick();
    endtask

    // Run until the links are empty and the sequencer has been idle a while
    // Gives up after DRAIN_LIMIT cycles, so that the outcome checks still run
    static task drain(int settle = 60);
      int quiet = 0;
      int waited = 0;
      while (!links_empty()) tick();
      while (quiet < settle && waited < DRAIN_LIMIT) begin
        tick();
        waited++;
        quiet = (idle && !commit_pending) ? quiet + 1 : 0;
      end
      check(quiet >= settle, "drain: the sequencer never became idle", 1);
      check_no_close_due();
      align_links();
    endtask

    static task settle_links(int cycles);
      while (!links_empty()) tick();
      run(cycles);
      align_links();
    endtask

    // Apply tables at once while nothing is in flight
    static task load_tables(lst_ing_tab_t tab[LAYERS]);
      for (int j = 0; j < LAYERS; j++) shadow[j] = tab[j];
      request_commit();
    endtask

    static task request_commit();
      commit_req = 1'b1;
      tick();
      commit_req = 1'b0;
    endtask

    static function lst_ing_tab_t table_of(phi_t low, phi_t high, int shift);
      lst_ing_tab_t t;
      t.phi_low  = low;
      t.phi_high = high;
      t.shift    = 3'(shift);
      return t;
    endfunction

    static task default_tables();
      lst_ing_tab_t tab[LAYERS];
      for (int j = 0; j < LAYERS; j++) tab[j] = table_of(phi_t'(16 * j), 16'hFFFF, 3);
      load_tables(tab);
    endtask

    static function void clear_observed();
      model.reserve_refusals = 0;
      model.version_refusals = 0;
      model.old_refusals = 0;
      model.far_refusals = 0;
      model.far_takes = 0;
      model.unconfirmed_takes = 0;
      started.delete();
      started_at.delete();
      cut_tags.delete();
      bind_total = 0;
      held_total = 0;
      for (int j = 0; j < LAYERS; j++) layer_fills[j].delete();
      for (int j = 0; j < LAYERS; j++) begin
        window_total[j] = 0;
        frame_total[j]  = 0;
        clear_total[j]  = 0;
        link_headers[j] = 0;
      end
    endfunction

    // Latest start of a tag
    static function int find_start(tag_t tag);
      for (int i = started.size() - 1; i >= 0; i--) if (started[i].tag == tag) return i;
      return -1;
    endfunction

    // Scenario check of one started event
    static function void expect_start(tag_t tag, bit malformed, bit cut, string what);
      int i = find_start(tag);
      check(i >= 0, $sformatf("%s: event %0d started", what, tag), 1);
      if (i >= 0) begin
        check(started[i].malformed == malformed && started[i].cut == cut, $sformatf(
              "%s: event %0d malformed %0b cut %0b, expected %0b %0b",
              what,
              tag,
              started[i].malformed,
              started[i].cut,
              malformed,
              cut
              ), 1);
      end
    endfunction

    static function void expect_order(tag_t tags[$], string what);
      bit   ok = (started.size() == tags.size());
      tag_t seen[$];
      for (int i = 0; ok && i < tags.size(); i++) ok = (started[i].tag == tags[i]);
      foreach (started[n]) seen.push_back(started[n].tag);
      check(ok, $sformatf("%s: start order %p, expected %p", what, seen, tags), 1);
    endfunction

    static task release_engines();
      engine_hold = 0;
      for (int e = 0; e < 2; e++) begin
        if (engine_left[e] > engine_cycles) engine_left[e] = engine_cycles;
      end
    endtask

    static function void clear_stubs();
      for (int e = 0; e < 2; e++) begin
        engine_busy[e] = 0;
        engine_left[e] = 0;
        done_count[e]  = 0;
      end
      emitted_count = 0;
      emit_wait     = 0;
    endfunction

    static task reset_dut();
      rst_n      = 1'b0;
      commit_req = 1'b0;
      for (int j = 0; j < LAYERS; j++) begin
        link_queue[j].delete();
        link_time[j] = 0;
      end
      clear_stubs();
      run(3);
      release_reset = 1;
      tick();
      align_links();
    endtask

    // TESTS
    // Tags follow on from test to test within the acceptance window.
    static task test_basic();
      clear_observed();
      for (int k = 1; k <= 4; k++) add_all(tag_t'(k), 5 + k);
      drain();
      expect_order('{1, 2, 3, 4}, "basic");
      for (int k = 1; k <= 4; k++) expect_start(tag_t'(k), 0, 0, "basic");
      if (find_start(3) >= 0) begin
        check(started[find_start(3)].hits[5] == 8 && started[find_start(3)].version == 1,
              "basic: event 3 hit count and version");
      end
    endtask

    // Layer 3 has no shift and a narrow window, the others shift by 3
    static task test_window();
      lst_ing_tab_t tab  [LAYERS];
      int           hits;
      for (int j = 0; j < LAYERS; j++) tab[j] = table_of(phi_t'(1000), phi_t'(1000 + 8 * 600), 3);
      tab[2] = table_of(phi_t'(500), phi_t'(500 + 511), 0);
      load_tables(tab);
      clear_observed();
      for (int j = 0; j < LAYERS; j++) begin
        push(j, make_word(WORD_HEADER, 5));
        push(j, make_word(WORD_HIT, 5, 999));
        push(j, make_word(WORD_HIT, 5, 1000));
        push(j, make_word(WORD_HIT, 5, 1000 + 8 * 511 + 7));
        push(j, make_word(WORD_HIT, 5, 1000 + 8 * 512));
        push(j, make_word(WORD_HIT, 5, 1000 + 8 * 600 + 1));
        push(j, make_word(WORD_TRAILER, 5));
      end
      drain();
      expect_start(5, 0, 0, "window");
      // kept: bins 0 and 511, or on layer 3 bins 499 and 500
      for (int j = 0; j < LAYERS; j++) begin
        check(window_total[j] == 3, $sformatf(
              "window: layer %0d drops %0d, expected 3", j + 1, window_total[j]));
        hits = (find_start(5) >= 0) ? int'(started[find_start(5)].hits[j]) : -1;
        check(hits == 2, $sformatf("window: layer %0d kept %0d, expected 2", j + 1, hits));
      end
      default_tables();
    endtask

    static task test_truncation();
      clear_observed();
      for (int j = 0; j < LAYERS; j++) add_event(j, 6, (j == 2) ? 130 : 4);
      drain();
      expect_start(6, 0, 0, "truncation");
      if (find_start(6) >= 0) begin
        check(started[find_start(6)].hits[2] == 128 && started[find_start(6
              )].hits[1] == 4 && started[find_start(6)].layer_trunc == 6'b000100, $sformatf(
              "truncation: hits %0d flags %b",
              started[find_start(
                  6
              )].hits[2],
              started[find_start(
                  6
              )].layer_trunc
              ));
      end
    endtask

    static task test_framing();
      clear_observed();
      // words outside any event on layer 1, then an invalid word inside event 8
      push(0, make_word(WORD_TRAILER, 7));
      push(0, make_word(WORD_HIT, 7, 400));
      push(0, make_word(WORD_INVALID, 7));
      align_links(2);
      for (int j = 1; j < LAYERS; j++) add_event(j, 8, 3);
      push(0, make_word(WORD_HEADER, 8));
      push(0, make_word(WORD_HIT, 8, 400));
      push(0, make_word(WORD_INVALID, 8));
      push(0, make_word(WORD_HIT, 8, 401));
      push(0, make_word(WORD_TRAILER, 8));
      settle_links(30);
      // another tag on a hit of layer 2 and on the trailer of layer 4
      for (int j = 0; j < LAYERS; j++) begin
        push(j, make_word(WORD_HEADER, 9));
        push(j, make_word(WORD_HIT, 9, 500));
        push(j, make_word(WORD_HIT, (j == 1) ? 11 : 9, 501));
        push(j, make_word(WORD_HIT, 9, 502));
        push(j, make_word(WORD_TRAILER, (j == 3) ? 8 : 9));
      end
      settle_links(30);
      // header of 11 inside open event 10 on layer 5
      for (int j = 0; j < LAYERS; j++) begin
        push(j, make_word(WORD_HEADER, 10));
        push(j, make_word(WORD_HIT, 10, 600));
        if (j != 4) push(j, make_word(WORD_TRAILER, 10));
      end
      settle_links(10);
      add_all(11, 2);
      drain();
      expect_order('{8, 9, 10, 11}, "framing");
      expect_start(8, 1, 0, "framing invalid word");
      expect_start(9, 1, 0, "framing other tag");
      expect_start(10, 1, 0, "framing header inside event");
      expect_start(11, 0, 0, "framing recovery");
      if (find_start(9) >= 0) begin
        check(started[find_start(9)].layer_bad == 6'b001010,
              "framing: layers 2 and 4 malformed in event 9");
        check(started[find_start(9)].hits[1] == 1, "framing: layer 2 closed after one hit");
      end
      if (find_start(10) >= 0) begin
        check(started[find_start(10)].layer_bad == 6'b010000,
              "framing: layer 5 malformed in event 10");
      end
      check(frame_total[0] == 3 + 2, $sformatf("framing: layer 1 drops %0d", frame_total[0]));
      check(frame_total[1] == 2 && frame_total[3] == 0 && frame_total[4] == 0, $sformatf(
            "framing: drops %0d %0d %0d", frame_total[1], frame_total[3], frame_total[4]));
    endtask

    // Repeated and old tags while event 13 is processed
    static task test_repeat();
      int cuts;
      clear_observed();
      add_all(12, 3);
      settle_links(40);
      engine_hold = 1;
      add_all(13, 3);
      settle_links(40);
      check(proc_valid && proc_buf == 1'b1, "repeat: event 13 in processing");
      cuts = cut_tags.size();
      add_event(2, 13, 3);  // repeated event
      add_event(3, 11, 3);  // old event
      push(4, make_word(WORD_HEADER, 12));  // rejected, then one more than the rejected one
      add_event(4, 13, 2);
      settle_links(20);
      check(cut_tags.size() == cuts && proc_valid && proc_buf == 1'b1,
            "repeat: processing of event 13 untouched");
      check(clear_total[2] == 2 && clear_total[3] == 2 && clear_total[4] == 2,
            "repeat: no buffer cleared by a rejected header");
      check(frame_total[2] == 5 && frame_total[3] == 5 && frame_total[4] == 1 + 4, $sformatf(
            "repeat: framing drops %0d %0d %0d", frame_total[2], frame_total[3], frame_total[4]));
      release_engines();
      add_all(14, 3);
      drain();
      expect_order('{12, 13, 14}, "repeat");
      expect_start(14, 0, 0, "repeat");
    endtask

    // Layer 2 sees tag 80 in place of 16
    static task test_corrupt();
      clear_observed();
      for (int k = 15; k <= 21; k++) begin
        for (int j = 0; j < LAYERS; j++) begin
          push(j, make_word(WORD_HEADER, (j == 1 && k == 16) ? 80 : tag_t'(k)));
          for (int i = 0; i < 4; i++) push(j, make_word(WORD_HIT, tag_t'(k), inside_phi(i)));
          push(j, make_word(WORD_TRAILER, tag_t'(k)));
        end
        align_links(20);
      end
      drain();
      expect_order('{15, 16, 17, 18, 19, 20, 21}, "corrupt tag");
      expect_start(16, 0, 1, "corrupt tag");
      for (int k = 17; k <= 21; k++) expect_start(tag_t'(k), 0, 0, "corrupt tag");
      check(frame_total[1] == 6, $sformatf("corrupt tag: layer 2 drops %0d", frame_total[1]));
    endtask

    // Layer 4 silent for 140 events, then back with two consecutive tags
    static task test_outage();
      clear_observed();
      add_all(22, 1);
      align_links(4);
      for (int k = 23; k <= 162; k++) begin
        for (int j = 0; j < LAYERS; j++) if (j != 3) add_event(j, tag_t'(k), 1);
        align_links(6);
      end
      for (int k = 163; k <= 165; k++) begin
        add_all(tag_t'(k), 2);
        align_links(20);
      end
      drain();
      check(started.size() == 144, $sformatf("outage: %0d events started", started.size()));
      expect_start(22, 0, 0, "outage");
      expect_start(72, 0, 1, "outage");
      expect_start(163, 0, 1, "outage resync");
      expect_start(164, 0, 0, "outage resync");
      expect_start(165, 0, 0, "outage resync");
      check(frame_total[3] == 4, $sformatf("outage: layer 4 drops %0d", frame_total[3]));
    endtask

    // Jump by a rejected header and one consecutive tag, then past 255
    static task test_wrap();
      clear_observed();
      for (int j = 0; j < LAYERS; j++) push(j, make_word(WORD_HEADER, 251));
      align_links();
      for (int k = 252; k <= 259; k++) begin
        add_all(tag_t'(k), 3);
        align_links(10);
      end
      drain();
      expect_order('{252, 253, 254, 255, 0, 1, 2, 3}, "wrap");
      for (int k = 252; k <= 259; k++) expect_start(tag_t'(k), 0, 0, "wrap");
    endtask

    // Layer 6 lags most of an event, the others by a few cycles each
    static task test_skew();
      int base;
      clear_observed();
      for (int k = 4; k <= 9; k++) begin
        base = cycle + 30 * (k - 4) + 5;
        for (int j = 0; j < LAYERS; j++) add_event(j, tag_t'(k), 8, base + ((j == 5) ? 26 : 2 * j));
      end
      drain();
      expect_order('{4, 5, 6, 7, 8, 9}, "skew");
      for (int k = 4; k <= 9; k++) expect_start(tag_t'(k), 0, 0, "skew");
    endtask

    static task test_cut();
      clear_observed();
      // event 10 runs until 12 takes its buffer
      engine_hold = 1;
      add_all(10, 4);
      settle_links(10);
      add_all(11, 4);
      settle_links(10);
      add_all(12, 4);
      settle_links(10);
      check(cut_tags.size() == 1 && cut_tags[0] == 10, $sformatf("cut: cut list %p", cut_tags));
      release_engines();
      drain();
      expect_order('{10, 11, 12}, "cut in processing");
      expect_start(10, 0, 0, "cut in processing");
      expect_start(11, 0, 0, "cut in processing");

      // Output stage stalled: three events start, 16 waits for a dedup buffer
      // and loses its own buffer to 18, then starts cut in the cycle of one
      // emission.
      clear_observed();
      emit_hold   = 1;
      emit_credit = 0;
      for (int k = 13; k <= 17; k++) begin
        add_all(tag_t'(k), 3);
        settle_links(15);
      end
      check(started.size() == DEDUP_EVENTS, $sformatf(
            "dedup start: %0d started while output stalled", started.size()));
      check(!proc_valid && model.order.size() == 2 && model.all_closed(model.order[0]),
            "dedup start: event 16 filled, engines free, waiting");
      add_all(18, 3);
      settle_links(15);
      check(started.size() == DEDUP_EVENTS, "dedup start: still waiting after the cut");
      emit_credit = 1;
      settle_links(15);
      check(
          started.size() == DEDUP_EVENTS + 1 && started[DEDUP_EVENTS].tag == 16 &&
              started_at[DEDUP_EVENTS] == last_emit_cycle + 1,
          "dedup start: event 16 starts in the cycle of the emission");
      emit_hold = 0;
      drain();
      expect_order('{13, 14, 15, 16, 17, 18}, "cut before start");
      expect_start(16, 0, 1, "cut before start");
      expect_start(17, 0, 0, "cut before start");
      expect_start(18, 0, 0, "cut before start");
      check(cut_tags.size() == 0, "cut before start: no engine cut");
    endtask

    // A commit binds to event 20, which layer 3 spoils
    static task test_commit();
      ver_t v;
      clear_observed();
      v = tab_version;
      engine_hold = 1;
      add_all(19, 3);
      settle_links(10);
      for (int j = 0; j < LAYERS; j++) shadow[j] = table_of(phi_t'(200 + j), phi_t'(9000), 2);
      request_commit();
      for (int j = 0; j < LAYERS; j++) begin
        push(j, make_word(WORD_HEADER, 20));
        push(j, make_word(WORD_HIT, (j == 2) ? 30 : 20, 700));
        push(j, make_word(WORD_TRAILER, 20));
      end
      settle_links(5);
      check(bind_total == 1 && tab_version == v + 1, "commit: bound to event 20");
      release_engines();
      add_all(21, 5);
      drain();
      expect_start(20, 1, 0, "commit");
      expect_start(21, 0, 0, "commit");
      if (find_start(19) >= 0 && find_start(20) >= 0 && find_start(21) >= 0) begin
        check(started[find_start(19)].version == v && started[find_start(20
              )].version == v + 1 && started[find_start(21)].version == v + 1,
              "commit: versions of events 19 to 21");
      end
      for (int j = 0; j < LAYERS; j++) begin
        check(layer_version[j] == v + 1, $sformatf(
              "commit: layer %0d on version %0d", j + 1, layer_version[j]));
      end

      // a commit written in the cycle of a first header binds to the next event
      clear_observed();
      v = tab_version;
      engine_hold = 1;
      add_all(22, 2);
      settle_links(10);
      for (int j = 0; j < LAYERS; j++) shadow[j] = table_of(phi_t'(10), phi_t'(30000), 4);
      add_all(23, 2, cycle + 1);
      tick();  // headers of 23 driven
      tick();  // and judged in the cycle of the request
      commit_req = 1'b1;
      tick();
      commit_req = 1'b0;
      release_engines();
      settle_links(10);
      add_all(24, 2);
      drain();
      if (find_start(23) >= 0 && find_start(24) >= 0) begin
        check(started[find_start(23)].version == v && started[find_start(24)].version == v + 1,
              "commit: same-cycle request binds to the next event");
      end

      // with nothing in flight a commit applies at once
      v = tab_version;
      default_tables();
      run(3);
      for (int j = 0; j < LAYERS; j++) check(layer_version[j] == v + 1, "commit: applied at once");
    endtask

    // Layer 1 loses event 41 and delivers the header of 42 before a commit.
    // The other layers then open 41 behind 42, so the commit waits for 43.
    // Events 41 and 42 keep the old version and every layer must bin the hits
    // of 42 with the old tables.
    static task test_version_order();
      ver_t v;
      int   kept;
      clear_observed();
      add_all(40, 2);
      drain();
      v = tab_version;
      clear_observed();
      add_event(0, 42, 4);
      settle_links(5);
      for (int j = 0; j < LAYERS; j++) shadow[j] = table_of(phi_t'(2000), phi_t'(60000), 1);
      request_commit();
      for (int j = 1; j < LAYERS; j++) begin
        add_event(j, 41, 2);
        add_event(j, 42, 4);
      end
      settle_links(20);
      add_all(43, 2);
      drain();
      expect_start(41, 0, 1, "version order");
      expect_start(42, 0, 0, "version order");
      expect_start(43, 0, 0, "version order");
      if (find_start(41) >= 0 && find_start(42) >= 0 && find_start(43) >= 0) begin
        check(started[find_start(41)].version == v,
              "version order: event 41 keeps the old version");
        check(started[find_start(42)].version == v,
              "version order: event 42 keeps the old version");
        check(started[find_start(43)].version == v + 1,
              "version order: event 43 has the new version");
      end
      check(bind_total == 1 && held_total == 1, $sformatf(
            "version order: %0d binds, %0d cycles held", bind_total, held_total));
      for (int j = 0; j < LAYERS; j++) begin
        check(layer_version[j] == v + 1, $sformatf(
              "version order: layer %0d on version %0d", j + 1, layer_version[j]));
      end
      for (int j = 0; j < LAYERS; j++) begin
        kept = 0;
        foreach (layer_fills[j][n]) begin
          if (layer_fills[j][n].buf_sel == 1'b0) begin
            check(layer_fills[j][n].bin == bin_t'((inside_phi(kept + j) - phi_t'(16 * j)) >> 3),
                  $sformatf("version order: layer %0d hit %0d binned with the old tables",
                            j + 1, kept));
            kept++;
          end
        end
        check(kept == 4, $sformatf("version order: layer %0d kept %0d hits of event 42", j + 1, kept
              ));
      end
    endtask

    // Layer 1 loses event 50, and only odd tags follow until 56. Event 55
    // finds three events waiting behind 50, which still owns its buffer, so it
    // is refused and 56 can take that buffer and cut 50.
    static task test_queue_reserve();
      clear_observed();
      add_all(49, 2);
      drain();
      clear_observed();
      for (int j = 1; j < LAYERS; j++) add_event(j, 50, 2);
      settle_links(10);
      for (int k = 51; k <= 55; k += 2) begin
        add_all(tag_t'(k), 2);
        settle_links(10);
      end
      check(started.size() == 0, "queue reserve: nothing starts while 50 waits for layer 1");
      add_all(56, 2);
      drain();
      expect_order('{50, 51, 53, 56}, "queue reserve");
      expect_start(50, 0, 1, "queue reserve");
      expect_start(51, 0, 1, "queue reserve");
      expect_start(53, 0, 0, "queue reserve");
      expect_start(56, 0, 0, "queue reserve");
      for (int j = 0; j < LAYERS; j++) begin
        check(frame_total[j] == 4, $sformatf(
              "queue reserve: layer %0d drops %0d, expected the 4 words of 55", j + 1, frame_total[j]));
      end
    endtask

    // Layer 3 loses the header of 61 and opens 62 under a new table version,
    // then resynchronizes behind it with 60 and 61. Joining 61 would take the
    // layer back to the old version, so that header is rejected and 63 cuts 61.
    static task test_resync_version();
      ver_t v;
      clear_observed();
      add_all(60, 2);
      drain();
      v = tab_version;
      clear_observed();
      for (int j = 0; j < LAYERS; j++) if (j != 2) add_event(j, 61, 2);
      settle_links(10);
      for (int j = 0; j < LAYERS; j++) shadow[j] = table_of(phi_t'(100), phi_t'(40000), 2);
      request_commit();
      add_all(62, 3);
      settle_links(10);
      check(bind_total == 1 && layer_version[2] == v + 1, $sformatf(
            "resync version: %0d binds, layer 3 on version %0d", bind_total, layer_version[2]));
      push(2, make_word(WORD_HEADER, 60));
      add_event(2, 61, 2);
      settle_links(10);
      add_all(63, 2);
      drain();
      expect_order('{61, 62, 63}, "resync version");
      expect_start(61, 0, 1, "resync version");
      expect_start(62, 0, 0, "resync version");
      expect_start(63, 0, 0, "resync version");
      if (find_start(61) >= 0 && find_start(62) >= 0 && find_start(63) >= 0) begin
        check(started[find_start(61)].version == v && started[find_start(62)].version == v + 1 &&
                started[find_start(63)].version == v + 1, "resync version: versions of 61 to 63");
      end
      check(frame_total[2] == 5, $sformatf(
            "resync version: layer 3 drops %0d, expected header 60 and the 4 words of 61",
            frame_total[2]));
      for (int j = 0; j < LAYERS; j++) begin
        check(layer_version[j] == v + 1, $sformatf(
              "resync version: layer %0d on version %0d", j + 1, layer_version[j]));
      end
    endtask

    // Every layer takes 70, then 400 commits apply while nothing is in flight,
    // which moves the version by 144 (mod 256). Layers 1 and 2 open and join
    // 71 in one cycle and the other layers join it a cycle later, and none is
    // refused for its version. Then layer 3 loses the header of 72, takes 73
    // under a bound commit and resynchronizes with 71 and 72, and its header
    // of 72 is refused because 72 was opened before 73 under another version.
    static task test_many_commits();
      localparam int COMMITS = 400;
      ver_t v;
      int   base;
      clear_observed();
      add_all(70, 2);
      drain();
      v = tab_version;
      for (int i = 0; i < COMMITS; i++) begin
        for (int j = 0; j < LAYERS; j++) shadow[j] = table_of(phi_t'(8 * (i % 5)), 16'hFFFF, 3);
        request_commit();
        tick();
      end
      check(tab_version == v + ver_t'(COMMITS) && !commit_pending, $sformatf(
            "many commits: version %0d after %0d commits from %0d", tab_version, COMMITS, v));
      v = tab_version;

      // joins in the cycle of the take and one cycle later
      clear_observed();
      align_links(2);
      base = link_time[0];
      for (int j = 0; j < LAYERS; j++) add_event(j, 71, 3, (j < 2) ? base : base + 1);
      drain();
      expect_start(71, 0, 0, "many commits");
      if (find_start(71) >= 0) begin
        check(started[find_start(71)].version == v && started[find_start(71)].hits == {LAYERS{cnt_t'(3)}},
              "many commits: event 71 on the new version with every layer's hits");
      end
      check(model.version_refusals == 0, "many commits: no header refused for its version");
      for (int j = 0; j < LAYERS; j++) begin
        check(clear_total[j] == 1 && frame_total[j] == 0 && layer_version[j] == v, $sformatf(
              "many commits: layer %0d clears %0d drops %0d version %0d",
              j + 1,
              clear_total[j],
              frame_total[j],
              layer_version[j]
              ));
      end

      // an event opened before the layer's last one, on another version
      clear_observed();
      for (int j = 0; j < LAYERS; j++) if (j != 2) add_event(j, 72, 2);
      settle_links(10);
      for (int j = 0; j < LAYERS; j++) shadow[j] = table_of(phi_t'(100), phi_t'(40000), 2);
      request_commit();
      add_all(73, 3);
      settle_links(10);
      push(2, make_word(WORD_HEADER, 71));
      add_event(2, 72, 2);
      settle_links(10);
      add_all(74, 2);
      drain();
      expect_order('{72, 73, 74}, "many commits resync");
      expect_start(72, 0, 1, "many commits resync");
      expect_start(73, 0, 0, "many commits resync");
      if (find_start(72) >= 0 && find_start(73) >= 0) begin
        check(started[find_start(72)].version == v && started[find_start(73)].version == v + ver_t'(1),
              "many commits resync: versions of 72 and 73");
      end
      check(model.version_refusals == 1 && frame_total[2] == 5, $sformatf(
            "many commits resync: %0d version refusals, layer 3 drops %0d",
            model.version_refusals,
            frame_total[2]
            ));
    endtask

    // Layers 2 to 6 open 80 and 81, a commit is requested, and in one cycle
    // layer 1 sends the header of 80 and layer 2 that of 82
    static task join_under_commit(output ver_t v);
      int base;
      clear_observed();
      add_all(79, 2);
      drain();
      v = tab_version;
      clear_observed();
      for (int j = 1; j < LAYERS; j++) begin
        add_event(j, 80, 2);
        add_event(j, 81, 2);
      end
      settle_links(10);
      for (int j = 0; j < LAYERS; j++) shadow[j] = table_of(phi_t'(200), phi_t'(50000), 2);
      request_commit();
      align_links(2);
      base = link_time[0];
      add_event(0, 80, 2, base);
      add_event(1, 82, 3, base);
    endtask

    // Layer 1 joins 80 late, in the cycle in which layer 2 takes its buffer
    // with 82 under a bound commit, so layer 1 loads the tables of 82. Its
    // header of 81, opened before 82 under the old version, is then refused,
    // and 81 is cut when 83 takes its buffer.
    static task test_late_join();
      ver_t v;
      join_under_commit(v);
      add_event(0, 81, 2);
      settle_links(10);
      check(bind_total == 1 && layer_version[0] == v + ver_t'(1), $sformatf(
            "late join: %0d binds, layer 1 on version %0d", bind_total, layer_version[0]));
      for (int j = 0; j < LAYERS; j++) if (j != 1) add_event(j, 82, 3);
      settle_links(10);
      add_all(83, 2);
      drain();
      expect_order('{80, 81, 82, 83}, "late join");
      expect_start(80, 0, 1, "late join");
      expect_start(81, 0, 1, "late join");
      expect_start(82, 0, 0, "late join");
      expect_start(83, 0, 0, "late join");
      if (find_start(81) >= 0 && find_start(82) >= 0) begin
        check(started[find_start(81)].version == v && started[find_start(82)].version == v + ver_t'(1),
              "late join: versions of 81 and 82");
      end
      check(model.version_refusals == 1 && frame_total[0] == 4, $sformatf(
            "late join: %0d version refusals, layer 1 drops %0d, expected the 4 words of 81",
            model.version_refusals,
            frame_total[0]
            ));
    endtask

    // The ingest side of shadow protection by the rule: some layer has no
    // last event, or its last event is not on the latest version
    static function bit layers_hold_protection();
      for (int j = 0; j < LAYERS; j++) begin
        if (model.layer_event[j] == null || model.layer_event[j].version != tab_version) return 1;
      end
      return 0;
    endfunction

    static function bit layers_lag();
      return layer_version != {LAYERS{tab_version}};
    endfunction

    // Layer 1 joins 80 late in the cycle in which layer 2 takes its buffer
    // with 82 under a bound commit, and then sends nothing. Its last event is
    // 82, so it holds the new tables although every header it accepted
    // belongs to an event of the old version, and it stops holding the shadow
    // protected once layers 3 to 6 have taken 82 too. Layers 2 to 6 then cut
    // 82 with 84, and layer 1 comes back with 84.
    static task test_silent_link();
      ver_t v;
      int   emitted_before;
      join_under_commit(v);
      emitted_before = emitted_count;
      settle_links(10);
      check(bind_total == 1 && tab_version == v + ver_t'(1) && layer_version[0] == tab_version,
            $sformatf("silent link: %0d binds, version %0d, layer 1 on version %0d", bind_total,
                      tab_version, layer_version[0]));
      check(layers_hold_protection() && layers_lag(),
            "silent link: layers 3 to 6 on the old version keep the shadow protected");

      // layers 3 to 6 take 82, and no layer holds the shadow protected
      for (int j = 2; j < LAYERS; j++) add_event(j, 82, 3);
      settle_links(10);
      check(!layers_hold_protection() && !layers_lag(), $sformatf(
            "silent link: layer versions %p against version %0d after 82 on every other layer",
            layer_version,
            tab_version
            ));

      // 83 cuts 81 and 84 cuts 82, which passes the output stage
      for (int j = 1; j < LAYERS; j++) add_event(j, 83, 2);
      for (int j = 1; j < LAYERS; j++) add_event(j, 84, 2);
      settle_links(40);
      expect_start(82, 0, 1, "silent link");
      check(find_start(82) >= 0 && emitted_count - emitted_before > find_start(82),
            "silent link: the bound event 82 has passed the output stage");
      check(!layers_hold_protection() && !layers_lag(), $sformatf(
            "silent link: layer versions %p against version %0d after 82 has left",
            layer_version,
            tab_version
            ));

      // layer 1 returns with 84, and 85 cuts 83
      add_event(0, 84, 2);
      settle_links(10);
      add_all(85, 2);
      drain();
      expect_order('{80, 81, 82, 83, 84, 85}, "silent link");
      for (int t = 80; t <= 85; t++) expect_start(tag_t'(t), 0, t <= 83, "silent link");
      if (find_start(80) >= 0 && find_start(82) >= 0) begin
        check(started[find_start(80)].version == v && started[find_start(82)].version == v + ver_t'(1),
              "silent link: versions of 80 and 82");
      end
      check(model.version_refusals == 0, "silent link: no header refused for its version");
    endtask

    // Four tags ahead is taken, five is not
    static task test_tag_window();
      clear_observed();
      add_all(27, 2);
      settle_links(20);
      push(0, make_word(WORD_HEADER, 32));
      push(0, make_word(WORD_HIT, 32, 400));
      push(0, make_word(WORD_TRAILER, 32));
      settle_links(4);
      add_all(28, 2);
      drain();
      expect_order('{27, 28}, "tag window");
      expect_start(27, 0, 0, "tag window");
      expect_start(28, 0, 0, "tag window");
      check(frame_total[0] == 3 && clear_total[0] == 2, $sformatf(
            "tag window: layer 1 drops %0d clears %0d", frame_total[0], clear_total[0]));
    endtask

    // Layer 4 leaves event 29 open while the others wrap the tags once, so
    // its late trailer meets a new owner of the same tag and must not count.
    static task test_stale_close();
      int i;
      clear_observed();
      for (int j = 0; j < LAYERS; j++) if (j != 3) add_event(j, 29, 1);
      push(3, make_word(WORD_HEADER, 29));
      push(3, make_word(WORD_HIT, 29, 400));
      align_links(4);
      for (int k = 30; k <= 29 + 256; k++) begin
        for (int j = 0; j < LAYERS; j++) if (j != 3) add_event(j, tag_t'(k), 1);
        align_links(3);
      end
      settle_links(10);
      push(3, make_word(WORD_TRAILER, 29));
      settle_links(10);
      for (int k = 30; k <= 32; k++) begin
        add_all(tag_t'(k), 2);
        align_links(20);
      end
      drain();
      check(started.size() == 260, $sformatf("stale close: %0d events started", started.size()));
      i = started.size() - 4;
      check(i >= 0 && started[i].tag == 29 && started[i].cut,
            "stale close: second event 29 cut, not filled by the stale trailer");
      expect_start(31, 0, 0, "stale close");
      expect_start(32, 0, 0, "stale close");
    endtask

    // In one cycle layer 1 opens 34 and layer 2 takes its buffer with 36
    static task test_same_cycle();
      clear_observed();
      push(0, make_word(WORD_HEADER, 34));
      push(0, make_word(WORD_HIT, 34, 400));
      for (int j = 1; j < LAYERS; j++) add_event(j, 36, 3);
      align_links(2);
      add_event(0, 36, 3);
      drain();
      expect_order('{34, 36}, "same cycle");
      expect_start(34, 0, 1, "same cycle");
      expect_start(36, 0, 0, "same cycle");
    endtask

    static task test_reset();
      // layer 2 closes 37 with a header four tags ahead in the next cycle
      for (int j = 0; j < LAYERS; j++) if (j != 1) add_event(j, 37, 6);
      push(1, make_word(WORD_HEADER, 37));
      push(1, make_word(WORD_HEADER, 41));
      push(1, make_word(WORD_HIT, 41, 400));
      run(5);
      rst_n = 1'b0;  // in the middle of the hits
      for (int j = 0; j < LAYERS; j++) link_queue[j].delete();
      clear_stubs();
      run(2);
      check(!proc_valid && idle && fill_valid == '0 && s_tready == '0, "reset: outputs cleared");
      clear_observed();
      // words in the first cycle after reset are taken
      release_reset = 1;
      for (int j = 0; j < LAYERS; j++) link_time[j] = cycle + 1;
      add_all(95, 3);
      drain();
      expect_order('{95}, "reset");
      expect_start(95, 0, 0, "reset");
      check(window_total[0] == 3, "reset: tables back to their reset value");
      default_tables();
    endtask

    // After 96 has left, layer 2 resynchronizes onto 94 and layer 3 repeats 96
    static task test_stale_owner();
      clear_observed();
      add_all(96, 3);
      drain();
      push(1, make_word(WORD_HEADER, 93));
      add_event(1, 94, 2);
      push(2, make_word(WORD_HEADER, 95));
      add_event(2, 96, 2);
      settle_links(20);
      add_all(97, 3);
      drain();
      expect_order('{96, 97}, "stale owner");
      expect_start(97, 0, 0, "stale owner");
      check(clear_total[1] == 2 && clear_total[2] == 2,
            "stale owner: no buffer cleared by 94 or 96");
      check(frame_total[1] == 5 && frame_total[2] == 5, $sformatf(
            "stale owner: framing drops %0d %0d", frame_total[1], frame_total[2]));
    endtask

    // Flags, per-layer bits and hit counts of one started event, by its
    // place in the start order where a tag starts twice
    static function void expect_context(tag_t tag, bit cut, logic [LAYERS-1:0] bad,
                                           logic [LAYERS-1:0] trunc, cnt_t [LAYERS-1:0] hits,
                                           string what, int place = -1);
      int i = (place < 0) ? find_start(tag) : place;
      check(i >= 0 && i < started.size() && started[i].tag == tag, $sformatf(
            "%s: event %0d started", what, tag), 1);
      if (i < 0 || i >= started.size() || started[i].tag != tag) return;
      check(
          started[i].cut == cut && started[i].malformed == (bad != '0) &&
            started[i].layer_bad == bad && started[i].layer_trunc == trunc &&
            started[i].hits == hits,
          $sformatf(
          "%s: event %0d cut %0b malformed %0b bad %b truncated %b hits %h, expected %0b %0b %b %b %h",
          what,
          tag,
          started[i].cut,
          started[i].malformed,
          started[i].layer_bad,
          started[i].layer_trunc,
          started[i].hits,
          cut,
          bad != '0,
          bad,
          trunc,
          hits
          ), 1);
    endfunction

    // Refused headers and framing drops of one link
    static function void expect_link(int j, int refused, int drops, string what);
      int seen = link_headers[j] - clear_total[j];
      check(seen == refused && frame_total[j] == drops, $sformatf(
            "%s: layer %0d refused %0d headers and dropped %0d words, expected %0d and %0d",
            what,
            j + 1,
            seen,
            frame_total[j],
            refused,
            drops
            ), 1);
    endfunction

    static function cnt_t [LAYERS-1:0] hits_all(int n);
      return {LAYERS{cnt_t'(n)}};
    endfunction

    // Reset, with the next words on every link the first since reset
    static task reset_for_first_words();
      rst_n      = 1'b0;
      commit_req = 1'b0;
      for (int j = 0; j < LAYERS; j++) link_queue[j].delete();
      clear_stubs();
      run(3);
      clear_observed();
      release_reset = 1;
      for (int j = 0; j < LAYERS; j++) link_time[j] = cycle + 1;
    endtask

    // First headers out of reset with one corrupted tag: 219 on layer 2
    // (variant 0), 108 on layer 2 (1) or 108 on layer 1 (2) in place of 100.
    // Any other layer takes an owner that only its opener joined, and the
    // corrupted layer refuses 101 by the tag check and comes back with 102.
    static task test_first_tag(int variant);
      int    base;
      int    bad_layer = (variant == 2) ? 0 : 1;
      tag_t  bad_tag = (variant == 0) ? 219 : 108;
      string what = $sformatf("first tag %0d", variant);
      reset_for_first_words();
      for (int j = 0; j < LAYERS; j++) begin
        push(j, make_word(WORD_HEADER, (j == bad_layer) ? bad_tag : 100));
      end
      settle_links(10);
      default_tables();
      for (int j = 0; j < LAYERS; j++) begin
        push(j, make_word(WORD_TRAILER, (j == bad_layer) ? bad_tag : 100));
      end
      align_links(20);
      base = link_time[0];
      for (int k = 101; k <= 112; k++) add_all(tag_t'(k), 1 + k % 2, base + 300 * (k - 101));
      drain();

      // before 101
      case (variant)
        0: begin
          expect_order('{100, 219, 101, 102, 103, 104, 105, 106, 107, 108, 109, 110, 111, 112},
                       what);
          expect_context(100, 1, '0, '0, hits_all(0), what, 0);
          expect_context(219, 1, '0, '0, hits_all(0), what, 1);
        end
        1: begin
          expect_order('{100, 108, 100, 101, 102, 103, 104, 105, 106, 107, 108, 109, 110, 111, 112},
                       what);
          expect_context(100, 1, '0, '0, hits_all(0), what, 0);
          expect_context(108, 1, '0, '0, hits_all(0), what, 1);
          expect_context(100, 1, '0, '0, hits_all(0), what, 2);
        end
        default: begin
          expect_order('{108, 100, 101, 102, 103, 104, 105, 106, 107, 108, 109, 110, 111, 112},
                       what);
          expect_context(108, 1, '0, '0, hits_all(0), what, 0);
          expect_context(100, 1, '0, '0, hits_all(0), what, 1);
        end
      endcase

      // 101 misses the corrupted layer, then every event is whole
      begin
        cnt_t [LAYERS-1:0] hits = hits_all(2);
        hits[bad_layer] = 0;
        expect_context(101, 1, '0, '0, hits, what);
      end
      for (int k = 102; k <= 112; k++) begin
        expect_context(tag_t'(k), 0, '0, '0, hits_all(1 + k % 2), what);
      end
      if (find_start(101) >= 0) begin
        check(started[0].version == 0 && started[find_start(101)].version == 1, $sformatf(
              "%s: the commit binds to 101", what), 1);
      end
      for (int j = 0; j < LAYERS; j++) begin
        expect_link(j, (j == bad_layer) ? 1 : 0, (j == bad_layer) ? 4 : 0, what);
      end
    endtask

    // Out of reset layer 1 alone opens 100. Its 97 fails the tag check and
    // 98 passes by resynchronization. The rule for unconfirmed owners covers
    // other layers only, so 98, two behind 100, is old and refused. The other
    // layers then join 100, which goes out whole.
    static task test_opener_resync();
      int    base;
      string what = "opener resync";
      reset_for_first_words();
      push(0, make_word(WORD_HEADER, 100));
      push(0, make_word(WORD_TRAILER, 100));
      push(0, make_word(WORD_HEADER, 97));
      push(0, make_word(WORD_TRAILER, 97));
      push(0, make_word(WORD_HEADER, 98));
      push(0, make_word(WORD_TRAILER, 98));
      settle_links(10);
      default_tables();
      for (int j = 1; j < LAYERS; j++) begin
        push(j, make_word(WORD_HEADER, 100));
        push(j, make_word(WORD_TRAILER, 100));
      end
      align_links(20);
      base = link_time[0];
      for (int k = 101; k <= 104; k++) add_all(tag_t'(k), 1 + k % 2, base + 300 * (k - 101));
      drain();

      expect_order('{100, 101, 102, 103, 104}, what);
      expect_context(100, 0, '0, '0, hits_all(0), what);
      for (int k = 101; k <= 104; k++) begin
        expect_context(tag_t'(k), 0, '0, '0, hits_all(1 + k % 2), what);
      end
      check(model.old_refusals == 1 && model.unconfirmed_takes == 0, $sformatf(
            "%s: %0d old headers refused and %0d unconfirmed owners taken, expected 1 and 0",
            what,
            model.old_refusals,
            model.unconfirmed_takes
            ), 1);
      expect_link(0, 2, 4, what);
      for (int j = 1; j < LAYERS; j++) expect_link(j, 0, 0, what);
    endtask

    // Layer 6 sends each event two tags late, so the owner of its buffer is
    // always newer and it accepts no header. Its corrupted header 116 fails
    // the tag check, and every other event is cut at tag + 2.
    static task test_lagging_link();
      int base;
      int drops = 0;
      clear_observed();
      base = cycle + 10;
      for (int k = 10; k <= 27; k++) begin
        int at = base + 300 * (k - 10);
        for (int j = 0; j < LAYERS - 1; j++) add_event(j, tag_t'(k), 1 + k % 2, at);
        if (k >= 12) begin
          int late = k - 2;
          push(5, make_word(WORD_HEADER, (late == 14) ? 116 : tag_t'(late)), at);
          for (int i = 0; i < 1 + late % 2; i++) begin
            push(5, make_word(WORD_HIT, tag_t'(late), inside_phi(i)));
          end
          push(5, make_word(WORD_TRAILER, tag_t'(late)));
          drops += 3 + late % 2;
        end
      end
      settle_links(200);
      expect_order('{10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25},
                   "lagging link");
      for (int k = 10; k <= 25; k++) begin
        cnt_t [LAYERS-1:0] hits = hits_all(1 + k % 2);
        hits[5] = 0;
        expect_context(tag_t'(k), 1, '0, '0, hits, "lagging link");
      end
      for (int j = 0; j < LAYERS - 1; j++) expect_link(j, 0, 0, "lagging link");
      expect_link(5, 16, drops, "lagging link");
    endtask

    // Every link is silent while the source moves on by 130 tags. The first
    // tag back fails the tag check and the next one takes its buffer from a
    // long gone owner. With layer 6 silent throughout (silent set) the owners
    // are never filled and still wait, and the returning tags cut them.
    static task test_long_outage(bit silent);
      int                base;
      int                links = silent ? LAYERS - 1 : LAYERS;
      cnt_t [LAYERS-1:0] hits = hits_all(2);
      string             what = silent ? "long outage silent layer" : "long outage";
      clear_observed();
      base = cycle + 10;
      for (int k = 0; k <= 147; k++) begin
        if (k > 5 && k < 136) continue;
        for (int j = 0; j < links; j++) add_event(j, tag_t'(30 + k), 2, base + 216 * k);
      end
      if (silent) begin
        hits[5] = 0;
        settle_links(200);
        expect_order('{30, 31, 32, 33, 34, 35, 167, 168, 169, 170, 171, 172, 173, 174, 175}, what);
      end else begin
        drain();
        expect_order('{30, 31, 32, 33, 34, 35, 167, 168, 169, 170, 171, 172, 173, 174, 175, 176,
                       177}, what);
      end
      for (int k = 0; k <= 147; k++) begin
        if ((k <= 5 || k >= 137) && (!silent || k <= 145)) begin
          expect_context(tag_t'(30 + k), silent, '0, '0, hits, what);
        end
      end
      for (int j = 0; j < links; j++) expect_link(j, 1, 4, what);
      if (silent) expect_link(5, 0, 0, what);
    endtask

    // Layer 1 leaves 40 open and loses 41. Its header of 42, sent with the
    // others' in one cycle, closes 40 as malformed before taking its buffer.
    static task test_malformed_take();
      int                base;
      cnt_t [LAYERS-1:0] hits;
      clear_observed();
      for (int j = 1; j < LAYERS; j++) add_event(j, 40, 2);
      push(0, make_word(WORD_HEADER, 40));
      for (int i = 0; i < 3; i++) push(0, make_word(WORD_HIT, 40, inside_phi(i)));
      for (int j = 1; j < LAYERS; j++) add_event(j, 41, 2);
      align_links(4);
      base = link_time[0];
      add_all(42, 2, base);
      settle_links(20);
      add_all(43, 2);
      drain();
      expect_order('{40, 41, 42, 43}, "malformed take");
      hits = hits_all(2);
      hits[0] = 3;
      expect_context(40, 1, 6'b000001, '0, hits, "malformed take");
      hits[0] = 0;
      expect_context(41, 1, '0, '0, hits, "malformed take");
      expect_context(42, 0, '0, '0, hits_all(2), "malformed take");
      expect_context(43, 0, '0, '0, hits_all(2), "malformed take");
      for (int j = 0; j < LAYERS; j++) expect_link(j, 0, 0, "malformed take");
    endtask

    // In one cycle layer 1's header of 51 closes its open 50 and joins 51,
    // and layer 2's header of 52 takes the buffer of 50
    static task test_malformed_join();
      int base;
      clear_observed();
      for (int j = 1; j < LAYERS; j++) begin
        add_event(j, 50, 2);
        add_event(j, 51, 2);
      end
      push(0, make_word(WORD_HEADER, 50));
      for (int i = 0; i < 2; i++) push(0, make_word(WORD_HIT, 50, inside_phi(i)));
      align_links(4);
      base = link_time[0];
      add_event(0, 51, 2, base);
      add_event(1, 52, 2, base);
      settle_links(10);
      for (int j = 0; j < LAYERS; j++) if (j != 1) add_event(j, 52, 2);
      drain();
      expect_order('{50, 51, 52}, "malformed join");
      expect_context(50, 1, 6'b000001, '0, hits_all(2), "malformed join");
      expect_context(51, 0, '0, '0, hits_all(2), "malformed join");
      expect_context(52, 0, '0, '0, hits_all(2), "malformed join");
      for (int j = 0; j < LAYERS; j++) expect_link(j, 0, 0, "malformed join");
    endtask

    // Layer 1 closes 60 in the cycle in which layer 2's header of 62 takes
    // its buffer: with a hit of another tag (kind 0), an invalid word (1) or
    // its trailer after 129 hits (2)
    static task test_close_take(int kind);
      int                base;
      int                sent = (kind == 2) ? 129 : 3;
      cnt_t [LAYERS-1:0] hits;
      string             what = $sformatf("close take %0d", kind);
      clear_observed();
      for (int j = 1; j < LAYERS; j++) begin
        add_event(j, 60, 2);
        add_event(j, 61, 2);
      end
      push(0, make_word(WORD_HEADER, 60));
      for (int i = 0; i < sent; i++) push(0, make_word(WORD_HIT, 60, inside_phi(i)));
      align_links(2);
      base = link_time[0];
      case (kind)
        0: push(0, make_word(WORD_HIT, 65, inside_phi(0)), base);
        1: push(0, make_word(WORD_INVALID, 60), base);
        default: push(0, make_word(WORD_TRAILER, 60), base);
      endcase
      add_event(1, 62, 2, base);
      settle_links(10);
      add_event(0, 61, 2);
      settle_links(10);
      for (int j = 0; j < LAYERS; j++) if (j != 1) add_event(j, 62, 2);
      drain();
      expect_order('{60, 61, 62}, what);
      hits = hits_all(2);
      hits[0] = (kind == 2) ? 128 : 3;
      expect_context(60, 1, (kind == 2) ? 6'b000000 : 6'b000001,
                     (kind == 2) ? 6'b000001 : 6'b000000, hits, what);
      expect_context(61, 0, '0, '0, hits_all(2), what);
      expect_context(62, 0, '0, '0, hits_all(2), what);
      for (int j = 0; j < LAYERS; j++) expect_link(j, 0, 0, what);
    endtask

    // Event 10 waits for layer 6 with two events behind it, and layer 1's
    // header of 15 would open a fourth. Layer 6's trailer fills 10 in cycle F
    // and the header comes in F + delay, so it is refused for a delay of 0
    // only. Events 16 to 18 then clear what is left.
    static task test_fourth_place(int delay);
      int    a;
      int    f;
      string what = $sformatf("fourth place %0d", delay);
      clear_observed();
      align_links(4);
      a = link_time[0];
      f = a + 30;
      for (int j = 0; j < LAYERS; j++) push(j, make_word(WORD_HEADER, 10), a);
      for (int j = 0; j < LAYERS - 1; j++) push(j, make_word(WORD_TRAILER, 10), a + 2);
      push(0, make_word(WORD_HEADER, 11), a + 5);
      push(0, make_word(WORD_TRAILER, 11), a + 6);
      push(1, make_word(WORD_HEADER, 13), a + 7);
      push(1, make_word(WORD_TRAILER, 13), a + 8);
      push(5, make_word(WORD_TRAILER, 10), f);
      push(0, make_word(WORD_HEADER, 15), f + delay);
      push(0, make_word(WORD_TRAILER, 15), f + delay + 1);
      settle_links(40);
      check(clear_total[0] == ((delay == 0) ? 2 : 3), $sformatf(
            "%s: layer 1 accepted %0d headers", what, clear_total[0]), 1);
      for (int k = 16; k <= 18; k++) begin
        add_all(tag_t'(k), 1);
        align_links(10);
      end
      drain();
      if (delay == 0) expect_order('{10, 11, 13, 16, 17, 18}, what);
      else expect_order('{10, 11, 13, 15, 16, 17, 18}, what);
      expect_context(10, 0, '0, '0, hits_all(0), what);
      expect_context(11, 1, '0, '0, hits_all(0), what);
      expect_context(13, 1, '0, '0, hits_all(0), what);
      if (delay != 0) expect_context(15, 1, '0, '0, hits_all(0), what);
      begin
        cnt_t [LAYERS-1:0] hits = '0;
        hits[0] = 1;
        hits[1] = 1;
        expect_context(16, 1, '0, '0, hits, what);
      end
      expect_context(17, 0, '0, '0, hits_all(1), what);
      expect_context(18, 0, '0, '0, hits_all(1), what);
      expect_link(0, (delay == 0) ? 1 : 0, (delay == 0) ? 2 : 0, what);
      expect_link(1, 0, 0, what);
      for (int j = 2; j < LAYERS; j++) expect_link(j, 1, 3, what);
    endtask

    // Layer 3 sends 40 and 41 in place of 60 while 59, which it joined, is
    // filled. With 59 still processing (left clear) 41 is refused as far
    // behind it, and only 60 is lost. Once 59 has left (left set) 41 takes
    // its buffer, 60 and 61 are lost, and 41 goes out cut.
    static task test_far_owner(bit left);
      cnt_t [LAYERS-1:0] hits;
      string             what = left ? "far owner left" : "far owner in use";
      clear_observed();
      engine_hold = !left;
      add_all(59, 2);
      settle_links(30);
      check(proc_valid == !left, $sformatf("%s: 59 processing %0b", what, proc_valid), 1);
      for (int j = 0; j < LAYERS; j++) if (j != 2) add_event(j, 60, 2);
      push(2, make_word(WORD_HEADER, 40));
      add_event(2, 41, 2);
      settle_links(20);
      check(clear_total[2] == (left ? 2 : 1), $sformatf(
            "%s: layer 3 accepted %0d headers", what, clear_total[2]), 1);
      release_engines();
      settle_links(40);
      for (int k = 61; k <= 63; k++) begin
        add_all(tag_t'(k), 2);
        align_links(10);
      end
      drain();
      hits = hits_all(2);
      hits[2] = 0;
      expect_context(59, 0, '0, '0, hits_all(2), what);
      expect_context(60, 1, '0, '0, hits, what);
      if (left) begin
        expect_order('{59, 60, 41, 61, 62, 63}, what);
        expect_context(61, 1, '0, '0, hits, what);
        hits    = '0;
        hits[2] = 2;
        expect_context(41, 1, '0, '0, hits, what);
      end else begin
        expect_order('{59, 60, 61, 62, 63}, what);
        expect_context(61, 0, '0, '0, hits_all(2), what);
      end
      expect_context(62, 0, '0, '0, hits_all(2), what);
      expect_context(63, 0, '0, '0, hits_all(2), what);
      for (int j = 0; j < LAYERS; j++) expect_link(j, (j == 2) ? 2 : 0, (j == 2) ? 5 : 0, what);
    endtask

    // Trailers right after the 128th or the 129th hit with the engines idle,
    // so the event starts as early as the rules allow
    static task test_early_start(int sent);
      string what = $sformatf("early start %0d", sent);
      clear_observed();
      add_all(70, sent);
      drain();
      expect_order('{70}, what);
      expect_context(70, 0, '0, (sent > 128) ? '1 : '0, hits_all(128), what);
      for (int j = 0; j < LAYERS; j++) expect_link(j, 0, 0, what);
    endtask

    // Random streams with lost, spoiled, repeated and corrupted events
    // With reorder set, now and then one link loses an event and sends the
    // next one early, the other links' headers come 20 cycles late, and a
    // commit is requested in between. With far_tags set, now and then one link
    // sends two consecutive tags 17 to 76 behind or 20 to 120 ahead before
    // its event.
    static task test_random(int seed, int events, bit reorder = 0, bit far_tags = 0);
      int   checks_before = passed + failed;
      tag_t tag;
      int   base;
      int   early;  // link that sends the next event early, or -1
      bit   sent_early[LAYERS];
      void'($urandom(seed));
      clear_observed();
      engine_max = 120;
      emit_delay = 3;
      tag = tag_t'($urandom);
      base = cycle + 5;
      for (int j = 0; j < LAYERS; j++) sent_early[j] = 0;
      for (int k = 0; k < events + 4; k++) begin
        bit clean = (k >= events);  // closing events cut whatever is left
        early = (reorder && !clean && $urandom_range(3) == 0) ? $urandom_range(LAYERS - 1) : -1;
        if (early >= 0 && !sent_early[early]) begin
          add_event(early, tag + 1, $urandom_range(4), base);
        end
        for (int j = 0; j < LAYERS; j++) begin
          int   mode = clean ? 99 : $urandom_range(99);
          int   hits = ($urandom_range(49) == 0) ? 130 : $urandom_range(12);
          int   at = base + $urandom_range(12) + ((early >= 0) ? 20 : 0);
          tag_t htag = tag;
          if (j == early || sent_early[j]) begin
            sent_early[j] = (j == early) && !sent_early[j];
            continue;
          end
          if (mode < 3) continue;  // lost on this link
          if (far_tags && mode >= 12 && mode < 15) begin
            tag_t jump = (mode == 14) ? tag + tag_t'(20 + $urandom_range(100)) :
                tag - tag_t'(17 + $urandom_range(59));
            push(j, make_word(WORD_HEADER, jump), at);
            push(j, make_word(WORD_HEADER, jump + 1'b1));
            push(j, make_word(WORD_HIT, jump + 1'b1, inside_phi(j)));
            push(j, make_word(WORD_TRAILER, jump + 1'b1));
          end
          if (mode < 5) htag = tag ^ tag_t'(1 << $urandom_range(7));
          push(j, make_word(WORD_HEADER, htag, phi_t'($urandom), z_t'($urandom), 26'($urandom)),
               at);
          for (int i = 0; i < hits; i++) begin
            phi_t phi = ($urandom_range(9) == 0) ? phi_t'($urandom) : phi_t'($urandom_range(4000));
            tag_t wtag = (mode >= 5 && mode < 7 && i == hits / 2) ? tag + 1 : tag;
            lst_word_e kind = (mode == 7 && i == 0) ? WORD_INVALID : WORD_HIT;
            push(j, make_word(kind, wtag, phi, z_t'($urandom), 26'($urandom)),
                 link_time[j] + (($urandom_range(3) == 0) ? 1 : 0));
          end
          if (mode != 8) push(j, make_word(WORD_TRAILER, tag));
          if (mode == 9) add_event(j, tag, 2);  // repeated
          if (mode == 10) add_event(j, tag - 3, 2);  // old
          if (mode == 11) push(j, make_word(WORD_TRAILER, tag));  // outside
        end
        if (early >= 0) begin
          while (cycle < base + 10) tick();
          if (!commit_pending && layer_version == {LAYERS{tab_version}}) begin
            for (int j = 0; j < LAYERS; j++) shadow[j] = table_of(phi_t'(j), phi_t'(50000), 2);
            request_commit();
          end
        end

        // a commit now and then, once every layer has caught up
        if (!clean && $urandom_range(9) == 0) begin
          while (link_time[0] > cycle + 40) tick();
          if (!commit_pending && layer_version == {LAYERS{tab_version}}) begin
            for (int j = 0; j < LAYERS; j++) begin
              shadow[j] = table_of(phi_t'($urandom_range(300)),
                                   phi_t'(3000 + $urandom_range(60000)), $urandom_range(4));
            end
            request_commit();
          end
        end
        tag++;
        base += clean ? 150 : 14 + $urandom_range(30);
        while (link_time[0] > cycle + 400) tick();
      end
      drain(300);
      engine_max = 0;
      emit_delay = 2;
      $display("random seed %0d: %0d events started, %0d cut in processing, %0d commits bound, %0d held behind an opened event, %0d headers refused for the kept place, %0d for an older version, %0d as old, %0d as far, %0d far takes, %0d takes of an unconfirmed owner, %0d checks",
               seed, started.size(), cut_tags.size(), bind_total, held_total,
               model.reserve_refusals, model.version_refusals, model.old_refusals,
               model.far_refusals, model.far_takes, model.unconfirmed_takes,
               passed + failed - checks_before);
      check(started.size() > events / 2, "random: events started");
    endtask

    static task main();
      model         = new();
      rst_n         = 1'b0;
      commit_req    = 1'b0;
      s_tvalid      = '0;
      s_tdata       = '0;
      ev_done       = '0;
      ev_emitted    = 1'b0;
      engine_hold   = 0;
      engine_cycles = 12;
      engine_max    = 0;
      emit_hold     = 0;
      emit_credit   = 0;
      emit_delay    = 2;
      release_reset = 0;
      for (int j = 0; j < LAYERS; j++) shadow[j] = '0;
      reset_dut();
      default_tables();

      if ($test$plusargs("version_order")) begin
        test_version_order();
      end else if ($test$plusargs("queue_reserve")) begin
        test_queue_reserve();
      end else if ($test$plusargs("resync_version")) begin
        test_resync_version();
      end else if ($test$plusargs("many_commits")) begin
        test_many_commits();
      end else if ($test$plusargs("late_join")) begin
        test_late_join();
      end else if ($test$plusargs("silent_link")) begin
        test_silent_link();
      end else if ($test$plusargs("first_tag")) begin
        int variant;
        if (!$value$plusargs("first_variant=%d", variant)) variant = 0;
        test_first_tag(variant);
      end else if ($test$plusargs("opener_resync")) begin
        test_opener_resync();
      end else if ($test$plusargs("far_owner")) begin
        test_far_owner($test$plusargs("far_left"));
      end else if ($test$plusargs("early_start")) begin
        int sent;
        if (!$value$plusargs("early_hits=%d", sent)) sent = 128;
        test_early_start(sent);
      end else if ($test$plusargs("lagging_link")) begin
        test_lagging_link();
      end else if ($test$plusargs("long_outage")) begin
        test_long_outage($test$plusargs("silent_layer"));
      end else if ($test$plusargs("malformed_take")) begin
        test_malformed_take();
      end else if ($test$plusargs("malformed_join")) begin
        test_malformed_join();
      end else if ($test$plusargs("close_take")) begin
        int kind;
        if (!$value$plusargs("close_kind=%d", kind)) kind = 0;
        test_close_take(kind);
      end else if ($test$plusargs("fourth_place")) begin
        int delay;
        if (!$value$plusargs("fill_delay=%d", delay)) delay = 0;
        test_fourth_place(delay);
      end else if ($test$plusargs("far_tags")) begin
        int seed;
        if (!$value$plusargs("far_seed=%d", seed)) seed = 21;
        test_random(seed, 400, 0, 1);
      end else if ($test$plusargs("reorder")) begin
        int seed;
        if (!$value$plusargs("reorder_seed=%d", seed)) seed = 14;
        test_random(seed, 400, 1);
      end else begin
        test_basic();
        test_window();
        test_truncation();
        test_framing();
        test_repeat();
        test_corrupt();
        test_outage();
        test_wrap();
        test_skew();
        test_cut();
        test_commit();
        test_tag_window();
        test_stale_close();
        test_same_cycle();
        test_reset();
        test_stale_owner();
        reset_dut();
        default_tables();
        test_random(11, 400);
        test_random(12, 400);
        test_random(13, 400);
      end
      finish_test();
    endtask
  endclass

  initial tests::main();

endmodule
