// Layout top of lst_project at the reduced layout size.
module lst_project_layout
  import lst_pkg::*;
#(
    localparam lst_cfg_t CFG = CFG_LAYOUT
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  flush,
    input lst_eng_tab_t                          tab,
    input logic         [2:0][CFG.bin_count-1:0] bitmap,

    input  logic      in_valid,
    output logic      in_ready,
    input  lst_trip_t in,

    output logic       [2:0] rd_req_valid,
    input  logic       [2:0] rd_req_ready,
    output lst_rdreq_t [2:0] rd_req,
    input  logic       [2:0] rd_rsp_valid,
    output logic       [2:0] rd_rsp_ready,
    input  lst_rdrsp_t [2:0] rd_rsp,

    output logic      out_valid,
    input  logic      out_ready,
    output lst_cand_t out,

    output logic seed_done,
    output cnt_t seed_done_idx,
    output drop_count_t minhit_drop
);

  lst_project #(
      .CFG(CFG)
  ) u_project (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .tab          (tab),
      .bitmap       (bitmap),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in           (in),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req       (rd_req),
      .rd_rsp_valid (rd_rsp_valid),
      .rd_rsp_ready (rd_rsp_ready),
      .rd_rsp       (rd_rsp),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out          (out),
      .seed_done    (seed_done),
      .seed_done_idx(seed_done_idx),
      .minhit_drop  (minhit_drop)
  );

endmodule
