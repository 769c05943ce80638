// Engine bench: DUT, seed list, store readers per lane and layer, event driver and scoreboard.
module tb_engine_bench
  import lst_pkg::*;
  import tb_seed_model_pkg::*;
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
  localparam int LANES = CFG.lanes;
  localparam int WAYS = CFG.proj_ways;
  localparam int ROLES = 5;  // X, Y, then the three projection layers
  localparam int READERS = 2 * LANES + 3 * WAYS;  // X and Y per lane, then projection per way
  localparam int LOOP_LATENCY = 5;  // seed read to dispatch, nothing stalled
  localparam int QUIET_LIMIT = 20_000;  // cycles without any engine activity

  logic                                  rst_n;
  lst_eng_tab_t                          tab_shadow;
  ver_t                                  tab_shadow_version;
  logic                                  tab_force;
  ver_t                                  tab_version;
  logic                                  ev_start;
  lst_evctx_t                            ev_ctx;
  logic                                  ev_cut;
  logic                                  ev_done;
  cnt_t                                  seed_count;
  logic                                  seed_rd_en;
  hit_id_t                               seed_rd_idx;
  lst_hit_t                              seed_rd_hit;
  logic         [  ROLES-1:0][ BINS-1:0] bitmap;
  logic         [        1:0][LANES-1:0] xy_req_valid;
  logic         [        1:0][LANES-1:0] xy_req_ready;
  lst_rdreq_t   [        1:0][LANES-1:0] xy_req;
  logic         [        1:0][LANES-1:0] xy_rsp_valid;
  logic         [        1:0][LANES-1:0] xy_rsp_ready;
  lst_rdrsp_t   [        1:0][LANES-1:0] xy_rsp;
  logic         [   WAYS-1:0][      2:0] proj_req_valid;
  logic         [   WAYS-1:0][      2:0] proj_req_ready;
  lst_rdreq_t   [   WAYS-1:0][      2:0] proj_req;
  logic         [   WAYS-1:0][      2:0] proj_rsp_valid;
  logic         [   WAYS-1:0][      2:0] proj_rsp_ready;
  lst_rdpair_t  [   WAYS-1:0][      2:0] proj_rsp;
  logic                                  out_valid;
  logic                                  out_ready;
  lst_item_t                             out;
  drop_count_t                           minhit_drop;

  // Reader r serves role k and lane i as r = k * LANES + i for X and Y,
  // and way w as r = 2 * LANES + 3 * w + k - 2 for the projection layers
  logic         [READERS-1:0]            rd_req_valid;
  logic         [READERS-1:0]            rd_req_ready;
  lst_rdreq_t   [READERS-1:0]            rd_req;
  logic         [READERS-1:0]            rd_rsp_valid;
  logic         [READERS-1:0]            rd_rsp_ready;
  lst_rdrsp_t   [READERS-1:0]            rd_rsp;
  lst_rdpair_t  [READERS-1:0]            pair_rsp;

  lst_hit_t                              hits               [  ROLES] [HITS];
  int                                    totals             [  ROLES];
  hit_list_t                             lists              [  ROLES];
  lst_hit_t                              seed_hits          [   HITS];
  hit_list_t                             seed_list;
  logic                                  store_flush;
  int                                    latency_min;
  int                                    latency_max;
  int                                    req_stall;
  int                                    rsp_stall;
  int                                    store_errors       [READERS];
  int                                    store_requests     [READERS];
  int                                    store_served       [READERS];
  int                                    errors_base        [READERS];

  lst_engine #(
      .CFG   (CFG),
      .ENGINE(ENGINE)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .tab_shadow        (tab_shadow),
      .tab_shadow_version(tab_shadow_version),
      .tab_force         (tab_force),
      .tab_version       (tab_version),
      .ev_start          (ev_start),
      .ev_ctx            (ev_ctx),
      .ev_cut            (ev_cut),
      .ev_done           (ev_done),
      .seed_count        (seed_count),
      .seed_rd_en        (seed_rd_en),
      .seed_rd_idx       (seed_rd_idx),
      .seed_rd_hit       (seed_rd_hit),
      .bitmap            (bitmap),
      .xy_req_valid      (xy_req_valid),
      .xy_req_ready      (xy_req_ready),
      .xy_req            (xy_req),
      .xy_rsp_valid      (xy_rsp_valid),
      .xy_rsp_ready      (xy_rsp_ready),
      .xy_rsp            (xy_rsp),
      .proj_req_valid    (proj_req_valid),
      .proj_req_ready    (proj_req_ready),
      .proj_req          (proj_req),
      .proj_rsp_valid    (proj_rsp_valid),
      .proj_rsp_ready    (proj_rsp_ready),
      .proj_rsp          (proj_rsp),
      .out_valid         (out_valid),
      .out_ready         (out_ready),
      .out               (out),
      .minhit_drop       (minhit_drop)
  );

  // READER MAP
  for (genvar k = 0; k < 2; k++) begin : g_xy
    for (genvar i = 0; i < LANES; i++) begin : g_lane
      localparam int R = k * LANES + i;
      assign rd_req_valid[R]    = xy_req_valid[k][i];
      assign rd_req[R]          = xy_req[k][i];
      assign xy_req_ready[k][i] = rd_req_ready[R];
      assign xy_rsp_valid[k][i] = rd_rsp_valid[R];
      assign xy_rsp[k][i]       = rd_rsp[R];
      assign rd_rsp_ready[R]    = xy_rsp_ready[k][i];
    end
  end

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    for (genvar k = 0; k < 3; k++) begin : g_proj
      localparam int R = 2 * LANES + 3 * w + k;
      assign rd_req_valid[R]      = proj_req_valid[w][k];
      assign rd_req[R]            = proj_req[w][k];
      assign proj_req_ready[w][k] = rd_req_ready[R];
      assign proj_rsp_valid[w][k] = rd_rsp_valid[R];
      assign proj_rsp[w][k]       = pair_rsp[R];
      assign rd_rsp_ready[R]      = proj_rsp_ready[w][k];
    end
  end

  // Lane readers answer one hit a cycle in bin order, projection readers
  // up to one hit of each parity bank
  for (genvar r = 0; r < READERS; r++) begin : g_store
    localparam int ROLE = (r < 2 * LANES) ? r / LANES : (r - 2 * LANES) % 3 + 2;
    if (r < 2 * LANES) begin : g_lane
      tb_store_reader #(
          .CFG(CFG)
      ) u_store (
          .clk        (clk),
          .rst_n      (rst_n),
          .flush      (store_flush),
          .hits       (hits[ROLE]),
          .hit_total  (totals[ROLE]),
          .latency_min(latency_min),
          .latency_max(latency_max),
          .req_stall  (req_stall),
          .rsp_stall  (rsp_stall),
          .req_valid  (rd_req_valid[r]),
          .req_ready  (rd_req_ready[r]),
          .req        (rd_req[r]),
          .rsp_valid  (rd_rsp_valid[r]),
          .rsp_ready  (rd_rsp_ready[r]),
          .rsp        (rd_rsp[r]),
          .errors     (store_errors[r]),
          .requests   (store_requests[r]),
          .served     (store_served[r])
      );
      assign pair_rsp[r] = '0;
    end else begin : g_pair
      tb_store_reader #(
          .CFG  (CFG),
          .PAIR (1'b1),
          .rsp_t(lst_rdpair_t)
      ) u_store (
          .clk        (clk),
          .rst_n      (rst_n),
          .flush      (store_flush),
          .hits       (hits[ROLE]),
          .hit_total  (totals[ROLE]),
          .latency_min(latency_min),
          .latency_max(latency_max),
          .req_stall  (req_stall),
          .rsp_stall  (rsp_stall),
          .req_valid  (rd_req_valid[r]),
          .req_ready  (rd_req_ready[r]),
          .req        (rd_req[r]),
          .rsp_valid  (rd_rsp_valid[r]),
          .rsp_ready  (rd_rsp_ready[r]),
          .rsp        (pair_rsp[r]),
          .errors     (store_errors[r]),
          .requests   (store_requests[r]),
          .served     (store_served[r])
      );
      assign rd_rsp[r] = '0;
    end
  end

  // The store reads with the cut, as the event sequencer makes it
  assign store_flush = ev_cut;

  // Seed list with one cycle of read latency; data between reads is junk
  always @(posedge clk) begin
    if (rst_n && seed_rd_en) begin
      seed_rd_hit <= seed_hits[seed_rd_idx];
      if (int'(seed_rd_idx) >= int'(seed_count)) begin
        check(1'b0, $sformatf("seed list read at %0d past the count %0d", seed_rd_idx, seed_count));
      end
    end else begin
      seed_rd_hit <= lst_hit_t'({$urandom, $urandom});
    end
  end

  int cycle;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL %s cycle %0d: %s", who, cycle, what);
    end
  endfunction

  // MODEL
  // Brute force over every road of the map for every seed hit, without
  // shifting, then the triplet and projection rules. Candidates are kept
  // per seed hit, because lanes finish seed hits out of order, and carry
  // the number of their item among the seed hit's passing triplets.
  typedef lst_cand_t cand_list_t[$];

  typedef struct {
    cand_list_t per_seed[HITS];
    bit         last_cand[HITS];    // the seed hit's last item is a candidate
    bit         noroad_seed[HITS];
    int         cands;
    int         halts;
    int         noroad;
    int         drops;
    int         trunc_low;  // lowest seed hit past the item limit, -1 for none
  } event_model_t;

  function automatic void model_event(output event_model_t m);
    foreach (m.per_seed[s]) begin
      m.per_seed[s].delete();
      m.last_cand[s]   = 1'b0;
      m.noroad_seed[s] = 1'b0;
    end
    m.cands  = 0;
    m.halts  = 0;
    m.noroad = 0;
    m.drops  = 0;
    m.trunc_low = -1;
    foreach (seed_list[s]) begin
      lst_hit_t seed;
      int base_x;
      int base_y;
      int fired[$];
      int items;
      seed   = seed_list[s];
      base_x = align_base(tab_shadow.align[0], int'(seed.bin));
      base_y = align_base(tab_shadow.align[1], int'(seed.bin));
      for (int r = 0; r < int'(CFG.road_count); r++) begin
        if (road_fires(CFG, tab_shadow, r, base_x, base_y, lists[0], lists[1])) fired.push_back(r);
      end
      items = 0;
      if (fired.size() == 0) m.noroad++;
      else m.halts += fired.size() - 1;
      m.noroad_seed[s] = (fired.size() == 0);
      foreach (fired[i]) begin
        lst_road_t  road;
        trip_list_t trips;
        road.ctx.seed.seed_idx = cnt_t'(s);
        road.ctx.seed.hit = seed;
        road.ctx.base_x = base_t'(base_x);
        road.ctx.base_y = base_t'(base_y);
        road.road = ROAD_W'(fired[i]);
        road.last = (i == fired.size() - 1);
        trips = expand_road(CFG, tab_shadow, road, lists[0], lists[1]);
        foreach (trips[t]) begin
          lst_cand_t c;
          bit kept;
          kept = 1'b0;
          // Items past the limit are dropped in the lane
          if (!trips[t].none && items == ITEM_LIMIT && m.trunc_low < 0) m.trunc_low = s;
          if (!trips[t].none && items < ITEM_LIMIT) begin
            trips[t].item = item_t'(items);
            items++;
            kept = project_triplet(CFG, tab_shadow, ENGINE, trips[t],
                                   '{lists[2], lists[3], lists[4]}, c);
            if (kept) begin
              m.per_seed[s].push_back(c);
              m.cands++;
            end else begin
              m.drops++;
            end
          end
          m.last_cand[s] = kept;
        end
      end
    end
  endfunction

  // SCOREBOARD
  lst_item_t items[$];
  int done_seen;
  int minhit_seen;
  int first_read;
  int last_read;
  int end_cycle;
  int activity;  // last cycle with a seed read, an output item or an ev_done
  int take_first;
  int take_last;
  int take_count;
  int take_cycle[HITS];  // dispatch cycle of each seed hit, -1 before
  int item_cycle[$];  // cycle in which each item left
  int cut_cycle;
  int take_order_errors;
  int reordered;  // candidates out after one of a later seed hit, all events
  int proj_items;  // items into projection, this event
  int seed_ways[HITS];  // ways each seed hit's items entered, this event
  int spread_seeds;  // seed hits whose items entered more than one way, all events
  int slot_waits;  // lane cycles with an item and no slot, all events
  int sum_seeds;  // full-speed events
  int sum_loop;
  int sum_items;
  int sum_cycles;
  int run_seed;
  string who;
  bit end_offered;
  bit cut_applied;  // a cut came before the engine offered its END

  // The dispatch handshake is watched inside the engine, because the loop
  // counter is defined by it. Seed hits must leave coinc in loop order.
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.coinc_out_valid && u_dut.coinc_out_ready) begin
        if (take_first < 0) take_first = cycle;
        take_last = cycle;
        if (int'(u_dut.coinc_ctx.seed.seed_idx) != take_count) take_order_errors++;
        if (int'(u_dut.coinc_ctx.seed.seed_idx) < HITS) begin
          take_cycle[int'(u_dut.coinc_ctx.seed.seed_idx)] = cycle;
        end
        take_count++;
      end
      if (ev_cut && !end_offered && !(out_valid && out.kind == ITEM_END)) cut_applied = 1'b1;
      if (out_valid && out.kind == ITEM_END) end_offered = 1'b1;
      if (ev_cut && cut_cycle < 0) cut_cycle = cycle;
      proj_items += $countones(u_dut.trip_valid & u_dut.trip_ready);
      for (int w = 0; w < WAYS; w++) begin
        if (u_dut.merge_valid[w] && u_dut.merge_ready[w]
            && int'(u_dut.merge[w].seed_idx) < HITS) begin
          seed_ways[int'(u_dut.merge[w].seed_idx)] |= 1 << w;
        end
      end
      slot_waits += $countones(u_dut.lane_out_valid & ~u_dut.lane_held);
      if (out_valid && out_ready) begin
        items.push_back(out);
        item_cycle.push_back(cycle);
      end
      if (ev_done) done_seen++;
      minhit_seen += int'(minhit_drop);
      if (seed_rd_en && first_read < 0) first_read = cycle;
      if (seed_rd_en) last_read = cycle;
      if (out_valid && out_ready && out.kind == ITEM_END) end_cycle = cycle;
      if (seed_rd_en || (out_valid && out_ready) || ev_done) activity = cycle;
    end
  end

  always @(negedge clk) begin
    out_ready <= ($urandom_range(99) < ready_percent);
  end

  // STIMULUS
  int ready_percent;
  int tag;

  function automatic int random_int(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic lst_hit_t make_hit(input int id, input int bin, input int layer);
    lst_hit_t h;
    h.id = hit_id_t'(id);
    h.bin = bin_t'(bin);
    h.phi = phi_t'(int'(tab_shadow.ing[layer].phi_low) + (bin << tab_shadow.ing[layer].shift)
                   + int'($urandom_range((1 << tab_shadow.ing[layer].shift) - 1)));
    h.z = z_t'(random_int(-300, 300));
    return h;
  endfunction

  function automatic hit_list_t random_layer(input int count, input int low, input int high,
                                             input int layer);
    hit_list_t list;
    for (int i = 0; i < count; i++) list.push_back(make_hit(i, random_int(low, high), layer));
    return list;
  endfunction

  // Ratio near one, windows that straddle the seed bin, a map of short roads
  function automatic void random_tab();
    lst_eng_tab_t t;
    t = '0;
    for (int l = 0; l < LAYERS; l++) begin
      t.ing[l].phi_low = phi_t'($urandom_range(200));
      t.ing[l].phi_high = '1;
      t.ing[l].shift = 3'd3;
    end
    for (int l = 0; l < 2; l++) begin
      t.align[l].ratio   = RATIO_W'(random_int(15000, 18000));
      t.align[l].offset  = OFFSET_W'(random_int(-80, -40));
      t.align[l].reverse = 1'($urandom_range(1));
      if (t.align[l].reverse) t.align[l].offset = OFFSET_W'(random_int(40, 80));
    end
    for (int e = 0; e < ENTRIES; e++) begin
      t.map[e].pos_en  = ($urandom_range(9) != 0);
      t.map[e].neg_en  = ($urandom_range(9) != 0);
      t.map[e].first_x = POS_W'($urandom_range(124));
      t.map[e].first_y = POS_W'($urandom_range(124));
      t.map[e].mask_x  = 4'($urandom_range(15, 1));
      t.map[e].mask_y  = 4'($urandom_range(15, 1));
    end
    // phi0 follows the seed hit, curvature the X-Y difference
    t.seed_coef[0] = '{coef_t'(-2048), coef_t'(2048), coef_t'(0)};
    t.seed_coef[1] = '{coef_t'(0), coef_t'(0), coef_t'(4096)};
    t.seed_coef[2] = '{coef_t'(1365), coef_t'(1365), coef_t'(1366)};
    t.seed_coef[3] = '{coef_t'(200), coef_t'(-100), coef_t'(-100)};
    t.rz.drx = 16'd20;
    t.rz.dry = 16'd40;
    t.rz.tol = 32'($urandom_range(20000, 4000));
    for (int k = 0; k < 3; k++) begin
      t.proj[k].pred.c_curv = coef_t'(random_int(-1024, 1024));
      t.proj[k].pred.c_phi0 = coef_t'(4096);
      t.proj[k].pred.off_phi = 20'(random_int(-20, 20));
      t.proj[k].pred.c_z0 = coef_t'(4096);
      t.proj[k].pred.c_tanl = coef_t'(random_int(-2048, 2048));
      t.proj[k].pred.off_z = 16'(random_int(-20, 20));
      t.proj[k].bin_range = 3'($urandom_range(3));
      t.proj[k].win_phi = phi_t'($urandom_range(60, 10));
      t.proj[k].win_z = 12'($urandom_range(400, 100));
    end
    t.min_hits = 3'($urandom_range(5, 3));
    tab_shadow = t;
  endfunction

  function automatic void load_event(input int seeds, input int layer_hits);
    int role_layer [ROLES];
    int seed_layer;
    for (int k = 0; k < ROLES; k++) role_layer[k] = layer_index(ENGINE, (k < 2) ? k : k + 1);
    seed_layer = layer_index(ENGINE, 2);
    for (int k = 0; k < ROLES; k++) begin
      lists[k]  = random_layer(layer_hits, 0, 300, role_layer[k]);
      totals[k] = lists[k].size();
      bitmap[k] = '0;
      for (int i = 0; i < HITS; i++) hits[k][i] = (i < lists[k].size()) ? lists[k][i] : '0;
      foreach (lists[k][i]) bitmap[k][lists[k][i].bin] = 1'b1;
    end
    seed_list = random_layer(seeds, 60, 250, seed_layer);
    for (int i = 0; i < HITS; i++) seed_hits[i] = (i < seeds) ? seed_list[i] : '0;
    seed_count = cnt_t'(seeds);
  endfunction

  task automatic start_event(input bit malformed, input bit early_cut, input bit new_tables);
    @(negedge clk);
    tag = tag + 1;
    ev_ctx = '0;
    ev_ctx.tag = tag_t'(tag);
    ev_ctx.version = new_tables ? tab_shadow_version + 1'b1 : tab_version;
    ev_ctx.malformed = malformed;
    ev_ctx.cut = early_cut;
    if (new_tables) tab_shadow_version = ev_ctx.version;
    items.delete();
    item_cycle.delete();
    foreach (take_cycle[s]) take_cycle[s] = -1;
    foreach (seed_ways[s]) begin
      if (seed_ways[s] != 0 && !$onehot(seed_ways[s])) spread_seeds++;
      seed_ways[s] = 0;
    end
    cut_cycle = -1;
    first_read = -1;
    last_read = -1;
    take_first = -1;
    take_last = -1;
    take_count = 0;
    take_order_errors = 0;
    end_offered = 1'b0;
    cut_applied = 1'b0;
    done_seen = 0;
    minhit_seen = 0;
    proj_items = 0;
    for (int r = 0; r < READERS; r++) errors_base[r] = store_errors[r];
    activity = cycle;
    ev_start = 1'b1;
    @(negedge clk);
    ev_start = 1'b0;
  endtask

  // An event may take as long as it needs while the engine keeps moving.
  // A stuck engine ends the bench, because starting the next event on a
  // busy engine breaks the engine's start rule.
  task automatic wait_done(input string name);
    while (done_seen == 0 && cycle - activity < QUIET_LIMIT) @(posedge clk);
    check(done_seen == 1, $sformatf("%s: no ev_done, engine idle for %0d cycles", name, QUIET_LIMIT
          ));
    if (done_seen == 0) begin
      $display("%s %s: stopped, the engine did not finish", who, name);
      done = 1'b1;
      forever @(posedge clk);
    end
    repeat (5) @(posedge clk);
    check(done_seen == 1, $sformatf("%s: ev_done pulsed %0d times", name, done_seen));
    check(!out_valid, $sformatf("%s: output valid after the end", name));
    check(tab_version == ev_ctx.version, $sformatf(
          "%s: table version %0d, event %0d", name, tab_version, ev_ctx.version));
    for (int r = 0; r < READERS; r++) begin
      check(store_errors[r] == errors_base[r], $sformatf(
            "%s: reader %0d asked for %0d bad bins", name, r, store_errors[r] - errors_base[r]));
    end
    check(take_order_errors == 0, $sformatf(
          "%s: %0d seed hits left coinc out of loop order", name, take_order_errors));
  endtask

  function automatic void check_frame(input string name);
    check(items.size() >= 2, $sformatf("%s: %0d items", name, items.size()));
    if (items.size() < 2) return;
    check(items[0].kind == ITEM_START && items[0].mark.ctx == ev_ctx, $sformatf(
          "%s: START item", name));
    check(items[items.size()-1].kind == ITEM_END && items[items.size()-1].mark.ctx == ev_ctx,
          $sformatf("%s: END item", name));
  endfunction

  function automatic string cand_text(input lst_cand_t c);
    return $sformatf(
        "seed %0d item %0d road %0d ka %0d kb %0d kc %0d mask %06b ids %p",
        c.seed_idx,
        c.item,
        c.road,
        c.ka,
        c.kb,
        c.kc,
        c.mask,
        c.id
    );
  endfunction

  // Each candidate out must be one of its seed hit's in the model, item
  // number included, and with one way the next one in the model's order.
  // Returns how many of each seed hit's candidates came out.
  function automatic void match_seeds(input string name, input event_model_t m,
                                      output int out_count[HITS]);
    int later;
    bit used[HITS][$];
    foreach (out_count[s]) begin
      out_count[s] = 0;
      used[s].delete();
      foreach (m.per_seed[s][k]) used[s].push_back(1'b0);
    end
    later = -1;
    for (int i = 1; i + 1 < items.size(); i++) begin
      lst_cand_t c;
      int s;
      int found;
      int first;
      c = items[i].cand;
      s = int'(c.seed_idx);
      check(items[i].kind == ITEM_CAND, $sformatf("%s: item %0d is not a candidate", name, i));
      found = -1;
      first = -1;
      if (s < HITS) begin
        foreach (m.per_seed[s][k]) begin
          if (!used[s][k] && first < 0) first = k;
          if (!used[s][k] && found < 0 && c == m.per_seed[s][k]) found = k;
        end
      end
      if (found < 0) begin
        check(1'b0, $sformatf("%s: candidate %0d not in the model: %s", name, i, cand_text(c)));
        if (first >= 0) begin
          $display("%s %s: next of seed %0d in the model: %s", who, name, s, cand_text(
                   m.per_seed[s][first]));
        end
        continue;
      end
      if (WAYS == 1) begin
        check(found == first, $sformatf(
              "%s: seed %0d item %0d out before item %0d on one way", name, s, c.item,
              m.per_seed[s][first].item));
      end
      used[s][found] = 1'b1;
      out_count[s]++;
      if (s < later) reordered++;
      if (s > later) later = s;
    end
  endfunction

  // The loop counter against the dispatch handshake, both ends counted,
  // and against the seed reads at the ports
  function automatic void check_loop(input string name, input int seeds, input lst_mark_t mark);
    int cycles;
    cycles = int'(mark.loop_cycles[ENGINE]);
    if (seeds == 0) begin
      check(cycles == 0 && take_count == 0, $sformatf("%s: loop cycles %0d", name, cycles));
      return;
    end
    check(take_count == seeds, $sformatf("%s: %0d seed hits dispatched", name, take_count));
    check(take_first - first_read == LOOP_LATENCY, $sformatf(
          "%s: first dispatch %0d cycles after the first read", name, take_first - first_read));
    check(cycles == take_last - take_first + 1, $sformatf(
          "%s: loop cycles %0d, dispatch took %0d", name, cycles, take_last - take_first + 1));
    check(
        cycles >= last_read - first_read + 1 && cycles >= seeds, $sformatf(
        "%s: loop cycles %0d, seed reads spread over %0d", name, cycles, last_read - first_read + 1
        ));
  endfunction

  // A whole event against the model
  // A rate event reseeds the stimulus, so that the benches of one engine
  // with different numbers of ways see the same event
  task automatic full_event(input string name, input int seeds, input int layer_hits,
                            input bit rate = 1'b0, input int rate_seed = 0,
                            input bit item_limit = 1'b0);
    event_model_t m;
    lst_mark_t mark;
    int n;
    int prefix;
    int out_count[HITS];
    if (rate) process::self().srandom(rate_seed);
    random_tab();
    if (rate) tab_shadow.rz.tol = '1;
    load_event(seeds, layer_hits);
    if (item_limit) load_item_limit();
    model_event(m);
    prefix = (m.trunc_low >= 0) ? m.trunc_low : seeds;
    start_event(1'b0, 1'b0, 1'b1);
    wait_done(name);
    check_frame(name);
    n = items.size() - 2;
    check(n == m.cands, $sformatf("%s: %0d candidates, %0d expected", name, n, m.cands));
    match_seeds(name, m, out_count);
    for (int s = 0; s < seeds; s++) begin
      check(out_count[s] == m.per_seed[s].size(), $sformatf(
            "%s: seed %0d has %0d of %0d candidates", name, s, out_count[s], m.per_seed[s].size()));
    end
    mark = items[items.size()-1].mark;
    check(int'(mark.prefix[ENGINE]) == prefix, $sformatf(
          "%s: prefix %0d, expected %0d", name, mark.prefix[ENGINE], prefix));
    check(mark.flags.item_trunc == (m.trunc_low >= 0), $sformatf(
          "%s: item truncation flag %0d, first seed hit past the limit %0d", name,
          mark.flags.item_trunc, m.trunc_low));
    check(item_limit == (m.trunc_low >= 0), $sformatf(
          "%s: first seed hit past the item limit %0d", name, m.trunc_low));
    check(mark.prefix[!ENGINE] == '0 && mark.seeds[!ENGINE] == '0, $sformatf(
          "%s: other engine's fields", name));
    check(int'(mark.seeds[ENGINE]) == seeds, $sformatf("%s: seeds %0d", name, mark.seeds[ENGINE]));
    check(int'(mark.halts[ENGINE]) == m.halts, $sformatf(
          "%s: halts %0d, expected %0d", name, mark.halts[ENGINE], m.halts));
    check(int'(mark.noroad[ENGINE]) == m.noroad, $sformatf(
          "%s: no-road %0d, expected %0d", name, mark.noroad[ENGINE], m.noroad));
    check(!mark.flags.cut, $sformatf("%s: cut flag", name));
    check(minhit_seen == m.drops, $sformatf(
          "%s: %0d minimum-hit drops, expected %0d", name, minhit_seen, m.drops));
    check_loop(name, seeds, mark);
    $display(
        "%s %s: %0d seeds, %0d candidates, %0d no-road, %0d halts, %0d drops, %0d projected, loop %0d cycles, %0d cycles in all",
        who, name, seeds, n, m.noroad, m.halts, m.drops, proj_items, mark.loop_cycles[ENGINE],
        end_cycle - first_read);
    if (rate) begin
      sum_seeds += seeds;
      sum_loop += int'(mark.loop_cycles[ENGINE]);
      sum_items += proj_items;
      sum_cycles += end_cycle - first_read;
    end
  endtask

  // Three seed hits and one road. The road of seed hits 1 and 2 reads one
  // bin of 40 hits in each of X and Y, 1,600 triplets that all pass, so
  // both pass the item limit. Seed hit 0 reads two hits in each.
  function automatic void load_item_limit();
    int seed_bins[3];
    seed_bins = '{200, 150, 150};
    foreach (tab_shadow.map[e]) begin
      tab_shadow.map[e].pos_en = 1'b0;
      tab_shadow.map[e].neg_en = 1'b0;
    end
    tab_shadow.map[0] = '{pos_en: 1'b1, neg_en: 1'b0, first_x: POS_W'(10), first_y: POS_W'(10),
                          mask_x: 4'd1, mask_y: 4'd1};
    tab_shadow.rz.tol = '1;
    for (int k = 0; k < 2; k++) begin
      lists[k].delete();
      bitmap[k] = '0;
      foreach (seed_bins[s]) begin
        int bin;
        bin = int'(road_first_bin(CFG, tab_shadow, 0, k, align_base(tab_shadow.align[k],
                                                                   seed_bins[s])));
        if (s < 2) begin
          for (int i = 0; i < ((s == 0) ? 2 : 40); i++) begin
            lists[k].push_back(make_hit(lists[k].size(), bin, layer_index(ENGINE, k)));
          end
        end
      end
      totals[k] = lists[k].size();
      for (int i = 0; i < HITS; i++) hits[k][i] = (i < lists[k].size()) ? lists[k][i] : '0;
      foreach (lists[k][i]) bitmap[k][lists[k][i].bin] = 1'b1;
    end
    seed_list.delete();
    foreach (seed_bins[s]) begin
      seed_list.push_back(make_hit(s, seed_bins[s], layer_index(ENGINE, 2)));
      seed_hits[s] = seed_list[s];
    end
    seed_count = cnt_t'(3);
  endfunction

  // Cut after the given number of cycles. Each seed hit's candidates out
  // before the END must lead the model's list for that seed hit, and every
  // seed hit under the reported prefix must be complete. A cut that comes
  // after the engine has offered its END leaves the event whole.
  task automatic cut_event(input string name, input int seeds, input int layer_hits,
                           input int after, input bit exact = 1'b0);
    event_model_t m;
    lst_mark_t mark;
    int n;
    int prefix;
    int least;
    int out_count[HITS];
    random_tab();
    // Every triplet becomes a candidate, so every seed hit's end is seen
    if (exact) begin
      tab_shadow.rz.tol   = '1;
      tab_shadow.min_hits = 3'd3;
    end
    load_event(seeds, layer_hits);
    model_event(m);
    start_event(1'b0, 1'b0, 1'b1);
    repeat (after) @(negedge clk);
    ev_cut = 1'b1;
    @(negedge clk);
    ev_cut = 1'b0;
    wait_done(name);
    check_frame(name);
    n = items.size() - 2;
    mark = items[items.size()-1].mark;
    prefix = int'(mark.prefix[ENGINE]);
    check(mark.flags.cut == cut_applied, $sformatf(
          "%s: cut flag %0d, cut before the END %0d", name, mark.flags.cut, cut_applied));
    if (!cut_applied) check(prefix == seeds && n == m.cands, $sformatf("%s: late cut", name));
    check(n <= m.cands, $sformatf("%s: %0d candidates, model has %0d", name, n, m.cands));
    match_seeds(name, m, out_count);
    for (int s = 0; s < prefix && s < HITS; s++) begin
      check(out_count[s] == m.per_seed[s].size(), $sformatf(
            "%s: seed %0d under prefix %0d has %0d of %0d candidates",
            name,
            s,
            prefix,
            out_count[s],
            m.per_seed[s].size()
            ));
    end
    check(prefix <= int'(mark.seeds[ENGINE]), $sformatf(
          "%s: prefix %0d, seeds read %0d", name, prefix, mark.seeds[ENGINE]));
    least = cut_applied ? complete_at_cut(m, seeds) : seeds;
    if (exact)
      check(prefix == least, $sformatf("%s: prefix %0d, expected %0d", name, prefix, least));
    check(prefix >= least, $sformatf(
          "%s: prefix %0d, but the first %0d seed hits had left the engine by the cut",
          name,
          prefix,
          least
          ));
    $display(
        "%s %s: cut after %0d cycles, prefix %0d of %0d (at least %0d), %0d of %0d candidates",
        who, name, after, prefix, seeds, least, n, m.cands);
  endtask

  // Leading seed hits seen to be complete in the cycle of the cut, or
  // before. A seed hit without a road is complete once dispatched, and one
  // whose last item is a candidate once that candidate is out. Any other
  // seed hit ends its last item unseen, so the count stops there.
  function automatic int complete_at_cut(input event_model_t m, input int seeds);
    int seen[HITS];
    int last_cycle[HITS];
    foreach (seen[s]) begin
      seen[s] = 0;
      last_cycle[s] = -1;
    end
    for (int i = 1; i + 1 < items.size(); i++) begin
      int s;
      s = int'(items[i].cand.seed_idx);
      if (s >= HITS) continue;
      seen[s]++;
      last_cycle[s] = item_cycle[i];
    end
    for (int s = 0; s < seeds; s++) begin
      bit complete;
      if (m.noroad_seed[s]) begin
        complete = (take_cycle[s] >= 0) && (take_cycle[s] <= cut_cycle);
      end else begin
        complete = m.last_cand[s] && (seen[s] == m.per_seed[s].size())
            && (last_cycle[s] >= 0) && (last_cycle[s] <= cut_cycle);
      end
      if (!complete) return s;
    end
    return seeds;
  endfunction

  // Cut while the START item waits for the next stage
  task automatic cut_in_start(input string name);
    lst_mark_t mark;
    int saved;
    random_tab();
    load_event(40, 16);
    saved = ready_percent;
    ready_percent = 0;
    start_event(1'b0, 1'b0, 1'b1);
    repeat (12) @(negedge clk);
    check(items.size() == 0, $sformatf("%s: START taken with the output held", name));
    ev_cut = 1'b1;
    @(negedge clk);
    ev_cut = 1'b0;
    repeat (3) @(negedge clk);
    ready_percent = saved;
    wait_done(name);
    check_frame(name);
    check(items.size() == 2, $sformatf("%s: %0d items, START and END expected", name, items.size()
          ));
    mark = items[items.size()-1].mark;
    check(mark.flags.cut, $sformatf("%s: cut flag missing", name));
    check(mark.prefix[ENGINE] <= mark.seeds[ENGINE], $sformatf(
          "%s: prefix %0d over %0d seeds", name, mark.prefix[ENGINE], mark.seeds[ENGINE]));
    $display("%s %s: prefix %0d, %0d seeds read", who, name, mark.prefix[ENGINE],
             mark.seeds[ENGINE]);
  endtask

  task automatic skipped_event(input string name, input bit malformed, input bit early_cut);
    lst_mark_t mark;
    random_tab();
    load_event(30, 60);
    start_event(malformed, early_cut, 1'b1);
    wait_done(name);
    check_frame(name);
    check(items.size() == 2, $sformatf("%s: %0d items, START and END expected", name, items.size()
          ));
    check(first_read < 0, $sformatf("%s: the seed list was read", name));
    mark = items[items.size()-1].mark;
    check(mark.prefix[ENGINE] == '0 && mark.seeds[ENGINE] == '0, $sformatf(
          "%s: prefix %0d, seeds %0d", name, mark.prefix[ENGINE], mark.seeds[ENGINE]));
  endtask

  initial begin
    who = $sformatf("engine %0d, %0d ways", ENGINE, WAYS);
    sum_seeds = 0;
    sum_loop = 0;
    sum_items = 0;
    sum_cycles = 0;
    rst_n = 1'b0;
    tab_shadow = '0;
    tab_shadow_version = '0;
    tab_force = 1'b0;
    ev_start = 1'b0;
    ev_ctx = '0;
    ev_cut = 1'b0;
    seed_count = '0;
    bitmap = '0;
    tag = 0;
    reordered = 0;
    spread_seeds = 0;
    slot_waits = 0;
    foreach (seed_ways[s]) seed_ways[s] = 0;
    ready_percent = 70;
    latency_min = 1;
    latency_max = 6;
    req_stall = 20;
    rsp_stall = 20;
    for (int k = 0; k < ROLES; k++) totals[k] = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    full_event("small", 12, 40);
    full_event("empty_seed_layer", 0, 40);
    full_event("busy", 48, 60);
    full_event("dense", 100, 100);
    skipped_event("malformed", 1'b1, 1'b0);
    full_event("after_malformed", 20, 50);
    skipped_event("cut_before_start", 1'b0, 1'b1);
    full_event("sparse", 60, 10);
    for (int i = 0; i < 4; i++) cut_event($sformatf("cut_busy_%0d", i), 60, 80, random_int(5, 120));
    for (int i = 0; i < 8; i++)
    cut_event($sformatf("cut_light_%0d", i), 90, 16, random_int(5, 160));
    for (int i = 0; i < 8; i++)
    cut_event($sformatf("cut_exact_%0d", i), 90, 24, random_int(5, 200), 1'b1);
    full_event("after_cut", 30, 60);
    cut_in_start("cut_in_start");
    full_event("after_cut_in_start", 30, 60);
    full_event("item_limit", 3, 40, 1'b0, 0, 1'b1);
    full_event("after_item_limit", 30, 60);

    // A forced table load between events
    tab_shadow_version = tab_shadow_version + 1'b1;
    @(negedge clk);
    tab_force = 1'b1;
    @(negedge clk);
    tab_force = 1'b0;
    @(negedge clk);
    check(tab_version == tab_shadow_version, "forced table load");

    // Full speed, no stalls anywhere
    ready_percent = 100;
    req_stall = 0;
    rsp_stall = 0;
    latency_min = 2;
    latency_max = 3;
    full_event("full_speed", 48, 48);
    for (int i = 0; i < 4; i++) full_event($sformatf("random_%0d", i), random_int(1, 128), 80);
    // Every triplet passes the R-z filter, which loads projection most
    if (!$value$plusargs("seed=%d", run_seed)) run_seed = 0;
    for (int i = 0; i < 4; i++) begin
      full_event($sformatf("rate_%0d", i), 64, 48, 1'b1, 1000 * run_seed + i);
    end

    // Lanes finishing out of seed order must have been seen, and with
    // several ways a seed hit's items spread over them
    foreach (seed_ways[s]) begin
      if (seed_ways[s] != 0 && !$onehot(seed_ways[s])) spread_seeds++;
      seed_ways[s] = 0;
    end
    check(LANES == 1 || reordered > 0, "no candidate left out of seed order");
    check(WAYS == 1 || spread_seeds > 0, "no seed hit had its items in more than one way");
    for (int r = 0; r < READERS; r++) begin
      $display("%s reader %0d: %0d requests, %0d hits", who, r, store_requests[r],
               store_served[r]);
      check(store_requests[r] > 0, $sformatf("reader %0d was never used", r));
    end
    $display("%s: %0d candidates out after one of a later seed hit", who, reordered);
    $display("%s: %0d seed hits spread over several ways, %0d lane cycles waiting for a slot", who,
             spread_seeds, slot_waits);
    $display("%s rate: %0d seed hits in %0d loop cycles, %0d items projected in %0d event cycles",
             who, sum_seeds, sum_loop, sum_items, sum_cycles);
    done = 1'b1;
  end

endmodule
