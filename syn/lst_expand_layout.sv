// Layout top of lst_expand at the reduced layout size.
module lst_expand_layout
  import lst_pkg::*;
#(
    localparam lst_cfg_t CFG = CFG_LAYOUT
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             flush,
    input lst_eng_tab_t                     tab,
    input logic         [CFG.bin_count-1:0] bitmap_x,
    input logic         [CFG.bin_count-1:0] bitmap_y,

    input  logic      in_valid,
    output logic      in_ready,
    input  lst_road_t in,

    output logic       [1:0] rd_req_valid,
    input  logic       [1:0] rd_req_ready,
    output lst_rdreq_t [1:0] rd_req,
    input  logic       [1:0] rd_rsp_valid,
    output logic       [1:0] rd_rsp_ready,
    input  lst_rdrsp_t [1:0] rd_rsp,

    output logic      out_valid,
    input  logic      out_ready,
    output lst_trip_t out
);

  lst_expand #(
      .CFG(CFG)
  ) u_expand (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .tab         (tab),
      .bitmap_x    (bitmap_x),
      .bitmap_y    (bitmap_y),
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
      .out         (out)
  );

endmodule
