// Randomized and directed checks of the hit store at one build size and reader count.
module store_bench
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned READERS = 2,
    parameter int unsigned COPIES = 1,
    parameter int unsigned LANE_READERS = 0,  // readers 0 to LANE_READERS-1 are expand lanes
    parameter bit READER_INVARIANTS = 1'b0,  // the proof's reader invariants, small sizes only
    parameter string NAME = "default",
    parameter int SEED = 1
) (
    output int   passed,
    output int   failed,
    output logic done
);

  localparam int unsigned BINS = CFG.bin_count;
  localparam int unsigned HITS = CFG.hit_count;
  localparam int unsigned BW = $clog2(BINS);
  localparam int unsigned WATCHDOG = 600000;
  localparam int unsigned QUEUE = 9;  // outstanding requests per reader in the order check
  localparam int unsigned QUEUE_W = $clog2(QUEUE + 1);

  // Fill patterns
  localparam int unsigned FILL_RANDOM = 0;  // uniform bins mixed with a dense cluster
  localparam int unsigned FILL_ONE_BIN = 1;
  localparam int unsigned FILL_SPREAD = 2;  // one hit in each of HITS bins, two bins apart
  localparam int unsigned FILL_ALTERNATE = 3;  // one hit in each of HITS neighbouring bins

  // Reader modes
  localparam int unsigned READ_OFF = 0;
  localparam int unsigned READ_RANDOM = 1;
  localparam int unsigned READ_LIST = 2;
  localparam int unsigned READ_BANK0 = 3;  // random requests on bank 0 alone

  typedef struct packed {
    lst_hit_t hit;
    logic     last;
  } expect_t;

  typedef expect_t expect_list_t[$];
  typedef lst_rdreq_t request_list_t[$];

  // DUT SIGNALS
  logic                     clk = 1'b0;
  logic                     rst_n;
  logic                     fill_valid;
  lst_fill_t                fill;
  logic                     clear_valid;
  logic                     clear_buf;
  logic                     proc_valid;
  logic                     proc_buf;
  logic                     rd_flush;
  logic       [   BINS-1:0] bitmap;
  cnt_t                     count;
  logic       [READERS-1:0] rd_req_valid;
  logic       [READERS-1:0] rd_req_ready;
  lst_rdreq_t [READERS-1:0] rd_req;
  logic       [READERS-1:0] rd_rsp_valid;
  logic       [READERS-1:0] rd_rsp_ready;
  lst_rdpair_t [READERS-1:0] rd_rsp;
  logic                     seed_rd_en;
  hit_id_t                  seed_rd_idx;
  lst_hit_t                 seed_rd_hit;

  always #1 clk = ~clk;

  lst_store #(
      .CFG         (CFG),
      .SEED_LIST   (1'b1),
      .READERS     (READERS),
      .COPIES      (COPIES),
      .LANE_READERS(LANE_READERS)
  ) u_store (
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

  // SHADOW AND ORDER CHECK
  // The shadow, the write stage and the contents of every copy are checked
  // in the view bound into the store
  cnt_t     [        1:0]              filled;
  lst_hit_t [        1:0][   HITS-1:0] hits;
  logic     [READERS-1:0][QUEUE_W-1:0] outstanding;

  assign filled = u_store.u_view.filled;
  assign hits   = u_store.u_view.hits;

  lst_store_check #(
      .CFG    (CFG),
      .READERS(READERS),
      .LANES  (LANE_READERS),
      .DEPTH  (QUEUE)
  ) u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .proc_buf    (proc_buf),
      .rd_flush    (rd_flush),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req      (rd_req),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_ready(rd_rsp_ready),
      .rd_rsp      (rd_rsp),
      .filled      (filled),
      .hits        (hits),
      .outstanding (outstanding)
  );

  // READER INVARIANTS
  // Checked at the small sizes only, through the flop model of the RAMs,
  // and in one bench only, because the unrolled check takes minutes to build
  if (READER_INVARIANTS && (HITS * 64 <= 4096)) begin : g_shape
    `include "lst_store_reader_taps.svh"
  end

  // READ COPIES
  // Lanes alternate over the copies from copy 0, the other readers from the
  // last copy down
  function automatic int copy_of(input int r);
    if (r < int'(LANE_READERS)) return r % int'(COPIES);
    return int'(COPIES) - 1 - (r - int'(LANE_READERS)) % int'(COPIES);
  endfunction

  function automatic int copy_share(input int r);
    int share = 0;
    for (int i = 0; i < READERS; i++) share += int'(copy_of(i) == copy_of(r));
    return share;
  endfunction

  // first reader of a copy
  function automatic int copy_member(input int c);
    for (int i = 0; i < READERS; i++) if (copy_of(i) == c) return i;
    return 0;
  endfunction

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
  int       scored;  // errors inside a scenario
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
    if (cycle > longint'(WATCHDOG) && !done) begin
      $display("%s: watchdog, no progress after %0d cycles", NAME, cycle);
      failed++;
      done = 1'b1;
    end
  end

  // READERS
  request_list_t req_list[READERS];
  expect_list_t expect_q[READERS];
  int req_size[READERS][$];  // hits of each accepted request still to come

  int unsigned read_mode[READERS];
  int unsigned req_percent[READERS];  // chance of a new request in a cycle
  int unsigned rsp_percent[READERS];  // chance of rd_rsp_ready in a cycle
  int req_left[READERS];  // requests still to issue
  int occupied[$];  // bins of the processing buffer with hits
  int occupied_even[$];
  longint rsp_hits[READERS];
  longint rsp_first[READERS];
  longint rsp_final[READERS];
  longint req_first[READERS];  // first accepted request
  longint requests_done[READERS];
  longint two_hit[READERS];  // responses with a hit of each bank
  longint bank_reads[COPIES][2];  // RAM reads by copy and bank
  // The busy window of a copy runs from its first to its last RAM read, so
  // that the fixed request latency does not count against a short burst
  longint window_first[COPIES];
  longint window_final[COPIES];
  longint checked_hits;
  longint checked_requests;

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

  // One even bin, named either as K or as the K-1 of an odd K
  function automatic lst_rdreq_t bank0_request();
    lst_rdreq_t request;
    int         bin = occupied_even[rnd()%occupied_even.size()];
    request = '0;
    if (bin + 1 < int'(BINS) && chance(50)) begin
      request.bin    = bin_t'(bin + 1);
      request.rd_km1 = 1'b1;
    end else begin
      request.bin  = bin_t'(bin);
      request.rd_k = 1'b1;
    end
    return request;
  endfunction

  logic        [READERS-1:0] rsp_wait_q;
  lst_rdpair_t               rsp_held_q [READERS];

  // A lane takes its hits one at a time in hit 0, in the documented order
  task automatic check_lane_response(input int r);
    expect_t want = expect_q[r].pop_front();
    if (rd_rsp[r].valid !== 2'b01 || rd_rsp[r].hit[0] !== want.hit
        || rd_rsp[r].last !== want.last) begin
      error($sformatf(
            "reader %0d got valid %b id %0d bin %0d last %0d, expected id %0d bin %0d last %0d",
            r,
            rd_rsp[r].valid,
            rd_rsp[r].hit[0].id,
            rd_rsp[r].hit[0].bin,
            rd_rsp[r].last,
            want.hit.id,
            want.hit.bin,
            want.last
            ));
    end
    req_size[r][0]--;
    if (req_size[r][0] == 0) void'(req_size[r].pop_front());
  endtask

  // A projection reader takes any hits of its head request that are still
  // due, at most one of each bank, each exactly once, in any order
  task automatic check_pair_response(input int r);
    int left = req_size[r][0];
    if (rd_rsp[r].valid == 2'b00) error($sformatf("reader %0d response without a hit", r));
    for (int p = 0; p < 2; p++) begin
      int found = -1;
      if (!rd_rsp[r].valid[p]) continue;
      if (int'(rd_rsp[r].hit[p].bin[0]) != p) begin
        error($sformatf("reader %0d bank %0d carried a hit of bin %0d", r, p, rd_rsp[r].hit[p].bin));
      end
      for (int i = 0; i < left; i++) begin
        if (found < 0 && expect_q[r][i].hit === rd_rsp[r].hit[p]) found = i;
      end
      if (found < 0) begin
        error($sformatf(
              "reader %0d bank %0d got id %0d bin %0d, not due in its read", r, p,
              rd_rsp[r].hit[p].id, rd_rsp[r].hit[p].bin));
      end else begin
        expect_q[r].delete(found);
        left--;
      end
    end
    if (rd_rsp[r].last !== (left == 0)) begin
      error($sformatf("reader %0d last %0d with %0d hits of the read still due", r,
                      rd_rsp[r].last, left));
    end
    if (rd_rsp[r].last) begin
      // hits the design left out are dropped with the read
      for (int i = 0; i < left; i++) void'(expect_q[r].pop_front());
      void'(req_size[r].pop_front());
    end else begin
      req_size[r][0] = left;
    end
  endtask

  // The reset net can start low without a falling edge, so the first reset
  // edge may find the store's flops not yet reset
  logic reset_held = 1'b0;

  always @(posedge clk) reset_held <= !rst_n;

  for (genvar r = 0; r < READERS; r++) begin : g_reader
    always @(posedge clk) begin
      if (!rst_n) begin
        // Nothing is taken or returned while the store is in reset
        if (reset_held && rd_req_ready[r]) error($sformatf("reader %0d ready while in reset", r));
        if (reset_held && rd_rsp_valid[r]) error($sformatf("reader %0d response in reset", r));
        rd_req_valid[r] <= 1'b0;
        rd_req[r]       <= '0;
        rd_rsp_ready[r] <= 1'b0;
        rsp_wait_q[r]   <= 1'b0;
      end else begin
        // responses
        if (rd_rsp_valid[r] && expect_q[r].size() == 0) begin
          error($sformatf("reader %0d response without a request", r));
        end else if (rd_rsp_valid[r] && rd_rsp_ready[r]) begin
          if (r < int'(LANE_READERS)) check_lane_response(r);
          else check_pair_response(r);
          if (rsp_hits[r] == 0) rsp_first[r] = cycle;
          rsp_final[r] = cycle;
          rsp_hits[r] += $countones(rd_rsp[r].valid);
          if (rd_rsp[r].valid == 2'b11) two_hit[r]++;
          if (rd_rsp[r].last) requests_done[r]++;
          checked_hits += $countones(rd_rsp[r].valid);
          if (rd_rsp[r].last) checked_requests++;
        end

        // a waiting response holds still
        if (rsp_wait_q[r] && !rd_flush && (!rd_rsp_valid[r] || rd_rsp[r] !== rsp_held_q[r])) begin
          error($sformatf("reader %0d changed a response that waited for ready", r));
        end
        rsp_wait_q[r] <= rd_rsp_valid[r] && !rd_rsp_ready[r] && !rd_flush;
        rsp_held_q[r] <= rd_rsp[r];

        // requests
        if (rd_flush) begin
          expect_q[r].delete();
          req_size[r].delete();
        end else if (rd_req_valid[r] && rd_req_ready[r]) begin
          automatic expect_list_t more = expect_request(proc_buf, rd_req[r]);
          if (req_first[r] < 0) req_first[r] = cycle;
          foreach (more[i]) expect_q[r].push_back(more[i]);
          req_size[r].push_back(more.size());
        end

        if (rd_req_valid[r] && !rd_req_ready[r] && !rd_flush) begin
          // held until accepted
        end else if (read_mode[r] != READ_OFF && req_left[r] > 0 && chance(req_percent[r])) begin
          case (read_mode[r])
            READ_LIST:  rd_req[r] <= req_list[r].pop_front();
            READ_BANK0: rd_req[r] <= bank0_request();
            default:    rd_req[r] <= random_request();
          endcase
          rd_req_valid[r] <= 1'b1;
          req_left[r]--;
        end else begin
          rd_req_valid[r] <= 1'b0;
        end

        rd_rsp_ready[r] <= chance(rsp_percent[r]);
      end
    end
  end

  // COPY OF EVERY READER AND BANK READS
  // The grants of a copy's banks go to the readers placed on that copy
  for (genvar c = 0; c < COPIES; c++) begin : g_copy_check
    always @(posedge clk) begin
      if (rst_n) begin
        for (int p = 0; p < 2; p++) begin
          int served;
          if (u_store.copy_read[c][p]) begin
            if (window_first[c] < 0) window_first[c] = cycle;
            window_final[c] = cycle;
            bank_reads[c][p]++;
          end
          served = 0;
          for (int r = 0; r < READERS; r++) begin
            if (copy_of(r) == c) served += int'(u_store.reader_grant[r][p]);
          end
          if (served != $countones(u_store.g_copy[c].u_copy.bank_grant[p])) begin
            error($sformatf(
                  "copy %0d bank %0d granted %0d readers, its own readers hold %0d",
                  c,
                  p,
                  $countones(
                      u_store.g_copy[c].u_copy.bank_grant[p]
                  ),
                  served
                  ));
          end
        end
      end
    end
  end

  // TURN WAITS
  // Consecutive cycles in which a reader asks for a lookup port or a bank
  // without a grant, against R - 1 cycles for R readers on its copy
  int wait_now [READERS][3];  // lookup, bank 0, bank 1
  int wait_most[READERS][3];

  always @(posedge clk) begin
    for (int r = 0; r < READERS; r++) begin
      logic [2:0] want;
      logic [2:0] served;
      want   = {u_store.reader_req[r], u_store.lookup_need[r] != '0};
      served = {u_store.reader_grant[r], u_store.lookup_grant[r]};
      for (int a = 0; a < 3; a++) begin
        if (!rst_n || !want[a] || served[a]) begin
          wait_now[r][a] = 0;
        end else begin
          wait_now[r][a]++;
          if (wait_now[r][a] > wait_most[r][a]) wait_most[r][a] = wait_now[r][a];
          if (wait_now[r][a] == copy_share(r)) begin
            error($sformatf("reader %0d waited %0d cycles for %s with %0d readers on its copy", r,
                            wait_now[r][a], (a == 0) ? "a lookup port" : $sformatf(
                            "bank %0d", a - 1), copy_share(r)));
          end
        end
      end
    end
  end

  // Cycles in which two copies of one bank read together
  logic   [COPIES-1:0][1:0] copy_read;
  longint                   shared_reads;

  for (genvar c = 0; c < COPIES; c++) begin : g_copy_read
    assign copy_read[c] = u_store.copy_read[c];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      shared_reads <= 0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        int reading;
        reading = 0;
        for (int c = 0; c < COPIES; c++) reading += int'(copy_read[c][p]);
        if (reading >= 2) shared_reads <= shared_reads + 1;
      end
    end
  end

  // Cycles in which another copy reads the address or looks up the row that
  // copy 0 does, where the store compares the two copies
  longint same_reads;
  longint same_lookups;

  always @(posedge clk) begin
    if (!rst_n) begin
      same_reads   <= 0;
      same_lookups <= 0;
    end else begin
      for (int c = 1; c < COPIES; c++) begin
        for (int p = 0; p < 2; p++) begin
          if (u_store.copy_read[c][p] && u_store.copy_read[0][p]
              && u_store.copy_read_addr[c][p] == u_store.copy_read_addr[0][p]) begin
            same_reads <= same_reads + 1;
          end
          if (u_store.copy_lookup[c][p] && u_store.copy_lookup[0][p]
              && u_store.copy_lookup_row[c][p] == u_store.copy_lookup_row[0][p]) begin
            same_lookups <= same_lookups + 1;
          end
        end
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
      FILL_ONE_BIN:   bin = bin_arg;
      FILL_SPREAD:    bin = (2 * index + bin_arg) % int'(BINS);
      FILL_ALTERNATE: bin = (index + bin_arg) % int'(BINS);
      default: begin
        if (chance(50)) bin = int'(rnd() % BINS);
        else bin = (bin_arg + int'(rnd() % 8)) % int'(BINS);
      end
    endcase
    return bin;
  endfunction

  // Fills buffer b with n hits, each cycle a hit unless gap_percent says otherwise
  // Drive one fill hit with the next id of buffer b and keep it in the model
  function automatic void fill_hit(input bit b, input int bin);
    fill_valid               = 1'b1;
    fill                     = '0;
    fill.buf_sel             = b;
    fill.bin                 = bin_t'(bin);
    fill.id                  = hit_id_t'(model_n[b]);
    fill.phi                 = phi_t'(rnd());
    fill.z                   = z_t'(rnd());
    model_hit[b][model_n[b]] = '{id: fill.id, bin: fill.bin, phi: fill.phi, z: fill.z};
    model_n[b]++;
  endfunction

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
      fill_hit(b, pick_bin(mode, i, bin_arg));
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
    occupied_even.delete();
    for (int bin = 0; bin < int'(BINS); bin++) begin
      if (model_occupied(b, bin)) begin
        occupied.push_back(bin);
        if (bin % 2 == 0) occupied_even.push_back(bin);
      end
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

  // Starts the readers as set up in read_mode, req_left and rsp_percent
  task automatic launch(input int unsigned req_pct);
    @(negedge clk);
    for (int c = 0; c < COPIES; c++) begin
      window_first[c] = -1;
      window_final[c] = -1;
      bank_reads[c]   = '{0, 0};
    end
    for (int r = 0; r < READERS; r++) begin
      req_percent[r]   = req_pct;
      rsp_hits[r]      = 0;
      req_first[r]     = -1;
      requests_done[r] = 0;
      two_hit[r]       = 0;
      if (read_mode[r] == READ_RANDOM && occupied.size() == 0) req_left[r] = 0;
      if (read_mode[r] == READ_BANK0 && occupied_even.size() == 0) req_left[r] = 0;
    end
  endtask

  // Every reader in one mode, each with its own random response stalls
  task automatic start_all(input int unsigned mode, input int n, input int unsigned req_pct,
                           input int unsigned rsp_low, input int unsigned rsp_high);
    for (int r = 0; r < READERS; r++) begin
      read_mode[r]   = mode;
      req_left[r]    = n;
      rsp_percent[r] = rsp_low + rnd() % (rsp_high - rsp_low + 1);
    end
    launch(req_pct);
  endtask

  function automatic bit two_hit_waiting();
    for (int r = int'(LANE_READERS); r < READERS; r++) begin
      if (rd_rsp_valid[r] && rd_rsp[r].valid == 2'b11) return 1'b1;
    end
    return 1'b0;
  endfunction

  // K/K-1 requests over every pair of occupied neighbouring bins, in a random order
  task automatic list_pairs(input int r, input bit b, input int n);
    int pairs[$];
    for (int bin = 1; bin < int'(BINS); bin++) begin
      if (model_occupied(b, bin) && model_occupied(b, bin - 1)) pairs.push_back(bin);
    end
    req_list[r].delete();
    for (int i = 0; i < n && pairs.size() > 0; i++) begin
      automatic int bin = pairs[rnd()%pairs.size()];
      req_list[r].push_back('{bin: bin_t'(bin), rd_k: 1'b1, rd_km1: 1'b1});
    end
  endtask

  function automatic bit readers_busy();
    for (int r = 0; r < READERS; r++) begin
      if (req_left[r] > 0 || rd_req_valid[r] || expect_q[r].size() > 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic wait_readers();
    @(negedge clk);
    while (readers_busy()) @(negedge clk);
    for (int r = 0; r < READERS; r++) read_mode[r] = READ_OFF;
    idle_cycles(4);
  endtask

  task automatic flush_readers();
    @(negedge clk);
    rd_flush = 1'b1;
    for (int r = 0; r < READERS; r++) req_left[r] = 0;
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

  function automatic real busy(input int c, input int p);
    if (window_first[c] < 0) return 0.0;
    return real'(bank_reads[c][p]) / real'(window_final[c] - window_first[c] + 1);
  endfunction

  task automatic print_busy(input string what);
    string figures = "";
    for (int c = 0; c < COPIES; c++) begin
      figures = {figures, $sformatf(" copy %0d %0.3f and %0.3f,", c, busy(c, 0), busy(c, 1))};
    end
    $display("%s: %s: bank busy%s reader 0 %0.3f hits per cycle", NAME, what, figures, rate(0));
  endtask

  task automatic begin_test(output int errors_before);
    errors_before = errors;
  endtask

  task automatic end_test(input string name, input int errors_before);
    scored += errors - errors_before;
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

  // One reader on a list, the others off
  task automatic start_one(input int r, input int unsigned rsp_pct);
    for (int i = 0; i < READERS; i++) begin
      read_mode[i]   = (i == r) ? READ_LIST : READ_OFF;
      req_left[i]    = (i == r) ? req_list[r].size() : 0;
      rsp_percent[i] = rsp_pct;
    end
    launch(100);
  endtask

  // Reset with reads, a fill of the other buffer and seed reads under way,
  // then a fill in the first cycle after it
  task automatic reset_under_traffic();
    int mark;
    int cycles;

    begin_test(mark);
    fill_buffer(1'b0, HITS, FILL_RANDOM, 30 % BINS, 0, 1'b1);
    start_processing(1'b0);
    check_buffer_state("before the reset");
    start_all(READ_RANDOM, 1000, 100, 30, 100);
    cycles = 20 + int'(rnd() % 40);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      clear_valid = (i == 0);
      clear_buf   = 1'b1;
      if (i == 0) model_n[1] = 0;
      fill_valid = 1'b0;
      if ((model_n[1] < int'(HITS)) && chance(70))
        fill_hit(1'b1, pick_bin(FILL_RANDOM, i, BINS / 3));
      seed_rd_en  = chance(50);
      seed_rd_idx = hit_id_t'(rnd() % model_n[0]);
    end

    // The reset empties both buffers and every reader
    @(negedge clk);
    rst_n       = 1'b0;
    fill_valid  = 1'b0;
    clear_valid = 1'b0;
    seed_rd_en  = 1'b0;
    proc_valid  = 1'b0;
    model_n[0]  = 0;
    model_n[1]  = 0;
    occupied.delete();
    occupied_even.delete();
    for (int r = 0; r < READERS; r++) begin
      read_mode[r] = READ_OFF;
      req_left[r]  = 0;
      expect_q[r].delete();
      req_size[r].delete();
    end
    repeat (3) @(negedge clk);

    rst_n = 1'b1;
    fill_hit(1'b1, BINS / 2);
    @(posedge clk);
    if (rd_req_ready != '1) error("a reader is not ready in the first cycle after the reset");
    fill_buffer(1'b1, HITS - 1, FILL_RANDOM, BINS / 2, 10, 1'b0);

    start_processing(1'b0);
    check_buffer_state("buffer 0 after the reset");
    stop_processing();
    start_processing(1'b1);
    check_buffer_state("buffer 1 filled after the reset");
    start_all(READ_RANDOM, 200, 100, 30, 100);
    seed_readback(100, 30);
    wait_readers();
    end_test("reset in mid-traffic, fill in the first cycle after it", mark);
  endtask

  task automatic finish_sequence();
    idle_cycles(5);
    if (errors != scored) begin
      failed++;
      $display("%s: FAIL %0d errors outside any scenario", NAME, errors - scored);
    end
    $display("%s: %0d hits checked in %0d requests", NAME, checked_hits, checked_requests);
    $display("%s: %0d scenarios passed, %0d failed", NAME, passed, failed);
    done = 1'b1;
  endtask

  // SEQUENCE
  // With +reset_traffic the run is the reset scenario alone
  initial begin : steps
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
    scored           = 0;
    passed           = 0;
    failed           = 0;
    done             = 1'b0;
    model_n[0]       = 0;
    model_n[1]       = 0;
    for (int r = 0; r < READERS; r++) begin
      read_mode[r] = READ_OFF;
      req_left[r]  = 0;
    end
    tag = $sformatf("(%0d bins, %0d hits, %0d readers, %0d copies)", BINS, HITS, READERS, COPIES);
    $display("%s: lst_store, %s", NAME, tag);

    begin_test(mark);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle_cycles(2);
    end_test("readers idle in reset", mark);

    if ($test$plusargs("reset_traffic")) begin
      reset_under_traffic();
      finish_sequence();
      disable steps;
    end

    // Empty buffers straight after reset
    begin_test(mark);
    start_processing(1'b0);
    check_buffer_state("empty buffer 0");
    stop_processing();
    start_processing(1'b1);
    check_buffer_state("empty buffer 1");
    stop_processing();
    end_test("empty buffer after reset", mark);

    // Full-rate fill, then every reader with random stalls while the other buffer fills
    begin_test(mark);
    fill_buffer(1'b0, HITS, FILL_RANDOM, 40 % BINS, 0, 1'b0);
    start_processing(1'b0);
    check_buffer_state("random fill");
    start_all(READ_RANDOM, 300, 60, 30, 100);
    fork
      fill_buffer(1'b1, HITS, FILL_RANDOM, BINS / 2, 0, 1'b1);
      seed_readback(200, 30);
    join
    wait_readers();
    print_busy("random requests, random stalls");
    check_buffer_state("random fill after reads");
    end_test("full-rate fill, chains, every reader, random stalls", mark);

    // Swap buffers: the refilled buffer 1 is read, buffer 0 is cleared and reused
    begin_test(mark);
    stop_processing();
    start_processing(1'b1);
    check_buffer_state("buffer 1");
    start_all(READ_RANDOM, 300, 80, 40, 100);
    fill_buffer(1'b0, HITS / 4, FILL_RANDOM, 3, 20, 1'b1);
    wait_readers();
    stop_processing();
    start_processing(1'b0);
    check_buffer_state("buffer 0 reused");
    start_all(READ_RANDOM, 200, 100, 50, 90);
    wait_readers();
    end_test("bitmap clear on reuse", mark);

    // Every hit of the layer in one bin, read by every reader at once
    for (int corner = 0; corner < 2; corner++) begin
      automatic int bin = (corner == 0) ? int'(BINS) - 1 : 6;
      begin_test(mark);
      stop_processing();
      clear_buffer(1'b1);
      fill_buffer(1'b1, HITS, FILL_ONE_BIN, bin, 0, 1'b0);
      start_processing(1'b1);
      check_buffer_state("one bin");
      for (int r = 0; r < READERS; r++) begin
        req_list[r].delete();
        req_list[r].push_back('{bin: bin_t'(bin), rd_k: 1'b1, rd_km1: 1'b0});
        if (bin + 1 < int'(BINS)) begin
          req_list[r].push_back('{bin: bin_t'(bin + 1), rd_k: 1'b0, rd_km1: 1'b1});
        end
        req_list[r].push_back('{bin: bin_t'(bin), rd_k: 1'b1, rd_km1: 1'b0});
        read_mode[r]   = READ_LIST;
        req_left[r]    = req_list[r].size();
        rsp_percent[r] = 40 + rnd() % 61;
      end
      launch(100);
      wait_readers();
      print_busy($sformatf("%0d hits in bin %0d, random stalls", HITS, bin));
      end_test($sformatf("%0d hits in bin %0d, every reader", HITS, bin), mark);
    end

    // Every reader on bank 0: full ready first, then random stalls
    begin_test(mark);
    stop_processing();
    clear_buffer(1'b0);
    fill_buffer(1'b0, HITS / 2, FILL_SPREAD, 0, 0, 1'b0);
    fill_buffer(1'b0, HITS / 2, FILL_ONE_BIN, 4, 0, 1'b0);
    start_processing(1'b0);
    check_buffer_state("bank 0 fill");
    start_all(READ_BANK0, 60, 100, 100, 100);
    wait_readers();
    print_busy("every reader on bank 0");
    for (int c = 0; c < COPIES; c++) begin
      if (busy(c, 0) < 0.95) begin
        error($sformatf("bank 0 of copy %0d below one hit per cycle with every reader on it", c));
      end
      if (busy(c, 1) != 0.0) error($sformatf("bank 1 of copy %0d served bank 0 requests", c));
    end
    for (int r = 0; r < READERS; r++) begin
      if (rate(r) < 0.9 / copy_share(r)) begin
        error($sformatf(
              "reader %0d at %0.3f hits per cycle, below its round-robin share", r, rate(r)));
      end
    end
    start_all(READ_BANK0, 100, 90, 20, 100);
    wait_readers();
    print_busy("every reader on bank 0, random stalls");
    end_test("every reader on one bank", mark);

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
    start_all(READ_RANDOM, 50, 100, 100, 100);
    wait_readers();
    end_test("full layer, clear and refill", mark);

    // Clear and fill of one buffer in one cycle keep the hit
    begin_test(mark);
    stop_processing();
    fill_buffer(1'b1, 1, FILL_ONE_BIN, 9, 0, 1'b1);
    fill_buffer(1'b1, 2, FILL_ONE_BIN, 10, 0, 1'b0);
    start_processing(1'b1);
    check_buffer_state("clear with fill");
    start_all(READ_RANDOM, 20, 100, 100, 100);
    wait_readers();
    end_test("clear and fill in one cycle", mark);

    // Flush in the middle of long chains, then reads resume
    begin_test(mark);
    stop_processing();
    fill_buffer(1'b0, HITS, FILL_RANDOM, 20, 0, 1'b1);
    start_processing(1'b0);
    for (int round = 0; round < 6; round++) begin
      start_all(READ_RANDOM, 1000, 100, 30, 100);
      idle_cycles(20 + int'(rnd() % 40));
      flush_readers();
      @(negedge clk);
      if (rd_rsp_valid != '0) error("response valid after a flush");
      for (int r = 0; r < READERS; r++) begin
        if (expect_q[r].size() != 0) error($sformatf("flush left expected hits of reader %0d", r));
      end
    end
    start_all(READ_RANDOM, 100, 100, 100, 100);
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

    // Throughput of one reader alone, one bank and then both banks
    begin_test(mark);
    stop_processing();
    clear_buffer(1'b0);
    spread_base = 1;
    fill_buffer(1'b0, HITS, FILL_SPREAD, spread_base, 0, 1'b0);
    fill_buffer(1'b1, HITS, FILL_SPREAD, 0, 0, 1'b1);
    start_processing(1'b1);
    list_single_bins(READERS - 1, -1);
    start_one(READERS - 1, 100);
    wait_readers();
    $display("%s: reader %0d alone, one bank, one-hit requests: %0.3f hits per cycle", NAME,
             READERS - 1, rate(READERS - 1));
    if (rate(READERS - 1) < 0.99) error("one reader alone on one bank below one hit per cycle");
    $display("%s: first hit %0d cycles after its request", NAME,
             rsp_first[READERS-1] - req_first[READERS-1]);
    if (rsp_first[READERS-1] - req_first[READERS-1] != 4) begin
      error("request to first hit latency is not four cycles");
    end
    stop_processing();
    fill_buffer(1'b0, HITS, FILL_ALTERNATE, 0, 0, 1'b1);
    start_processing(1'b0);
    list_single_bins(0, -1);
    start_one(0, 100);
    wait_readers();
    print_busy("reader 0 alone, alternating banks");
    if (rate(0) < 0.99) error("one reader alone on separate banks below one hit per cycle");
    req_list[0].delete();
    for (int bin = 1; bin < int'(BINS); bin += 2) begin
      if (model_occupied(1'b0, bin) && model_occupied(1'b0, bin - 1)) begin
        req_list[0].push_back('{bin: bin_t'(bin), rd_k: 1'b1, rd_km1: 1'b1});
      end
    end
    start_one(0, 100);
    wait_readers();
    print_busy("reader 0 alone, K/K-1 pairs");
    if (rate(0) < 0.99) error("one reader alone on K/K-1 pairs below one hit per cycle");
    // A projection reader takes a hit of each bank a cycle
    if (READERS > LANE_READERS) begin
      req_list[READERS-1].delete();
      for (int bin = 1; bin < int'(BINS); bin += 2) begin
        if (model_occupied(1'b0, bin) && model_occupied(1'b0, bin - 1)) begin
          req_list[READERS-1].push_back('{bin: bin_t'(bin), rd_k: 1'b1, rd_km1: 1'b1});
        end
      end
      start_one(READERS - 1, 100);
      wait_readers();
      $display("%s: projection reader %0d alone, K/K-1 pairs: %0.3f hits per cycle", NAME,
               READERS - 1, rate(READERS - 1));
      if (rate(READERS - 1) < 1.9) error("projection reader alone below two hits per cycle");
    end
    end_test("throughput of one reader", mark);

    // Two readers on separate banks, then every reader on the same bins
    if (READERS > 1) begin
      begin_test(mark);
      stop_processing();
      clear_buffer(1'b1);
      fill_buffer(1'b1, HITS / 2, FILL_SPREAD, 0, 0, 1'b0);
      fill_buffer(1'b1, HITS / 2, FILL_SPREAD, 1, 0, 1'b0);
      start_processing(1'b1);
      list_single_bins(0, 0);
      list_single_bins(1, 1);
      for (int r = 0; r < READERS; r++) begin
        read_mode[r]   = (r < 2) ? READ_LIST : READ_OFF;
        req_left[r]    = (r < 2) ? req_list[r].size() : 0;
        rsp_percent[r] = 100;
      end
      launch(100);
      wait_readers();
      print_busy("readers 0 and 1 on separate banks");
      $display("%s: reader 1 on its own bank: %0.3f hits per cycle", NAME, rate(1));
      if (rate(0) < 0.99 || rate(1) < 0.99) begin
        error("separate banks below one hit per cycle per reader");
      end
      // the pairs are repeated so that start and end take a small part of the window
      for (int r = 0; r < READERS; r++) begin
        req_list[r].delete();
        while (req_list[r].size() < 64) begin
          for (int bin = 1; bin < int'(BINS); bin += 2) begin
            if (model_occupied(1'b1, bin) && model_occupied(1'b1, bin - 1)) begin
              req_list[r].push_back('{bin: bin_t'(bin), rd_k: 1'b1, rd_km1: 1'b1});
            end
          end
        end
        read_mode[r] = READ_LIST;
        req_left[r]  = req_list[r].size();
      end
      launch(100);
      wait_readers();
      print_busy("every reader on the same K/K-1 pairs");
      // A lane alone on its copy takes one hit per cycle, a projection reader two
      for (int c = 0; c < COPIES; c++) begin
        automatic bit lane_alone = (copy_share(copy_member(c)) == 1)
            && (copy_member(c) < int'(LANE_READERS));
        if (busy(c, 0) + busy(c, 1) < (lane_alone ? 0.95 : 1.9)) begin
          error($sformatf("shared banks of copy %0d below one hit per cycle per bank", c));
        end
      end
      stop_processing();
      end_test("throughput of several readers", mark);

      // Stalled readers fill their own queues, then leave the bank to the last reader
      begin_test(mark);
      stop_processing();
      clear_buffer(1'b0);
      fill_buffer(1'b0, HITS / 2, FILL_ONE_BIN, 4, 0, 1'b0);
      fill_buffer(1'b0, HITS / 2, FILL_ONE_BIN, 8, 0, 1'b0);
      start_processing(1'b0);
      // Each stalled reader asks for more hits than it can hold
      for (int r = 0; r < READERS; r++) begin
        automatic bit last_reader = (r == READERS - 1);
        req_list[r].delete();
        for (int i = 0; i < (last_reader ? 1 : 3); i++) begin
          req_list[r].push_back('{bin: bin_t'(last_reader ? 4 : 8), rd_k: 1'b1, rd_km1: 1'b0});
        end
        read_mode[r]   = last_reader ? READ_OFF : READ_LIST;
        req_left[r]    = last_reader ? 0 : 3;
        rsp_percent[r] = last_reader ? 100 : 0;
      end
      launch(100);
      idle_cycles(20 + 8 * READERS);
      read_mode[READERS-1] = READ_LIST;
      req_left[READERS-1]  = 1;
      while (requests_done[READERS-1] == 0) @(negedge clk);
      $display("%s: reader %0d beside %0d stalled readers on its bank: %0.3f hits per cycle", NAME,
               READERS - 1, READERS - 1, rate(READERS - 1));
      if (rate(READERS - 1) < 0.99) error("stalled readers slowed the last reader");
      for (int r = 0; r + 1 < int'(READERS); r++) begin
        if (requests_done[r] != 0) error($sformatf("stalled reader %0d completed a request", r));
        rsp_percent[r] = 100;
      end
      wait_readers();
      end_test("stalled readers do not hold the bank", mark);
    end

    // Projection readers beside lanes on K/K-1 pairs of occupied bins
    if (READERS > LANE_READERS) begin
      begin_test(mark);
      stop_processing();
      clear_buffer(1'b0);
      fill_buffer(1'b0, HITS, FILL_RANDOM, 12 % BINS, 0, 1'b0);
      start_processing(1'b0);
      for (int r = 0; r < READERS; r++) begin
        list_pairs(r, 1'b0, 40);
        read_mode[r]   = READ_LIST;
        req_left[r]    = req_list[r].size();
        rsp_percent[r] = 50 + rnd() % 51;
      end
      launch(80);
      wait_readers();
      print_busy("K/K-1 pairs, projection readers beside lanes");
      for (int r = int'(LANE_READERS); r < READERS; r++) begin
        automatic int lanes_beside = 0;
        for (int i = 0; i < int'(LANE_READERS); i++) lanes_beside += int'(copy_of(i) == copy_of(r));
        $display("%s: projection reader %0d beside %0d lanes on copy %0d: %0d two-hit responses, %0.3f hits per cycle",
                 NAME, r, lanes_beside, copy_of(r), two_hit[r], rate(r));
        if (two_hit[r] == 0) error($sformatf("projection reader %0d got no two-hit response", r));
      end
      end_test("two-hit responses beside lanes", mark);

      // A flush while a two-hit response is offered, then reads resume
      begin_test(mark);
      stop_processing();
      clear_buffer(1'b1);
      fill_buffer(1'b1, HITS / 2, FILL_ONE_BIN, 10, 0, 1'b0);
      fill_buffer(1'b1, HITS - HITS / 2, FILL_ONE_BIN, 11, 0, 1'b0);
      start_processing(1'b1);
      for (int round = 0; round < 4; round++) begin
        automatic int waited = 0;
        for (int r = 0; r < READERS; r++) begin
          req_list[r].delete();
          repeat (4) req_list[r].push_back('{bin: bin_t'(11), rd_k: 1'b1, rd_km1: 1'b1});
          read_mode[r]   = READ_LIST;
          req_left[r]    = req_list[r].size();
          rsp_percent[r] = 20 + rnd() % 41;
        end
        launch(100);
        @(negedge clk);
        while (!two_hit_waiting() && waited < 400) begin
          @(negedge clk);
          waited++;
        end
        if (!two_hit_waiting()) error("no two-hit response to flush");
        idle_cycles(int'(rnd() % 2));
        rd_flush = 1'b1;
        for (int r = 0; r < READERS; r++) req_left[r] = 0;
        @(negedge clk);
        rd_flush = 1'b0;
        if (rd_rsp_valid != '0) error("response valid in the cycle after a flush");
        for (int r = 0; r < READERS; r++) begin
          if (expect_q[r].size() != 0) error($sformatf("flush left expected hits of reader %0d", r));
        end
        idle_cycles(2);
      end
      start_all(READ_RANDOM, 60, 100, 30, 100);
      wait_readers();
      end_test("flush during a two-hit response", mark);
    end

    // Random soak over several buffer swaps
    begin_test(mark);
    for (int event_index = 0; event_index < 8; event_index++) begin
      automatic bit b = event_index[0];
      stop_processing();
      start_processing(b);
      check_buffer_state("soak");
      start_all(READ_RANDOM, 150, 70, 20, 100);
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

    // Longest waits seen in the whole run, against the bound
    begin_test(mark);
    for (int r = 0; r < READERS; r++) begin
      $display("%s: reader %0d of %0d on copy %0d waited at most %0d, %0d and %0d cycles for a lookup port, bank 0 and bank 1",
               NAME, r, copy_share(r), copy_of(r), wait_most[r][0], wait_most[r][1], wait_most[r][2]);
    end
    // every reader asked for bank 0 at full rate in one scenario, so each
    // shared copy must have reached its bound there
    for (int c = 0; c < COPIES; c++) begin
      automatic int most = 0;
      for (int r = 0; r < READERS; r++) begin
        if (copy_of(r) == c && wait_most[r][1] > most) most = wait_most[r][1];
      end
      if (most != copy_share(copy_member(c)) - 1) begin
        error($sformatf("copy %0d: longest bank 0 wait %0d cycles, expected exactly %0d", c, most,
                        copy_share(copy_member(c)) - 1));
      end
    end
    end_test("wait bound per reader", mark);

    if (COPIES > 1) begin
      begin_test(mark);
      $display("%s: two copies of one bank read together in %0d bank cycles", NAME, shared_reads);
      if (shared_reads == 0) error("no cycle with two copies of one bank reading");
      end_test("two copies of one bank read together", mark);

      begin_test(mark);
      $display("%s: copies compared on %0d reads of one address and %0d lookups of one row",
               NAME, same_reads, same_lookups);
      if (same_reads == 0) error("no read of one address by two copies to compare");
      if (same_lookups == 0) error("no lookup of one row by two copies to compare");
      end_test("copies compared on common reads", mark);
    end
    finish_sequence();
  end

endmodule
