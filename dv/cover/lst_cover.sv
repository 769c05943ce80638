// Cover points for the corner cases of the test plan, bound into lst_top.
// The cover points read only a few fields of the shared structs
// verilator lint_off UNUSEDSIGNAL
module lst_cover
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG = CFG_DEFAULT
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic         [LAYERS-1:0] fill_valid,
    input lst_fill_t    [LAYERS-1:0] fill,
    input logic         [LAYERS-1:0] clear_valid,
    input logic         [LAYERS-1:0] clear_buf,
    input logic         [LAYERS-1:0] evt_valid,
    input lst_ing_evt_t [LAYERS-1:0] evt,
    input logic                      ev_start,
    input lst_evctx_t                ev_ctx,
    input logic                      ev_cut,
    input logic         [       1:0] ev_done,
    input logic                      commit_pending,
    input logic                      idle,
    input lst_eng_tab_t [       1:0] eng_shadow,
    input ver_t         [       9:0] stage_version,
    input logic         [       1:0] eng_out_valid,
    input logic         [       1:0] eng_out_ready,
    input lst_item_t    [       1:0] eng_out,
    input logic                      stat_valid,
    input lst_evstat_t               stat,

    // store readers, engine A at index 0
    input logic        [1:0][              1:0][CFG.lanes-1:0] xy_rsp_valid,
    input logic        [1:0][              1:0][CFG.lanes-1:0] xy_rsp_ready,
    input lst_rdrsp_t  [1:0][              1:0][CFG.lanes-1:0] xy_rsp,
    input logic        [1:0][CFG.proj_ways-1:0][          2:0] proj_rsp_valid,
    input logic        [1:0][CFG.proj_ways-1:0][          2:0] proj_rsp_ready,
    input lst_rdpair_t [1:0][CFG.proj_ways-1:0][          2:0] proj_rsp
);

  localparam int unsigned WIN_LAST = CFG.window_size - 1;
  localparam int unsigned HALF_ROADS = CFG.road_count / 2;
  localparam int BIN_LAST = CFG.bin_count - 1;

  // HITS PER BIN
  // Counted per layer and buffer from the fills, cleared with the bitmap
  cnt_t bin_hits[LAYERS][2][CFG.bin_count];
  logic [LAYERS-1:0] bin_full_fill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < LAYERS; j++) begin
        for (int b = 0; b < 2; b++) begin
          for (int k = 0; k < CFG.bin_count; k++) bin_hits[j][b][k] <= '0;
        end
      end
    end else begin
      for (int j = 0; j < LAYERS; j++) begin
        if (clear_valid[j]) begin
          for (int k = 0; k < CFG.bin_count; k++) bin_hits[j][clear_buf[j]][k] <= '0;
        end
        if (fill_valid[j]) begin
          bin_hits[j][fill[j].buf_sel][fill[j].bin] <= bin_hits[j][fill[j].buf_sel][fill[j].bin] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int j = 0; j < LAYERS; j++) begin
      bin_full_fill[j] = fill_valid[j] &&
          (bin_hits[j][fill[j].buf_sel][fill[j].bin] == cnt_t'(CFG.hit_count - 1));
    end
  end

  // ACTIVE ENGINE TABLES
  // An engine takes the shadow in the cycle before its version changes, and
  // the shadow stays write-protected until every stage has switched, so it
  // still holds those tables when the new version shows.
  lst_eng_tab_t [1:0] active_tab;
  ver_t         [1:0] active_version;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_tab     <= '0;
      active_version <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (stage_version[6+e] != active_version[e]) begin
          active_tab[e]     <= eng_shadow[e];
          active_version[e] <= stage_version[6+e];
        end
      end
    end
  end

  // ROADS PAST THE BITMAP EDGES
  // Lowest and highest bin of the used positions of a candidate road
  function automatic void road_span(input lst_eng_tab_t tab, input logic [ROAD_W-1:0] road,
                                    input bin_t seed_bin, output int low, output int high);
    lst_map_entry_t       entry;
    logic                 negative;
    int                   base;
    int                   first;
    int                   position;
    int                   bin;
    logic           [3:0] mask;

    entry    = tab.map[road%ROAD_W'(HALF_ROADS)];
    negative = (road >= ROAD_W'(HALF_ROADS));
    low      = BIN_LAST;
    high     = 0;
    for (int layer = 0; layer < 2; layer++) begin
      base  = int'((longint'(seed_bin) * longint'(tab.align[layer].ratio) + 8192) >>> RATIO_FRAC);
      base  = base + int'(tab.align[layer].offset);
      first = (layer == 0) ? int'(entry.first_x) : int'(entry.first_y);
      mask  = (layer == 0) ? entry.mask_x : entry.mask_y;
      for (int i = 0; i < 4; i++) begin
        if (mask[i]) begin
          position = negative ? int'(WIN_LAST) - (first + i) : first + i;
          if (position >= 0 && position <= int'(WIN_LAST)) begin
            bin  = tab.align[layer].reverse ? base - position : base + position;
            low  = (bin < low) ? bin : low;
            high = (bin > high) ? bin : high;
          end
        end
      end
    end
  endfunction

  logic [1:0] cand_fire;
  logic [1:0] road_below_first;
  logic [1:0] road_above_last;

  always_comb begin
    int low;
    int high;
    for (int e = 0; e < 2; e++) begin
      cand_fire[e] = eng_out_valid[e] && eng_out_ready[e] && (eng_out[e].kind == ITEM_CAND);
      road_span(active_tab[e], eng_out[e].cand.road, eng_out[e].cand.kb, low, high);
      road_below_first[e] = cand_fire[e] && (low < 0);
      road_above_last[e]  = cand_fire[e] && (high > BIN_LAST);
    end
  end

  // ROADS OF ONE SEED HIT
  logic [1:0][CFG.road_count-1:0] seed_roads;
  cnt_t [1:0]                     seed_index;
  logic [1:0]                     all_roads_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_roads <= '0;
      seed_index <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (cand_fire[e]) begin
          if (eng_out[e].cand.seed_idx != seed_index[e]) begin
            seed_roads[e] <= '0;
          end
          seed_roads[e][eng_out[e].cand.road] <= 1'b1;
          seed_index[e] <= eng_out[e].cand.seed_idx;
        end else if (eng_out_valid[e] && eng_out_ready[e]) begin
          seed_roads[e] <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < 2; e++) all_roads_seen[e] = &seed_roads[e];
  end

  // EVENT IN PROCESSING
  logic [1:0] engine_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_busy <= '0;
    end else if (ev_start) begin
      engine_busy <= 2'b11;
    end else begin
      engine_busy <= engine_busy & ~ev_done;
    end
  end

  logic commit_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) commit_pending_q <= 1'b0;
    else commit_pending_q <= commit_pending;
  end

  // ENGINE END MARKERS
  logic [1:0] halted_event;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      halted_event[e] = eng_out_valid[e] && eng_out_ready[e] && (eng_out[e].kind == ITEM_END) &&
          (eng_out[e].mark.halts[e] != '0);
    end
  end

  // READ COPIES AND PROJECTION WAYS
  // Hits served per layer, copy and parity bank, from the readers' ports
  localparam int unsigned WAYS = CFG.proj_ways;

  logic [LAYERS-1:0][7:0][1:0] copy_busy;
  logic [1:0][WAYS-1:0] way_reading;

  always_comb begin
    copy_busy = '0;
    for (int j = 0; j < LAYERS; j++) begin
      int unsigned own;
      int unsigned role;
      int unsigned lanes;
      own   = j / 3;
      role  = j % 3;
      lanes = (role == 2) ? 0 : CFG.lanes;
      for (int i = 0; i < int'(lanes); i++) begin
        if (xy_rsp_valid[own][role][i] && xy_rsp_ready[own][role][i]) begin
          copy_busy[j][reader_copy(int'(CFG.read_copies[j]), lanes, i)][
              xy_rsp[own][role][i].hit.bin[0]] = 1'b1;
        end
      end
      for (int w = 0; w < int'(WAYS); w++) begin
        if (proj_rsp_valid[1-own][w][role] && proj_rsp_ready[1-own][w][role]) begin
          copy_busy[j][reader_copy(int'(CFG.read_copies[j]), lanes, lanes+w)] |=
              proj_rsp[1-own][w][role].valid;
        end
      end
    end
    for (int e = 0; e < 2; e++) begin
      for (int w = 0; w < int'(WAYS); w++) begin
        way_reading[e][w] = |(proj_rsp_valid[e][w] & proj_rsp_ready[e][w]);
      end
    end
  end

  // Every copy of one bank serving a hit in the same cycle
  for (genvar j = 0; j < LAYERS; j++) begin : g_cover_copies
    if (CFG.read_copies[j] > 1) begin : g_copies
      logic [1:0] all_copies;

      always_comb begin
        all_copies = '1;
        for (int c = 0; c < int'(CFG.read_copies[j]); c++) all_copies &= copy_busy[j][c];
      end

      c_copies_busy :
      cover property (@(posedge clk) disable iff (!rst_n) |all_copies);
    end
  end

  // A projection way of each engine reading in the same cycle
  c_ways_both_engines :
  cover property (@(posedge clk) disable iff (!rst_n) (way_reading[0] != '0) && (way_reading[1] != '0));

  // COVER POINTS
  c_road_below_bin0 :
  cover property (@(posedge clk) disable iff (!rst_n) |road_below_first);
  c_road_above_bin511 :
  cover property (@(posedge clk) disable iff (!rst_n) |road_above_last);
  c_all_roads_one_seed :
  cover property (@(posedge clk) disable iff (!rst_n) |all_roads_seen);
  c_bin_128_hits :
  cover property (@(posedge clk) disable iff (!rst_n) |bin_full_fill);
  c_hit_129 :
  cover property (@(posedge clk) disable iff (!rst_n)
    |(evt_valid & {evt[5].truncated, evt[4].truncated, evt[3].truncated,
                   evt[2].truncated, evt[1].truncated, evt[0].truncated}));
  c_empty_layer :
  cover property (@(posedge clk) disable iff (!rst_n)
    ev_start && !ev_ctx.malformed && !ev_ctx.cut &&
    ((ev_ctx.hits[0] == '0) || (ev_ctx.hits[1] == '0) || (ev_ctx.hits[2] == '0) ||
     (ev_ctx.hits[3] == '0) || (ev_ctx.hits[4] == '0) || (ev_ctx.hits[5] == '0)));
  c_cut_before_start :
  cover property (@(posedge clk) disable iff (!rst_n) ev_start && ev_ctx.cut);
  c_cut_running :
  cover property (@(posedge clk) disable iff (!rst_n) ev_cut && (engine_busy != '0));
  c_swap_mid_event :
  cover property (@(posedge clk) disable iff (!rst_n) commit_pending && !commit_pending_q && !idle);
  c_encoder_halt :
  cover property (@(posedge clk) disable iff (!rst_n) |halted_event);
  c_cand_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) stat_valid && stat.mark.flags.cand_trunc);
  c_output_full_drop :
  cover property (@(posedge clk) disable iff (!rst_n) stat_valid && stat.mark.flags.egr_trunc);
  c_event_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) stat_valid && stat.dropped);

endmodule
// verilator lint_on UNUSEDSIGNAL

bind lst_top lst_cover #(
    .CFG(CFG)
) u_cover (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .fill_valid    (fill_valid),
    .fill          (fill),
    .clear_valid   (clear_valid),
    .clear_buf     (clear_buf),
    .evt_valid     (evt_valid),
    .evt           (evt),
    .ev_start      (ev_start),
    .ev_ctx        (ev_ctx),
    .ev_cut        (ev_cut),
    .ev_done       (ev_done),
    .commit_pending(commit_pending),
    .idle          (idle),
    .eng_shadow    (eng_shadow),
    .stage_version (stage_version),
    .eng_out_valid (eng_out_valid),
    .eng_out_ready (eng_out_ready),
    .eng_out       (eng_out),
    .stat_valid    (stat_valid),
    .stat          (stat),
    .xy_rsp_valid  (xy_rsp_valid),
    .xy_rsp_ready  (xy_rsp_ready),
    .xy_rsp        (xy_rsp),
    .proj_rsp_valid(proj_rsp_valid),
    .proj_rsp_ready(proj_rsp_ready),
    .proj_rsp      (proj_rsp)
);
