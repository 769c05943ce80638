// Layout top of lst_coinc at the reduced layout size, with the map in flops.
module lst_coinc_layout
  import lst_pkg::*;
#(
    localparam lst_cfg_t    CFG    = CFG_LAYOUT,
    localparam int unsigned MAP_AW = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // MAP LOAD
    input logic                        map_write,
    input logic           [MAP_AW-1:0] map_addr,
    input lst_map_entry_t              map_data,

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

  // The engine holds the active map in its table register, so the unit is
  // placed with the map in flops rather than on 1,500 pins
  lst_map_entry_t [ENTRIES-1:0] map;

  lst_layout_reg #(
      .WIDTH ($bits(map)),
      .WORD_W($bits(lst_map_entry_t))
  ) u_map (
      .clk  (clk),
      .rst_n(rst_n),
      .write(map_write),
      .addr (map_addr),
      .data (map_data),
      .q    (map)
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
