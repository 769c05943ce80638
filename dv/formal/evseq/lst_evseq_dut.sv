// The six ingest units and the event sequencer, as the evseq testbench and proofs drive them.
module lst_evseq_dut
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG = CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // links
    input  logic [LAYERS-1:0]       s_tvalid,
    output logic [LAYERS-1:0]       s_tready,
    input  logic [LAYERS-1:0][63:0] s_tdata,
    output logic [LAYERS-1:0]       hdr_accept,

    // tables
    input  lst_ing_tab_t [LAYERS-1:0] tab_shadow,
    input  ver_t                      tab_shadow_version,
    input  logic                      tab_force,
    output ver_t         [LAYERS-1:0] layer_version,
    input  logic                      commit_pending,
    input  ver_t                      tab_version,
    output logic                      commit_bind,

    // ingest to sequencer
    output logic         [LAYERS-1:0] hdr_grant,
    output logic         [LAYERS-1:0] evt_valid,
    output lst_ing_evt_t [LAYERS-1:0] evt,
    output ver_t         [       1:0] buf_version,

    // store writes
    output logic      [LAYERS-1:0] fill_valid,
    output lst_fill_t [LAYERS-1:0] fill,
    output logic      [LAYERS-1:0] clear_valid,
    output logic      [LAYERS-1:0] clear_buf,
    output logic      [LAYERS-1:0] window_drop,
    output logic      [LAYERS-1:0] frame_drop,

    // engines and output stage
    output logic             proc_valid,
    output logic             proc_buf,
    output logic             rd_flush,
    output logic             ev_start,
    output lst_evctx_t       ev_ctx,
    output logic             ev_cut,
    input  logic       [1:0] ev_done,
    input  logic             ev_emitted,
    output logic             idle
);

  logic [LAYERS-1:0] hdr_valid;
  tag_t [LAYERS-1:0] hdr_tag;
  logic [LAYERS-1:0] hdr_first;

  for (genvar j = 0; j < LAYERS; j++) begin : g_layer
    lst_ingest #(
        .CFG  (CFG),
        .LAYER(j)
    ) u_ingest (
        .clk               (clk),
        .rst_n             (rst_n),
        .s_tvalid          (s_tvalid[j]),
        .s_tready          (s_tready[j]),
        .s_tdata           (s_tdata[j]),
        .hdr_accept        (hdr_accept[j]),
        .tab_shadow        (tab_shadow[j]),
        .tab_shadow_version(tab_shadow_version),
        .tab_force         (tab_force),
        .tab_version       (layer_version[j]),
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
  end

  lst_evseq #(
      .CFG(CFG)
  ) u_evseq (
      .clk           (clk),
      .rst_n         (rst_n),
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
      .commit_pending(commit_pending),
      .tab_version   (tab_version),
      .commit_bind   (commit_bind),
      .idle          (idle)
  );

endmodule
