// Projection bench of one engine: DUT, three store readers per way, scoreboard, stimulus.
module tb_project_bench
  import lst_pkg::*;
  import tb_seed_model_pkg::*;
  import tb_project_pkg::*;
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
  localparam int WAYS = CFG.proj_ways;
  localparam int READERS = 3 * WAYS;
  localparam int SEEDS = 256;  // seed hit numbers of one phase

  logic                              rst_n;
  logic                              flush;
  lst_eng_tab_t                      tab;
  logic         [     2:0][BINS-1:0] bitmap;
  logic         [WAYS-1:0]           in_valid;
  logic         [WAYS-1:0]           in_ready;
  lst_trip_t    [WAYS-1:0]           in;
  logic         [WAYS-1:0][     2:0] rd_req_valid;
  logic         [WAYS-1:0][     2:0] rd_req_ready;
  lst_rdreq_t   [WAYS-1:0][     2:0] rd_req;
  logic         [WAYS-1:0][     2:0] rd_rsp_valid;
  logic         [WAYS-1:0][     2:0] rd_rsp_ready;
  lst_rdpair_t  [WAYS-1:0][     2:0] rd_rsp;
  logic                              out_valid;
  logic                              out_ready;
  lst_cand_t                         out;
  logic         [WAYS-1:0]           drop_valid;
  cnt_t         [WAYS-1:0]           drop_seed;
  drop_count_t                       minhit_drop;

  lst_hit_t                          hits          [      3] [HITS];
  int                                totals        [      3];
  hit_list_t                         lists         [      3];
  int                                latency_min;
  int                                latency_max;
  int                                req_stall;
  int                                rsp_stall;
  int                                store_errors  [READERS];
  int                                store_requests[READERS];
  int                                store_served  [READERS];

  lst_project #(
      .CFG   (CFG),
      .ENGINE(ENGINE)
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
      .drop_valid  (drop_valid),
      .drop_seed   (drop_seed),
      .minhit_drop (minhit_drop)
  );

  for (genvar r = 0; r < READERS; r++) begin : g_store
    localparam int W = r / 3;
    localparam int K = r % 3;
    tb_store_reader #(
        .CFG  (CFG),
        .PAIR (1'b1),
        .rsp_t(lst_rdpair_t)
    ) u_store (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush      (flush),
        .hits       (hits[K]),
        .hit_total  (totals[K]),
        .latency_min(latency_min),
        .latency_max(latency_max),
        .req_stall  (req_stall),
        .rsp_stall  (rsp_stall),
        .req_valid  (rd_req_valid[W][K]),
        .req_ready  (rd_req_ready[W][K]),
        .req        (rd_req[W][K]),
        .rsp_valid  (rd_rsp_valid[W][K]),
        .rsp_ready  (rd_rsp_ready[W][K]),
        .rsp        (rd_rsp[W][K]),
        .errors     (store_errors[r]),
        .requests   (store_requests[r]),
        .served     (store_served[r])
    );
  end

  int cycle;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL engine %0d cycle %0d: %s", ENGINE, cycle, what);
    end
  endfunction

  // SCOREBOARD
  // Candidates are expected by seed hit and item number, because ways
  // finish items out of order. A drop must come out of the way its item
  // went into.
  lst_cand_t expected[SEEDS][int];
  bit sent[SEEDS][int];
  int drops_pending[WAYS][SEEDS];
  int item_high[SEEDS];  // highest item number out of each seed hit
  int open_cands;
  int drops_expected;
  int drops_seen;
  int drops_most;  // largest drop count of one cycle
  int cands_seen;
  int found_layers;
  int ties_seen;
  int reorders;  // candidates out after a higher item of their seed hit
  int spread_seeds;  // seed hits whose items took more than one way
  int way_mask[SEEDS];
  int accept_first;
  int accept_last;
  int accepts;
  int result_first;
  int second_cand;  // cycle of the second candidate out
  int result_last;
  int results;
  longint bins_expected;  // occupied bins of the clipped spans of the items taken
  longint bins_named;  // bins named by the reads

  function automatic string cand_text(input lst_cand_t c);
    string text;
    text = $sformatf("seed %0d item %0d road %0d mask %06b", c.seed_idx, c.item, c.road, c.mask);
    for (int l = 0; l < LAYERS; l++) begin
      text = {text, $sformatf(" L%0d id %0d phi %0d z %0d", l + 1, c.id[l], c.phi[l], c.z[l])};
    end
    return text;
  endfunction

  function automatic int open_drops();
    int count;
    count = 0;
    for (int w = 0; w < WAYS; w++) begin
      for (int s = 0; s < SEEDS; s++) count += drops_pending[w][s];
    end
    return count;
  endfunction

  function automatic void clear_board();
    for (int s = 0; s < SEEDS; s++) begin
      expected[s].delete();
      sent[s].delete();
      for (int w = 0; w < WAYS; w++) drops_pending[w][s] = 0;
      if (way_mask[s] != 0 && !$onehot(way_mask[s])) spread_seeds++;
      way_mask[s]  = 0;
      item_high[s] = -1;
    end
    open_cands = 0;
    bins_expected = 0;
    bins_named = 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && !flush) begin
      for (int w = 0; w < WAYS; w++) begin
        if (in_valid[w] && in_ready[w]) begin
          int s;
          int i;
          s = int'(in[w].seed_idx);
          i = int'(in[w].item);
          if (accept_first < 0) accept_first = cycle;
          accept_last = cycle;
          accepts++;
          check(!sent[s].exists(i), $sformatf("stimulus: seed %0d item %0d sent twice", s, i));
          sent[s][i]  = 1'b1;
          way_mask[s] = way_mask[s] | (1 << w);
          begin
            lst_cand_t c;
            if (project_triplet(CFG, tab, ENGINE, in[w], lists, c)) begin
              expected[s][i] = c;
              open_cands++;
            end else begin
              drops_pending[w][s]++;
              drops_expected++;
            end
            ties_seen += tie_count(ENGINE, tab, lists, in[w]);
            bins_expected += longint'(clipped_bins(ENGINE, BINS, tab, lists, in[w]));
          end
        end
      end
      if (out_valid && out_ready) begin
        int s;
        int i;
        s = int'(out.seed_idx);
        i = int'(out.item);
        if (result_first < 0) result_first = cycle;
        else if (second_cand < 0) second_cand = cycle;
        result_last = cycle;
        results++;
        if (s >= SEEDS || !expected[s].exists(i)) begin
          check(1'b0, $sformatf("unexpected candidate %s", cand_text(out)));
        end else begin
          lst_cand_t want;
          want = expected[s][i];
          expected[s].delete(i);
          open_cands--;
          check(out == want, $sformatf("candidate %s, expected %s", cand_text(out), cand_text(want)
                ));
          for (int l = 0; l < LAYERS; l++) found_layers += int'(out.mask[l]);
          if (i < item_high[s]) reorders++;
          if (i > item_high[s]) item_high[s] = i;
        end
        cands_seen++;
      end
      for (int w = 0; w < WAYS; w++) begin
        if (drop_valid[w]) begin
          int s;
          s = int'(drop_seed[w]);
          check(s < SEEDS && drops_pending[w][s] > 0, $sformatf(
                "drop of seed %0d out of way %0d, none expected there", s, w));
          if (s < SEEDS && drops_pending[w][s] > 0) drops_pending[w][s]--;
        end
      end
      for (int w = 0; w < WAYS; w++) begin
        for (int k = 0; k < 3; k++) begin
          if (rd_req_valid[w][k] && rd_req_ready[w][k]) begin
            bins_named += longint'(rd_req[w][k].rd_k) + longint'(rd_req[w][k].rd_km1);
          end
        end
      end
      check(int'(minhit_drop) == $countones(drop_valid), $sformatf(
            "drop count %0d, %0d ways dropped", minhit_drop, $countones(drop_valid)));
      if (minhit_drop != '0) begin
        drops_seen += int'(minhit_drop);
        if (int'(minhit_drop) > drops_most) drops_most = int'(minhit_drop);
        if (result_first < 0) result_first = cycle;
        result_last = cycle;
        results += int'(minhit_drop);
      end
    end
  end

  // STIMULUS
  int valid_percent;
  int ready_percent;

  always @(negedge clk) begin
    out_ready <= ($urandom_range(99) < ready_percent);
  end

  function automatic void set_layers(input hit_list_t layer_hits[3]);
    bitmap = '0;
    for (int k = 0; k < 3; k++) begin
      lists[k]  = layer_hits[k];
      totals[k] = layer_hits[k].size();
      for (int i = 0; i < HITS; i++)
      hits[k][i] = (i < layer_hits[k].size()) ? layer_hits[k][i] : '0;
      foreach (layer_hits[k][i]) bitmap[k][layer_hits[k][i].bin] = 1'b1;
    end
  endfunction

  // Seed hits of one to five triplets. Two seed hits take turns item by
  // item, as lanes do, and each item goes to a random way.
  function automatic void add_seeds(ref trip_queue_t streams[WAYS], input int seeds,
                                    input int phi_lo, input int phi_hi);
    trip_queue_t items[SEEDS];
    int          slot [    2];
    int          next;
    for (int s = 0; s < seeds; s++) begin
      int count;
      count = $urandom_range(5, 1);
      for (int i = 0; i < count; i++) begin
        items[s].push_back(random_trip(s, i, i == count - 1, phi_lo, phi_hi));
      end
    end
    slot = '{-1, -1};
    next = 0;
    forever begin
      int k;
      for (int j = 0; j < 2; j++) begin
        if (slot[j] < 0 && next < seeds) begin
          slot[j] = next;
          next++;
        end
      end
      if (slot[0] < 0 && slot[1] < 0) break;
      k = (slot[0] < 0) ? 1 : (slot[1] < 0) ? 0 : int'($urandom_range(1));
      streams[$urandom_range(WAYS-1)].push_back(items[slot[k]].pop_front());
      if (items[slot[k]].size() == 0) slot[k] = -1;
    end
  endfunction

  task automatic send_way(input int w, input trip_queue_t trips);
    foreach (trips[i]) begin
      @(negedge clk);
      while ($urandom_range(
          99
      ) >= valid_percent) begin
        in_valid[w] = 1'b0;
        @(negedge clk);
      end
      in_valid[w] = 1'b1;
      in[w] = trips[i];
      @(posedge clk);
      while (!in_ready[w]) @(posedge clk);
    end
    @(negedge clk);
    in_valid[w] = 1'b0;
  endtask

  task automatic send(input trip_queue_t streams[WAYS]);
    for (int w = 0; w < WAYS; w++) begin
      fork
        automatic int way = w;
        send_way(way, streams[way]);
      join_none
    end
    wait fork;
  endtask

  task automatic drain(input string phase);
    int quiet;
    quiet = 0;
    while (quiet < 200) begin
      @(posedge clk);
      quiet = (open_cands == 0 && open_drops() == 0) ? quiet + 1 : 0;
    end
    check(open_cands == 0, $sformatf("%s: %0d candidates missing", phase, open_cands));
    check(open_drops() == 0, $sformatf("%s: %0d drops missing", phase, open_drops()));
    check(drops_seen == drops_expected, $sformatf(
          "%s: %0d drops, %0d expected", phase, drops_seen, drops_expected));
    for (int r = 0; r < READERS; r++) begin
      check(store_errors[r] == 0, $sformatf("%s: reader %0d saw a bad request", phase, r));
    end
    // Every occupied bin that a window reaches is read once, and no other
    check(bins_named == bins_expected, $sformatf(
          "%s: reads named %0d bins, the clipped spans hold %0d", phase, bins_named, bins_expected
          ));
    clear_board();
  endtask

  task automatic phase_run(input string phase, input int seeds, input int count, input int phi_lo,
                           input int phi_hi, input int grid, input int trip_lo, input int trip_hi);
    trip_queue_t streams[WAYS];
    hit_list_t layer_hits[3];
    int cands_before;
    int drops_before;
    cands_before = cands_seen;
    drops_before = drops_expected;
    tab = random_tab(ENGINE);
    for (int k = 0; k < 3; k++) begin
      layer_hits[k] =
          random_layer(tab.ing[layer_index(ENGINE, 3+k)], BINS, count, phi_lo, phi_hi, grid);
    end
    set_layers(layer_hits);
    add_seeds(streams, seeds, trip_lo, trip_hi);
    send(streams);
    drain(phase);
    $display("engine %0d, %0d ways, %s: %0d candidates, %0d dropped", ENGINE, WAYS, phase,
             cands_seen - cands_before, drops_expected - drops_before);
  endtask

  // One result per cycle with nothing stalled, the ways taking turns. Each
  // projection span is one bin, holding one hit or none, so every layer
  // needs one cycle per triplet. With one way the input runs at that rate
  // too.
  //
  // A triplet whose span is empty on every layer reads no store, so it
  // finishes ahead of the triplets that started with it. The unit has no
  // fixed latency, and such a triplet would open a gap before the second
  // result with no loss of rate. It is therefore kept off the first item of
  // every way, except with lead_empty, which puts one first on way 0 and
  // counts the rate from the second result.
  task automatic full_rate(input string phase, input bit empty_layers, input bit lead_empty,
                           input int count);
    localparam int EMPTY_BIN = 2 * HITS;  // past the last occupied bin of every layer
    trip_queue_t streams[WAYS];
    hit_list_t layer_hits[3];
    int span;
    int out_span;
    tab = random_tab(ENGINE);
    one_hit_case(ENGINE, empty_layers ? 0 : HITS, tab, layer_hits);
    set_layers(layer_hits);
    for (int i = 0; i < count; i++) begin
      lst_trip_t t;
      t = random_trip(i, 0, 1'b1, 0, 10);
      t.par = '0;
      t.par.phi0 = par_t'(4 * random_int(0, 2 * HITS - 1) + 1);
      if (lead_empty ? (i == 0) : (i >= WAYS && $urandom_range(7) == 0)) begin
        t.par.phi0 = par_t'(4 * EMPTY_BIN + 1);
      end
      streams[i%WAYS].push_back(t);
    end
    valid_percent = 100;
    ready_percent = 100;
    latency_min = 2;
    latency_max = 2;
    req_stall = 0;
    rsp_stall = 0;
    accept_first = -1;
    accepts = 0;
    result_first = -1;
    second_cand = -1;
    results = 0;
    send(streams);
    drain(phase);
    span = accept_last - accept_first + 1;
    if (lead_empty) begin
      out_span = result_last - second_cand + 1;
      check(accepts == count && results == count && out_span == count - 1, $sformatf(
            "%s: %0d results after the first in %0d cycles", phase, results - 1, out_span));
    end else begin
      out_span = result_last - result_first + 1;
      check(accepts == count && results == count && out_span == count, $sformatf(
            "%s: %0d results in %0d cycles", phase, results, out_span));
    end
    if (WAYS == 1) begin
      check(span == count, $sformatf("%s: %0d triplets taken in %0d cycles", phase, accepts, span));
    end
    $display("engine %0d, %0d ways, %s: %0d triplets taken in %0d cycles, %0d results in %0d",
             ENGINE, WAYS, phase, accepts, span, results - int'(lead_empty), out_span);
    if (lead_empty) begin
      $display("engine %0d, %0d ways, %s: the first result left %0d cycles ahead of the second",
               ENGINE, WAYS, phase, second_cand - result_first);
    end
    valid_percent = 70;
    ready_percent = 70;
    latency_min = 1;
    latency_max = 6;
    req_stall = 20;
    rsp_stall = 20;
  endtask

  // Every triplet dropped: empty layers under a minimum of four hits. Seed
  // hits of twelve triplets each, and every way takes one triplet a cycle.
  task automatic full_rate_drops(input string phase, input int seeds);
    localparam int ITEMS = 12;
    trip_queue_t streams[WAYS];
    hit_list_t empty_layers[3];
    int span;
    int least;
    int drops_before;
    int seen_before;
    int drops;
    int modeled;
    tab = random_tab(ENGINE);
    tab.min_hits = 3'd4;
    set_layers(empty_layers);
    for (int s = 0; s < seeds; s++) begin
      for (int i = 0; i < ITEMS; i++) begin
        streams[(s+i)%WAYS].push_back(random_trip(s, i, i == ITEMS - 1, 0, 1000));
      end
    end
    valid_percent = 100;
    ready_percent = 100;
    accept_first = -1;
    accepts = 0;
    drops_before = drops_expected;
    seen_before = drops_seen;
    drops_most = 0;
    send(streams);
    drain(phase);
    span  = accept_last - accept_first + 1;
    // The last few triplets of one way may trail those of the others
    least = (seeds * ITEMS + WAYS - 1) / WAYS;
    check(accepts == seeds * ITEMS && span <= least + 4, $sformatf(
          "%s: %0d triplets taken in %0d cycles, at most %0d expected",
          phase,
          accepts,
          span,
          least + 4
          ));
    drops   = drops_seen - seen_before;
    modeled = drops_expected - drops_before;
    check(drops == modeled && modeled == seeds * ITEMS, $sformatf(
          "%s: %0d drops counted, %0d expected by the model, %0d triplets",
          phase,
          drops,
          modeled,
          seeds * ITEMS
          ));
    check(drops_most >= WAYS, $sformatf(
          "%s: at most %0d drops in one cycle, %0d ways", phase, drops_most, WAYS));
    $display("engine %0d, %0d ways, %s: %0d triplets taken in %0d cycles, %0d drops", ENGINE, WAYS,
             phase, accepts, span, drops);
    valid_percent = 70;
    ready_percent = 70;
  endtask

  task automatic window_edges(input string phase);
    trip_queue_t some[WAYS];
    trip_queue_t trips;
    hit_list_t edge_hits[3];
    lst_cand_t c;
    int layer;
    tab = random_tab(ENGINE);
    window_edge_case(ENGINE, tab, edge_hits, trips);
    set_layers(edge_hits);
    foreach (trips[i]) some[i%WAYS].push_back(trips[i]);
    layer = layer_index(ENGINE, 3);
    void'(project_triplet(CFG, tab, ENGINE, trips[0], lists, c));
    check(c.mask[layer] && c.phi[layer] == phi_t'(1004), $sformatf(
          "%s: the model keeps %0d on the first layer, not 1004", phase, c.phi[layer]));
    send(some);
    drain(phase);
  endtask

  // Searches that waited on each other would need three cycles a triplet,
  // decoupled ones need five cycles for three triplets, and one hit a cycle
  // would need eight.
  task automatic full_rate_decoupled(input string phase, input int count);
    trip_queue_t streams[WAYS];
    trip_queue_t trips;
    hit_list_t layer_hits[3];
    int per_way;
    int limit;
    int out_span;
    tab = random_tab(ENGINE);
    decoupled_case(ENGINE, WAYS, count, tab, layer_hits, trips);
    set_layers(layer_hits);
    foreach (trips[i]) streams[i%WAYS].push_back(trips[i]);
    valid_percent = 100;
    ready_percent = 100;
    latency_min = 2;
    latency_max = 2;
    req_stall = 0;
    rsp_stall = 0;
    accept_first = -1;
    accepts = 0;
    result_first = -1;
    second_cand = -1;
    results = 0;
    send(streams);
    drain(phase);
    out_span = result_last - result_first + 1;
    per_way = (count + WAYS - 1) / WAYS;
    // Pipeline fill and drain take the 40 cycles
    limit = ((per_way * 5 + 2) / 3 > count) ? (per_way * 5 + 2) / 3 + 40 : count + 40;
    check(results == count && out_span <= limit, $sformatf(
          "%s: %0d results in %0d cycles, at most %0d expected", phase, results, out_span, limit));
    $display("engine %0d, %0d ways, %s: %0d results in %0d cycles", ENGINE, WAYS, phase, results,
             out_span);
    valid_percent = 70;
    ready_percent = 70;
    latency_min = 1;
    latency_max = 6;
    req_stall = 20;
    rsp_stall = 20;
  endtask

  initial begin
    trip_queue_t streams[WAYS];
    hit_list_t empty[3];
    rst_n = 1'b0;
    flush = 1'b0;
    in_valid = '0;
    in = '0;
    tab = '0;
    drops_expected = 0;
    drops_seen = 0;
    reorders = 0;
    spread_seeds = 0;
    clear_board();
    valid_percent = 70;
    ready_percent = 70;
    latency_min = 1;
    latency_max = 6;
    req_stall = 20;
    rsp_stall = 20;
    set_layers(empty);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Dense layers on a coarse grid, predictions inside
    for (int round = 0; round < 8; round++) begin
      phase_run("dense", 20, 100, 0, 1500, 4, 0, 1500);
    end

    // Layers filled up to their edges, predictions past both ends
    for (int round = 0; round < 6; round++) begin
      phase_run("edges", 20, 120, 0, 4400, 8, -200, 4700);
    end

    // Hits on few phi values, so equal residuals are frequent
    for (int round = 0; round < 6; round++) begin
      phase_run("ties", 20, 128, 600, 700, 16, 580, 720);
    end

    // Spans that reach bin 0 or bin 511 by their last bin only
    begin
      trip_queue_t some[WAYS];
      trip_queue_t trips;
      hit_list_t edge_hits[3];
      int cands_before_edges;
      tab = random_tab(ENGINE);
      span_edge_case(ENGINE, tab, edge_hits, trips);
      set_layers(edge_hits);
      foreach (trips[i]) some[i%WAYS].push_back(trips[i]);
      cands_before_edges = cands_seen;
      send(some);
      drain("span_edges");
      check(cands_seen - cands_before_edges == 4, $sformatf(
            "span_edges: %0d candidates, 4 expected", cands_seen - cands_before_edges));
    end

    window_edges("window_edges");

    // Empty layers
    begin
      trip_queue_t some[WAYS];
      tab = random_tab(ENGINE);
      set_layers(empty);
      add_seeds(some, 20, 0, 1000);
      send(some);
      drain("empty");
    end

    full_rate("full_rate_empty", 1'b1, 1'b0, 240);
    full_rate("full_rate_one_hit", 1'b0, 1'b0, 240);
    full_rate("full_rate_lead_empty", 1'b0, 1'b1, 240);
    full_rate_drops("full_rate_drops", 20);
    full_rate_decoupled("full_rate_decoupled", 240);

    // Flush in mid-stream, then new work
    tab = random_tab(ENGINE);
    for (int k = 0; k < 3; k++)
    empty[k] = random_layer(tab.ing[layer_index(ENGINE, 3+k)], BINS, 100, 0, 1500, 4);
    set_layers(empty);
    add_seeds(streams, 30, 0, 1500);
    fork
      send(streams);
      begin
        repeat (50) @(posedge clk);
        @(negedge clk);
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
        clear_board();
        drops_expected = drops_seen;
      end
    join
    drain("flush");

    $display(
        "engine %0d, %0d ways: %0d candidates, %0d layer hits, %0d ties, %0d drops, %0d reordered, %0d seed hits spread",
        ENGINE, WAYS, cands_seen, found_layers, ties_seen, drops_seen, reorders, spread_seeds);
    check(ties_seen > 0, "no equal residuals were met");
    check(drops_seen > 0, "no candidate was dropped for too few hits");
    // One way keeps the items of a seed hit in order, several may not
    check(WAYS == 1 || (reorders > 0 && spread_seeds > 0), $sformatf(
          "%0d candidates out after a higher item of their seed hit, %0d seed hits spread",
          reorders,
          spread_seeds
          ));
    check(WAYS > 1 || reorders == 0, $sformatf(
          "%0d candidates out after a higher item of their seed hit on one way", reorders));
    done = 1'b1;
  end

endmodule
