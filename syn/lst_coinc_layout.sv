// Layout top of lst_coinc at the reduced layout size.
module lst_coinc_layout
  import lst_pkg::*;
#(
    localparam lst_cfg_t CFG = CFG_LAYOUT
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         flush,
    input lst_map_entry_t [ENTRIES-1:0] map,

    input  logic                               in_valid,
    output logic                               in_ready,
    input  lst_seedctx_t                       in_ctx,
    input  logic         [CFG.window_size-1:0] win_x,
    input  logic         [CFG.window_size-1:0] win_y,

    output logic                              out_valid,
    input  logic                              out_ready,
    output lst_seedctx_t                      out_ctx,
    output logic         [CFG.road_count-1:0] roads
);

  lst_coinc #(
      .CFG(CFG)
  ) u_coinc (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .map      (map),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_ctx   (in_ctx),
      .win_x    (win_x),
      .win_y    (win_y),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_ctx  (out_ctx),
      .roads    (roads)
  );

endmodule
