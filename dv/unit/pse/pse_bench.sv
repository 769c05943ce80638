module pse_bench
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG  = CFG_DEFAULT,
    parameter string    NAME = "default",
    parameter int       SEED = 1
) (
    output int   passed,
    output int   failed,
    output logic done
);

  localparam int ROADS = CFG.road_count;
  localparam int WATCHDOG = 400_000;

  typedef logic [ROADS-1:0] vector_t;

  typedef struct {
    int           road;
    bit           last;
    lst_seedctx_t ctx;
  } expect_t;

  logic         clk;
  logic         rst_n;
  logic         flush;
  logic         in_valid;
  logic         in_ready;
  lst_seedctx_t in_ctx;
  vector_t      in_roads;
  logic         out_valid;
  logic         out_ready;
  lst_road_t    out;
  logic         halt;

  lst_pse #(
      .CFG(CFG)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_ctx   (in_ctx),
      .in_roads (in_roads),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out      (out),
      .halt     (halt)
  );

  // CLOCK AND WATCHDOG
  int cycle;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG && !done) begin
      $display("%s: watchdog, no progress after %0d cycles", NAME, cycle);
      failed++;
      done = 1'b1;
    end
  end

  // SCOREBOARD
  expect_t expected     [$];
  int      halts;
  int      accepts;
  int      sends;
  int      first_accept;
  int      last_accept;
  int      first_send;
  int      last_send;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("%s: FAIL cycle %0d: %s", NAME, cycle, what);
    end
  endfunction

  function automatic void expect_vector(input vector_t roads, input lst_seedctx_t ctx);
    int count;
    int seen;
    count = $countones(roads);
    seen  = 0;
    for (int r = 0; r < ROADS; r++) begin
      if (roads[r]) begin
        expect_t item;
        seen++;
        item.road = r;
        item.last = (seen == count);
        item.ctx  = ctx;
        expected.push_back(item);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && flush) begin
      expected.delete();
    end else if (rst_n) begin
      if (out_valid && out_ready) begin
        if (expected.size() == 0) begin
          check(1'b0, $sformatf("road %0d reported with nothing expected", out.road));
        end else begin
          expect_t item;
          item = expected.pop_front();
          check(int'(out.road) == item.road, $sformatf(
                "road %0d reported, %0d expected", out.road, item.road));
          check(out.last == item.last, $sformatf("last %0b on road %0d", out.last, out.road));
          check(out.ctx == item.ctx, $sformatf("context of road %0d", out.road));
        end
        if (sends == 0) first_send = cycle;
        last_send = cycle;
        sends++;
      end
      if (in_valid && in_ready) begin
        expect_vector(in_roads, in_ctx);
        if (accepts == 0) first_accept = cycle;
        last_accept = cycle;
        accepts++;
      end
      if (halt) halts++;
    end
  end

  // STIMULUS
  int valid_percent;
  int ready_percent;

  function automatic vector_t random_vector();
    vector_t roads;
    int      kind;
    kind  = $urandom_range(99);
    roads = '0;
    if (kind < 45) begin
      roads[$urandom_range(ROADS-1)] = 1'b1;
    end else if (kind < 75) begin
      repeat ($urandom_range(4, 2)) roads[$urandom_range(ROADS-1)] = 1'b1;
    end else if (kind < 90) begin
      for (int r = 0; r < ROADS; r++) roads[r] = ($urandom_range(3) == 0);
    end else if (kind < 95) begin
      // one dense group
      int low;
      low = $urandom_range(ROADS - 1);
      for (int r = low; r < ROADS && r < low + 9; r++) roads[r] = 1'b1;
    end else begin
      roads = '1;
    end
    if (roads == '0) roads[0] = 1'b1;
    return roads;
  endfunction

  function automatic lst_seedctx_t random_ctx();
    lst_seedctx_t ctx;
    ctx.seed.seed_idx = cnt_t'($urandom);
    ctx.seed.hit      = lst_hit_t'({$urandom, $urandom});
    ctx.base_x        = base_t'($urandom);
    ctx.base_y        = base_t'($urandom);
    return ctx;
  endfunction

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      in_valid  = 1'b0;
      out_ready = 1'b1;
    end
  endtask

  // Sends the vectors in order and returns once the last one is taken
  task automatic send_vectors(input vector_t vectors[$]);
    foreach (vectors[i]) begin
      @(negedge clk);
      while ($urandom_range(
          99
      ) >= valid_percent) begin
        in_valid  = 1'b0;
        out_ready = ($urandom_range(99) < ready_percent);
        @(negedge clk);
      end
      in_valid  = 1'b1;
      in_roads  = vectors[i];
      in_ctx    = random_ctx();
      out_ready = ($urandom_range(99) < ready_percent);
      #1;
      while (!in_ready) begin
        @(negedge clk);
        out_ready = ($urandom_range(99) < ready_percent);
        #1;
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  task automatic drain();
    int cycles;
    cycles = 0;
    while (expected.size() != 0 && cycles < 10_000) begin
      @(negedge clk);
      in_valid  = 1'b0;
      out_ready = ($urandom_range(99) < ready_percent);
      cycles++;
    end
    idle(4);
    check(expected.size() == 0, $sformatf("%0d roads never reported", expected.size()));
  endtask

  function automatic void clear_counts();
    halts   = 0;
    accepts = 0;
    sends   = 0;
  endfunction

  function automatic int extra_roads(input vector_t vectors[$]);
    int extra;
    extra = 0;
    foreach (vectors[i]) extra += $countones(vectors[i]) - 1;
    return extra;
  endfunction

  // TESTS
  task automatic test_random(input int count, input int valid_pct, input int ready_pct);
    vector_t vectors[$];
    for (int i = 0; i < count; i++) vectors.push_back(random_vector());
    valid_percent = valid_pct;
    ready_percent = ready_pct;
    clear_counts();
    send_vectors(vectors);
    drain();
    check(halts == extra_roads(vectors), $sformatf(
          "random: %0d halts for %0d extra roads", halts, extra_roads(vectors)));
    $display("%s: random %0d vectors, valid %0d%%, ready %0d%%: %0d roads, %0d halts", NAME, count,
             valid_pct, ready_pct, sends, halts);
  endtask

  task automatic test_all_roads();
    vector_t vectors[$];
    vectors.push_back('1);
    vectors.push_back(vector_t'(1) << (ROADS - 1));
    valid_percent = 100;
    ready_percent = 100;
    clear_counts();
    send_vectors(vectors);
    drain();
    check(sends == ROADS + 1, $sformatf("all roads: %0d roads reported", sends));
    check(halts == ROADS - 1, $sformatf("all roads: %0d halts", halts));
    check(last_send - first_send == ROADS, "all roads: one road per cycle");
    $display("%s: all %0d roads: %0d halts, reported in %0d cycles", NAME, ROADS, halts,
             last_send - first_send);
  endtask

  task automatic test_single_rate(input int count);
    vector_t vectors[$];
    real     rate;
    for (int i = 0; i < count; i++) vectors.push_back(vector_t'(1) << $urandom_range(ROADS - 1));
    valid_percent = 100;
    ready_percent = 100;
    clear_counts();
    send_vectors(vectors);
    drain();
    rate = real'(accepts - 1) / real'(last_accept - first_accept);
    check(last_accept - first_accept == count - 1, "single roads: one vector per cycle");
    check(last_send - first_send == count - 1, "single roads: one road per cycle out");
    check(halts == 0, $sformatf("single roads: %0d halts", halts));
    $display("%s: back-to-back single roads: %0d vectors, %.3f vectors per cycle", NAME, count,
             rate);
  endtask

  // With no stall the output runs at one road per cycle, so the input loses
  // exactly one cycle per extra road apart from a bounded fill
  task automatic test_halt_rate(input int count);
    vector_t vectors[$];
    int roads;
    for (int i = 0; i < count; i++) begin
      vector_t v;
      v = '0;
      repeat ($urandom_range(4, 1)) v[$urandom_range(ROADS-1)] = 1'b1;
      vectors.push_back(v);
    end
    roads = extra_roads(vectors) + count;
    valid_percent = 100;
    ready_percent = 100;
    clear_counts();
    send_vectors(vectors);
    drain();
    check(last_send - first_send == roads - 1, "mixed: one road per cycle out");
    check(last_accept - first_accept <= roads - $countones(vectors[count-1]
          ) && last_accept - first_accept >= roads - $countones(vectors[count-1]) - 8, $sformatf(
          "mixed: %0d input cycles for %0d roads", last_accept - first_accept, roads));
    check(halts == extra_roads(vectors), "mixed: halts");
    $display("%s: mixed 1-4 roads: %0d vectors, %0d roads in %0d cycles", NAME, count, roads,
             last_send - first_send + 1);
  endtask

  task automatic test_flush(input int trials);
    for (int t = 0; t < trials; t++) begin
      vector_t vectors    [$];
      int      wait_sends;
      int      start;
      vectors.push_back(($urandom_range(1) == 0) ? '1 : random_vector());
      repeat (2) vectors.push_back(random_vector());
      valid_percent = 100;
      ready_percent = 30;
      send_vectors(vectors);
      wait_sends = $urandom_range(ROADS / 2);
      start = sends;
      while (sends - start < wait_sends && expected.size() != 0) begin
        out_ready = ($urandom_range(99) < 70);
        @(negedge clk);
      end
      flush     = 1'b1;
      in_valid  = 1'($urandom_range(1));
      in_roads  = random_vector();
      out_ready = 1'($urandom_range(1));
      @(negedge clk);
      flush    = 1'b0;
      in_valid = 1'b0;
      #1;
      check(!out_valid, "flush: output empty after flush");
      check(in_ready, "flush: input ready after flush");
      repeat (3) begin
        @(negedge clk);
        #1;
        check(!out_valid, "flush: nothing reported after flush");
      end
      vectors.delete();
      repeat (4) vectors.push_back(random_vector());
      valid_percent = 80;
      ready_percent = 80;
      send_vectors(vectors);
      drain();
    end
    $display("%s: flush: %0d trials", NAME, trials);
  endtask

  initial begin
    void'($urandom(SEED));
    rst_n     = 1'b0;
    flush     = 1'b0;
    in_valid  = 1'b0;
    in_roads  = '0;
    in_ctx    = '0;
    out_ready = 1'b0;
    done      = 1'b0;
    passed    = 0;
    failed    = 0;
    cycle     = 0;
    halts     = 0;
    accepts   = 0;
    sends     = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    $display("%s: lst_pse, %0d roads", NAME, ROADS);
    test_all_roads();
    test_single_rate(1000);
    test_halt_rate(1000);
    test_random(2000, 100, 100);
    test_random(2000, 60, 50);
    test_random(2000, 90, 20);
    test_flush(50);
    test_random(500, 80, 80);

    $display("%s: %0d checks passed, %0d failed", NAME, passed, failed);
    done = 1'b1;
  end

endmodule
