// Layout top of lst_align at the reduced layout size, with tables and bitmaps in flops.
module lst_align_layout
  import lst_pkg::*;
#(
    localparam lst_cfg_t CFG = CFG_LAYOUT,
    localparam int unsigned WORD_W = 32,
    localparam int unsigned TAB_AW = $clog2(($bits(lst_eng_tab_t) + WORD_W - 1) / WORD_W),
    localparam int unsigned BITMAP_AW = $clog2(2 * CFG.bin_count / WORD_W)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // TABLE AND BITMAP LOAD
    input logic                 tab_write,
    input logic [   TAB_AW-1:0] tab_addr,
    input logic [   WORD_W-1:0] tab_data,
    input logic                 bitmap_write,
    input logic [BITMAP_AW-1:0] bitmap_addr,
    input logic [   WORD_W-1:0] bitmap_data,

    input  logic      in_valid,
    output logic      in_ready,
    input  lst_seed_t in_seed,

    output logic                               out_valid,
    input  logic                               out_ready,
    output lst_seedctx_t                       out_ctx,
    output logic         [CFG.window_size-1:0] win_x,
    output logic         [CFG.window_size-1:0] win_y
);

  // verilator lint_off UNUSEDSIGNAL
  // Alignment reads its own part of the engine table only
  lst_eng_tab_t                          tab;
  // verilator lint_on UNUSEDSIGNAL
  logic         [1:0][CFG.bin_count-1:0] bitmap;  // X at index 0, Y at 1

  lst_layout_tables #(
      .BITMAPS(2),
      .BINS   (CFG.bin_count)
  ) u_tables (
      .clk         (clk),
      .rst_n       (rst_n),
      .tab_write   (tab_write),
      .tab_addr    (tab_addr),
      .tab_data    (tab_data),
      .bitmap_write(bitmap_write),
      .bitmap_addr (bitmap_addr),
      .bitmap_data (bitmap_data),
      .tab         (tab),
      .bitmap      (bitmap)
  );

  lst_align #(
      .CFG(CFG)
  ) u_align (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .tab      (tab.align),
      .bitmap_x (bitmap[0]),
      .bitmap_y (bitmap[1]),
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
