// Engine table and store bitmaps of a layout top, held in flops and written a word at a time.
module lst_layout_tables
  import lst_pkg::*;
#(
    parameter int unsigned BITMAPS = 2,
    parameter int unsigned BINS = 256,
    localparam int unsigned WORD_W = 32,
    localparam int unsigned TAB_AW = $clog2(($bits(lst_eng_tab_t) + WORD_W - 1) / WORD_W),
    localparam int unsigned BITMAP_AW = $clog2(BITMAPS * BINS / WORD_W)
) (
    input logic clk,
    input logic rst_n,

    input logic                 tab_write,
    input logic [   TAB_AW-1:0] tab_addr,
    input logic [   WORD_W-1:0] tab_data,
    input logic                 bitmap_write,
    input logic [BITMAP_AW-1:0] bitmap_addr,
    input logic [   WORD_W-1:0] bitmap_data,

    output lst_eng_tab_t                         tab,
    output logic         [BITMAPS-1:0][BINS-1:0] bitmap
);

  // The engine table comes from the engine's table register and the bitmaps
  // from the store's bitmap flops. Table fields that the unit does not read
  // lose their flops in synthesis.
  lst_layout_reg #(
      .WIDTH ($bits(tab)),
      .WORD_W(WORD_W)
  ) u_tab (
      .clk  (clk),
      .rst_n(rst_n),
      .write(tab_write),
      .addr (tab_addr),
      .data (tab_data),
      .q    (tab)
  );

  lst_layout_reg #(
      .WIDTH ($bits(bitmap)),
      .WORD_W(WORD_W)
  ) u_bitmap (
      .clk  (clk),
      .rst_n(rst_n),
      .write(bitmap_write),
      .addr (bitmap_addr),
      .data (bitmap_data),
      .q    (bitmap)
  );

endmodule
