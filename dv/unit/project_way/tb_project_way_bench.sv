// Bench of one projection way with three two-hit store readers, reference and read-set checks.
module tb_project_way_bench
  import lst_pkg::*;
  import tb_way_ref_pkg::*;
#(
    parameter lst_cfg_t CFG    = CFG_DEFAULT,
    parameter bit       ENGINE = 1'b0
) (
    input  logic clk,
    output int   passed,
    output int   failed,
    output bit   done
);

  localparam int HITS = CFG.hit_count;
  localparam int BINS = CFG.bin_count;
  localparam int HOLD_LIMIT = 40;  // items from the deal to the result, the specification's limit
  localparam int AHEAD_MIN = 2;  // later items a free layer must start while another is held
  localparam int DRAIN_LIMIT = 20_000;

  typedef logic [BINS-1:0] bin_set_t;
  typedef lst_trip_t trip_queue_t[$];

  logic                         rst_n;
  logic                         flush;
  lst_eng_tab_t                 tab;
  logic         [2:0][BINS-1:0] bitmap;
  logic                         in_valid;
  logic                         in_ready;
  lst_trip_t                    in;
  logic         [2:0]           rd_req_valid;
  logic         [2:0]           rd_req_ready;
  lst_rdreq_t   [2:0]           rd_req;
  logic         [2:0]           rd_rsp_valid;
  logic         [2:0]           rd_rsp_ready;
  lst_rdpair_t  [2:0]           rd_rsp;
  logic                         out_valid;
  logic                         out_ready;
  lst_cand_t                    out;
  logic                         out_drop;

  lst_hit_t                     hits          [3] [HITS];
  int                           totals        [3];
  hit_queue_t                   lists         [3];
  int                           latency_min   [3];
  int                           latency_max   [3];
  int                           req_stall     [3];
  int                           rsp_stall     [3];
  int                           store_errors  [3];
  int                           store_requests[3];
  int                           store_served  [3];

  lst_project_way #(
      .CFG   (CFG),
      .ENGINE(ENGINE),
      .rsp_t (lst_rdpair_t)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .tab         (tab),
      .bitmap      (bitmap),
      .in_valid    (in_valid),
      .in_ready    (in_ready),
      .in          (in),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req      (rd_req),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_ready(rd_rsp_ready),
      .rd_rsp      (rd_rsp),
      .out_valid   (out_valid),
      .out_ready   (out_ready),
      .out         (out),
      .out_drop    (out_drop)
  );

  for (genvar k = 0; k < 3; k++) begin : g_store
    tb_store_reader #(
        .CFG  (CFG),
        .PAIR (1'b1),
        .rsp_t(lst_rdpair_t)
    ) u_store (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush      (flush),
        .hits       (hits[k]),
        .hit_total  (totals[k]),
        .latency_min(latency_min[k]),
        .latency_max(latency_max[k]),
        .req_stall  (req_stall[k]),
        .rsp_stall  (rsp_stall[k]),
        .req_valid  (rd_req_valid[k]),
        .req_ready  (rd_req_ready[k]),
        .req        (rd_req[k]),
        .rsp_valid  (rd_rsp_valid[k]),
        .rsp_ready  (rd_rsp_ready[k]),
        .rsp        (rd_rsp[k]),
        .errors     (store_errors[k]),
        .requests   (store_requests[k]),
        .served     (store_served[k])
    );
  end

  int    cycle;
  string phase;

  always @(posedge clk) cycle <= cycle + 1;

  int phase_failed;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      phase_failed++;
      if (phase_failed <= 6) begin
        $display("FAIL engine %0d, %0d ways, cycle %0d, %s: %s", ENGINE, CFG.proj_ways, cycle,
                 phase, what);
      end
    end
  endfunction

  function automatic string cand_text(input lst_cand_t c);
    string text;
    text = $sformatf("seed %0d item %0d mask %06b", c.seed_idx, c.item, c.mask);
    for (int l = 0; l < LAYERS; l++) begin
      text = {
        text, $sformatf(" L%0d id %0d phi %0d z %0d", l + 1, c.id[l], c.phi[l], int'(c.z[l]))
      };
    end
    return text;
  endfunction

  // SCOREBOARD STATE
  lst_cand_t expect_cand[$];
  bit expect_drop[$];
  int expect_seq[$];
  bin_set_t need[3][$];  // bins left to read, per item with any
  int need_seq[3][$];
  bit partial[3];  // an item's reads have started on the layer
  int read_item[3][$];  // item of each read without its last response
  int last_req_seq[3];  // item of the layer's latest read

  lst_trip_t send_queue[$];
  int items_in;
  int results;
  int drops;
  int held_most;
  int ties;
  int hits_taken[3];
  int busy_cycles[3];
  int first_read[3];  // cycles of the first read and the last hit taken
  int last_hit[3];
  int pair_rsps;  // responses with one hit of each bank
  int tie_rsps;  // of those, both hits at one residual of the item
  bit out_wait;
  lst_cand_t out_prev;
  bit drop_prev;

  function automatic void clear_board();
    expect_cand.delete();
    expect_drop.delete();
    expect_seq.delete();
    for (int k = 0; k < 3; k++) begin
      need[k].delete();
      need_seq[k].delete();
      partial[k] = 1'b0;
      read_item[k].delete();
    end
    out_wait = 1'b0;
  endfunction

  // ITEM IN
  function automatic void take_item(input lst_trip_t t);
    lst_cand_t c;
    bit keep;
    keep = candidate(BINS, tab, ENGINE, t, lists, c);
    expect_cand.push_back(c);
    expect_drop.push_back(!keep);
    expect_seq.push_back(items_in);
    for (int k = 0; k < 3; k++) begin
      bin_queue_t set;
      bin_set_t   wanted;
      set = read_set(BINS, tab.proj[k], tab.ing[proj_layer(ENGINE, k)], t.par, lists[k]);
      if (set.size() == 0) continue;
      wanted = '0;
      foreach (set[i]) wanted[set[i]] = 1'b1;
      need[k].push_back(wanted);
      need_seq[k].push_back(items_in);
    end
    ties += tied_layers(BINS, tab, ENGINE, t.par, lists);
    items_in++;
  endfunction

  // READ CHECK
  // A layer works through its items in order, so every read belongs to the
  // oldest item that still has bins to read on that layer.
  function automatic void take_read(input int k, input lst_rdreq_t r);
    int named[$];
    if (r.rd_km1) named.push_back(int'(r.bin) - 1);
    if (r.rd_k) named.push_back(int'(r.bin));
    if (need[k].size() == 0) begin
      read_item[k].push_back(-1);
      check(1'b0, $sformatf("layer %0d reads bin %0d with no bin left to read", k, r.bin));
      return;
    end
    last_req_seq[k] = need_seq[k][0];
    read_item[k].push_back(need_seq[k][0]);
    foreach (named[i]) begin
      bit in_set;
      in_set = named[i] >= 0 && named[i] < BINS && need[k][0][named[i]];
      check(in_set, $sformatf(
            "layer %0d item %0d reads bin %0d, outside its read set or again",
            k,
            need_seq[k][0],
            named[i]
            ));
      if (in_set) need[k][0][named[i]] = 1'b0;
    end
    partial[k] = 1'b1;
    if (need[k][0] == '0) begin
      void'(need[k].pop_front());
      void'(need_seq[k].pop_front());
      partial[k] = 1'b0;
    end
  endfunction

  // Two hits of one response that tie on residual for the current item
  function automatic bit response_tied(input int k, input lst_rdpair_t r);
    longint phi_pred;
    int seq;
    if (r.valid != 2'b11 || read_item[k].size() == 0) return 1'b0;
    seq = -1;
    foreach (expect_seq[i]) begin
      if (expect_seq[i] == read_item[k][0]) seq = i;
    end
    if (seq < 0) return 1'b0;
    phi_pred = phi_prediction(tab.proj[k].pred, expect_cand[seq].par);
    return magnitude(
        longint'(r.hit[0].phi) - phi_pred
    ) == magnitude(
        longint'(r.hit[1].phi) - phi_pred
    );
  endfunction

  // RESULT OUT
  function automatic void take_result();
    lst_cand_t want;
    bit want_drop;
    results++;
    if (expect_cand.size() == 0) begin
      check(1'b0, $sformatf("result with no item inside: drop %0b %s", out_drop, cand_text(out)));
      return;
    end
    want = expect_cand.pop_front();
    want_drop = expect_drop.pop_front();
    void'(expect_seq.pop_front());
    if (want_drop) begin
      drops++;
      check(out_drop && out.seed_idx == want.seed_idx, $sformatf(
            "drop %0b %s, expected a drop of seed %0d", out_drop, cand_text(out), want.seed_idx));
    end else begin
      check(!out_drop && out == want, $sformatf(
            "drop %0b %s, expected %s", out_drop, cand_text(out), cand_text(want)));
    end
  endfunction

  // MONITOR
  bit in_taken;  // the offered item went in at the last edge

  always @(posedge clk) begin
    in_taken = in_valid && in_ready;
    if (rst_n && !flush) begin
      if (in_valid && in_ready) begin
        take_item(in);
        void'(send_queue.pop_front());
      end
      for (int k = 0; k < 3; k++) begin
        if (rd_req_valid[k] && rd_req_ready[k]) begin
          if (first_read[k] < 0) first_read[k] = cycle;
          take_read(k, rd_req[k]);
        end
        if (rd_rsp_valid[k] && rd_rsp_ready[k]) begin
          hits_taken[k] += int'(rd_rsp[k].valid[0]) + int'(rd_rsp[k].valid[1]);
          last_hit[k] = cycle;
          if (rd_rsp[k].valid == 2'b11) pair_rsps++;
          if (response_tied(k, rd_rsp[k])) tie_rsps++;
          if (rd_rsp[k].last && read_item[k].size() != 0) void'(read_item[k].pop_front());
        end
        if (read_item[k].size() != 0 || partial[k]) busy_cycles[k]++;
      end

      // A result offered and not taken stays as it was
      if (out_wait) begin
        string was;
        string now;
        was = cand_text(out_prev);
        now = cand_text(out);
        check(out_valid && out == out_prev && out_drop == drop_prev, $sformatf(
              "result changed while waiting: was drop %0b %s, now valid %0b drop %0b %s",
              drop_prev,
              was,
              out_valid,
              out_drop,
              now
              ));
      end
      out_wait  <= out_valid && !out_ready;
      out_prev  <= out;
      drop_prev <= out_drop;
      if (out_valid && out_ready) take_result();
      if (expect_cand.size() > held_most) held_most = expect_cand.size();
    end else begin
      out_wait <= 1'b0;
    end
  end

  // Nothing is accepted or offered while the way is in reset. The first
  // reset cycle is skipped, because reset may start at that edge.
  int reset_cycles;
  bit started;  // the first reset is over

  always @(posedge clk) begin
    if (rst_n) begin
      reset_cycles <= 0;
    end else begin
      reset_cycles <= reset_cycles + 1;
      if (started && reset_cycles > 0) begin
        check(!in_ready && rd_req_valid == '0 && rd_rsp_ready == '0 && !out_valid, $sformatf(
              "in reset: in_ready %0b, read requests %03b, response ready %03b, out_valid %0b",
              in_ready,
              rd_req_valid,
              rd_rsp_ready,
              out_valid
              ));
      end
    end
  end

  // DRIVERS
  int valid_percent;
  int ready_percent;
  bit out_hold;

  always @(negedge clk) begin
    out_ready <= !out_hold && ($urandom_range(99) < ready_percent);
    if (!rst_n || flush) begin
      in_valid <= 1'b0;
    end else if (in_valid && !in_taken) begin
      in_valid <= 1'b1;
    end else if (send_queue.size() != 0 && $urandom_range(99) < valid_percent) begin
      in_valid <= 1'b1;
      in       <= send_queue[0];
    end else begin
      in_valid <= 1'b0;
    end
  end

  // STIMULUS BUILDERS
  function automatic int random_int(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic void set_knobs(input int lat_min, input int lat_max, input int req_pct,
                                    input int rsp_pct);
    for (int k = 0; k < 3; k++) begin
      latency_min[k] = lat_min;
      latency_max[k] = lat_max;
      req_stall[k]   = req_pct;
      rsp_stall[k]   = rsp_pct;
    end
  endfunction

  function automatic void random_knobs();
    for (int k = 0; k < 3; k++) begin
      latency_min[k] = random_int(0, 2);
      latency_max[k] = latency_min[k] + random_int(0, 6);
      req_stall[k]   = random_int(0, 40);
      rsp_stall[k]   = random_int(0, 50);
    end
    valid_percent = random_int(30, 100);
    ready_percent = random_int(30, 100);
  endfunction

  // Hits in id order; phi must lie inside the layer's bins, as ingest keeps it
  function automatic lst_hit_t make_hit(input int k, input int id, input int phi, input int z);
    lst_hit_t h;
    lst_ing_tab_t ing;
    ing   = tab.ing[proj_layer(ENGINE, k)];
    h.id  = hit_id_t'(id);
    h.phi = phi_t'(phi);
    h.z   = z_t'(z);
    h.bin = bin_t'((phi - int'(ing.phi_low)) >> ing.shift);
    check(
        phi >= int'(ing.phi_low) && ((phi - int'(ing.phi_low)) >> ing.shift) < BINS && phi <= 65535,
        $sformatf("stimulus: hit at strip %0d outside layer %0d", phi, k));
    return h;
  endfunction

  function automatic int layer_top(input int k);
    lst_ing_tab_t ing;
    longint top;
    ing = tab.ing[proj_layer(ENGINE, k)];
    top = longint'(ing.phi_low) + (longint'(BINS) << ing.shift) - 1;
    return (top > 65535) ? 65535 : int'(top);
  endfunction

  function automatic void add_random_hits(input int k, input int count, input int phi_lo,
                                          input int phi_hi, input int grid, input int z_span);
    int low;
    int high;
    low  = int'(tab.ing[proj_layer(ENGINE, k)].phi_low);
    high = layer_top(k);
    if (phi_lo > low) low = phi_lo;
    if (phi_hi < high) high = phi_hi;
    for (int i = 0; i < count && lists[k].size() < HITS; i++) begin
      int phi;
      phi = random_int(low, high) / grid * grid;
      if (phi < low) phi = low;
      lists[k].push_back(make_hit(k, lists[k].size(), phi, random_int(-z_span, z_span)));
    end
  endfunction

  function automatic void load_layers();
    bitmap = '0;
    for (int k = 0; k < 3; k++) begin
      totals[k] = lists[k].size();
      for (int i = 0; i < HITS; i++) hits[k][i] = (i < lists[k].size()) ? lists[k][i] : '0;
      foreach (lists[k][i]) bitmap[k][lists[k][i].bin] = 1'b1;
    end
  endfunction

  function automatic void clear_layers();
    for (int k = 0; k < 3; k++) lists[k].delete();
  endfunction

  // A plain prediction: phi_pred = phi0 + off_phi, z_pred = z0 + off_z
  function automatic void plain_layer(input int k, input int phi_low, input int shift,
                                      input int range, input int win_phi, input int win_z);
    int layer;
    layer = proj_layer(ENGINE, k);
    tab.ing[layer].phi_low = phi_t'(phi_low);
    tab.ing[layer].phi_high = '1;
    tab.ing[layer].shift = 3'(shift);
    tab.proj[k].pred = '0;
    tab.proj[k].pred.c_phi0 = coef_t'(4096);
    tab.proj[k].pred.c_z0 = coef_t'(4096);
    tab.proj[k].bin_range = 3'(range);
    tab.proj[k].win_phi = phi_t'(win_phi);
    tab.proj[k].win_z = 12'(win_z);
  endfunction

  function automatic void random_layer_tab(input int k);
    int layer;
    layer = proj_layer(ENGINE, k);
    tab.ing[layer].phi_low = phi_t'(random_int(0, 3000));
    tab.ing[layer].phi_high = '1;
    tab.ing[layer].shift = 3'(random_int(0, 5));
    tab.proj[k].pred.c_curv = coef_t'(random_int(-2048, 2048));
    tab.proj[k].pred.c_phi0 = coef_t'(random_int(3900, 4300));
    tab.proj[k].pred.off_phi = 20'(random_int(-64, 64));
    tab.proj[k].pred.c_z0 = coef_t'(4096);
    tab.proj[k].pred.c_tanl = coef_t'(random_int(-4096, 4096));
    tab.proj[k].pred.off_z = 16'(random_int(-50, 50));
    tab.proj[k].bin_range = 3'(random_int(0, 7));
    tab.proj[k].win_phi = phi_t'(random_int(0, 60));
    tab.proj[k].win_z = 12'(random_int(0, 400));
  endfunction

  int seed_number;

  // Triplet whose seed hits and bins are random and only carried along
  function automatic lst_trip_t make_trip(input int phi0, input int z0);
    lst_trip_t t;
    t = '0;
    t.seed_idx = cnt_t'(seed_number / 4);
    t.item = item_t'(seed_number % 4);
    t.last = (seed_number % 4) == 3;
    t.road = ROAD_W'($urandom_range(127));
    t.hit_s = lst_hit_t'({$urandom, $urandom});
    t.hit_x = lst_hit_t'({$urandom, $urandom});
    t.hit_y = lst_hit_t'({$urandom, $urandom});
    t.ka = bin_t'($urandom);
    t.kb = bin_t'($urandom);
    t.kc = bin_t'($urandom);
    t.par.curv = '0;
    t.par.phi0 = par_t'(phi0);
    t.par.z0 = par_t'(z0);
    t.par.tanl = '0;
    seed_number++;
    return t;
  endfunction

  function automatic lst_trip_t random_trip(input int phi_lo, input int phi_hi);
    lst_trip_t t;
    t = make_trip(random_int(phi_lo, phi_hi), random_int(-300, 300));
    t.par.curv = par_t'(random_int(-200, 200));
    t.par.tanl = par_t'(random_int(-200, 200));
    return t;
  endfunction

  // Item that sends phi_pred and z_pred of every plain layer to the given values
  function automatic lst_trip_t aimed_trip(input int phi_pred, input int z_pred);
    return
        make_trip(phi_pred - int'(tab.proj[0].pred.off_phi), z_pred - int'(tab.proj[0].pred.off_z));
  endfunction

  // Reference check of a hand-worked case on layer 0
  function automatic void expect_hand(input string what, input lst_trip_t t, input bit kept,
                                      input int phi);
    lst_hit_t best;
    bit found;
    found = best_hit(BINS, tab.proj[0], tab.ing[proj_layer(ENGINE, 0)], t.par, lists[0], best);
    check(found == kept && (!kept || int'(best.phi) == phi), $sformatf(
          "reference: %s gives %0b strip %0d, worked by hand %0b strip %0d",
          what,
          found,
          best.phi,
          kept,
          phi
          ));
  endfunction

  // PHASE CONTROL
  task automatic send(input trip_queue_t trips);
    foreach (trips[i]) send_queue.push_back(trips[i]);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    send_queue.delete();
    clear_board();
    repeat (3) @(negedge clk);
    store_errors_before = '{0, 0, 0};
    rst_n = 1'b1;
  endtask

  task automatic drain();
    int quiet;
    int waited;
    quiet  = 0;
    waited = 0;
    while (quiet < 50 && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
      quiet = (send_queue.size() == 0 && expect_cand.size() == 0) ? quiet + 1 : 0;
    end
    check(expect_cand.size() == 0, $sformatf(
          "%0d results missing after %0d cycles", expect_cand.size(), waited));
    for (int k = 0; k < 3; k++) begin
      check(need[k].size() == 0, $sformatf(
            "layer %0d: %0d items with bins never read", k, need[k].size()));
      check(read_item[k].size() == 0, $sformatf(
            "layer %0d: %0d reads not finished", k, read_item[k].size()));
      check(store_errors[k] == store_errors_before[k], $sformatf(
            "layer %0d: %0d bad reads at the store", k, store_errors[k] - store_errors_before[k]));
    end
    // A hung way is reset so that later phases still run
    if (waited >= DRAIN_LIMIT) reset_dut();
    clear_board();
  endtask

  int store_errors_before[3];

  task automatic begin_phase(input string name);
    phase = name;
    phase_failed = 0;
    store_errors_before = store_errors;
    tab = '0;
    tab.min_hits = 3'd3;
    clear_layers();
    set_knobs(0, 4, 10, 20);
    valid_percent = 80;
    ready_percent = 80;
    out_hold = 1'b0;
  endtask

  task automatic end_phase(input int results_before, input int drops_before);
    drain();
    $display("engine %0d, %0d ways, %s: %0d results, %0d drops, %0d failed checks", ENGINE,
             CFG.proj_ways, phase, results - results_before, drops - drops_before, phase_failed);
  endtask

  task automatic run_phase(input trip_queue_t trips);
    int results_before;
    int drops_before;
    results_before = results;
    drops_before   = drops;
    load_layers();
    send(trips);
    end_phase(results_before, drops_before);
  endtask

  // CASES
  // Windows across bin 0 and bin 511: window_low 1000, shift 3, range 2 and
  // win_phi 20 keep the hit at strip 1004 in bin 0 for phi_pred 1010
  task automatic edges_directed();
    trip_queue_t trips;
    begin_phase("edges");
    for (int k = 0; k < 3; k++) begin
      plain_layer(k, 1000, 3, 2, 20, 100);
      lists[k].push_back(make_hit(k, 0, 1004, 0));
      lists[k].push_back(make_hit(k, 1, 1040, 0));
      lists[k].push_back(make_hit(k, 2, 5060, 0));
      lists[k].push_back(make_hit(k, 3, 5081, 0));
      lists[k].push_back(make_hit(k, 4, 5095, 0));
    end
    trips.push_back(aimed_trip(1010, 0));
    expect_hand("phi_pred 1010 across bin 0", trips[$], 1'b1, 1004);
    trips.push_back(aimed_trip(985, 0));
    expect_hand("phi_pred 985 below the layer", trips[$], 1'b1, 1004);
    trips.push_back(aimed_trip(979, 0));
    expect_hand("phi_pred 979 below the layer", trips[$], 1'b0, 0);
    trips.push_back(aimed_trip(5090, 0));
    expect_hand("phi_pred 5090 in bin 511", trips[$], 1'b1, 5095);
    trips.push_back(aimed_trip(5100, 0));
    expect_hand("phi_pred 5100 past bin 511", trips[$], 1'b1, 5095);
    trips.push_back(aimed_trip(5108, 0));
    expect_hand("phi_pred 5108 past bin 511", trips[$], 1'b1, 5095);
    trips.push_back(aimed_trip(5115, 0));
    expect_hand("phi_pred 5115, span past bin 511", trips[$], 1'b0, 0);
    run_phase(trips);

    // Predictions outside 16 bits. Layers 0 and 1 start at strip 0, layer 2
    // ends at strip 65535.
    begin_phase("edges_outside_16_bits");
    for (int k = 0; k < 3; k++) begin
      plain_layer(k, (k == 2) ? 61440 : 0, 3, 3, 30, 100);
      if (k == 2) begin
        lists[k].push_back(make_hit(k, 0, 65500, 0));
        lists[k].push_back(make_hit(k, 1, 65530, 0));
      end else begin
        lists[k].push_back(make_hit(k, 0, 3, 0));
        lists[k].push_back(make_hit(k, 1, 9, 0));
        lists[k].push_back(make_hit(k, 2, 4, 0));
      end
    end
    trips.delete();
    trips.push_back(aimed_trip(-5, 0));
    expect_hand("phi_pred -5", trips[$], 1'b1, 3);
    trips.push_back(aimed_trip(-20, 0));
    expect_hand("phi_pred -20", trips[$], 1'b1, 3);
    trips.push_back(aimed_trip(-27, 0));
    expect_hand("phi_pred -27, span below bin 0", trips[$], 1'b0, 0);
    trips.push_back(aimed_trip(-40, 0));
    expect_hand("phi_pred -40", trips[$], 1'b0, 0);
    trips.push_back(aimed_trip(65540, 0));
    expect_hand("phi_pred 65540 on a layer at strip 0", trips[$], 1'b0, 0);
    trips.push_back(aimed_trip(65536 + 4, 0));
    trips.push_back(aimed_trip(-65536 + 4, 0));
    trips.push_back(aimed_trip(131071, 0));
    trips.push_back(aimed_trip(-131072, 0));
    run_phase(trips);

    // Offsets that move the prediction a multiple of 2^18 strips away from
    // a hit, which a prediction cut to 18 bits would find
    begin_phase("edges_past_18_bits");
    for (int k = 0; k < 3; k++) begin
      plain_layer(k, 1000, 3, 2, 20, 100);
      lists[k].push_back(make_hit(k, 0, 1004, 0));
      lists[k].push_back(make_hit(k, 1, 1040, 0));
    end
    tab.proj[0].pred.off_phi = 20'(262144);
    tab.proj[1].pred.off_phi = 20'(-262144);
    tab.proj[2].pred.c_phi0  = coef_t'(-4096);
    tab.proj[2].pred.off_phi = 20'(-262144 + 2020);
    trips.delete();
    for (int i = 0; i < 6; i++) trips.push_back(make_trip(1010 + 4 * i, 0));
    expect_hand("phi_pred 2^18 + 1010", trips[0], 1'b0, 0);
    run_phase(trips);
  endtask

  // Layers near their edges, predictions past both ends and past 16 bits
  task automatic edges_random(input int rounds);
    for (int round = 0; round < rounds; round++) begin
      trip_queue_t trips;
      begin_phase("edges_random");
      random_knobs();
      for (int k = 0; k < 3; k++) begin
        random_layer_tab(k);
        tab.proj[k].pred.c_phi0 = coef_t'(4096);
        if (random_int(0, 3) == 0)
          tab.ing[proj_layer(ENGINE, k)].phi_low = phi_t'(65536 - (BINS << 3));
        tab.ing[proj_layer(ENGINE, k)].shift = 3'(random_int(0, 3));
        add_random_hits(k, random_int(5, 40), 0, int'(tab.ing[proj_layer(ENGINE, k)].phi_low) + 64,
                        1, 300);
        add_random_hits(k, random_int(5, 40), layer_top(k) - 64, 65535, 1, 300);
      end
      tab.min_hits = 3'(random_int(0, 6));
      for (int i = 0; i < 40; i++) begin
        int k;
        int limit;
        k = random_int(0, 2);
        limit = (random_int(0, 1) == 0) ? int'(tab.ing[proj_layer(ENGINE, k)].phi_low) :
            layer_top(k);
        trips.push_back(random_trip(limit - 120, limit + 120));
      end
      for (int i = 0; i < 6; i++) trips.push_back(random_trip(-131072, 131071));
      run_phase(trips);
    end
  endtask

  // A hit exactly at either edge of the phi and z windows is kept, one
  // strip past it is not
  task automatic boundary_directed();
    trip_queue_t trips;
    localparam int WIN_PHI = 10;
    localparam int WIN_Z = 20;
    begin_phase("window_boundary");
    for (int k = 0; k < 3; k++) begin
      plain_layer(k, 0, 3, 7, WIN_PHI, WIN_Z);
      for (int i = 0; i < 8; i++) lists[k].push_back(make_hit(k, i, 200 + 300 * i, -100 + 40 * i));
    end
    for (int i = 0; i < 8; i++) begin
      int phi;
      int z;
      phi = 200 + 300 * i;
      z   = -100 + 40 * i;
      for (int side = -1; side <= 1; side += 2) begin
        trips.push_back(aimed_trip(phi - side * WIN_PHI, z));
        expect_hand("hit at the phi window edge", trips[$], 1'b1, phi);
        trips.push_back(aimed_trip(phi - side * (WIN_PHI + 1), z));
        expect_hand("hit a strip past the phi window", trips[$], 1'b0, 0);
        trips.push_back(aimed_trip(phi, z - side * WIN_Z));
        expect_hand("hit at the z window edge", trips[$], 1'b1, phi);
        trips.push_back(aimed_trip(phi, z - side * (WIN_Z + 1)));
        expect_hand("hit a step past the z window", trips[$], 1'b0, 0);
      end
    end
    run_phase(trips);
  endtask

  // z predictions a multiple of 2^14 and 2^15 away from the hits, which a
  // prediction cut short would find
  task automatic z_wide_directed();
    trip_queue_t trips;
    begin_phase("z_past_14_bits");
    for (int k = 0; k < 3; k++) begin
      plain_layer(k, 0, 3, 2, 50, 100);
      lists[k].push_back(make_hit(k, 0, 400, 0));
      lists[k].push_back(make_hit(k, 1, 800, -50));
    end
    tab.proj[0].pred.off_z = 16'(16384);
    tab.proj[1].pred.off_z = 16'(-16384);
    tab.proj[2].pred.off_z = 16'(-32768);
    for (int i = 0; i < 4; i++) begin
      trips.push_back(make_trip(400, 0));
      trips.push_back(make_trip(800, -50));
      trips.push_back(make_trip(800, 32767));
    end
    expect_hand("z_pred 2^14", trips[0], 1'b0, 0);
    run_phase(trips);
  endtask

  task automatic boundary_random(input int rounds);
    for (int round = 0; round < rounds; round++) begin
      trip_queue_t trips;
      int win_phi;
      int win_z;
      begin_phase("window_boundary_random");
      random_knobs();
      win_phi = random_int(0, 40);
      win_z   = random_int(0, 200);
      for (int k = 0; k < 3; k++) begin
        plain_layer(k, random_int(0, 500), random_int(0, 4), random_int(0, 7), win_phi, win_z);
        tab.proj[k].pred.off_phi = 20'(random_int(-30, 30));
        tab.proj[k].pred.off_z   = 16'(random_int(-30, 30));
        add_random_hits(k, random_int(10, 60), 0, 4000, 1, 800);
      end
      tab.min_hits = 3'(random_int(3, 6));
      for (int i = 0; i < 60; i++) begin
        lst_hit_t h;
        int k;
        int phi_step;
        int z_step;
        k = random_int(0, 2);
        if (lists[k].size() == 0) continue;
        h = lists[k][random_int(0, lists[k].size()-1)];
        phi_step = ((random_int(0, 1) == 1) ? 1 : -1) * (win_phi + random_int(0, 1));
        z_step = ((random_int(0, 1) == 1) ? 1 : -1) * (win_z + random_int(0, 1));
        if (random_int(0, 1) == 0) phi_step = random_int(-win_phi, win_phi);
        else z_step = random_int(-win_z, win_z);
        trips.push_back(make_trip(
                        int'(h.phi) + phi_step - int'(tab.proj[k].pred.off_phi),
                        int'(h.z) + z_step - int'(tab.proj[k].pred.off_z)
                        ));
      end
      run_phase(trips);
    end
  endtask

  // win_phi wider than the bin range, and narrower than one bin
  task automatic windows_directed();
    trip_queue_t trips;
    begin_phase("window_wide");
    for (int k = 0; k < 3; k++) begin
      plain_layer(k, 100, 2, 1, 300, 400);
      for (int i = 0; i < 100; i++) lists[k].push_back(make_hit(k, i, 100 + 3 * i + k, 0));
    end
    for (int i = 0; i < 40; i++) trips.push_back(aimed_trip(random_int(60, 450), 0));
    run_phase(trips);

    begin_phase("window_narrow");
    for (int k = 0; k < 3; k++) begin
      plain_layer(k, 0, 5, 3, 1, 400);
      for (int i = 0; i < 120; i++) lists[k].push_back(make_hit(k, i, 8 * i + k % 2, 0));
    end
    for (int b = 2; b < 28; b++) begin
      trips.push_back(aimed_trip(32 * b, 0));
      trips.push_back(aimed_trip(32 * b - 1, 0));
      trips.push_back(aimed_trip(32 * b + 16, 0));
    end
    run_phase(trips);

    // The whole window below the layer while the span still reaches bin 0,
    // and above it while the span reaches bin 511
    begin_phase("window_outside_layer");
    for (int k = 0; k < 3; k++) begin
      plain_layer(k, 1000, 3, 4, 2, 400);
      lists[k].push_back(make_hit(k, 0, 1000, 0));
      lists[k].push_back(make_hit(k, 1, 1009, 0));
      lists[k].push_back(make_hit(k, 2, 5080, 0));
      lists[k].push_back(make_hit(k, 3, 5095, 0));
    end
    trips.delete();
    trips.push_back(aimed_trip(990, 0));
    expect_hand("window below the layer", trips[$], 1'b0, 0);
    trips.push_back(aimed_trip(5098, 0));
    expect_hand("window above the layer", trips[$], 1'b0, 0);
    trips.push_back(aimed_trip(998, 0));
    expect_hand("window reaching strip 1000", trips[$], 1'b1, 1000);
    trips.push_back(aimed_trip(5097, 0));
    expect_hand("window reaching strip 5095", trips[$], 1'b1, 5095);
    run_phase(trips);
  endtask

  task automatic windows_random(input int rounds);
    for (int round = 0; round < rounds; round++) begin
      trip_queue_t trips;
      bit wide;
      wide = round % 2 == 0;
      begin_phase(wide ? "window_wide_random" : "window_narrow_random");
      random_knobs();
      for (int k = 0; k < 3; k++) begin
        random_layer_tab(k);
        if (wide) begin
          tab.ing[proj_layer(ENGINE, k)].shift = 3'(random_int(0, 3));
          tab.proj[k].bin_range = 3'(random_int(0, 3));
          tab.proj[k].win_phi = phi_t'(random_int((int'(tab.proj[k].bin_range) + 1) <<
                                                  tab.ing[proj_layer(ENGINE, k)].shift, 3000));
        end else begin
          tab.ing[proj_layer(ENGINE, k)].shift = 3'(random_int(3, 7));
          if (tab.ing[proj_layer(ENGINE, k)].shift == 3'd7)
            tab.ing[proj_layer(ENGINE, k)].phi_low = '0;
          tab.proj[k].bin_range = 3'(random_int(1, 7));
          tab.proj[k].win_phi =
              phi_t'(random_int(0, (1 << tab.ing[proj_layer(ENGINE, k)].shift) / 2));
        end
        add_random_hits(k, random_int(20, 128), 0, 65535, 1, 300);
      end
      for (int i = 0; i < 50; i++) trips.push_back(random_trip(0, 65535));
      run_phase(trips);
    end
  endtask

  // 128 hits in one bin, few phi values, so ties are frequent
  task automatic crowded_directed();
    trip_queue_t trips;
    begin_phase("crowded_bin");
    set_knobs(0, 2, 0, 10);
    for (int k = 0; k < 3; k++) begin
      plain_layer(k, 0, 2, 2, 8, 60);
      for (int i = 0; i < HITS; i++) begin
        int phi;
        // layer 1 splits its hits over two bins of opposite banks
        phi = (k == 1 && i % 2 == 1) ? 404 + i % 4 : 400 + i % 4;
        lists[k].push_back(make_hit(k, i, phi, random_int(-100, 100)));
      end
    end
    for (int i = 0; i < 16; i++)
      trips.push_back(aimed_trip(random_int(395, 412), random_int(-80, 80)));
    run_phase(trips);
  endtask

  task automatic crowded_random(input int rounds);
    for (int round = 0; round < rounds; round++) begin
      trip_queue_t trips;
      begin_phase("crowded_bin_random");
      random_knobs();
      for (int k = 0; k < 3; k++) begin
        int base;
        random_layer_tab(k);
        base = int'(tab.ing[proj_layer(ENGINE, k)].phi_low) + random_int(0, 200);
        add_random_hits(k, random_int(64, HITS), base, base + random_int(0, 12), 1, 200);
      end
      for (int i = 0; i < 24; i++) begin
        int k;
        k = random_int(0, 2);
        trips.push_back(random_trip(
                        int'(tab.ing[proj_layer(
                            ENGINE, k
                        )].phi_low),
                        int'(tab.ing[proj_layer(
                            ENGINE, k)].phi_low) + 250
                        ));
      end
      run_phase(trips);
    end
  endtask

  // Two hits of one response at one residual: the lower id is kept, from
  // whichever bank it comes
  task automatic ties_directed();
    trip_queue_t trips;
    int pairs_before;
    begin_phase("tie_in_one_response");
    set_knobs(0, 1, 0, 0);
    ready_percent = 100;
    for (int k = 0; k < 3; k++) plain_layer(k, 0, 2, 1, 6, 100);
    for (int p = 0; p < 32; p++) begin
      // bins 4p + 2 and 4p + 3, strips 16p + 9 and 16p + 13, around 16p + 11
      for (int k = 0; k < 3; k++) begin
        int first;
        int second;
        first  = (p % 2 == 0) ? 16 * p + 9 : 16 * p + 13;
        second = (p % 2 == 0) ? 16 * p + 13 : 16 * p + 9;
        lists[k].push_back(make_hit(k, lists[k].size(), first, 0));
        lists[k].push_back(make_hit(k, lists[k].size(), second, 0));
      end
    end
    for (int p = 0; p < 32; p++) begin
      trips.push_back(aimed_trip(16 * p + 11, 0));
      expect_hand("tie across banks", trips[$], 1'b1, (p % 2 == 0) ? 16 * p + 9 : 16 * p + 13);
    end
    pairs_before = tie_rsps;
    run_phase(trips);
    check(tie_rsps > pairs_before, $sformatf(
          "no response carried two tied hits (%0d two-hit responses in all)", pair_rsps));
    $display("engine %0d, %0d ways, %s: %0d responses with two tied hits", ENGINE, CFG.proj_ways,
             phase, tie_rsps - pairs_before);
  endtask

  task automatic ties_random(input int rounds);
    for (int round = 0; round < rounds; round++) begin
      trip_queue_t trips;
      begin_phase("ties_random");
      random_knobs();
      for (int k = 0; k < 3; k++) begin
        random_layer_tab(k);
        add_random_hits(k, random_int(40, HITS), 0, 3000, 1 << random_int(1, 4), 100);
      end
      for (int i = 0; i < 50; i++) trips.push_back(random_trip(0, 3000));
      run_phase(trips);
    end
  endtask

  // Layers whose every item reads two bins of several hits on each layer
  function automatic void busy_layers(input int shift, input int per_bin);
    for (int k = 0; k < 3; k++) begin
      plain_layer(k, 0, shift, 1, (1 << shift) / 2, 400);
      for (int b = 0; b < HITS / per_bin; b++) begin
        for (int j = 0; j < per_bin; j++) begin
          lists[k].push_back(
              make_hit(k, lists[k].size(), (b << shift) + j % (1 << shift), random_int(-300, 300)));
        end
      end
    end
  endfunction

  // Item aimed between two occupied bins of the busy layers
  function automatic lst_trip_t busy_trip(input int shift, input int per_bin);
    int b;
    b = random_int(1, HITS / per_bin - 1);
    return aimed_trip((b << shift) - 1, random_int(-100, 100));
  endfunction

  // One layer's reader answers nothing for a while. The other two layers
  // must go on to later items, and results still leave in item order.
  task automatic held_layer(input int held, input int hold_cycles, input bit random_knob);
    trip_queue_t trips;
    int first;
    int results_before;
    int drops_before;
    int results_held;
    int ahead[3];
    begin_phase($sformatf("held_layer_%0d", held));
    if (random_knob) random_knobs();
    busy_layers(3, 4);
    for (int i = 0; i < 24; i++) trips.push_back(busy_trip(3, 4));
    load_layers();
    results_before = results;
    drops_before = drops;
    first = items_in;
    for (int k = 0; k < 3; k++) last_req_seq[k] = first - 1;
    rsp_stall[held] = 100;
    send(trips);
    repeat (hold_cycles) @(posedge clk);
    results_held = results - results_before;
    for (int k = 0; k < 3; k++) begin
      ahead[k] = last_req_seq[k] - first;
      if (k != held) begin
        check(ahead[k] >= AHEAD_MIN, $sformatf(
              "layer %0d read up to item %0d of the phase while layer %0d was held, %0d expected",
              k,
              ahead[k],
              held,
              AHEAD_MIN
              ));
      end
    end
    check(results_held == 0, $sformatf(
          "%0d results left while the first item's layer %0d was held", results_held, held));
    $display(
        "engine %0d, %0d ways, %s: free layers reached items %0d and %0d while held, %0d items taken",
        ENGINE, CFG.proj_ways, phase, ahead[(held+1)%3], ahead[(held+2)%3], items_in - first);
    rsp_stall[held] = random_knob ? random_int(0, 50) : 20;
    end_phase(results_before, drops_before);
  endtask

  // Flush while a two-hit response is offered, then new items
  task automatic flush_directed(input bit random_knob);
    trip_queue_t trips;
    int waited;
    bit seen;
    begin_phase(random_knob ? "flush_random" : "flush_two_hit");
    if (random_knob) random_knobs();
    else set_knobs(0, 3, 0, 0);
    busy_layers(2, 4);
    for (int i = 0; i < 30; i++) trips.push_back(busy_trip(2, 4));
    load_layers();
    send(trips);
    waited = 0;
    while ((send_queue.size() != 0 || in_valid) && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    // The random variant flushes with results waiting at the output too
    if (random_knob) out_hold = 1'b1;
    seen = 1'b0;
    while (!seen && waited < 4000) begin
      @(negedge clk);
      waited++;
      for (int k = 0; k < 3; k++) begin
        if (rd_rsp_valid[k] && rd_rsp[k].valid == 2'b11 && (!random_knob || random_int(
                0, 9
            ) == 0)) begin
          seen = 1'b1;
        end
      end
    end
    check(seen, "no two-hit response to flush on");
    flush = 1'b1;
    send_queue.delete();
    @(negedge clk);
    flush = 1'b0;
    out_hold = 1'b0;
    clear_board();

    // New table and layers after the flush
    trips.delete();
    clear_layers();
    for (int k = 0; k < 3; k++) begin
      random_layer_tab(k);
      add_random_hits(k, random_int(30, 100), 0, 4000, 1, 300);
    end
    for (int i = 0; i < 40; i++) trips.push_back(random_trip(0, 4000));
    run_phase(trips);
  endtask

  // Output held back and then slow
  task automatic backpressure(input bit random_knob);
    trip_queue_t trips;
    int results_before;
    int drops_before;
    begin_phase(random_knob ? "backpressure_random" : "backpressure");
    if (random_knob) random_knobs();
    for (int k = 0; k < 3; k++) begin
      random_layer_tab(k);
      add_random_hits(k, random_int(30, 100), 0, 4000, 1, 300);
    end
    tab.min_hits = 3'(random_int(0, 6));
    for (int i = 0; i < 80; i++) trips.push_back(random_trip(0, 4000));
    load_layers();
    results_before = results;
    drops_before = drops;
    held_most = 0;
    out_hold = 1'b1;
    send(trips);
    repeat (400) @(posedge clk);
    check(send_queue.size() != 0 && results == results_before, $sformatf(
          "output held 400 cycles: %0d items still to send, %0d results out",
          send_queue.size(),
          results - results_before
          ));
    out_hold = 1'b0;
    ready_percent = random_knob ? random_int(5, 40) : 20;
    end_phase(results_before, drops_before);
    check(held_most <= HOLD_LIMIT, $sformatf(
          "the way held %0d items, limit %0d", held_most, HOLD_LIMIT));
    $display("engine %0d, %0d ways, %s: at most %0d items held", ENGINE, CFG.proj_ways, phase,
             held_most);
  endtask

  // Reset in mid-traffic, with new items waiting for the first cycle after it
  task automatic reset_mid_traffic(input bit random_knob);
    trip_queue_t trips;
    int results_before;
    int drops_before;
    begin_phase(random_knob ? "reset_random" : "reset_mid_traffic");
    if (random_knob) random_knobs();
    busy_layers(2, 4);
    for (int i = 0; i < 30; i++) trips.push_back(busy_trip(2, 4));
    load_layers();
    send(trips);
    repeat (random_knob ? random_int(5, 150) : 40) @(negedge clk);
    rst_n = 1'b0;
    send_queue.delete();
    clear_board();
    repeat (3) @(negedge clk);
    store_errors_before = '{0, 0, 0};
    trips.delete();
    for (int i = 0; i < 30; i++) trips.push_back(busy_trip(2, 4));
    results_before = results;
    drops_before   = drops;
    send(trips);
    valid_percent = 100;
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    valid_percent = random_knob ? random_int(30, 100) : 80;
    end_phase(results_before, drops_before);
  endtask

  // Hits a layer takes per cycle, with no stall anywhere. Busy cycles are
  // those with a read in flight or an item part-read; the span runs from the
  // first read of the phase to its last hit, gaps between items included.
  task automatic rate_run();
    trip_queue_t trips;
    int hits_before[3];
    int busy_before[3];
    int results_before;
    int drops_before;
    begin_phase("rate");
    set_knobs(0, 0, 0, 0);
    valid_percent = 100;
    ready_percent = 100;
    busy_layers(3, 8);
    for (int i = 0; i < 60; i++) trips.push_back(busy_trip(3, 8));
    load_layers();
    results_before = results;
    drops_before   = drops;
    for (int k = 0; k < 3; k++) begin
      hits_before[k] = hits_taken[k];
      busy_before[k] = busy_cycles[k];
      first_read[k]  = -1;
    end
    send(trips);
    end_phase(results_before, drops_before);
    for (int k = 0; k < 3; k++) begin
      real busy_rate;
      real span_rate;
      int  hits;
      int  busy;
      int  span;
      hits = hits_taken[k] - hits_before[k];
      busy = busy_cycles[k] - busy_before[k];
      span = last_hit[k] - first_read[k];
      busy_rate = (busy == 0) ? 0.0 : real'(hits) / real'(busy);
      span_rate = (span <= 0) ? 0.0 : real'(hits) / real'(span);
      check(busy_rate > 1.0 && span_rate > 1.0, $sformatf(
            "layer %0d took %0d hits in %0d busy cycles and a span of %0d", k, hits, busy, span));
      $display(
          "engine %0d, %0d ways, rate: layer %0d takes %0.2f hits a busy cycle (%0d hits, %0d cycles), %0.2f over the span (%0d cycles)",
          ENGINE, CFG.proj_ways, k, busy_rate, hits, busy, span_rate, span);
    end
  endtask

  // Everything at once. Every other round takes coefficients, offsets,
  // windows and parameters over their whole range now and then.
  task automatic mixed_random(input int rounds);
    for (int round = 0; round < rounds; round++) begin
      trip_queue_t trips;
      bit extreme;
      extreme = round % 2 == 1;
      begin_phase(extreme ? "extreme_random" : "mixed_random");
      random_knobs();
      for (int k = 0; k < 3; k++) begin
        random_layer_tab(k);
        if (extreme && random_int(0, 1) == 1) begin
          tab.proj[k].pred = lst_pred_t'({$urandom, $urandom, $urandom, $urandom});
          tab.proj[k].win_phi = phi_t'($urandom);
          tab.proj[k].win_z = 12'($urandom);
        end
        add_random_hits(k, random_int(0, HITS), 0, 6000, 1 << random_int(0, 3), 400);
        if (extreme) add_random_hits(k, random_int(0, 20), 0, 65535, 1, 2048);
      end
      tab.min_hits = 3'(random_int(0, 7));
      for (int i = 0; i < 80; i++) begin
        trips.push_back(random_trip(-200, 6200));
        if (extreme && random_int(0, 3) == 0) begin
          trips[$].par = lst_par_t'({$urandom, $urandom, $urandom});
        end
      end
      run_phase(trips);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    flush = 1'b0;
    out_hold = 1'b0;
    seed_number = 0;
    items_in = 0;
    results = 0;
    drops = 0;
    ties = 0;
    pair_rsps = 0;
    tie_rsps = 0;
    held_most = 0;
    for (int k = 0; k < 3; k++) begin
      hits_taken[k]   = 0;
      first_read[k]   = -1;
      last_hit[k]     = 0;
      busy_cycles[k]  = 0;
      last_req_seq[k] = -1;
    end
    started = 1'b0;
    begin_phase("reset");
    load_layers();
    clear_board();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    started = 1'b1;

    edges_directed();
    edges_random(8);
    boundary_directed();
    z_wide_directed();
    boundary_random(8);
    windows_directed();
    windows_random(8);
    crowded_directed();
    crowded_random(4);
    ties_directed();
    ties_random(6);
    for (int k = 0; k < 3; k++) held_layer(k, 300, 1'b0);
    for (int k = 0; k < 3; k++) held_layer(k, 200 + random_int(0, 200), 1'b1);
    flush_directed(1'b0);
    flush_directed(1'b1);
    reset_mid_traffic(1'b0);
    for (int round = 0; round < 3; round++) reset_mid_traffic(1'b1);
    backpressure(1'b0);
    backpressure(1'b1);
    rate_run();
    mixed_random(12);

    $display(
        "engine %0d, %0d ways: %0d items, %0d results, %0d drops, %0d tied layers, %0d two-hit responses",
        ENGINE, CFG.proj_ways, items_in, results, drops, ties, pair_rsps);
    for (int k = 0; k < 3; k++) begin
      $display("engine %0d, %0d ways: layer %0d takes %0.2f hits a busy cycle over the whole run",
               ENGINE, CFG.proj_ways, k,
               (busy_cycles[k] == 0) ? 0.0 : real'(hits_taken[k]) / real'(busy_cycles[k]));
    end
    check(ties > 0, "no tie on residual was met");
    check(drops > 0, "no item was dropped under min_hits");
    done = 1'b1;
  end

endmodule
