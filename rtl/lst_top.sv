// Lestes-TF track finder and fitter top level.
module lst_top
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG = CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // hit links, element j for layer j+1
    input  logic [LAYERS-1:0]       s_hit_tvalid,
    output logic [LAYERS-1:0]       s_hit_tready,
    input  logic [LAYERS-1:0][63:0] s_hit_tdata,

    // track output
    output logic        m_trk_tvalid,
    input  logic        m_trk_tready,
    output logic [63:0] m_trk_tdata,
    output logic        m_trk_tlast,

    // APB4
    input  logic [APB_AW-1:0] paddr,
    input  logic              psel,
    input  logic              penable,
    input  logic              pwrite,
    input  logic [      31:0] pwdata,
    input  logic [       3:0] pstrb,
    input  logic [       2:0] pprot,
    output logic              pready,
    output logic [      31:0] prdata,
    output logic              pslverr
);

  // RESET
  logic rst_sync_n;

  lst_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  // REGISTER BLOCK
  lst_ing_tab_t   [   LAYERS-1:0] ing_shadow;
  lst_eng_tab_t   [          1:0] eng_shadow;
  lst_fit_tab_t                   fit_shadow;
  lst_dedup_tab_t                 dedup_shadow;
  ver_t                           tab_version;
  logic                           tab_force;
  ver_t           [          9:0] stage_version;
  logic                           commit_pending;
  logic                           commit_armed;
  logic                           commit_bind;
  logic                           seq_idle;  // nothing in flight past the links
  ver_t                           shadow_version;
  logic                           idle;
  logic                           coef_req_valid;
  lst_coef_req_t                  coef_req;
  logic                           coef_rsp_valid;
  logic           [FIT_ROW_W-1:0] coef_rsp_data;
  logic                           stat_valid;
  lst_evstat_t                    stat;
  logic           [   LAYERS-1:0] window_drop;
  logic           [   LAYERS-1:0] frame_drop;
  logic                           chi_drop;
  drop_count_t    [          1:0] minhit_drop;

  lst_csr #(
      .CFG       (CFG),
      .coef_req_t(lst_coef_req_t)
  ) u_csr (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .ing_shadow    (ing_shadow),
      .eng_shadow    (eng_shadow),
      .fit_shadow    (fit_shadow),
      .dedup_shadow  (dedup_shadow),
      .tab_version   (tab_version),
      .tab_force     (tab_force),
      .stage_version (stage_version),
      .commit_pending(commit_pending),
      .commit_armed  (commit_armed),
      .commit_bind   (commit_bind),
      .idle          (idle),
      .coef_req_valid(coef_req_valid),
      .coef_req      (coef_req),
      .coef_rsp_valid(coef_rsp_valid),
      .coef_rsp_data (coef_rsp_data),
      .stat_valid    (stat_valid),
      .stat          (stat),
      .window_drop   (window_drop),
      .frame_drop    (frame_drop),
      .chi_drop      (chi_drop),
      .minhit_drop   (minhit_drop)
  );

  // A pending commit's tables are already in the shadow, under the version
  // that its bound event will carry
  assign shadow_version = tab_version + ver_t'(commit_pending);

  // HIT PATH
  ver_t         [       1:0]                    buf_version;
  logic         [LAYERS-1:0]                    fill_valid;
  lst_fill_t    [LAYERS-1:0]                    fill;
  logic         [LAYERS-1:0]                    clear_valid;
  logic         [LAYERS-1:0]                    clear_buf;
  logic         [LAYERS-1:0]                    hdr_valid;
  tag_t         [LAYERS-1:0]                    hdr_tag;
  logic         [LAYERS-1:0]                    hdr_first;
  logic         [LAYERS-1:0]                    hdr_grant;
  logic         [LAYERS-1:0]                    hdr_accept;
  logic         [LAYERS-1:0]                    evt_valid;
  lst_ing_evt_t [LAYERS-1:0]                    evt;
  logic                                         proc_valid;
  logic                                         proc_buf;
  logic                                         rd_flush;
  logic         [LAYERS-1:0][CFG.bin_count-1:0] bitmap;
  cnt_t         [LAYERS-1:0]                    count;

  // Engine readers of the stores, engine A at index 0
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned WAYS = CFG.proj_ways;

  logic        [       1:0][     1:0][LANES-1:0] xy_req_valid;
  logic        [       1:0][     1:0][LANES-1:0] xy_req_ready;
  lst_rdreq_t  [       1:0][     1:0][LANES-1:0] xy_req;
  logic        [       1:0][     1:0][LANES-1:0] xy_rsp_valid;
  logic        [       1:0][     1:0][LANES-1:0] xy_rsp_ready;
  lst_rdrsp_t  [       1:0][     1:0][LANES-1:0] xy_rsp;
  logic        [       1:0][WAYS-1:0][      2:0] proj_req_valid;
  logic        [       1:0][WAYS-1:0][      2:0] proj_req_ready;
  lst_rdreq_t  [       1:0][WAYS-1:0][      2:0] proj_req;
  logic        [       1:0][WAYS-1:0][      2:0] proj_rsp_valid;
  logic        [       1:0][WAYS-1:0][      2:0] proj_rsp_ready;
  lst_rdpair_t [       1:0][WAYS-1:0][      2:0] proj_rsp;

  logic        [LAYERS-1:0]                      seed_rd_en;
  hit_id_t     [LAYERS-1:0]                      seed_rd_idx;
  lst_hit_t    [LAYERS-1:0]                      seed_rd_hit;

  for (genvar j = 0; j < LAYERS; j++) begin : g_layer
    lst_ingest #(
        .CFG  (CFG),
        .LAYER(j)
    ) u_ingest (
        .clk               (clk),
        .rst_n             (rst_sync_n),
        .s_tvalid          (s_hit_tvalid[j]),
        .s_tready          (s_hit_tready[j]),
        .s_tdata           (s_hit_tdata[j]),
        .hdr_accept        (hdr_accept[j]),
        .tab_shadow        (ing_shadow[j]),
        .tab_shadow_version(shadow_version),
        .tab_force         (tab_force),
        .tab_version       (stage_version[j]),
        .buf_version       (buf_version),
        .hdr_valid         (hdr_valid[j]),
        .hdr_tag           (hdr_tag[j]),
        .hdr_first         (hdr_first[j]),
        .hdr_grant         (hdr_grant[j]),
        .fill_valid        (fill_valid[j]),
        .fill              (fill[j]),
        .clear_valid       (clear_valid[j]),
        .clear_buf         (clear_buf[j]),
        .evt_valid         (evt_valid[j]),
        .evt               (evt[j]),
        .window_drop       (window_drop[j]),
        .frame_drop        (frame_drop[j])
    );

    // Readers 0 to LANES-1 are the expand lanes of the engine whose X or Y
    // layer this is, and readers LANES to LANES+WAYS-1 the other engine's
    // projection ways. Layers 3 and 6 serve the other engine's projection only.
    localparam bit IS_SEED_LAYER = (j % 3 == 2);
    localparam int unsigned LANE_READERS = IS_SEED_LAYER ? 0 : LANES;
    localparam int unsigned READERS = LANE_READERS + WAYS;
    localparam int unsigned OWN = j / 3;
    localparam int unsigned OTHER = 1 - OWN;
    localparam int unsigned ROLE = j % 3;  // X or Y of its own engine, projection index of the other

    logic        [READERS-1:0] req_valid;
    logic        [READERS-1:0] req_ready;
    lst_rdreq_t  [READERS-1:0] req;
    logic        [READERS-1:0] rsp_valid;
    logic        [READERS-1:0] rsp_ready;
    lst_rdpair_t [READERS-1:0] rsp;

    // A lane's response carries its one hit in hit 0
    if (!IS_SEED_LAYER) begin : g_expand
      for (genvar i = 0; i < LANES; i++) begin : g_lane
        assign req_valid[i]               = xy_req_valid[OWN][ROLE][i];
        assign req[i]                     = xy_req[OWN][ROLE][i];
        assign xy_req_ready[OWN][ROLE][i] = req_ready[i];
        assign xy_rsp_valid[OWN][ROLE][i] = rsp_valid[i];
        assign xy_rsp[OWN][ROLE][i].hit   = rsp[i].hit[0];
        assign xy_rsp[OWN][ROLE][i].last  = rsp[i].last;
        assign rsp_ready[i]               = xy_rsp_ready[OWN][ROLE][i];
      end
    end

    for (genvar w = 0; w < WAYS; w++) begin : g_way
      assign req_valid[LANE_READERS+w]      = proj_req_valid[OTHER][w][ROLE];
      assign req[LANE_READERS+w]            = proj_req[OTHER][w][ROLE];
      assign proj_req_ready[OTHER][w][ROLE] = req_ready[LANE_READERS+w];
      assign proj_rsp_valid[OTHER][w][ROLE] = rsp_valid[LANE_READERS+w];
      assign proj_rsp[OTHER][w][ROLE]       = rsp[LANE_READERS+w];
      assign rsp_ready[LANE_READERS+w]      = proj_rsp_ready[OTHER][w][ROLE];
    end

    lst_store #(
        .CFG         (CFG),
        .SEED_LIST   (IS_SEED_LAYER),
        .READERS     (READERS),
        .COPIES      (int'(CFG.read_copies[j])),
        .LANE_READERS(LANE_READERS),
        .req_t       (lst_rdreq_t),
        .rsp_t       (lst_rdpair_t)
    ) u_store (
        .clk         (clk),
        .rst_n       (rst_sync_n),
        .fill_valid  (fill_valid[j]),
        .fill        (fill[j]),
        .clear_valid (clear_valid[j]),
        .clear_buf   (clear_buf[j]),
        .proc_valid  (proc_valid),
        .proc_buf    (proc_buf),
        .rd_flush    (rd_flush),
        .bitmap      (bitmap[j]),
        .count       (count[j]),
        .rd_req_valid(req_valid),
        .rd_req_ready(req_ready),
        .rd_req      (req),
        .rd_rsp_valid(rsp_valid),
        .rd_rsp_ready(rsp_ready),
        .rd_rsp      (rsp),
        .seed_rd_en  (seed_rd_en[j]),
        .seed_rd_idx (seed_rd_idx[j]),
        .seed_rd_hit (seed_rd_hit[j])
    );
  end

  // EVENT SEQUENCER
  logic             ev_start;
  lst_evctx_t       ev_ctx;
  logic             ev_cut;
  logic       [1:0] ev_done;
  logic             ev_emitted;

  lst_evseq #(
      .CFG(CFG)
  ) u_evseq (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .hdr_valid     (hdr_valid),
      .hdr_tag       (hdr_tag),
      .hdr_first     (hdr_first),
      .hdr_grant     (hdr_grant),
      .evt_valid     (evt_valid),
      .evt           (evt),
      .buf_version   (buf_version),
      .proc_valid    (proc_valid),
      .proc_buf      (proc_buf),
      .rd_flush      (rd_flush),
      .ev_start      (ev_start),
      .ev_ctx        (ev_ctx),
      .ev_cut        (ev_cut),
      .ev_done       (ev_done),
      .ev_emitted    (ev_emitted),
      .commit_pending(commit_armed),
      .tab_version   (tab_version),
      .commit_bind   (commit_bind),
      .idle          (seq_idle)
  );

  // An event is in flight from the cycle its first header is accepted on a
  // link, one cycle before the sequencer sees it
  assign idle = seq_idle && (hdr_accept == '0);

  // ENGINES
  // Layer of each engine bitmap: X, Y, then the projection layers
  localparam int unsigned ENG_LAYER[2][5] = '{'{0, 1, 3, 4, 5}, '{3, 4, 0, 1, 2}};
  localparam int unsigned SEED_LAYER[2] = '{2, 5};

  logic      [1:0][4:0][CFG.bin_count-1:0] eng_bitmap;
  logic      [1:0]                         eng_seed_rd_en;
  hit_id_t   [1:0]                         eng_seed_rd_idx;
  logic      [1:0]                         eng_out_valid;
  logic      [1:0]                         eng_out_ready;
  lst_item_t [1:0]                         eng_out;

  for (genvar e = 0; e < 2; e++) begin : g_engine
    for (genvar k = 0; k < 5; k++) begin : g_bitmap
      assign eng_bitmap[e][k] = bitmap[ENG_LAYER[e][k]];
    end

    lst_engine #(
        .CFG   (CFG),
        .ENGINE(e[0]),
        .req_t (lst_rdreq_t),
        .rsp_t (lst_rdrsp_t),
        .pair_t(lst_rdpair_t),
        .item_t(lst_item_t)
    ) u_engine (
        .clk               (clk),
        .rst_n             (rst_sync_n),
        .tab_shadow        (eng_shadow[e]),
        .tab_shadow_version(shadow_version),
        .tab_force         (tab_force),
        .tab_version       (stage_version[6+e]),
        .ev_start          (ev_start),
        .ev_ctx            (ev_ctx),
        .ev_cut            (ev_cut),
        .ev_done           (ev_done[e]),
        .seed_count        (count[SEED_LAYER[e]]),
        .seed_rd_en        (eng_seed_rd_en[e]),
        .seed_rd_idx       (eng_seed_rd_idx[e]),
        .seed_rd_hit       (seed_rd_hit[SEED_LAYER[e]]),
        .bitmap            (eng_bitmap[e]),
        .xy_req_valid      (xy_req_valid[e]),
        .xy_req_ready      (xy_req_ready[e]),
        .xy_req            (xy_req[e]),
        .xy_rsp_valid      (xy_rsp_valid[e]),
        .xy_rsp_ready      (xy_rsp_ready[e]),
        .xy_rsp            (xy_rsp[e]),
        .proj_req_valid    (proj_req_valid[e]),
        .proj_req_ready    (proj_req_ready[e]),
        .proj_req          (proj_req[e]),
        .proj_rsp_valid    (proj_rsp_valid[e]),
        .proj_rsp_ready    (proj_rsp_ready[e]),
        .proj_rsp          (proj_rsp[e]),
        .out_valid         (eng_out_valid[e]),
        .out_ready         (eng_out_ready[e]),
        .out               (eng_out[e]),
        .minhit_drop       (minhit_drop[e])
    );
  end

  // Seed lists only on layers 3 and 6
  for (genvar j = 0; j < LAYERS; j++) begin : g_seed_list
    if (j == 2 || j == 5) begin : g_seed_layer
      localparam int unsigned E = (j == 2) ? 0 : 1;

      assign seed_rd_en[j]  = eng_seed_rd_en[E];
      assign seed_rd_idx[j] = eng_seed_rd_idx[E];
    end else begin : g_plain_layer
      assign seed_rd_en[j]  = 1'b0;
      assign seed_rd_idx[j] = '0;
    end
  end

  // FIT, DUPLICATE REMOVAL, EGRESS
  logic      fit_valid;
  lst_item_t fit_item;
  logic      dedup_valid;
  lst_item_t dedup_item;

  lst_fit #(
      .CFG       (CFG),
      .item_t    (lst_item_t),
      .coef_req_t(lst_coef_req_t)
  ) u_fit (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .tab_shadow        (fit_shadow),
      .tab_shadow_version(shadow_version),
      .tab_force         (tab_force),
      .tab_version       (stage_version[8]),
      .coef_req_valid    (coef_req_valid),
      .coef_req          (coef_req),
      .coef_rsp_valid    (coef_rsp_valid),
      .coef_rsp_data     (coef_rsp_data),
      .in_valid          (eng_out_valid),
      .in_ready          (eng_out_ready),
      .in                (eng_out),
      .out_valid         (fit_valid),
      .out               (fit_item),
      .chi_drop          (chi_drop)
  );

  lst_dedup #(
      .CFG   (CFG),
      .item_t(lst_item_t)
  ) u_dedup (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .tab_shadow        (dedup_shadow),
      .tab_shadow_version(shadow_version),
      .tab_force         (tab_force),
      .tab_version       (stage_version[9]),
      .in_valid          (fit_valid),
      .in                (fit_item),
      .out_valid         (dedup_valid),
      .out               (dedup_item),
      .ev_emitted        (ev_emitted)
  );

  lst_egress #(
      .CFG   (CFG),
      .item_t(lst_item_t)
  ) u_egress (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .in_valid  (dedup_valid),
      .in        (dedup_item),
      .m_tvalid  (m_trk_tvalid),
      .m_tready  (m_trk_tready),
      .m_tdata   (m_trk_tdata),
      .m_tlast   (m_trk_tlast),
      .stat_valid(stat_valid),
      .stat      (stat)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar j = 0; j < LAYERS; j++) begin : g_assert_layer
    a_fill_not_read :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
      !(fill_valid[j] && proc_valid && (fill[j].buf_sel == proc_buf)));
  end
`endif

endmodule
