// Unit testbench of lst_dedup in the default and the minimal build.
module tb_dedup;
  import lst_pkg::*;

  localparam int CAP = CFG_DEFAULT.cand_count;
  localparam int WATCHDOG = 400000;
  localparam int DUTS = 2;  // 0 default build, 1 without duplicate removal

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      in_valid = 1'b0;
  lst_item_t                 in = '0;
  lst_dedup_tab_t            tab_shadow = '0;
  ver_t                      tab_shadow_version = '0;
  logic                      tab_force = 1'b0;
  ver_t           [DUTS-1:0] tab_version;
  logic           [DUTS-1:0] out_valid;
  lst_item_t      [DUTS-1:0] out;
  logic           [DUTS-1:0] ev_emitted;

  lst_dedup #(
      .CFG(CFG_DEFAULT)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .tab_shadow        (tab_shadow),
      .tab_shadow_version(tab_shadow_version),
      .tab_force         (tab_force),
      .tab_version       (tab_version[0]),
      .in_valid          (in_valid),
      .in                (in),
      .out_valid         (out_valid[0]),
      .out               (out[0]),
      .ev_emitted        (ev_emitted[0])
  );

  lst_dedup #(
      .CFG(CFG_MINIMAL)
  ) u_dut_min (
      .clk               (clk),
      .rst_n             (rst_n),
      .tab_shadow        (tab_shadow),
      .tab_shadow_version(tab_shadow_version),
      .tab_force         (tab_force),
      .tab_version       (tab_version[1]),
      .in_valid          (in_valid),
      .in                (in),
      .out_valid         (out_valid[1]),
      .out               (out[1]),
      .ev_emitted        (ev_emitted[1])
  );

  always #1 clk = !clk;

  // CHECK COUNTERS
  int passed = 0;
  int failed = 0;
  int cycle = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) $display("FAIL [cycle %0d] %s", cycle, what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // RANDOM NUMBERS
  int unsigned rng = 32'h0bad_cafe;

  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int rnd_range(input int low, input int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  // EVENTS
  class event_c;
    lst_evctx_t ctx;
    int         dup_n;
    lst_cand_t  cands [2]                   [$];  // per engine, in seed order
    cnt_t       prefix[2];
    logic       cut   [2];
    lst_item_t  stream[$];  // arrival order
  endclass

  int tag_next = 0;
  int version_now = 0;
  int dup_now = 0;

  function automatic event_c new_event(input int dup_n);
    event_c ev;
    ev = new();
    ev.ctx = '0;
    ev.ctx.tag = tag_t'(tag_next);
    ev.ctx.buf_sel = 1'(tag_next);
    ev.ctx.layer_trunc = 6'(rnd() & rnd());
    for (int l = 0; l < LAYERS; l++) ev.ctx.hits[l] = cnt_t'(rnd_range(0, 128));
    tag_next++;
    if (dup_n != dup_now) begin
      version_now++;
      dup_now = dup_n;
    end
    ev.ctx.version = ver_t'(version_now);
    ev.dup_n = dup_n;
    ev.prefix[0] = 8'd128;
    ev.prefix[1] = 8'd128;
    ev.cut[0] = 1'b0;
    ev.cut[1] = 1'b0;
    return ev;
  endfunction

  function automatic lst_cand_t new_cand(input bit engine, input int seed, input int chi2);
    lst_cand_t cand;
    cand          = '0;
    cand.engine   = engine;
    cand.seed_idx = cnt_t'(seed);
    cand.road     = 7'(rnd());
    cand.ka       = bin_t'(rnd());
    cand.kb       = bin_t'(rnd());
    cand.kc       = bin_t'(rnd());
    cand.par.curv = par_t'(rnd());
    cand.par.phi0 = par_t'(rnd());
    cand.par.z0   = par_t'(rnd());
    cand.par.tanl = par_t'(rnd());
    cand.chi2     = 16'(chi2);
    cand.mask     = '1;
    for (int l = 0; l < LAYERS; l++) begin
      cand.id[l]  = hit_id_t'(rnd());
      cand.phi[l] = phi_t'(rnd());
      cand.z[l]   = z_t'(rnd());
    end
    return cand;
  endfunction

  // Merge the two engine streams in a random order, each kept in its own order
  function automatic void make_stream(input event_c ev, input int b_first);
    lst_item_t start;
    lst_item_t item;
    lst_item_t fin    [2];
    int        next   [2];
    int        started[2];
    start = '0;
    start.kind = ITEM_START;
    start.mark.ctx = ev.ctx;
    for (int e = 0; e < 2; e++) begin
      // the other engine's fields of an END marker carry noise
      fin[e] = '0;
      fin[e].kind = ITEM_END;
      fin[e].cand.engine = 1'(e);
      fin[e].mark = lst_mark_t'({rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd()});
      fin[e].mark.ctx = ev.ctx;
      fin[e].mark.prefix[e] = ev.prefix[e];
      fin[e].mark.seeds[e] = cnt_t'(rnd());
      fin[e].mark.halts[e] = 16'(rnd());
      fin[e].mark.noroad[e] = cnt_t'(rnd());
      fin[e].mark.loop_cycles[e] = 16'(rnd());
      fin[e].mark.flags = '0;
      fin[e].mark.flags.cut = ev.cut[e];
      next[e] = 0;
      started[e] = 0;
    end
    ev.stream.delete();
    while (started[0] < 2 || started[1] < 2) begin
      int e;
      if (started[0] == 2) e = 1;
      else if (started[1] == 2) e = 0;
      else if (b_first > 0) e = 1;
      else e = int'(rnd() % 2);
      if (b_first > 0) b_first--;
      if (started[e] == 0) begin
        start.cand.engine = 1'(e);
        ev.stream.push_back(start);
        started[e] = 1;
      end else if (next[e] < ev.cands[e].size()) begin
        item = '0;
        item.kind = ITEM_CAND;
        item.cand = ev.cands[e][next[e]];
        ev.stream.push_back(item);
        next[e]++;
      end else begin
        ev.stream.push_back(fin[e]);
        started[e] = 2;
      end
    end
  endfunction

  // MODEL
  // Duplicate removal written from the interface specification.
  lst_item_t exp_q0                                                          [$];
  lst_item_t exp_q1                                                          [$];
  int        model_kept;  // tracks of the last modelled event, default build

  function automatic int shared_hits(input lst_cand_t a, input lst_cand_t b);
    int n = 0;
    for (int l = 0; l < LAYERS; l++) begin
      if (a.mask[l] && b.mask[l] && a.id[l] == b.id[l]) n++;
    end
    return n;
  endfunction

  function automatic void model_event(input event_c ev, input int dut);
    lst_cand_t order       [$];
    bit        keep        [$];
    bit        done        [$];
    int        stored = 0;
    int        dropped_seed[2];
    bit        dropped     [2];
    cnt_t      prefix      [2];
    lst_mark_t mark;
    lst_item_t item;
    int        n_order;
    lst_cand_t stored_by   [2] [$];

    dropped[0] = 0;
    dropped[1] = 0;
    foreach (ev.stream[i]) begin
      if (ev.stream[i].kind == ITEM_CAND) begin
        lst_cand_t c;
        int e;
        c = ev.stream[i].cand;
        e = int'(c.engine);
        if (stored < CAP) begin
          stored_by[e].push_back(c);
          stored++;
        end else if (!dropped[e] || int'(c.seed_idx) < dropped_seed[e]) begin
          dropped[e] = 1;
          dropped_seed[e] = int'(c.seed_idx);
        end
      end
    end
    for (int e = 0; e < 2; e++) begin
      prefix[e] = ev.prefix[e];
      if (dropped[e] && dropped_seed[e] < int'(prefix[e])) prefix[e] = cnt_t'(dropped_seed[e]);
    end

    // output order, then the prefix filter
    for (int e = 0; e < 2; e++) begin
      foreach (stored_by[e][i]) begin
        order.push_back(stored_by[e][i]);
        keep.push_back(stored_by[e][i].seed_idx < prefix[e]);
        done.push_back(0);
      end
    end
    n_order = order.size();

    // survival in rank order, only kept candidates discard
    if (dut == 0 && ev.dup_n >= 1 && ev.dup_n <= 6) begin
      bit kept_final[$];
      for (int i = 0; i < n_order; i++) kept_final.push_back(0);
      for (int r = 0; r < n_order; r++) begin
        int best = -1;
        for (int i = 0; i < n_order; i++) begin
          if (!done[i] && keep[i] && (best < 0 || order[i].chi2 < order[best].chi2)) best = i;
        end
        if (best < 0) break;
        done[best] = 1;
        kept_final[best] = 1;
        for (int i = 0; i < n_order; i++) begin
          if (i != best && kept_final[i] && shared_hits(order[i], order[best]) >= ev.dup_n) begin
            kept_final[best] = 0;
          end
        end
      end
      for (int i = 0; i < n_order; i++) keep[i] = kept_final[i];
    end

    mark = '0;
    mark.ctx = ev.ctx;
    for (int e = 0; e < 2; e++) begin
      lst_item_t fin;
      foreach (ev.stream[i]) begin
        if (ev.stream[i].kind == ITEM_END && ev.stream[i].cand.engine == 1'(e)) fin = ev.stream[i];
      end
      mark.prefix[e] = prefix[e];
      mark.seeds[e] = fin.mark.seeds[e];
      mark.halts[e] = fin.mark.halts[e];
      mark.noroad[e] = fin.mark.noroad[e];
      mark.loop_cycles[e] = fin.mark.loop_cycles[e];
    end
    mark.cands = cnt_t'(stored);
    mark.flags.cut = ev.cut[0] || ev.cut[1];
    mark.flags.cand_trunc = dropped[0] || dropped[1];

    item = '0;
    item.kind = ITEM_START;
    item.mark = mark;
    if (dut == 0) exp_q0.push_back(item);
    else exp_q1.push_back(item);
    if (dut == 0) model_kept = 0;
    for (int i = 0; i < n_order; i++) begin
      if (keep[i]) begin
        item = '0;
        item.kind = ITEM_CAND;
        item.cand = order[i];
        item.cand.phi = '0;
        item.cand.z = '0;
        if (dut == 0) begin
          exp_q0.push_back(item);
          model_kept++;
        end else begin
          exp_q1.push_back(item);
        end
      end
    end
    item = '0;
    item.kind = ITEM_END;
    item.mark = mark;
    if (dut == 0) exp_q0.push_back(item);
    else exp_q1.push_back(item);
  endfunction

  // DRIVER
  int sent = 0;
  int head_cycle = 0;
  int emitted_at_start = 0;  // events out of the default build when the last START was sent
  int slowest = 0;  // longest emission, header to trailer
  int slowest_cands = 0;
  int emitted[DUTS];
  int gap_percent = 0;
  bit release_pending = 1'b0;

  initial begin
    for (int d = 0; d < DUTS; d++) emitted[d] = 0;
  end

  task automatic run_event(input event_c ev, input int b_first);
    make_stream(ev, b_first);
    // event k waits until event k-2 has left both builds
    while (emitted[0] < sent - 1 || emitted[1] < sent - 1) begin
      @(negedge clk);
      in_valid = 1'b0;
    end
    model_event(ev, 0);
    model_event(ev, 1);
    foreach (ev.stream[i]) begin
      while (rnd_range(
          1, 100
      ) <= gap_percent) begin
        @(negedge clk);
        in_valid = 1'b0;
      end
      @(negedge clk);
      if (release_pending) begin
        rst_n = 1'b1;
        release_pending = 1'b0;
      end
      // the table follows the event that needs it, at its first marker
      if (i == 0) begin
        tab_shadow.dup_n   = 3'(ev.dup_n);
        tab_shadow_version = ev.ctx.version;
      end
      in_valid = 1'b1;
      in = ev.stream[i];
      if (i == 0) emitted_at_start = emitted[0];
    end
    @(negedge clk);
    in_valid = 1'b0;
    sent++;
  endtask

  task automatic drain(input string name);
    int wait_cycles = 0;
    while ((exp_q0.size() != 0 || exp_q1.size() != 0) && wait_cycles < 5000) begin
      @(negedge clk);
      wait_cycles++;
    end
    check(exp_q0.size() == 0 && exp_q1.size() == 0, $sformatf(
          "%s: %0d and %0d items missing", name, exp_q0.size(), exp_q1.size()));
    exp_q0.delete();
    exp_q1.delete();
  endtask

  // MONITOR
  function automatic string show(input lst_item_t it);
    if (it.kind == ITEM_CAND) begin
      return
          $sformatf("CAND e%0d seed %0d chi2 %0d", it.cand.engine, it.cand.seed_idx, it.cand.chi2);
    end
    return $sformatf(
        "%s tag %0d prefix %0d/%0d cands %0d cut %b ctrunc %b",
        it.kind == ITEM_START ? "START" : "END",
        it.mark.ctx.tag,
        it.mark.prefix[0],
        it.mark.prefix[1],
        it.mark.cands,
        it.mark.flags.cut,
        it.mark.flags.cand_trunc
    );
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int d = 0; d < DUTS; d++) begin
        if (out_valid[d]) begin
          lst_item_t exp;
          bit        empty;
          empty = (d == 0) ? (exp_q0.size() == 0) : (exp_q1.size() == 0);
          if (empty) begin
            check(1'b0, $sformatf("build %0d: unexpected %s", d, show(out[d])));
          end else begin
            exp = (d == 0) ? exp_q0.pop_front() : exp_q1.pop_front();
            check(out[d] === exp, $sformatf(
                  "build %0d: got %s, expected %s", d, show(out[d]), show(exp)));
          end
          check(ev_emitted[d] == (out[d].kind == ITEM_END), "ev_emitted with the trailer");
        end else begin
          check(!ev_emitted[d], "ev_emitted without output");
        end
        if (d == 0 && out_valid[0] && out[0].kind == ITEM_START) head_cycle = cycle;
        if (d == 0 && ev_emitted[0] && cycle - head_cycle > slowest) begin
          slowest = cycle - head_cycle;
          slowest_cands = int'(out[0].mark.cands);
        end
        if (ev_emitted[d]) emitted[d]++;
      end
    end
  end

  // DIRECTED EVENTS
  function automatic lst_cand_t with_ids(input lst_cand_t c, input int base);
    lst_cand_t r = c;
    for (int l = 0; l < LAYERS; l++) r.id[l] = hit_id_t'(base + l);
    return r;
  endfunction

  task automatic test_threshold();
    for (int n = 0; n <= 7; n++) begin
      event_c ev;
      int expect_kept;
      ev = new_event(n);
      expect_kept = 0;
      for (int k = 0; k <= 6; k++) begin
        lst_cand_t first;
        lst_cand_t second;
        first  = with_ids(new_cand(1'b0, k, 10), 8 * k);
        second = with_ids(new_cand(1'b1, k, 20), 64 + 8 * k);
        for (int l = 0; l < k; l++) second.id[l] = first.id[l];
        ev.cands[0].push_back(first);
        ev.cands[1].push_back(second);
        expect_kept += (n >= 1 && n <= 6 && k >= n) ? 1 : 2;
      end
      run_event(ev, 0);
      check(model_kept == expect_kept, $sformatf(
            "threshold %0d: model keeps %0d of 14", n, model_kept));
    end
    drain("threshold");
  endtask

  task automatic test_ties();
    event_c ev;
    lst_cand_t c;
    // equal chi-square: A before B, and the earlier one within an engine
    ev = new_event(6);
    c  = with_ids(new_cand(1'b1, 0, 5), 0);
    ev.cands[1].push_back(c);
    c = with_ids(new_cand(1'b0, 3, 5), 0);
    ev.cands[0].push_back(c);
    c = with_ids(new_cand(1'b0, 4, 5), 0);
    ev.cands[0].push_back(c);
    run_event(ev, 2);
    check(model_kept == 1, "ties: model keeps one of three");
    ev = new_event(6);
    c  = with_ids(new_cand(1'b1, 1, 7), 20);
    ev.cands[1].push_back(c);
    c = with_ids(new_cand(1'b1, 2, 7), 20);
    ev.cands[1].push_back(c);
    run_event(ev, 3);
    check(model_kept == 1, "ties: model keeps one of two");
    drain("ties");
  endtask

  task automatic test_survivor();
    event_c ev;
    lst_cand_t p;
    lst_cand_t m;
    lst_cand_t q;
    ev = new_event(3);
    p  = with_ids(new_cand(1'b0, 0, 2), 0);
    m  = with_ids(new_cand(1'b0, 1, 5), 40);
    q  = with_ids(new_cand(1'b1, 0, 6), 80);
    for (int l = 0; l < 3; l++) m.id[l] = p.id[l];
    for (int l = 3; l < 6; l++) m.id[l] = q.id[l];
    ev.cands[0].push_back(p);
    ev.cands[0].push_back(m);
    ev.cands[1].push_back(q);
    run_event(ev, 0);
    check(
        model_kept == 2 && exp_q0.size() >= 3 && exp_q0[exp_q0.size()-3].cand.chi2 == 2
          && exp_q0[exp_q0.size()-2].cand.chi2 == 6,
        "survivor rule: model keeps P and Q");
    drain("survivor rule");
  endtask

  task automatic test_prefix();
    event_c ev;
    lst_cand_t c;
    ev = new_event(6);
    for (int s = 0; s < 10; s++) begin
      c = with_ids(new_cand(1'b0, s, 9), 10 * s);
      ev.cands[0].push_back(c);
    end
    // beyond the prefix with the best chi-square, and a copy of seed 2
    ev.cands[0][7] = with_ids(ev.cands[0][7], 20);
    ev.cands[0][7].chi2 = 0;
    for (int s = 0; s < 4; s++) ev.cands[1].push_back(new_cand(1'b1, s, 1));
    ev.prefix[0] = 5;
    ev.prefix[1] = 0;
    ev.cut[0] = 1'b1;
    run_event(ev, 0);
    check(model_kept == 5, "prefix: model keeps seeds 0 to 4 of A");
    drain("prefix filter");
  endtask

  task automatic test_overflow();
    event_c ev;
    ev = new_event(2);
    // two candidates per seed hit of A, so the stored half of a cut seed hit goes too
    for (int s = 0; s < 50; s++) begin
      ev.cands[0].push_back(new_cand(1'b0, s, rnd_range(0, 50)));
      ev.cands[0].push_back(new_cand(1'b0, s, rnd_range(0, 50)));
    end
    for (int s = 0; s < 60; s++) ev.cands[1].push_back(new_cand(1'b1, s, rnd_range(0, 50)));
    run_event(ev, 0);
    check(exp_q0[exp_q0.size()-1].mark.flags.cand_trunc, "overflow: model flags it");
    ev = new_event(2);
    for (int s = 0; s < 130; s++) ev.cands[1].push_back(new_cand(1'b1, s, 3));
    ev.prefix[1] = 130;
    run_event(ev, 0);
    check(exp_q0[exp_q0.size()-1].mark.prefix[1] == 128, "overflow: B prefix ends at 128");
    drain("overflow");
  endtask

  // The next event's START, with a new threshold, arrives while this one is emitted
  task automatic test_latch();
    event_c ev;
    for (int k = 0; k < 2; k++) begin
      ev = new_event(k == 0 ? 3 : 5);
      for (int s = 0; s < 50; s++) begin
        lst_cand_t first;
        lst_cand_t second;
        first  = with_ids(new_cand(1'b0, s, 10 + s), 0);
        second = with_ids(new_cand(1'b1, s, 20 + s), 0);
        for (int l = 0; l < LAYERS; l++) begin
          first.id[l]  = hit_id_t'(rnd());
          second.id[l] = hit_id_t'(rnd());
        end
        for (int l = 0; l < (k == 0 ? 3 : 5); l++) second.id[l] = first.id[l];
        ev.cands[0].push_back(first);
        ev.cands[1].push_back(second);
      end
      run_event(ev, 0);
      check(model_kept <= 52 && model_kept >= 50, $sformatf("latch: model keeps %0d", model_kept));
      if (k == 1) begin
        check(emitted_at_start == sent - 2, "latch: the next START arrives during emission");
      end
    end
    drain("threshold latched per buffer");
  endtask

  task automatic test_random(input int events);
    for (int k = 0; k < events; k++) begin
      event_c ev;
      int dup_n;
      int pool;
      dup_n = (rnd_range(1, 100) <= 20) ? rnd_range(0, 7) : dup_now;
      ev = new_event(dup_n);
      pool = rnd_range(2, 8);
      for (int e = 0; e < 2; e++) begin
        int count;
        int seed;
        count = (rnd_range(1, 100) <= 10) ? rnd_range(60, 100) : rnd_range(0, 40);
        seed  = 0;
        for (int i = 0; i < count; i++) begin
          lst_cand_t c;
          seed += (rnd_range(1, 100) <= 60) ? 1 : 0;
          c = new_cand(1'(e), seed, rnd_range(0, 12));
          c.mask = 6'(rnd()) | (e == 0 ? 6'b000111 : 6'b111000);
          for (int l = 0; l < LAYERS; l++) c.id[l] = hit_id_t'(rnd_range(0, pool - 1));
          ev.cands[e].push_back(c);
        end
        ev.prefix[e] = cnt_t'((rnd_range(1, 100) <= 20) ? rnd_range(0, seed + 1) : seed + 1);
        ev.cut[e] = (rnd_range(1, 100) <= 10);
      end
      run_event(ev, 0);
    end
    drain("random");
  endtask

  // TESTS
  initial begin
    repeat (3) @(negedge clk);
    check(out_valid == '0 && ev_emitted == '0, "outputs low in reset");
    release_pending = 1'b1;

    test_threshold();
    test_ties();
    test_survivor();
    test_prefix();
    test_overflow();
    test_latch();
    gap_percent = 30;
    test_random(150);
    gap_percent = 0;
    test_random(150);

    // reset in mid-traffic, then an event in the first cycle after it
    begin
      event_c ev;
      ev = new_event(dup_now);
      for (int s = 0; s < 60; s++) ev.cands[0].push_back(new_cand(1'b0, s, s));
      fork
        run_event(ev, 0);
        begin
          repeat (50) @(negedge clk);
          rst_n = 1'b0;
        end
      join
      repeat (3) @(negedge clk);
      check(out_valid == '0 && ev_emitted == '0, "outputs low in reset");
      exp_q0.delete();
      exp_q1.delete();
      sent = 0;
      emitted[0] = 0;
      emitted[1] = 0;
      // the table returns to version 0 with the reset
      version_now = 0;
      dup_now = 0;
      release_pending = 1'b1;
      test_random(20);
    end

    $display("emission: longest %0d cycles from header to trailer, %0d candidates", slowest,
             slowest_cands);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "dedup test failed");
    $finish;
  end

endmodule
