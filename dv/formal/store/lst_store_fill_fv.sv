// Formal harness of the store's buffer contents at the formal sizes.
module lst_store_fill_fv
  import lst_pkg::*;
#(
    parameter int unsigned READERS      = 5,
    parameter int unsigned COPIES       = 2,
    parameter int unsigned LANE_READERS = 4
) (
    input logic                     clk,
    input logic                     fill_valid,
    input lst_fill_t                fill,
    input logic                     clear_valid,
    input logic                     clear_buf,
    input logic                     proc_valid,
    input logic                     proc_buf,
    input logic                     rd_flush,
    input logic       [READERS-1:0] rd_req_valid,
    input lst_rdreq_t [READERS-1:0] rd_req,
    input logic       [READERS-1:0] rd_rsp_ready,
    input logic                     seed_rd_en,
    input hit_id_t                  seed_rd_idx
);

  localparam lst_cfg_t CFG = CFG_FORMAL;
  localparam int unsigned BINS = CFG.bin_count;
  localparam int unsigned HITS = CFG.hit_count;
  localparam int unsigned IW = $clog2(HITS);

  logic                      init_q = 1'b1;
  logic                      rst_n;
  logic        [   BINS-1:0] bitmap;
  cnt_t                      count;
  logic        [READERS-1:0] rd_req_ready;
  logic        [READERS-1:0] rd_rsp_valid;
  lst_rdpair_t [READERS-1:0] rd_rsp;
  lst_hit_t                  seed_rd_hit;

  cnt_t        [        1:0] filled;
  logic        [  CNT_W-1:0] fill_index;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  lst_store #(
      .CFG         (CFG),
      .SEED_LIST   (1'b1),
      .READERS     (READERS),
      .COPIES      (COPIES),
      .LANE_READERS(LANE_READERS)
  ) u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .fill_valid  (fill_valid),
      .fill        (fill),
      .clear_valid (clear_valid),
      .clear_buf   (clear_buf),
      .proc_valid  (proc_valid),
      .proc_buf    (proc_buf),
      .rd_flush    (rd_flush),
      .bitmap      (bitmap),
      .count       (count),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req      (rd_req),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_ready(rd_rsp_ready),
      .rd_rsp      (rd_rsp),
      .seed_rd_en  (seed_rd_en),
      .seed_rd_idx (seed_rd_idx),
      .seed_rd_hit (seed_rd_hit)
  );

  // STATE OF THE STORE
  // Contents of every copy, the write stage and the shadow are checked in
  // the view bound into the store
  assign filled = u_store.u_view.filled;

  // ENVIRONMENT
  // Readers and the processing buffer are left free, since nothing on the
  // read side writes the buffers.
  assign fill_index = (clear_valid && (clear_buf == fill.buf_sel)) ? '0 : filled[fill.buf_sel];

  f_fill_id :
  assume property (@(posedge clk)
    !fill_valid || ((CNT_W'(fill.id) == fill_index) && (fill_index < CNT_W'(HITS))));
  f_fill_bin :
  assume property (@(posedge clk) !fill_valid || (32'(fill.bin) < BINS));

endmodule
