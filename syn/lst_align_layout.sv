// Layout top of lst_align at the reduced layout size.
module lst_align_layout
  import lst_pkg::*;
#(
    localparam lst_cfg_t CFG = CFG_LAYOUT
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               flush,
    input lst_align_tab_t [              1:0] tab,
    input logic           [CFG.bin_count-1:0] bitmap_x,
    input logic           [CFG.bin_count-1:0] bitmap_y,

    input  logic      in_valid,
    output logic      in_ready,
    input  lst_seed_t in_seed,

    output logic                               out_valid,
    input  logic                               out_ready,
    output lst_seedctx_t                       out_ctx,
    output logic         [CFG.window_size-1:0] win_x,
    output logic         [CFG.window_size-1:0] win_y
);

  lst_align #(
      .CFG(CFG)
  ) u_align (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .tab      (tab),
      .bitmap_x (bitmap_x),
      .bitmap_y (bitmap_y),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_seed  (in_seed),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_ctx  (out_ctx),
      .win_x    (win_x),
      .win_y    (win_y)
  );

endmodule
