// Unit testbench of lst_egress: output words, rate, backpressure and buffer limits.
module tb_egress;
  import lst_pkg::*;

  localparam lst_cfg_t CFG = CFG_DEFAULT;
  localparam int ROWS = CFG.egress_rows;
  localparam int WATCHDOG = 200000;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               in_valid = 1'b0;
  lst_item_t          in = '0;
  logic               m_tvalid;
  logic               m_tready = 1'b0;
  logic        [63:0] m_tdata;
  logic               m_tlast;
  logic               stat_valid;
  lst_evstat_t        stat;

  lst_egress #(
      .CFG(CFG)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in        (in),
      .m_tvalid  (m_tvalid),
      .m_tready  (m_tready),
      .m_tdata   (m_tdata),
      .m_tlast   (m_tlast),
      .stat_valid(stat_valid),
      .stat      (stat)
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
      $display("FAIL [cycle %0d] %s", cycle, what);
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
  int unsigned rng = 32'h1234_5678;

  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int rnd_range(input int low, input int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  // ITEM GENERATION
  int tag_next = 0;

  function automatic lst_mark_t rand_mark(input int cands, input bit flagged);
    lst_mark_t mark;
    mark             = '0;
    mark.ctx.tag     = tag_t'(tag_next);
    mark.ctx.version = ver_t'(rnd());
    mark.ctx.buf_sel = 1'(tag_next);
    if (flagged) begin
      mark.ctx.malformed    = 1'(rnd());
      mark.ctx.cut          = 1'(rnd());
      mark.ctx.layer_bad    = 6'(rnd());
      mark.ctx.layer_trunc  = 6'(rnd());
      mark.flags.cut        = 1'(rnd());
      mark.flags.cand_trunc = 1'(rnd());
      mark.flags.item_trunc = 1'(rnd());
    end
    for (int l = 0; l < LAYERS; l++) mark.ctx.hits[l] = cnt_t'(rnd_range(0, 128));
    mark.prefix[0] = cnt_t'(rnd_range(0, 128));
    mark.prefix[1] = cnt_t'(rnd_range(0, 128));
    mark.seeds[0]  = cnt_t'(rnd());
    mark.seeds[1]  = cnt_t'(rnd());
    mark.cands     = cnt_t'(cands);
    return mark;
  endfunction

  function automatic lst_cand_t rand_cand();
    lst_cand_t cand;
    cand          = '0;
    cand.engine   = 1'(rnd());
    cand.seed_idx = cnt_t'(rnd_range(0, 127));
    cand.item     = item_t'(rnd());
    cand.road     = 7'(rnd());
    cand.ka       = bin_t'(rnd());
    cand.kb       = bin_t'(rnd());
    cand.kc       = bin_t'(rnd());
    cand.par.curv = par_t'(rnd());
    cand.par.phi0 = par_t'(rnd());
    cand.par.z0   = par_t'(rnd());
    cand.par.tanl = par_t'(rnd());
    cand.chi2     = 16'(rnd());
    cand.mask     = 6'(rnd());
    for (int l = 0; l < LAYERS; l++) begin
      cand.id[l]  = hit_id_t'(rnd());
      cand.phi[l] = phi_t'(rnd());
      cand.z[l]   = z_t'(rnd());
    end
    return cand;
  endfunction

  // EXPECTED WORDS
  // Packed from the output word tables of the interface specification.
  typedef struct {
    logic [63:0] data;
    logic        last;
  } word_t;

  word_t       exp_words[$];
  lst_evstat_t exp_stats[$];

  function automatic logic [63:0] pack_header(input lst_mark_t m);
    return {
      3'd1,
      m.ctx.tag,
      m.ctx.version,
      m.ctx.malformed,
      m.ctx.cut | m.flags.cut,
      m.ctx.layer_trunc,
      m.ctx.layer_bad,
      31'd0
    };
  endfunction

  function automatic logic [63:0] pack_trailer(input lst_mark_t m, input int tracks,
                                               input bit full);
    return {
      3'd7,
      m.ctx.tag,
      8'(tracks),
      m.prefix[0],
      m.prefix[1],
      m.ctx.cut | m.flags.cut,
      m.flags.cand_trunc,
      full,
      m.ctx.malformed,
      |m.ctx.layer_trunc,
      m.cands,
      m.flags.item_trunc,
      15'd0
    };
  endfunction

  function automatic logic [41:0] pack_ids(input lst_cand_t c);
    logic [41:0] ids = '0;
    for (int l = 0; l < LAYERS; l++) begin
      if (c.mask[l]) ids[7*l+:7] = c.id[l];
    end
    return ids;
  endfunction

  // Egress model: rows in use by the event stream, nothing drained while
  // the model runs (the sink is stalled in the tests that can lose data).
  int model_used;
  bit model_open;
  bit model_full;
  int model_tracks;
  bit model_lossless;  // a test that must not lose anything

  function automatic void model_item(input lst_item_t it);
    case (it.kind)
      ITEM_START: begin
        model_open   = model_lossless || (model_used <= ROWS - 2);
        model_full   = 1'b0;
        model_tracks = 0;
        if (model_open) begin
          exp_words.push_back('{pack_header(it.mark), 1'b0});
          model_used++;
        end
      end
      ITEM_CAND: begin
        if (model_open && !model_full && (model_lossless || model_used <= ROWS - 2)) begin
          exp_words.push_back('{
                              {
                                3'd2,
                                it.cand.engine,
                                it.cand.seed_idx,
                                it.cand.road,
                                it.cand.ka,
                                it.cand.kb,
                                it.cand.kc,
                                it.cand.par.curv
                              },
                              1'b0});
          exp_words.push_back(
              '{{3'd3, it.cand.par.phi0, it.cand.par.z0, it.cand.par.tanl, it.cand.mask, 1'b0}, 1'b0
              });
          exp_words.push_back('{{3'd4, it.cand.chi2, 3'd0, pack_ids(it.cand)}, 1'b0});
          model_used++;
          model_tracks++;
        end else if (model_open) begin
          model_full = 1'b1;
        end
      end
      default: begin
        lst_evstat_t st;
        st = '0;
        st.mark = it.mark;
        if (model_open) begin
          exp_words.push_back('{pack_trailer(it.mark, model_tracks, model_full), 1'b1});
          model_used++;
          st.mark.tracks = cnt_t'(model_tracks);
          st.mark.flags.egr_trunc = model_full;
        end else begin
          st.dropped = 1'b1;
        end
        exp_stats.push_back(st);
        model_open = 1'b0;
      end
    endcase
  endfunction

  // DRIVER
  bit release_pending = 1'b0;  // leave reset in the cycle of the next item

  task automatic send(input lst_item_t it);
    @(negedge clk);
    if (release_pending) begin
      rst_n = 1'b1;
      release_pending = 1'b0;
    end
    in_valid = 1'b1;
    in       = it;
    model_item(it);
  endtask

  task automatic pause(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      in_valid = 1'b0;
    end
  endtask

  // One event: header, tracks and trailer on consecutive cycles
  task automatic send_event(input int tracks, input bit flagged, input bit item_trunc = 1'b0);
    lst_item_t it;
    lst_mark_t mark;
    mark = rand_mark(tracks, flagged);
    if (item_trunc) mark.flags.item_trunc = 1'b1;
    tag_next++;
    it = '0;
    it.kind = ITEM_START;
    it.mark = mark;
    send(it);
    for (int t = 0; t < tracks; t++) begin
      it = '0;
      it.kind = ITEM_CAND;
      it.cand = rand_cand();
      send(it);
    end
    it = '0;
    it.kind = ITEM_END;
    it.mark = mark;
    send(it);
  endtask

  // SINK
  int ready_percent = 100;
  bit stall = 1'b0;

  always @(negedge clk) begin
    if (stall) m_tready <= 1'b0;
    else m_tready <= (rnd_range(1, 100) <= ready_percent);
  end

  // MONITORS
  int words_seen = 0;
  int gap_cycles = 0;  // cycles without a word while words were due
  bit count_gaps = 1'b0;
  int gap_start = 0;  // gaps count once the first word of the run is out

  int item_trunc_seen = 0;  // trailers with the item truncation bit

  always @(posedge clk) begin
    if (rst_n && m_tvalid && m_tready) begin
      words_seen++;
      if (m_tlast && m_tdata[15]) item_trunc_seen++;
      if (exp_words.size() == 0) begin
        check(1'b0, $sformatf("unexpected word %h", m_tdata));
      end else begin
        word_t w;
        w = exp_words.pop_front();
        check(m_tdata === w.data && m_tlast === w.last, $sformatf(
              "word %0d: got %h last %b, expected %h last %b",
              words_seen,
              m_tdata,
              m_tlast,
              w.data,
              w.last
              ));
      end
    end
    if (rst_n && count_gaps && words_seen > gap_start && !m_tvalid && exp_words.size() != 0) begin
      gap_cycles++;
    end
    if (rst_n && stat_valid) begin
      if (exp_stats.size() == 0) begin
        check(1'b0, "unexpected event report");
      end else begin
        lst_evstat_t st;
        st = exp_stats.pop_front();
        check(stat === st, $sformatf(
              "report of tag %0d: got dropped %b tracks %0d full %b",
              st.mark.ctx.tag,
              stat.dropped,
              stat.mark.tracks,
              stat.mark.flags.egr_trunc
              ));
      end
    end
  end

  // AXI4-Stream rule: data held while stalled
  logic [63:0] held_data;
  logic        held_last;
  logic        held = 1'b0;

  always @(posedge clk) begin
    if (rst_n && held) begin
      check(m_tvalid && m_tdata === held_data && m_tlast === held_last, "word changed under stall");
    end
    held      <= rst_n && m_tvalid && !m_tready;
    held_data <= m_tdata;
    held_last <= m_tlast;
  end

  task automatic drain(input string name);
    int wait_cycles = 0;
    pause(1);
    while ((exp_words.size() != 0 || exp_stats.size() != 0) && wait_cycles < 20000) begin
      @(negedge clk);
      wait_cycles++;
    end
    repeat (20) @(negedge clk);
    check(exp_words.size() == 0, $sformatf("%s: %0d words missing", name, exp_words.size()));
    check(exp_stats.size() == 0, $sformatf("%s: %0d reports missing", name, exp_stats.size()));
    check(!m_tvalid, $sformatf("%s: output still valid after drain", name));
    exp_words.delete();
    exp_stats.delete();
    model_used = 0;
  endtask

  // TESTS
  initial begin
    int events;
    model_used = 0;
    model_lossless = 1'b1;

    // reset, with an item in the first cycle after it ends
    repeat (4) @(negedge clk);
    check(!m_tvalid, "tvalid low in reset");
    release_pending = 1'b1;
    send_event(2, 1'b0);
    drain("first cycle after reset");

    // rate: back-to-back 20-track events, one item per cycle, ready sink
    count_gaps = 1'b1;
    gap_cycles = 0;
    gap_start  = words_seen;
    for (int e = 0; e < 12; e++) send_event(20, 1'b0);
    pause(1);
    count_gaps = 1'b0;
    drain("rate");
    check(gap_cycles == 0, $sformatf("rate: %0d idle output cycles with words due", gap_cycles));
    $display("rate: 12 back-to-back 20-track events, %0d idle output cycles", gap_cycles);

    // random events, flags and gaps under random backpressure
    ready_percent = 60;
    for (int e = 0; e < 40; e++) begin
      send_event(rnd_range(0, 40), 1'b1);
      pause(rnd_range(30, 150));
    end
    drain("backpressure");
    ready_percent = 100;

    // item truncation alone sets trailer bit 15 and the report's flag
    begin
      int seen_before;
      seen_before = item_trunc_seen;
      send_event(3, 1'b0, 1'b1);
      send_event(2, 1'b0);
      drain("item truncation");
      check(item_trunc_seen == seen_before + 1, $sformatf(
            "item truncation: %0d trailers with bit 15, expected 1", item_trunc_seen - seen_before
            ));
    end

    // a 216-cycle stall from the header of a 128-track event, then a 20-track event
    for (int variant = 0; variant < 2; variant++) begin
      fork
        begin
          send_event(128, 1'b0);
          if (variant == 1) pause(60);
          send_event(20, 1'b0);
          pause(1);
        end
        begin
          @(negedge clk);
          @(negedge clk);
          stall = 1'b1;
          repeat (216) @(negedge clk);
          stall = 1'b0;
        end
      join
      drain($sformatf("216-cycle stall, variant %0d", variant));
    end

    // overflow: three full events into a stalled sink, then one more
    model_lossless = 1'b0;
    stall = 1'b1;
    for (int e = 0; e < 3; e++) send_event(128, 1'b0);
    send_event(20, 1'b0);
    pause(10);
    check(model_used == ROWS, $sformatf("overflow: model filled %0d rows", model_used));
    stall = 1'b0;
    drain("overflow prefix");

    // reservation: exactly two rows left gives header and trailer only
    stall = 1'b1;
    send_event(128, 1'b0);
    send_event(128, 1'b0);
    send_event(120, 1'b0);
    send_event(5, 1'b0);
    send_event(0, 1'b0);
    pause(10);
    stall = 1'b0;
    drain("reservation, two rows");

    // reservation: exactly one row left drops the event whole
    stall = 1'b1;
    send_event(128, 1'b0);
    send_event(128, 1'b0);
    send_event(121, 1'b0);
    send_event(3, 1'b1);
    pause(10);
    stall = 1'b0;
    drain("reservation, one row");

    // the buffer recovers after overflow
    model_lossless = 1'b1;
    ready_percent  = 80;
    for (int e = 0; e < 5; e++) send_event(rnd_range(0, 30), 1'b1);
    drain("after overflow");
    ready_percent = 100;

    // reset in mid-traffic, then an event in the first cycle after it
    fork
      begin
        send_event(60, 1'b0);
      end
      begin
        repeat (40) @(negedge clk);
        rst_n = 1'b0;
      end
    join
    pause(1);
    repeat (3) @(negedge clk);
    check(!m_tvalid && !stat_valid, "outputs low in reset");
    exp_words.delete();
    exp_stats.delete();
    release_pending = 1'b1;
    send_event(4, 1'b1);
    drain("after reset in traffic");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "egress test failed");
    $finish;
  end

endmodule
