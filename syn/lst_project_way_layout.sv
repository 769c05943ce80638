// Layout top of one lst_project_way at the reduced layout size, with tables and bitmaps in flops.
module lst_project_way_layout
  import lst_pkg::*;
#(
    localparam lst_cfg_t    CFG       = CFG_LAYOUT,
    localparam int unsigned WORD_W    = 32,
    localparam int unsigned TAB_AW    = $clog2(($bits(lst_eng_tab_t) + WORD_W - 1) / WORD_W),
    localparam int unsigned BITMAP_AW = $clog2(3 * CFG.bin_count / WORD_W)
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
    input  lst_trip_t in,

    output logic        [2:0] rd_req_valid,
    input  logic        [2:0] rd_req_ready,
    output lst_rdreq_t  [2:0] rd_req,
    input  logic        [2:0] rd_rsp_valid,
    output logic        [2:0] rd_rsp_ready,
    input  lst_rdpair_t [2:0] rd_rsp,

    output logic      out_valid,
    input  logic      out_ready,
    output lst_cand_t out,
    output logic      out_drop
);

  lst_eng_tab_t                          tab;
  logic         [2:0][CFG.bin_count-1:0] bitmap;  // projection layers ascending

  lst_layout_tables #(
      .BITMAPS(3),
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

  // SEED QUEUE
  // The engine's seed queue feeds the way, so the triplet that the way
  // writes into its register-file macros leaves a clocked flop, as in the
  // engine, rather than an input port timed from the ideal clock edge.
  logic      trip_valid;
  logic      trip_ready;
  lst_trip_t trip;

  // verilator lint_off PINCONNECTEMPTY
  lst_fifo #(
      .T    (lst_trip_t),
      .DEPTH(CFG.seed_fifo_depth)
  ) u_seed_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in),
      .out_valid(trip_valid),
      .out_ready(trip_ready),
      .out_data (trip),
      .count    ()
  );

  // READ RESPONSE QUEUES
  // The store readers answer from flops in the engine. Here a two-entry
  // queue per read port stands in for them, so the responses that enter
  // the layer-search macros leave a clocked flop rather than an input port
  // timed from the ideal clock edge against the macro's late clock pin.
  logic        [2:0] rsp_valid;
  logic        [2:0] rsp_ready;
  lst_rdpair_t [2:0] rsp;

  for (genvar l = 0; l < 3; l++) begin : g_rsp_q
    lst_fifo #(
        .T    (lst_rdpair_t),
        .DEPTH(2)
    ) u_rsp_q (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (rd_rsp_valid[l]),
        .in_ready (rd_rsp_ready[l]),
        .in_data  (rd_rsp[l]),
        .out_valid(rsp_valid[l]),
        .out_ready(rsp_ready[l]),
        .out_data (rsp[l]),
        .count    ()
    );
  end
  // verilator lint_on PINCONNECTEMPTY

  lst_project_way #(
      .CFG(CFG)
  ) u_project_way (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .tab         (tab),
      .bitmap      (bitmap),
      .in_valid    (trip_valid),
      .in_ready    (trip_ready),
      .in          (trip),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req      (rd_req),
      .rd_rsp_valid(rsp_valid),
      .rd_rsp_ready(rsp_ready),
      .rd_rsp      (rsp),
      .out_valid   (out_valid),
      .out_ready   (out_ready),
      .out         (out),
      .out_drop    (out_drop)
  );

endmodule
