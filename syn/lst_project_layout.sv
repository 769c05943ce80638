// Layout top of lst_project at the reduced layout size, with tables and bitmaps in flops.
module lst_project_layout
  import lst_pkg::*;
#(
    localparam lst_cfg_t    CFG       = CFG_LAYOUT,
    localparam int unsigned WAYS      = CFG.proj_ways,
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

    input  logic      [WAYS-1:0] in_valid,
    output logic      [WAYS-1:0] in_ready,
    input  lst_trip_t [WAYS-1:0] in,

    output logic        [WAYS-1:0][2:0] rd_req_valid,
    input  logic        [WAYS-1:0][2:0] rd_req_ready,
    output lst_rdreq_t  [WAYS-1:0][2:0] rd_req,
    input  logic        [WAYS-1:0][2:0] rd_rsp_valid,
    output logic        [WAYS-1:0][2:0] rd_rsp_ready,
    input  lst_rdpair_t [WAYS-1:0][2:0] rd_rsp,

    output logic      out_valid,
    input  logic      out_ready,
    output lst_cand_t out,

    output logic        [WAYS-1:0] drop_valid,
    output cnt_t        [WAYS-1:0] drop_seed,
    output drop_count_t            minhit_drop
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

  // SEED QUEUES
  // The engine's seed queues feed the ways, so the triplet that a way
  // writes into its register-file macros leaves a clocked flop, as in the
  // engine, rather than an input port timed from the ideal clock edge.
  logic      [WAYS-1:0] trip_valid;
  logic      [WAYS-1:0] trip_ready;
  lst_trip_t [WAYS-1:0] trip;

  // verilator lint_off PINCONNECTEMPTY
  for (genvar w = 0; w < WAYS; w++) begin : g_seed_q
    lst_fifo #(
        .T    (lst_trip_t),
        .DEPTH(CFG.seed_fifo_depth)
    ) u_seed_q (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (in_valid[w]),
        .in_ready (in_ready[w]),
        .in_data  (in[w]),
        .out_valid(trip_valid[w]),
        .out_ready(trip_ready[w]),
        .out_data (trip[w]),
        .count    ()
    );
  end

  // READ RESPONSE QUEUES
  // The store readers answer from flops in the engine. Here a two-entry
  // queue per read port stands in for them, so the responses that enter
  // the layer-search macros leave a clocked flop rather than an input port
  // timed from the ideal clock edge against the macro's late clock pin.
  logic        [WAYS-1:0][2:0] rsp_valid;
  logic        [WAYS-1:0][2:0] rsp_ready;
  lst_rdpair_t [WAYS-1:0][2:0] rsp;

  for (genvar w = 0; w < WAYS; w++) begin : g_rsp_way
    for (genvar l = 0; l < 3; l++) begin : g_rsp_q
      lst_fifo #(
          .T    (lst_rdpair_t),
          .DEPTH(2)
      ) u_rsp_q (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (flush),
          .in_valid (rd_rsp_valid[w][l]),
          .in_ready (rd_rsp_ready[w][l]),
          .in_data  (rd_rsp[w][l]),
          .out_valid(rsp_valid[w][l]),
          .out_ready(rsp_ready[w][l]),
          .out_data (rsp[w][l]),
          .count    ()
      );
    end
  end
  // verilator lint_on PINCONNECTEMPTY

  lst_project #(
      .CFG(CFG)
  ) u_project (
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
      .drop_valid  (drop_valid),
      .drop_seed   (drop_seed),
      .minhit_drop (minhit_drop)
  );

endmodule
