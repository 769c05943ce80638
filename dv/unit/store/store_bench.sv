// Randomized and directed checks of the hit store at one build size.
module store_bench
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

  localparam int unsigned BINS = CFG.bin_count;
  localparam int unsigned HITS = CFG.hit_count;
  localparam int unsigned BW = $clog2(BINS);
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned TRACKED = (HITS < 16) ? HITS : 16;  // hit ids with a checker

  // Fill patterns
  localparam int unsigned FILL_RANDOM = 0;  // uniform bins mixed with a dense cluster
  localparam int unsigned FILL_ONE_BIN = 1;
  localparam int unsigned FILL_SPREAD = 2;  // one hit in each of HITS bins, two bins apart

  // Reader modes
  localparam int unsigned READ_OFF = 0;
  localparam int unsigned READ_RANDOM = 1;
  localparam int unsigned READ_LIST = 2;

  typedef struct packed {
    lst_hit_t hit;
    logic     last;
  } expect_t;

  typedef expect_t expect_list_t[$];
  typedef lst_rdreq_t request_list_t[$];

  // DUT SIGNALS
  logic                          clk = 1'b0;
  logic                          rst_n;
  logic                          fill_valid;
  lst_fill_t                     fill;
  logic                          clear_valid;
  logic                          clear_buf;
  logic                          proc_valid;
  logic                          proc_buf;
  logic                          rd_flush;
  logic       [   BINS-1:0]      bitmap;
  cnt_t                          count;
  logic       [        1:0]      rd_req_valid;
  logic       [        1:0]      rd_req_ready;
  lst_rdreq_t [        1:0]      rd_req;
  logic       [        1:0]      rd_rsp_valid;
  logic       [        1:0]      rd_rsp_ready;
  lst_rdrsp_t [        1:0]      rd_rsp;
  logic                          seed_rd_en;
  hit_id_t                       seed_rd_idx;
  lst_hit_t                      seed_rd_hit;
  logic       [TRACKED-1:0][1:0] track_pick;

  always #1 clk = ~clk;

  lst_store #(
      .CFG      (CFG),
      .SEED_LIST(1'b1)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .fill_valid  (fill_valid),
      .fill        (fill),
      .clear_valid (clear_valid),
      .clear_buf   (clear_buf),
      .proc_valid  (proc_valid),
      .proc_buf    (proc_buf),
      .rd_flush    (rd_flush),
      .bitmap      (bitmap),
      .count       (count),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req      (rd_req),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_ready(rd_rsp_ready),
      .rd_rsp      (rd_rsp),
      .seed_rd_en  (seed_rd_en),
      .seed_rd_idx (seed_rd_idx),
      .seed_rd_hit (seed_rd_hit)
  );

  // BUFFER CONTENTS
  // Checked at the small sizes only, through the flop model of the RAMs,
  // because the unrolled check of a full-size store takes minutes to build.
  if (HITS * 64 <= 4096) begin : g_shape
    localparam int unsigned IW = $clog2(HITS);

    logic [1:0][HITS-1:0][    63:0]       seed_state;
    logic [1:0][     1:0][HITS-1:0][63:0] word_state;
    logic [1:0][BINS-1:0][  IW-1:0]       head_state;
    logic [1:0][BINS-1:0][  IW-1:0]       remain_state;
    cnt_t [1:0]                           filled;

    for (genvar b = 0; b < 2; b++) begin : g_buf
      for (genvar k = 0; k < BINS; k++) begin : g_bin
        assign head_state[b][k]   = u_dut.head_q[b][k%2][k/2];
        assign remain_state[b][k] = u_dut.remain_tab[b][k%2][k/2];
      end
      for (genvar i = 0; i < HITS; i++) begin : g_hit
        assign word_state[b][0][i] = u_dut.g_buf[b].g_bank[0].u_ram.g_flops.mem[i];
        assign word_state[b][1][i] = u_dut.g_buf[b].g_bank[1].u_ram.g_flops.mem[i];
        assign seed_state[b][i]    = u_dut.g_seed.g_buf[b].u_ram.g_flops.mem[i];
      end
    end

    lst_store_shape_check #(
        .CFG      (CFG),
        .SEED_LIST(1'b1)
    ) u_shape (
        .clk         (clk),
        .rst_n       (rst_n),
        .fill_valid  (fill_valid),
        .fill        (fill),
        .clear_valid (clear_valid),
        .clear_buf   (clear_buf),
        .bitmap_state(u_dut.bitmap_q),
        .hits_state  (u_dut.hits_q),
        .head_state  (head_state),
        .remain_state(remain_state),
        .word_state  (word_state),
        .seed_state  (seed_state),
        .filled      (filled)
    );
  end

  // EXACTLY-ONCE CHECKERS
  // Each checker follows one hit id through randomly picked requests of both readers.
  for (genvar h = 0; h < TRACKED; h++) begin : g_track
    logic [1:0][7:0] outstanding;

    lst_store_check u_check (
        .clk         (clk),
        .rst_n       (rst_n),
        .fill_valid  (fill_valid),
        .fill        (fill),
        .clear_valid (clear_valid),
        .clear_buf   (clear_buf),
        .proc_buf    (proc_buf),
        .rd_flush    (rd_flush),
        .rd_req_valid(rd_req_valid),
        .rd_req_ready(rd_req_ready),
        .rd_req      (rd_req),
        .rd_rsp_valid(rd_rsp_valid),
        .rd_rsp_ready(rd_rsp_ready),
        .rd_rsp      (rd_rsp),
        .track_id    (hit_id_t'(h * HITS / TRACKED + h % 3)),
        .track_pick  (track_pick[h]),
        .outstanding (outstanding)
    );
  end

  // RANDOM NUMBERS
  int unsigned rng_state = 32'h1234_5678 ^ SEED;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return (rnd() % 100) < percent;
  endfunction

  // MODEL
  lst_hit_t model_hit[2] [HITS];
  int       model_n  [2];
  int       errors;
  longint   cycle;

  function automatic bit model_occupied(input bit b, input int bin);
    for (int id = 0; id < model_n[b]; id++) begin
      if (int'(model_hit[b][id].bin) == bin) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [BINS-1:0] model_bitmap(input bit b);
    logic [BINS-1:0] result = '0;
    for (int id = 0; id < model_n[b]; id++) begin
      result[model_hit[b][id].bin[BW-1:0]] = 1'b1;
    end
    return result;
  endfunction

  // Expected responses of one request, bin K-1 first, newest first in a bin
  function automatic expect_list_t expect_request(input bit b, input lst_rdreq_t request);
    expect_list_t queue;
    for (int part = 0; part < 2; part++) begin
      int bin;
      if (part == 0 && !request.rd_km1) continue;
      if (part == 1 && !request.rd_k) continue;
      bin = int'(request.bin) - ((part == 0) ? 1 : 0);
      for (int id = model_n[b] - 1; id >= 0; id--) begin
        if (int'(model_hit[b][id].bin) == bin)
          queue.push_back('{hit: model_hit[b][id], last: 1'b0});
      end
    end
    if (queue.size() > 0) queue[queue.size()-1].last = 1'b1;
    return queue;
  endfunction

  task automatic error(input string message);
    errors++;
    if (errors <= 20) $display("%s: FAIL cycle %0d: %s", NAME, cycle, message);
  endtask

  // CYCLE COUNT AND WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int h = 0; h < TRACKED; h++) begin
      track_pick[h] <= {chance(20), chance(20)};
    end
    if (cycle > longint'(WATCHDOG) && !done) begin
      $display("%s: watchdog, no progress after %0d cycles", NAME, cycle);
      failed++;
      done = 1'b1;
    end
  end

  // READERS
  request_list_t req_list         [2];
  expect_list_t  expect_q         [2];

  int unsigned   read_mode        [2];
  int unsigned   req_percent      [2];  // chance of a new request in a cycle
  int unsigned   rsp_percent      [2];  // chance of rd_rsp_ready in a cycle
  int            req_left         [2];  // requests still to issue
  int            occupied         [$];  // bins of the processing buffer with hits
  longint        rsp_hits         [2];
  longint        rsp_first        [2];
  longint        rsp_final        [2];
  longint        req_first        [2];  // first accepted request
  longint        checked_hits;
  longint        checked_requests;
  longint        requests_done    [2];

  function automatic lst_rdreq_t random_request();
    lst_rdreq_t request;
    int         bin = occupied[rnd()%occupied.size()];
    request = '0;
    case (rnd() % 3)
      0: begin
        request.bin    = bin_t'(bin);
        request.rd_k   = 1'b1;
        request.rd_km1 = (bin > 0) && model_occupied(proc_buf, bin - 1) && chance(70);
      end
      1: begin
        if (bin + 1 < int'(BINS)) begin
          request.bin    = bin_t'(bin + 1);
          request.rd_km1 = 1'b1;
          request.rd_k   = model_occupied(proc_buf, bin + 1) && chance(70);
        end else begin
          request.bin  = bin_t'(bin);
          request.rd_k = 1'b1;
        end
      end
      default: begin
        request.bin  = bin_t'(bin);
        request.rd_k = 1'b1;
      end
    endcase
    return request;
  endfunction

  for (genvar r = 0; r < 2; r++) begin : g_reader
    always @(posedge clk) begin
      if (!rst_n) begin
        rd_req_valid[r] <= 1'b0;
        rd_req[r]       <= '0;
        rd_rsp_ready[r] <= 1'b0;
      end else begin
        // responses
        if (rd_rsp_valid[r] && expect_q[r].size() == 0) begin
          error($sformatf("reader %0d response without a request", r));
        end else if (rd_rsp_valid[r] && rd_rsp_ready[r]) begin
          automatic expect_t want = expect_q[r].pop_front();
          if (rd_rsp[r].hit !== want.hit || rd_rsp[r].last !== want.last) begin
            error($sformatf(
                  "reader %0d got id %0d bin %0d last %0d, expected id %0d bin %0d last %0d",
                  r,
                  rd_rsp[r].hit.id,
                  rd_rsp[r].hit.bin,
                  rd_rsp[r].last,
                  want.hit.id,
                  want.hit.bin,
                  want.last
                  ));
          end
          if (rsp_hits[r] == 0) rsp_first[r] = cycle;
          rsp_final[r] = cycle;
          rsp_hits[r]++;
          if (rd_rsp[r].last) requests_done[r]++;
          checked_hits++;
          if (rd_rsp[r].last) checked_requests++;
        end

        // requests
        if (rd_flush) begin
          expect_q[r].delete();
        end else if (rd_req_valid[r] && rd_req_ready[r]) begin
          automatic expect_list_t more = expect_request(proc_buf, rd_req[r]);
          if (req_first[r] < 0) req_first[r] = cycle;
          foreach (more[i]) expect_q[r].push_back(more[i]);
        end

        if (rd_req_valid[r] && !rd_req_ready[r] && !rd_flush) begin
          // held until accepted
        end else if (read_mode[r] != READ_OFF && req_left[r] > 0 && chance(req_percent[r])) begin
          if (read_mode[r] == READ_LIST) begin
            rd_req[r] <= req_list[r].pop_front();
          end else begin
            rd_req[r] <= random_request();
          end
          rd_req_valid[r] <= 1'b1;
          req_left[r]--;
        end else begin
          rd_req_valid[r] <= 1'b0;
        end

        rd_rsp_ready[r] <= chance(rsp_percent[r]);
      end
    end
  end

  // SEED LIST CHECK
  logic     seed_check_q;
  lst_hit_t seed_expect_q;

  always @(posedge clk) begin
    seed_check_q <= rst_n && seed_rd_en;
    if (seed_rd_en) seed_expect_q <= model_hit[proc_buf][seed_rd_idx[$clog2(HITS)-1:0]];
    if (rst_n && seed_check_q && seed_rd_hit !== seed_expect_q) begin
      error($sformatf(
            "seed list id %0d read %0h, expected %0h", seed_expect_q.id, seed_rd_hit, seed_expect_q
            ));
    end
  end

  // STIMULUS TASKS
  task automatic idle_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic int pick_bin(input int unsigned mode, input int index, input int bin_arg);
    int bin;
    case (mode)
      FILL_ONE_BIN: bin = bin_arg;
      FILL_SPREAD:  bin = (2 * index + bin_arg) % int'(BINS);
      default: begin
        if (chance(50)) bin = int'(rnd() % BINS);
        else bin = (bin_arg + int'(rnd() % 8)) % int'(BINS);
      end
    endcase
    return bin;
  endfunction

  // Fills buffer b with n hits, each cycle a hit unless gap_percent says otherwise
  task automatic fill_buffer(input bit b, input int n, input int unsigned mode, input int bin_arg,
                             input int unsigned gap_percent, input bit clear_first);
    for (int i = 0; i < n; i++) begin
      @(negedge clk);
      while (chance(
          gap_percent
      )) begin
        fill_valid  = 1'b0;
        clear_valid = 1'b0;
        @(negedge clk);
      end
      if (clear_first && i == 0) begin
        // the clear and the first hit land in the same cycle
        clear_valid = 1'b1;
        clear_buf   = b;
        model_n[b]  = 0;
      end else begin
        clear_valid = 1'b0;
      end
      fill_valid               = 1'b1;
      fill                     = '0;
      fill.buf_sel             = b;
      fill.bin                 = bin_t'(pick_bin(mode, i, bin_arg));
      fill.id                  = hit_id_t'(model_n[b]);
      fill.phi                 = phi_t'(rnd());
      fill.z                   = z_t'(rnd());
      model_hit[b][model_n[b]] = '{id: fill.id, bin: fill.bin, phi: fill.phi, z: fill.z};
      model_n[b]++;
    end
    @(negedge clk);
    fill_valid  = 1'b0;
    clear_valid = 1'b0;
  endtask

  task automatic clear_buffer(input bit b);
    @(negedge clk);
    clear_valid = 1'b1;
    clear_buf   = b;
    model_n[b]  = 0;
    @(negedge clk);
    clear_valid = 1'b0;
  endtask

  task automatic start_processing(input bit b);
    @(negedge clk);
    proc_valid = 1'b1;
    proc_buf   = b;
    occupied.delete();
    for (int bin = 0; bin < int'(BINS); bin++) begin
      if (model_occupied(b, bin)) occupied.push_back(bin);
    end
  endtask

  task automatic stop_processing();
    @(negedge clk);
    proc_valid = 1'b0;
  endtask

  task automatic check_buffer_state(input string name);
    @(negedge clk);
    if (bitmap !== model_bitmap(proc_buf))
      error($sformatf("%s: bitmap differs from the model", name));
    if (count !== cnt_t'(model_n[proc_buf])) begin
      error($sformatf("%s: count %0d, expected %0d", name, count, model_n[proc_buf]));
    end
  endtask

  task automatic start_readers(input int unsigned mode0, input int n0, input int unsigned mode1,
                               input int n1, input int unsigned req_pct,
                               input int unsigned rsp0_pct, input int unsigned rsp1_pct);
    @(negedge clk);
    read_mode[0]   = mode0;
    read_mode[1]   = mode1;
    req_left[0]    = n0;
    req_left[1]    = n1;
    req_percent[0] = req_pct;
    req_percent[1] = req_pct;
    rsp_percent[0] = rsp0_pct;
    rsp_percent[1] = rsp1_pct;
    for (int r = 0; r < 2; r++) begin
      rsp_hits[r]      = 0;
      req_first[r]     = -1;
      requests_done[r] = 0;
      if (read_mode[r] == READ_RANDOM && occupied.size() == 0) req_left[r] = 0;
    end
  endtask

  task automatic wait_readers();
    @(negedge clk);
    while (req_left[0] > 0 || req_left[1] > 0 || rd_req_valid != '0
           || expect_q[0].size() > 0 || expect_q[1].size() > 0) begin
      @(negedge clk);
    end
    read_mode[0] = READ_OFF;
    read_mode[1] = READ_OFF;
    idle_cycles(4);
  endtask

  task automatic flush_readers();
    @(negedge clk);
    rd_flush = 1'b1;
    req_left[0] = 0;
    req_left[1] = 0;
    @(negedge clk);
    rd_flush = 1'b0;
  endtask

  task automatic seed_readback(input int n, input int unsigned gap_percent);
    for (int i = 0; i < n; i++) begin
      @(negedge clk);
      seed_rd_en  = !chance(gap_percent) && model_n[proc_buf] > 0;
      seed_rd_idx = hit_id_t'((model_n[proc_buf] > 0) ? rnd() % model_n[proc_buf] : 0);
    end
    @(negedge clk);
    seed_rd_en = 1'b0;
  endtask

  function automatic real rate(input int r);
    if (rsp_hits[r] == 0) return 0.0;
    return real'(rsp_hits[r]) / real'(rsp_final[r] - rsp_first[r] + 1);
  endfunction

  task automatic begin_test(output int errors_before);
    errors_before = errors;
  endtask

  task automatic end_test(input string name, input int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("%s: PASS %s", NAME, name);
    end else begin
      failed++;
      $display("%s: FAIL %s", NAME, name);
    end
  endtask

  // Sequential one-hit requests over the occupied bins, split by parity
  task automatic list_single_bins(input int r, input int parity);
    req_list[r].delete();
    foreach (occupied[i]) begin
      if (parity < 0 || (occupied[i] % 2) == parity) begin
        req_list[r].push_back('{bin: bin_t'(occupied[i]), rd_k: 1'b1, rd_km1: 1'b0});
      end
    end
  endtask

  // SEQUENCE
  initial begin
    int    mark;
    int    spread_base;
    string tag;

    rst_n            = 1'b0;
    fill_valid       = 1'b0;
    fill             = '0;
    clear_valid      = 1'b0;
    clear_buf        = 1'b0;
    proc_valid       = 1'b0;
    proc_buf         = 1'b0;
    rd_flush         = 1'b0;
    seed_rd_en       = 1'b0;
    seed_rd_idx      = '0;
    cycle            = 0;
    checked_hits     = 0;
    checked_requests = 0;
    errors           = 0;
    passed           = 0;
    failed           = 0;
    done             = 1'b0;
    model_n[0]       = 0;
    model_n[1]       = 0;
    read_mode[0]     = READ_OFF;
    read_mode[1]     = READ_OFF;
    req_left[0]      = 0;
    req_left[1]      = 0;
    tag              = $sformatf("(%0d bins, %0d hits)", BINS, HITS);
    $display("%s: lst_store, %s", NAME, tag);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle_cycles(2);

    // Empty buffers straight after reset
    begin_test(mark);
    start_processing(1'b0);
    check_buffer_state("empty buffer 0");
    stop_processing();
    start_processing(1'b1);
    check_buffer_state("empty buffer 1");
    stop_processing();
    end_test("empty buffer after reset", mark);

    // Full-rate fill, then both readers with random stalls while the other buffer fills
    begin_test(mark);
    fill_buffer(1'b0, HITS, FILL_RANDOM, 40 % BINS, 0, 1'b0);
    start_processing(1'b0);
    check_buffer_state("random fill");
    start_readers(READ_RANDOM, 300, READ_RANDOM, 300, 60, 100, 50);
    fork
      fill_buffer(1'b1, HITS, FILL_RANDOM, BINS / 2, 0, 1'b1);
      seed_readback(200, 30);
    join
    wait_readers();
    check_buffer_state("random fill after reads");
    end_test("full-rate fill, chains, both readers, reader 1 stalls", mark);

    // Swap buffers: the refilled buffer 1 is read, buffer 0 is cleared and reused
    begin_test(mark);
    stop_processing();
    start_processing(1'b1);
    check_buffer_state("buffer 1");
    start_readers(READ_RANDOM, 300, READ_RANDOM, 300, 80, 40, 100);
    fill_buffer(1'b0, HITS / 4, FILL_RANDOM, 3, 20, 1'b1);
    wait_readers();
    stop_processing();
    start_processing(1'b0);
    check_buffer_state("buffer 0 reused");
    start_readers(READ_RANDOM, 200, READ_RANDOM, 200, 100, 70, 70);
    wait_readers();
    end_test("bitmap clear on reuse, reader 0 stalls", mark);

    // Every hit of the layer in one bin, read by both readers at once
    for (int corner = 0; corner < 2; corner++) begin
      automatic int bin = (corner == 0) ? int'(BINS) - 1 : 6;
      begin_test(mark);
      stop_processing();
      clear_buffer(1'b1);
      fill_buffer(1'b1, HITS, FILL_ONE_BIN, bin, 0, 1'b0);
      start_processing(1'b1);
      check_buffer_state("one bin");
      for (int r = 0; r < 2; r++) begin
        req_list[r].delete();
        req_list[r].push_back('{bin: bin_t'(bin), rd_k: 1'b1, rd_km1: 1'b0});
        if (bin + 1 < int'(BINS)) begin
          req_list[r].push_back('{bin: bin_t'(bin + 1), rd_k: 1'b0, rd_km1: 1'b1});
        end
        req_list[r].push_back('{bin: bin_t'(bin), rd_k: 1'b1, rd_km1: 1'b0});
      end
      start_readers(READ_LIST, req_list[0].size(), READ_LIST, req_list[1].size(), 100, 90, 60);
      wait_readers();
      end_test($sformatf("%0d hits in bin %0d, both readers", HITS, bin), mark);
    end

    // A full layer, then a clear and a light refill of the same buffer
    begin_test(mark);
    stop_processing();
    clear_buffer(1'b0);
    fill_buffer(1'b0, HITS, FILL_ONE_BIN, 6, 0, 1'b0);
    clear_buffer(1'b0);
    fill_buffer(1'b0, 5, FILL_ONE_BIN, 6, 0, 1'b0);
    fill_buffer(1'b1, 3, FILL_ONE_BIN, 7, 0, 1'b1);
    start_processing(1'b0);
    check_buffer_state("refill after a full layer");
    start_readers(READ_RANDOM, 50, READ_RANDOM, 50, 100, 100, 100);
    wait_readers();
    end_test("full layer, clear and refill", mark);

    // Clear and fill of one buffer in one cycle keep the hit
    begin_test(mark);
    stop_processing();
    fill_buffer(1'b1, 1, FILL_ONE_BIN, 9, 0, 1'b1);
    fill_buffer(1'b1, 2, FILL_ONE_BIN, 10, 0, 1'b0);
    start_processing(1'b1);
    check_buffer_state("clear with fill");
    start_readers(READ_RANDOM, 20, READ_RANDOM, 20, 100, 100, 100);
    wait_readers();
    end_test("clear and fill in one cycle", mark);

    // Flush in the middle of long chains, then reads resume
    begin_test(mark);
    stop_processing();
    fill_buffer(1'b0, HITS, FILL_RANDOM, 20, 0, 1'b1);
    start_processing(1'b0);
    for (int round = 0; round < 6; round++) begin
      start_readers(READ_RANDOM, 1000, READ_RANDOM, 1000, 100, 80, 50);
      idle_cycles(20 + int'(rnd() % 40));
      flush_readers();
      @(negedge clk);
      if (rd_rsp_valid != '0) error("response valid after a flush");
      if (expect_q[0].size() != 0 || expect_q[1].size() != 0) error("flush left expected hits");
    end
    start_readers(READ_RANDOM, 100, READ_RANDOM, 100, 100, 100, 100);
    wait_readers();
    end_test("flush mid-chain", mark);

    // Seed list read-back of the processing buffer while the other one fills
    begin_test(mark);
    fork
      fill_buffer(1'b1, HITS, FILL_RANDOM, 11, 30, 1'b1);
      seed_readback(3 * HITS, 10);
    join
    stop_processing();
    start_processing(1'b1);
    seed_readback(3 * HITS, 0);
    end_test("seed list read-back", mark);

    // Throughput, one hit per request
    begin_test(mark);
    stop_processing();
    clear_buffer(1'b0);
    spread_base = 1;
    fill_buffer(1'b0, HITS, FILL_SPREAD, spread_base, 0, 1'b0);
    fill_buffer(1'b1, HITS, FILL_SPREAD, 0, 0, 1'b1);
    start_processing(1'b1);
    list_single_bins(1, -1);
    start_readers(READ_OFF, 0, READ_LIST, req_list[1].size(), 100, 100, 100);
    wait_readers();
    $display("%s: reader 1 alone, one-hit requests: %0.3f hits per cycle", NAME, rate(1));
    if (rate(1) < 0.99) error("reader 1 alone below one hit per cycle");
    $display("%s: first hit %0d cycles after its request", NAME, rsp_first[1] - req_first[1]);
    if (rsp_first[1] - req_first[1] != 4) error("request to first hit latency is not four cycles");
    end_test("throughput of one reader", mark);

    // Both readers, one on each bank, then both on the same bins
    begin_test(mark);
    fill_buffer(1'b0, HITS, FILL_RANDOM, 0, 0, 1'b1);
    stop_processing();
    clear_buffer(1'b1);
    fill_buffer(1'b1, HITS / 2, FILL_SPREAD, 0, 0, 1'b0);
    fill_buffer(1'b1, HITS / 2, FILL_SPREAD, 1, 0, 1'b0);
    start_processing(1'b1);
    list_single_bins(0, 0);
    list_single_bins(1, 1);
    start_readers(READ_LIST, req_list[0].size(), READ_LIST, req_list[1].size(), 100, 100, 100);
    wait_readers();
    $display("%s: both readers, separate banks: %0.3f and %0.3f hits per cycle", NAME, rate(0),
             rate(1));
    if (rate(0) < 0.99 || rate(1) < 0.99)
      error("separate banks below one hit per cycle per reader");
    for (int r = 0; r < 2; r++) begin
      req_list[r].delete();
      for (int bin = 1; bin < int'(BINS); bin += 2) begin
        if (model_occupied(1'b1, bin) && model_occupied(1'b1, bin - 1)) begin
          req_list[r].push_back('{bin: bin_t'(bin), rd_k: 1'b1, rd_km1: 1'b1});
        end
      end
    end
    start_readers(READ_LIST, req_list[0].size(), READ_LIST, req_list[1].size(), 100, 100, 100);
    wait_readers();
    $display("%s: both readers, same K/K-1 pairs: %0.3f and %0.3f hits per cycle", NAME, rate(0),
             rate(1));
    if (rate(0) + rate(1) < 1.9) error("shared banks below one hit per cycle per bank");
    list_single_bins(0, -1);
    list_single_bins(1, -1);
    start_readers(READ_LIST, req_list[0].size(), READ_LIST, req_list[1].size(), 100, 100, 100);
    wait_readers();
    $display("%s: both readers, same one-hit bins: %0.3f and %0.3f hits per cycle", NAME, rate(0),
             rate(1));
    stop_processing();
    end_test("throughput of both readers", mark);

    // A reader that stops accepting fills its own queue, then leaves the bank to the other reader
    begin_test(mark);
    stop_processing();
    clear_buffer(1'b0);
    fill_buffer(1'b0, HITS / 2, FILL_ONE_BIN, 4, 0, 1'b0);
    fill_buffer(1'b0, HITS / 2, FILL_ONE_BIN, 8, 0, 1'b0);
    start_processing(1'b0);
    req_list[0].delete();
    req_list[1].delete();
    req_list[0].push_back('{bin: bin_t'(8), rd_k: 1'b1, rd_km1: 1'b0});
    req_list[1].push_back('{bin: bin_t'(4), rd_k: 1'b1, rd_km1: 1'b0});
    start_readers(READ_OFF, 0, READ_LIST, 1, 100, 100, 0);
    idle_cycles(10);
    read_mode[0] = READ_LIST;
    req_left[0]  = 1;
    while (requests_done[0] == 0) @(negedge clk);
    $display("%s: reader 0 beside a stalled reader on its bank: %0.3f hits per cycle", NAME, rate(0
             ));
    if (rate(0) < 0.99) error("a stalled reader slowed the other reader");
    if (requests_done[1] != 0) error("the stalled reader completed a request");
    rsp_percent[1] = 100;
    wait_readers();
    end_test("stalled reader does not hold the bank", mark);

    // Random soak over several buffer swaps
    begin_test(mark);
    for (int event_index = 0; event_index < 8; event_index++) begin
      automatic bit b = event_index[0];
      stop_processing();
      start_processing(b);
      check_buffer_state("soak");
      start_readers(READ_RANDOM, 150, READ_RANDOM, 150, 70, 60, 60);
      fork
        fill_buffer(!b, int'(rnd() % (HITS + 1)), FILL_RANDOM, int'(rnd() % BINS), 20, 1'b1);
        seed_readback(100, 50);
      join
      if (chance(30)) begin
        idle_cycles(int'(rnd() % 30));
        flush_readers();
      end
      wait_readers();
    end
    end_test("random soak over buffer swaps", mark);

    idle_cycles(5);
    $display("%s: %0d hits checked in %0d requests", NAME, checked_hits, checked_requests);
    $display("%s: %0d scenarios passed, %0d failed", NAME, passed, failed);
    done = 1'b1;
  end

endmodule
