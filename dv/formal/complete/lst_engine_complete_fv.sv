// Proof harness of one engine on real stores, the other engine's readers free.
module lst_engine_complete_fv
  import lst_pkg::*;
#(
    parameter bit          ENGINE   = 1'b0,
    parameter int unsigned WAYS     = CFG_FORMAL.proj_ways,
    parameter int unsigned MAX_HITS = CFG_FORMAL.hit_count   // hits filled per layer and event
) (
    input logic clk,

    // tables and event control
    input lst_eng_tab_t tab_shadow,
    input ver_t         tab_shadow_version,
    input logic         tab_force,
    input logic         start_req,
    input lst_evctx_t   start_ctx,
    input logic         cut_req,
    input logic         release_req,
    input logic         out_ready,

    // fill of the next event's buffer: X, Y, three projection layers, seed layer
    input logic      [5:0] fill_valid,
    input lst_fill_t [5:0] fill,
    input logic      [5:0] clear_valid,

    // the other engine's readers: its projection on X and Y, its lanes on
    // the first two projection layers
    input logic       [1:0]                       other_proj_valid,
    input lst_rdreq_t [1:0]                       other_proj,
    input logic       [1:0]                       other_proj_rsp_ready,
    input logic       [1:0][CFG_FORMAL.lanes-1:0] other_lane_valid,
    input lst_rdreq_t [1:0][CFG_FORMAL.lanes-1:0] other_lane,
    input logic       [1:0][CFG_FORMAL.lanes-1:0] other_lane_rsp_ready
);

  function automatic lst_cfg_t formal_cfg(input int unsigned ways);
    lst_cfg_t cfg;
    cfg = CFG_FORMAL;
    cfg.proj_ways = ways;
    return cfg;
  endfunction

  localparam lst_cfg_t CFG = formal_cfg(WAYS);
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned PJ = LANES + WAYS;  // readers of the first two projection layers
  localparam int unsigned BINS = CFG.bin_count;
  localparam int unsigned BW = $clog2(BINS);
  localparam int unsigned LAYERS_USED = 6;
  localparam int unsigned SEED_STORE = 5;
  localparam int unsigned AGE_W = 12;

  // RESET
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;

  assign rst_n = !init_q;

  // EVENT BUFFERS
  // Event k reads buffer k mod 2 and the next event's buffer is filled
  // meanwhile, as the sequencer guarantees.
  logic                                     ev_start;
  logic                                     ev_cut;
  logic                                     ev_done;
  logic                                     proc_valid;
  logic                                     proc_buf;
  logic                                     next_buf;
  logic                                     held;  // started and not yet released by the sequencer
  logic                                     cut_taken;

  // STORES
  // X and Y serve the lanes and then the other engine's projection, the
  // first two projection layers serve the other engine's lanes and then
  // this engine's projection, and the third serves this projection alone.
  // The seed layer's own bin readers belong to the other engine and take
  // no part in this engine's work, so they stay idle.
  logic        [LAYERS_USED-1:0][ BINS-1:0] bitmap;
  cnt_t        [LAYERS_USED-1:0]            count;
  lst_hit_t    [LAYERS_USED-1:0]            seed_hit;

  logic        [            1:0][  LANES:0] xy_valid;
  logic        [            1:0][  LANES:0] xy_ready;
  lst_rdreq_t  [            1:0][  LANES:0] xy_req;
  logic        [            1:0][  LANES:0] xy_rsp_valid;
  logic        [            1:0][  LANES:0] xy_rsp_ready;
  lst_rdpair_t [            1:0][  LANES:0] xy_rsp;
  logic        [            1:0][   PJ-1:0] pj_valid;
  logic        [            1:0][   PJ-1:0] pj_ready;
  lst_rdreq_t  [            1:0][   PJ-1:0] pj_req;
  logic        [            1:0][   PJ-1:0] pj_rsp_valid;
  logic        [            1:0][   PJ-1:0] pj_rsp_ready;
  lst_rdpair_t [            1:0][   PJ-1:0] pj_rsp;

  logic        [            1:0][LANES-1:0] lane_req_valid;
  logic        [            1:0][LANES-1:0] lane_req_ready;
  lst_rdreq_t  [            1:0][LANES-1:0] lane_req;
  logic        [            1:0][LANES-1:0] lane_rsp_valid;
  logic        [            1:0][LANES-1:0] lane_rsp_ready;
  lst_rdrsp_t  [            1:0][LANES-1:0] lane_rsp;
  logic        [       WAYS-1:0][      2:0] proj_req_valid;
  logic        [       WAYS-1:0][      2:0] proj_req_ready;
  lst_rdreq_t  [       WAYS-1:0][      2:0] proj_req;
  logic        [       WAYS-1:0][      2:0] proj_rsp_valid;
  logic        [       WAYS-1:0][      2:0] proj_rsp_ready;
  lst_rdpair_t [       WAYS-1:0][      2:0] proj_rsp;
  logic        [       WAYS-1:0]            last_valid;
  logic        [       WAYS-1:0]            last_ready;
  lst_rdreq_t  [       WAYS-1:0]            last_req;
  logic        [       WAYS-1:0]            last_rsp_valid;
  logic        [       WAYS-1:0]            last_rsp_ready;
  lst_rdpair_t [       WAYS-1:0]            last_rsp;

  logic                                     seed_rd_en;
  hit_id_t                                  seed_rd_idx;
  lst_hit_t                                 seed_rd_hit;
  logic                                     idle_ready;
  logic                                     idle_rsp_valid;
  lst_rdpair_t                              idle_rsp;

  for (genvar l = 0; l < 2; l++) begin : g_xy
    assign xy_valid[l] = {other_proj_valid[l], lane_req_valid[l]};
    assign xy_req[l] = {other_proj[l], lane_req[l]};
    assign lane_req_ready[l] = xy_ready[l][LANES-1:0];
    assign lane_rsp_valid[l] = xy_rsp_valid[l][LANES-1:0];
    assign xy_rsp_ready[l] = {other_proj_rsp_ready[l], lane_rsp_ready[l]};

    // A lane's response carries its one hit in hit 0
    for (genvar i = 0; i < LANES; i++) begin : g_lane
      assign lane_rsp[l][i].hit  = xy_rsp[l][i].hit[0];
      assign lane_rsp[l][i].last = xy_rsp[l][i].last;
    end

    lst_store #(
        .CFG         (CFG),
        .SEED_LIST   (1'b0),
        .READERS     (LANES + 1),
        .LANE_READERS(LANES)
    ) u_store (
        .clk         (clk),
        .rst_n       (rst_n),
        .fill_valid  (fill_valid[l]),
        .fill        (fill[l]),
        .clear_valid (clear_valid[l]),
        .clear_buf   (next_buf),
        .proc_valid  (proc_valid),
        .proc_buf    (proc_buf),
        .rd_flush    (ev_cut),
        .bitmap      (bitmap[l]),
        .count       (count[l]),
        .rd_req_valid(xy_valid[l]),
        .rd_req_ready(xy_ready[l]),
        .rd_req      (xy_req[l]),
        .rd_rsp_valid(xy_rsp_valid[l]),
        .rd_rsp_ready(xy_rsp_ready[l]),
        .rd_rsp      (xy_rsp[l]),
        .seed_rd_en  (1'b0),
        .seed_rd_idx ('0),
        .seed_rd_hit (seed_hit[l])
    );
  end

  for (genvar k = 0; k < 2; k++) begin : g_proj
    assign pj_valid[k][LANES-1:0] = other_lane_valid[k];
    assign pj_req[k][LANES-1:0] = other_lane[k];
    assign pj_rsp_ready[k][LANES-1:0] = other_lane_rsp_ready[k];

    for (genvar w = 0; w < WAYS; w++) begin : g_way
      assign pj_valid[k][LANES+w] = proj_req_valid[w][k];
      assign pj_req[k][LANES+w] = proj_req[w][k];
      assign proj_req_ready[w][k] = pj_ready[k][LANES+w];
      assign proj_rsp_valid[w][k] = pj_rsp_valid[k][LANES+w];
      assign proj_rsp[w][k] = pj_rsp[k][LANES+w];
      assign pj_rsp_ready[k][LANES+w] = proj_rsp_ready[w][k];
    end

    lst_store #(
        .CFG         (CFG),
        .SEED_LIST   (1'b0),
        .READERS     (PJ),
        .LANE_READERS(LANES)
    ) u_store (
        .clk         (clk),
        .rst_n       (rst_n),
        .fill_valid  (fill_valid[2+k]),
        .fill        (fill[2+k]),
        .clear_valid (clear_valid[2+k]),
        .clear_buf   (next_buf),
        .proc_valid  (proc_valid),
        .proc_buf    (proc_buf),
        .rd_flush    (ev_cut),
        .bitmap      (bitmap[2+k]),
        .count       (count[2+k]),
        .rd_req_valid(pj_valid[k]),
        .rd_req_ready(pj_ready[k]),
        .rd_req      (pj_req[k]),
        .rd_rsp_valid(pj_rsp_valid[k]),
        .rd_rsp_ready(pj_rsp_ready[k]),
        .rd_rsp      (pj_rsp[k]),
        .seed_rd_en  (1'b0),
        .seed_rd_idx ('0),
        .seed_rd_hit (seed_hit[2+k])
    );
  end

  // The other engine's seed layer; its seed list is not this engine's
  for (genvar w = 0; w < WAYS; w++) begin : g_last
    assign last_valid[w] = proj_req_valid[w][2];
    assign last_req[w] = proj_req[w][2];
    assign proj_req_ready[w][2] = last_ready[w];
    assign proj_rsp_valid[w][2] = last_rsp_valid[w];
    assign proj_rsp[w][2] = last_rsp[w];
    assign last_rsp_ready[w] = proj_rsp_ready[w][2];
  end

  lst_store #(
      .CFG      (CFG),
      .SEED_LIST(1'b0),
      .READERS  (WAYS)
  ) u_proj_last (
      .clk         (clk),
      .rst_n       (rst_n),
      .fill_valid  (fill_valid[4]),
      .fill        (fill[4]),
      .clear_valid (clear_valid[4]),
      .clear_buf   (next_buf),
      .proc_valid  (proc_valid),
      .proc_buf    (proc_buf),
      .rd_flush    (ev_cut),
      .bitmap      (bitmap[4]),
      .count       (count[4]),
      .rd_req_valid(last_valid),
      .rd_req_ready(last_ready),
      .rd_req      (last_req),
      .rd_rsp_valid(last_rsp_valid),
      .rd_rsp_ready(last_rsp_ready),
      .rd_rsp      (last_rsp),
      .seed_rd_en  (1'b0),
      .seed_rd_idx ('0),
      .seed_rd_hit (seed_hit[4])
  );

  lst_store #(
      .CFG      (CFG),
      .SEED_LIST(1'b1),
      .READERS  (1)
  ) u_seed (
      .clk         (clk),
      .rst_n       (rst_n),
      .fill_valid  (fill_valid[SEED_STORE]),
      .fill        (fill[SEED_STORE]),
      .clear_valid (clear_valid[SEED_STORE]),
      .clear_buf   (next_buf),
      .proc_valid  (proc_valid),
      .proc_buf    (proc_buf),
      .rd_flush    (ev_cut),
      .bitmap      (bitmap[SEED_STORE]),
      .count       (count[SEED_STORE]),
      .rd_req_valid(1'b0),
      .rd_req_ready(idle_ready),
      .rd_req      ('0),
      .rd_rsp_valid(idle_rsp_valid),
      .rd_rsp_ready(1'b0),
      .rd_rsp      (idle_rsp),
      .seed_rd_en  (seed_rd_en),
      .seed_rd_idx (seed_rd_idx),
      .seed_rd_hit (seed_rd_hit)
  );

  // ENGINE
  logic        out_valid;
  lst_item_t   out;
  drop_count_t minhit_drop;
  ver_t        tab_version;

  lst_engine #(
      .CFG   (CFG),
      .ENGINE(ENGINE)
  ) u_engine (
      .clk               (clk),
      .rst_n             (rst_n),
      .tab_shadow        (tab_shadow),
      .tab_shadow_version(tab_shadow_version),
      .tab_force         (tab_force),
      .tab_version       (tab_version),
      .ev_start          (ev_start),
      .ev_ctx            (start_ctx),
      .ev_cut            (ev_cut),
      .ev_done           (ev_done),
      .seed_count        (count[SEED_STORE]),
      .seed_rd_en        (seed_rd_en),
      .seed_rd_idx       (seed_rd_idx),
      .seed_rd_hit       (seed_rd_hit),
      .bitmap            (bitmap[4:0]),
      .xy_req_valid      (lane_req_valid),
      .xy_req_ready      (lane_req_ready),
      .xy_req            (lane_req),
      .xy_rsp_valid      (lane_rsp_valid),
      .xy_rsp_ready      (lane_rsp_ready),
      .xy_rsp            (lane_rsp),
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

  // SEQUENCER MODEL
  logic                        running;  // started, end marker not yet taken
  logic                        cut_seen;
  logic                        stall_q;
  logic [      AGE_W-1:0]      cut_age;
  logic [            7:0]      other_open;  // the other engine's reads not yet answered
  cnt_t [LAYERS_USED-1:0][1:0] filled;  // hits per store and buffer since its clear

  assign ev_start   = rst_n && start_req && !running && !held && (other_open == '0);
  assign ev_cut     = rst_n && cut_req && held && !cut_taken && !ev_start;
  assign proc_valid = held && !cut_taken && !ev_cut;

  always_ff @(posedge clk) begin
    if (init_q) begin
      running   <= 1'b0;
      held      <= 1'b0;
      cut_taken <= 1'b0;
      cut_seen  <= 1'b0;
      proc_buf  <= 1'b1;
      next_buf  <= 1'b0;
      stall_q   <= 1'b0;
      cut_age   <= '0;
    end else begin
      stall_q <= out_valid && !out_ready;
      if (ev_start) begin
        running   <= 1'b1;
        held      <= 1'b1;
        cut_taken <= 1'b0;
        cut_seen  <= 1'b0;
        proc_buf  <= next_buf;
        next_buf  <= !next_buf;
        cut_age   <= '0;
      end else begin
        if (ev_done) running <= 1'b0;
        if (ev_cut) cut_taken <= 1'b1;
        if (ev_cut && running) cut_seen <= 1'b1;
        if (held && !running && release_req) held <= 1'b0;
        if (ev_cut) held <= 1'b0;
        if (running && (cut_seen || ev_cut) && (cut_age != '1)) cut_age <= cut_age + 1'b1;
      end
    end
  end

  // The other engine's requests, counted until their last hit. A cut
  // flushes them.
  logic [2*LANES+1:0] other_take;
  logic [2*LANES+1:0] other_last;

  for (genvar l = 0; l < 2; l++) begin : g_other
    assign other_take[l] = other_proj_valid[l] && xy_ready[l][LANES];
    assign other_last[l] = xy_rsp_valid[l][LANES] && xy_rsp_ready[l][LANES]
        && xy_rsp[l][LANES].last;
    for (genvar i = 0; i < LANES; i++) begin : g_lane
      assign other_take[2+l*LANES+i] = other_lane_valid[l][i] && pj_ready[l][i];
      assign other_last[2+l*LANES+i] = pj_rsp_valid[l][i] && pj_rsp_ready[l][i]
          && pj_rsp[l][i].last;
    end
  end

  always_ff @(posedge clk) begin
    if (init_q || ev_cut) begin
      other_open <= '0;
    end else begin
      other_open <= other_open + 8'($countones(other_take)) - 8'($countones(other_last));
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < int'(LAYERS_USED); s++) begin
      for (int b = 0; b < 2; b++) begin
        if (init_q) begin
          filled[s][b] <= '0;
        end else begin
          filled[s][b] <= ((clear_valid[s] && (next_buf == 1'(b))) ? '0 : filled[s][b])
              + cnt_t'(fill_valid[s] && (fill[s].buf_sel == 1'(b)));
        end
      end
    end
  end

  // ENVIRONMENT
  // The fitter takes the engine's item at least every second cycle, which
  // its round-robin arbiter guarantees.
  always_comb begin
    if (!rst_n) begin
      assume (fill_valid == '0);
    end else begin
      assume (!(stall_q && out_valid && !out_ready));
      for (int s = 0; s < int'(LAYERS_USED); s++) begin
        if (fill_valid[s]) begin
          assume (fill[s].buf_sel == next_buf);
          assume (CNT_W'(fill[s].id) == (clear_valid[s] ? '0 : filled[s][next_buf]));
          assume ((clear_valid[s] ? '0 : filled[s][next_buf]) < CNT_W'(MAX_HITS));
          assume (32'(fill[s].bin) < BINS);
        end
      end
    end
  end

  // The other engine reads only the processing buffer, only named and
  // occupied bins, and holds a request until it is taken.
  lst_rdreq_t [1:0]            other_proj_q;
  logic       [1:0]            other_proj_wait;
  lst_rdreq_t [1:0][LANES-1:0] other_lane_q;
  logic       [1:0][LANES-1:0] other_lane_wait;

  always_ff @(posedge clk) begin
    other_proj_q <= other_proj;
    other_lane_q <= other_lane;
    for (int l = 0; l < 2; l++) begin
      other_proj_wait[l] <= rst_n && other_proj_valid[l] && !xy_ready[l][LANES] && !ev_cut;
      for (int i = 0; i < int'(LANES); i++) begin
        other_lane_wait[l][i] <= rst_n && other_lane_valid[l][i] && !pj_ready[l][i] && !ev_cut;
      end
    end
  end

  function automatic logic well_formed(input lst_rdreq_t req, input logic [BINS-1:0] map);
    return (req.rd_k || req.rd_km1) && (32'(req.bin) < BINS)
        && (!req.rd_k || map[BW'(req.bin)])
        && (!req.rd_km1 || ((req.bin != '0) && map[BW'(req.bin)-1'b1]));
  endfunction

  always_comb begin
    if (rst_n) begin
      for (int l = 0; l < 2; l++) begin
        if (other_proj_valid[l]) assume (proc_valid && well_formed(other_proj[l], bitmap[l]));
        if (other_proj_wait[l])
          assume (ev_cut || (other_proj_valid[l] && (other_proj[l] == other_proj_q[l])));
        for (int i = 0; i < int'(LANES); i++) begin
          if (other_lane_valid[l][i])
            assume (proc_valid && well_formed(other_lane[l][i], bitmap[2+l]));
          if (other_lane_wait[l][i]) begin
            assume (ev_cut || (other_lane_valid[l][i] && (other_lane[l][i] == other_lane_q[l][i])));
          end
        end
      end
    end
  end

  // PROGRESS
  // Work crossing a unit boundary or a store port inside the engine
  logic [LANES-1:0] lane_moves;
  logic             moves;
  logic [AGE_W-1:0] still;  // cycles of a running event without a move

  for (genvar i = 0; i < LANES; i++) begin : g_lane_moves
    assign lane_moves[i] =
        (u_engine.g_lane[i].u_lane.pse_out_valid && u_engine.g_lane[i].u_lane.pse_out_ready)
        || (u_engine.g_lane[i].u_lane.road_valid && u_engine.g_lane[i].u_lane.road_ready)
        || (u_engine.g_lane[i].u_lane.u_expand.road_valid
            && u_engine.g_lane[i].u_lane.u_expand.road_ready)
        || u_engine.g_lane[i].u_lane.u_expand.u_hits.walk_go
        || (u_engine.g_lane[i].u_lane.u_expand.tok_valid
            && u_engine.g_lane[i].u_lane.u_expand.tok_ready);
  end

  // Inside projection: jobs into the layer queues and results into the
  // output stage
  logic [WAYS-1:0] way_moves;

  for (genvar w = 0; w < WAYS; w++) begin : g_way_moves
    assign way_moves[w] = u_engine.u_project.g_way[w].u_way.job_push
        || (u_engine.u_project.way_valid[w] && u_engine.u_project.way_ready[w]);
  end

  assign moves = seed_rd_en || u_engine.disp_take || (lane_moves != '0)
      || ((u_engine.lane_out_valid & u_engine.lane_out_ready) != '0)
      || ((lane_req_valid & lane_req_ready) != '0) || ((lane_rsp_valid & lane_rsp_ready) != '0)
      || ((u_engine.par_valid & u_engine.par_ready) != '0)
      || ((u_engine.trip_valid & u_engine.trip_ready) != '0) || (way_moves != '0)
      || ((proj_req_valid & proj_req_ready) != '0) || ((proj_rsp_valid & proj_rsp_ready) != '0)
      || ((u_engine.project_out_valid || u_engine.settle_valid) && u_engine.project_out_ready)
      || u_engine.cand_pop || (out_valid && out_ready);

  always_ff @(posedge clk) begin
    if (init_q || ev_start || moves || !running) still <= '0;
    else if (still != '1) still <= still + 1'b1;
  end

  // PROPERTIES
`ifdef LST_GAP_BOUND
  always_comb begin
    if (rst_n) begin
      assert (!(running && !cut_seen && (still > AGE_W'(`LST_GAP_BOUND))));
    end
  end
`endif

`ifdef LST_CUT_BOUND
  always_comb begin
    if (rst_n) begin
      assert (!(running && cut_seen && (cut_age > AGE_W'(`LST_CUT_BOUND))));
    end
  end
`endif

endmodule
