// One projection way: prediction, bin reads and best-hit search for one triplet stream.
module lst_project_way
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG    = CFG_DEFAULT,
    parameter bit       ENGINE = 1'b0,
    parameter type      req_t  = lst_rdreq_t,
    parameter type      rsp_t  = lst_rdrsp_t
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  flush,
    // verilator lint_off UNUSEDSIGNAL
    // Projection reads the projection, binning and minimum-hit parts only
    input lst_eng_tab_t                          tab,
    // verilator lint_on UNUSEDSIGNAL
    input logic         [2:0][CFG.bin_count-1:0] bitmap,

    input  logic      in_valid,
    output logic      in_ready,
    input  lst_trip_t in,

    output logic [2:0] rd_req_valid,
    input  logic [2:0] rd_req_ready,
    output req_t [2:0] rd_req,
    input  logic [2:0] rd_rsp_valid,
    output logic [2:0] rd_rsp_ready,
    input  rsp_t [2:0] rd_rsp,

    // one result per item, in the order the items came in
    output logic      out_valid,
    input  logic      out_ready,
    output lst_cand_t out,
    output logic      out_cand,  // carries a candidate
    output logic      out_drop,  // a triplet under the minimum hit count
    output logic      out_last   // last item of its seed hit
);

  localparam int unsigned PROJ = 3;
  localparam int unsigned RANGE_MAX = 7;
  localparam int unsigned SPAN = 2 * RANGE_MAX + 1;  // bins looked at around the prediction
  localparam int unsigned PAD = SPAN - 1;
  localparam int unsigned EXT_W = CFG.bin_count + 2 * PAD;
  localparam int unsigned EXT_IDX_W = $clog2(EXT_W);
  localparam int unsigned PROD_W = 2 * COEF_W;
  localparam int unsigned ACC_W = PROD_W + 2;
  localparam int unsigned PRED_W = ACC_W - COEF_FRAC;
  localparam int unsigned DIFF_W = PRED_W + 2;
  localparam int unsigned LOW_W = 12;  // signed first bin of the span once in range
  localparam int unsigned JOB_DEPTH = 2;
  localparam int unsigned TRACK_DEPTH = 8;
  localparam int unsigned RESULT_DEPTH = 4;
  localparam int unsigned TRIP_DEPTH = 12;
  localparam int unsigned SEED_LAYER = ENGINE ? 5 : 2;
  localparam int unsigned X_LAYER = ENGINE ? 3 : 0;
  localparam int unsigned Y_LAYER = ENGINE ? 4 : 1;
  localparam int unsigned PROJ_BASE = ENGINE ? 0 : 3;  // layer index of projection table 0

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [PRED_W-1:0] pred_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [LOW_W-1:0] low_t;

  typedef struct packed {
    logic [SPAN-1:0] occ;
    low_t            low;
    pred_t           phi;
    pred_t           z;
  } job_t;

  typedef struct packed {
    logic  empty;  // no bin to read, the layer has no hit
    logic  last;   // last read of the job
    pred_t phi;
    pred_t z;
  } track_t;

  typedef struct packed {
    logic     found;
    lst_hit_t hit;
  } result_t;

  // FRONT PIPELINE
  logic                      front_valid;
  lst_trip_t                 front_trip;
  logic                      front_load;

  logic                      prod_valid;
  lst_trip_t                 prod_trip;
  prod_t     [PROJ-1:0][3:0] prod;
  logic                      prod_load;

  logic                      pred_valid;
  lst_trip_t                 pred_trip;
  pred_t     [PROJ-1:0]      pred_phi;
  pred_t     [PROJ-1:0]      pred_z;
  logic                      pred_load;

  logic                      diff_valid;
  lst_trip_t                 diff_trip;
  diff_t     [PROJ-1:0]      diff_phi;
  pred_t     [PROJ-1:0]      diff_pred_phi;
  pred_t     [PROJ-1:0]      diff_pred_z;
  logic                      diff_load;

  logic                      low_valid;
  lst_trip_t                 low_trip;
  logic      [PROJ-1:0]      low_ok;
  low_t      [PROJ-1:0]      low_bin;
  pred_t     [PROJ-1:0]      low_pred_phi;
  pred_t     [PROJ-1:0]      low_pred_z;
  logic                      low_load;

  logic                      job_valid;
  lst_trip_t                 job_trip;
  job_t      [PROJ-1:0]      job;
  logic                      job_load;
  logic                      job_push;

  logic      [PROJ-1:0]      job_q_in_ready;
  logic                      trip_q_in_ready;
  logic                      trip_q_valid;
  lst_trip_t                 trip_q_head;
  logic                      trip_q_pop;

  // PER LAYER RESULTS
  logic      [PROJ-1:0]      result_valid;
  result_t   [PROJ-1:0]      result;
  logic                      result_pop;

  // JOIN
  logic                      join_go;
  logic                      cand_valid;
  logic                      cand_emit;
  logic                      cand_last;
  logic                      cand_drop;
  lst_cand_t                 cand;
  logic                      cand_load;
  lst_cand_t                 next_cand;
  logic                      next_drop;
  logic      [     2:0]      found_count;

  // HANDSHAKE
  assign job_push   = job_valid && trip_q_in_ready && (job_trip.none || (&job_q_in_ready));
  assign job_load   = !job_valid || job_push;
  assign low_load   = !low_valid || job_load;
  assign diff_load  = !diff_valid || low_load;
  assign pred_load  = !pred_valid || diff_load;
  assign prod_load  = !prod_valid || pred_load;
  assign front_load = !front_valid || prod_load;
  assign in_ready   = front_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_valid <= 1'b0;
      prod_valid  <= 1'b0;
      pred_valid  <= 1'b0;
      diff_valid  <= 1'b0;
      low_valid   <= 1'b0;
      job_valid   <= 1'b0;
    end else if (flush) begin
      front_valid <= 1'b0;
      prod_valid  <= 1'b0;
      pred_valid  <= 1'b0;
      diff_valid  <= 1'b0;
      low_valid   <= 1'b0;
      job_valid   <= 1'b0;
    end else begin
      if (front_load) front_valid <= in_valid;
      if (prod_load) prod_valid <= front_valid;
      if (pred_load) pred_valid <= prod_valid;
      if (diff_load) diff_valid <= pred_valid;
      if (low_load) low_valid <= diff_valid;
      if (job_load) job_valid <= low_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (front_load && in_valid) front_trip <= in;
  end

  // STAGE 1: PRODUCTS
  always_ff @(posedge clk) begin
    if (prod_load && front_valid) begin
      prod_trip <= front_trip;
      for (int k = 0; k < PROJ; k++) begin
        prod[k][0] <= prod_t'(tab.proj[k].pred.c_curv) * prod_t'(front_trip.par.curv);
        prod[k][1] <= prod_t'(tab.proj[k].pred.c_phi0) * prod_t'(front_trip.par.phi0);
        prod[k][2] <= prod_t'(tab.proj[k].pred.c_z0) * prod_t'(front_trip.par.z0);
        prod[k][3] <= prod_t'(tab.proj[k].pred.c_tanl) * prod_t'(front_trip.par.tanl);
      end
    end
  end

  // STAGE 2: PREDICTED PHI AND Z
  // The offset joins the sum below the rounding point, which is exact
  // because its low twelve bits are zero.
  always_ff @(posedge clk) begin
    if (pred_load && prod_valid) begin
      pred_trip <= prod_trip;
      for (int k = 0; k < PROJ; k++) begin
        pred_phi[k] <= pred_t'((ACC_W'(prod[k][0]) + ACC_W'(prod[k][1]) + ACC_W'(2048)
            + (ACC_W'(tab.proj[k].pred.off_phi) <<< COEF_FRAC)) >>> COEF_FRAC);
        pred_z[k] <= pred_t'((ACC_W'(prod[k][2]) + ACC_W'(prod[k][3]) + ACC_W'(2048)
            + (ACC_W'(tab.proj[k].pred.off_z) <<< COEF_FRAC)) >>> COEF_FRAC);
      end
    end
  end

  // STAGE 3: OFFSET FROM THE LAYER WINDOW
  always_ff @(posedge clk) begin
    if (diff_load && pred_valid) begin
      diff_trip     <= pred_trip;
      diff_pred_phi <= pred_phi;
      diff_pred_z   <= pred_z;
      for (int k = 0; k < PROJ; k++) begin
        diff_phi[k] <= diff_t'(pred_phi[k]) - diff_t'({1'b0, tab.ing[PROJ_BASE+k].phi_low});
      end
    end
  end

  // STAGE 4: PREDICTED BIN AND FIRST BIN OF THE SPAN
  always_ff @(posedge clk) begin
    if (low_load && diff_valid) begin
      low_trip     <= diff_trip;
      low_pred_phi <= diff_pred_phi;
      low_pred_z   <= diff_pred_z;
      for (int k = 0; k < PROJ; k++) begin
        diff_t low;
        low = (diff_phi[k] >>> tab.ing[PROJ_BASE+k].shift) - diff_t'(RANGE_MAX);
        low_ok[k]  <= (low >= -diff_t'(PAD)) && (low < diff_t'(CFG.bin_count));
        low_bin[k] <= low_t'(low);
      end
    end
  end

  // STAGE 5: OCCUPIED BINS OF THE SPAN
  for (genvar k = 0; k < PROJ; k++) begin : g_span
    logic [    EXT_W-1:0] ext;
    logic [EXT_IDX_W-1:0] ext_idx;
    logic [     SPAN-1:0] window;
    logic [     SPAN-1:0] in_range;

    assign ext     = {{PAD{1'b0}}, bitmap[k], {PAD{1'b0}}};
    assign ext_idx = EXT_IDX_W'(low_bin[k] + low_t'(PAD));
    assign window  = SPAN'(ext >> ext_idx);

    for (genvar j = 0; j < SPAN; j++) begin : g_range
      localparam int OFFSET = j - RANGE_MAX;
      assign in_range[j] = (OFFSET >= -int'(tab.proj[k].bin_range))
          && (OFFSET <= int'(tab.proj[k].bin_range));
    end

    always_ff @(posedge clk) begin
      if (job_load && low_valid) begin
        job[k].occ <= low_ok[k] ? (window & in_range) : '0;
        job[k].low <= low_bin[k];
        job[k].phi <= low_pred_phi[k];
        job[k].z   <= low_pred_z[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_load && low_valid) job_trip <= low_trip;
  end

  // TRIPLET QUEUE
  // verilator lint_off PINCONNECTEMPTY
  // No queue in this unit needs its fill level
  lst_fifo #(
      .T    (lst_trip_t),
      .DEPTH(TRIP_DEPTH)
  ) u_trip_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (job_push),
      .in_ready (trip_q_in_ready),
      .in_data  (job_trip),
      .out_valid(trip_q_valid),
      .out_ready(trip_q_pop),
      .out_data (trip_q_head),
      .count    ()
  );

  // LAYER SEARCH
  for (genvar k = 0; k < PROJ; k++) begin : g_layer
    logic                job_q_valid;
    logic                job_q_pop;
    job_t                head;
    logic     [SPAN-1:0] issued;
    logic     [SPAN-1:0] pending;
    logic     [  SPAN:0] pending_pad;
    logic     [SPAN-1:0] lowest;
    logic     [SPAN-1:0] served;
    logic                pair;
    logic     [     3:0] first;
    logic                req_fire;
    logic                req_last;
    logic                empty_job;

    logic                track_push;
    logic                track_in_ready;
    track_t              track_in;
    logic                track_valid;
    logic                track_pop;
    track_t              track;

    logic                pipe_en;
    logic                take_hit;
    logic                take_empty;
    logic                c1_valid;
    logic                c1_hit_valid;
    logic                c1_fin;
    lst_hit_t            c1_hit;
    diff_t               c1_dphi;
    diff_t               c1_dz;
    logic                c2_valid;
    logic                c2_hit_valid;
    logic                c2_fin;
    lst_hit_t            c2_hit;
    diff_t               c2_adphi;
    logic                c2_inside;
    logic                best_valid;
    lst_hit_t            best_hit;
    diff_t               best_adphi;
    logic                better;
    logic                result_push;
    logic                result_in_ready;
    result_t             result_in;
    diff_t               adphi;
    diff_t               adz;

    lst_fifo #(
        .T    (job_t),
        .DEPTH(JOB_DEPTH)
    ) u_job_q (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (job_push && !job_trip.none),
        .in_ready (job_q_in_ready[k]),
        .in_data  (job[k]),
        .out_valid(job_q_valid),
        .out_ready(job_q_pop),
        .out_data (head),
        .count    ()
    );

    // Read issue, lowest pending bin first, paired with the next one
    assign pending     = head.occ & ~issued;
    assign pending_pad = {1'b0, pending};
    assign empty_job   = (head.occ == '0);

    always_comb begin
      first = '0;
      for (int j = SPAN - 1; j >= 0; j--) begin
        if (pending[j]) first = 4'(j);
      end
    end

    assign lowest = SPAN'(1) << first;
    assign pair = pending_pad[first+1];
    assign served = lowest | (pair ? (lowest << 1) : '0);
    assign req_last = ((pending & ~served) == '0);

    assign rd_req_valid[k] = job_q_valid && !empty_job && track_in_ready;
    assign rd_req[k].bin = bin_t'(head.low + low_t'(first) + low_t'(pair));
    assign rd_req[k].rd_k = 1'b1;
    assign rd_req[k].rd_km1 = pair;
    assign req_fire = rd_req_valid[k] && rd_req_ready[k];

    assign track_push = req_fire || (job_q_valid && empty_job && track_in_ready);
    assign job_q_pop = (req_fire && req_last) || (job_q_valid && empty_job && track_in_ready);
    assign track_in = '{
            empty: empty_job,
            last: empty_job || req_last,
            phi: head.phi,
            z: head.z
        };

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issued <= '0;
      end else if (flush) begin
        issued <= '0;
      end else if (req_fire) begin
        issued <= req_last ? '0 : (issued | served);
      end
    end

    lst_fifo #(
        .T    (track_t),
        .DEPTH(TRACK_DEPTH)
    ) u_track_q (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (track_push),
        .in_ready (track_in_ready),
        .in_data  (track_in),
        .out_valid(track_valid),
        .out_ready(track_pop),
        .out_data (track),
        .count    ()
    );

    // Hit search, two stages then the running best
    assign pipe_en         = result_in_ready;
    assign rd_rsp_ready[k] = track_valid && !track.empty && pipe_en;
    assign take_hit        = rd_rsp_valid[k] && rd_rsp_ready[k];
    assign take_empty      = track_valid && track.empty && pipe_en;
    assign track_pop       = take_empty || (take_hit && rd_rsp[k].last);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        c1_valid   <= 1'b0;
        c2_valid   <= 1'b0;
        best_valid <= 1'b0;
      end else if (flush) begin
        c1_valid   <= 1'b0;
        c2_valid   <= 1'b0;
        best_valid <= 1'b0;
      end else if (pipe_en) begin
        c1_valid <= take_hit || take_empty;
        c2_valid <= c1_valid;
        if (c2_valid) best_valid <= c2_fin ? 1'b0 : (best_valid || better);
      end
    end

    always_ff @(posedge clk) begin
      if (pipe_en) begin
        c1_hit_valid <= take_hit;
        c1_fin <= take_empty || (take_hit && rd_rsp[k].last && track.last);
        c1_hit <= rd_rsp[k].hit;
        c1_dphi <= diff_t'({1'b0, rd_rsp[k].hit.phi}) - diff_t'(track.phi);
        c1_dz <= diff_t'(rd_rsp[k].hit.z) - diff_t'(track.z);

        c2_hit_valid <= c1_hit_valid;
        c2_fin <= c1_fin;
        c2_hit <= c1_hit;
        c2_adphi <= adphi;
        c2_inside    <= (adphi <= diff_t'({1'b0, tab.proj[k].win_phi}))
            && (adz <= diff_t'({1'b0, tab.proj[k].win_z}));
      end
      if (pipe_en && c2_valid && better) begin
        best_hit   <= c2_hit;
        best_adphi <= c2_adphi;
      end
    end

    assign adphi = c1_dphi[DIFF_W-1] ? -c1_dphi : c1_dphi;
    assign adz = c1_dz[DIFF_W-1] ? -c1_dz : c1_dz;

    // Hits of one job arrive in bin order, so a tie goes to the lower id
    assign better = c2_hit_valid && c2_inside && (!best_valid || (c2_adphi < best_adphi)
        || ((c2_adphi == best_adphi) && (c2_hit.id < best_hit.id)));

    assign result_push = pipe_en && c2_valid && c2_fin;
    assign result_in.found = better || best_valid;
    assign result_in.hit = better ? c2_hit : best_hit;

    lst_fifo #(
        .T    (result_t),
        .DEPTH(RESULT_DEPTH)
    ) u_result_q (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (result_push),
        .in_ready (result_in_ready),
        .in_data  (result_in),
        .out_valid(result_valid[k]),
        .out_ready(result_pop),
        .out_data (result[k]),
        .count    ()
    );
  end

  // verilator lint_on PINCONNECTEMPTY

  // JOIN
  assign cand_load  = !cand_valid || out_ready;
  assign join_go    = cand_load && trip_q_valid && (trip_q_head.none || (&result_valid));
  assign trip_q_pop = join_go;
  assign result_pop = join_go && !trip_q_head.none;

  always_comb begin
    found_count = 3'd3;
    for (int k = 0; k < PROJ; k++) begin
      found_count = found_count + 3'(result[k].found);
    end
    // Every candidate has its three seed hits, so values below 3 never drop
    next_drop                  = (found_count < tab.min_hits);

    next_cand                  = '0;
    next_cand.engine           = ENGINE;
    next_cand.seed_idx         = trip_q_head.seed_idx;
    next_cand.road             = trip_q_head.road;
    next_cand.ka               = trip_q_head.ka;
    next_cand.kb               = trip_q_head.kb;
    next_cand.kc               = trip_q_head.kc;
    next_cand.par              = trip_q_head.par;

    next_cand.mask[SEED_LAYER] = 1'b1;
    next_cand.id[SEED_LAYER]   = trip_q_head.hit_s.id;
    next_cand.phi[SEED_LAYER]  = trip_q_head.hit_s.phi;
    next_cand.z[SEED_LAYER]    = trip_q_head.hit_s.z;
    next_cand.mask[X_LAYER]    = 1'b1;
    next_cand.id[X_LAYER]      = trip_q_head.hit_x.id;
    next_cand.phi[X_LAYER]     = trip_q_head.hit_x.phi;
    next_cand.z[X_LAYER]       = trip_q_head.hit_x.z;
    next_cand.mask[Y_LAYER]    = 1'b1;
    next_cand.id[Y_LAYER]      = trip_q_head.hit_y.id;
    next_cand.phi[Y_LAYER]     = trip_q_head.hit_y.phi;
    next_cand.z[Y_LAYER]       = trip_q_head.hit_y.z;

    for (int k = 0; k < PROJ; k++) begin
      if (result[k].found) begin
        next_cand.mask[PROJ_BASE+k] = 1'b1;
        next_cand.id[PROJ_BASE+k]   = result[k].hit.id;
        next_cand.phi[PROJ_BASE+k]  = result[k].hit.phi;
        next_cand.z[PROJ_BASE+k]    = result[k].hit.z;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid <= 1'b0;
      cand_emit  <= 1'b0;
      cand_last  <= 1'b0;
      cand_drop  <= 1'b0;
    end else if (flush) begin
      cand_valid <= 1'b0;
      cand_emit  <= 1'b0;
      cand_last  <= 1'b0;
      cand_drop  <= 1'b0;
    end else if (cand_load) begin
      cand_valid <= join_go;
      cand_emit  <= join_go && !trip_q_head.none && !next_drop;
      cand_last  <= join_go && trip_q_head.last;
      cand_drop  <= join_go && !trip_q_head.none && next_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_load && join_go) cand <= next_cand;
  end

  assign out_valid = cand_valid;
  assign out       = cand;
  assign out_cand  = cand_emit;
  assign out_drop  = cand_drop;
  assign out_last  = cand_last;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar k = 0; k < PROJ; k++) begin : g_check
    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      rd_req_valid[k] && !rd_req_ready[k] |=> rd_req_valid[k] && $stable(
        rd_req[k]
    ));
    a_named_bins_set :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      rd_req_valid[k] |-> bitmap[k][$clog2(
        CFG.bin_count
    )'(rd_req[k].bin)] && (!rd_req[k].rd_km1 || bitmap[k][$clog2(
        CFG.bin_count
    )'(rd_req[k].bin-1'b1)]));
    a_bin_in_range :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      rd_req_valid[k] |-> 32'(rd_req[k].bin) < CFG.bin_count);
  end

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    out_valid && !out_ready |=> out_valid && $stable(
      {out, out_cand, out_drop, out_last}
  ));
  a_out_kind :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    out_valid |-> !(out_cand && out_drop));
  // A layer result waits in its queue only while its triplet does
  for (genvar k = 0; k < PROJ; k++) begin : g_join_check
    a_result_has_trip :
    assert property (@(posedge clk) disable iff (!rst_n || flush) result_valid[k] |-> trip_q_valid);
  end
  a_in_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    in_valid && !in_ready |=> in_valid && $stable(
      in
  ));
`endif

endmodule
