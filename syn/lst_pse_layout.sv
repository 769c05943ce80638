// Layout top of lst_pse at the reduced layout size.
module lst_pse_layout
  import lst_pkg::*;
#(
    localparam lst_cfg_t CFG = CFG_LAYOUT
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic                              in_valid,
    output logic                              in_ready,
    input  lst_seedctx_t                      in_ctx,
    input  logic         [CFG.road_count-1:0] in_roads,

    output logic      out_valid,
    input  logic      out_ready,
    output lst_road_t out,

    output logic halt
);

  lst_pse #(
      .CFG(CFG)
  ) u_pse (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_ctx   (in_ctx),
      .in_roads (in_roads),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out      (out),
      .halt     (halt)
  );

endmodule
