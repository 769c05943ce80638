// Layout top of lst_store at the reduced layout size, with the seed list and the minimal build's layer 1 readers.
module lst_store_layout
  import lst_pkg::*;
#(
    localparam lst_cfg_t    CFG     = CFG_LAYOUT,
    localparam int unsigned READERS = CFG_MINIMAL.lanes + CFG_MINIMAL.proj_ways
) (
    input logic clk,
    input logic rst_n,

    input logic      fill_valid,
    input lst_fill_t fill,
    input logic      clear_valid,
    input logic      clear_buf,

    input  logic                     proc_valid,
    input  logic                     proc_buf,
    input  logic                     rd_flush,
    output logic [CFG.bin_count-1:0] bitmap,
    output cnt_t                     count,

    input  logic        [READERS-1:0] rd_req_valid,
    output logic        [READERS-1:0] rd_req_ready,
    input  lst_rdreq_t  [READERS-1:0] rd_req,
    output logic        [READERS-1:0] rd_rsp_valid,
    input  logic        [READERS-1:0] rd_rsp_ready,
    output lst_rdpair_t [READERS-1:0] rd_rsp,

    input  logic     seed_rd_en,
    input  hit_id_t  seed_rd_idx,
    output lst_hit_t seed_rd_hit
);

  localparam int unsigned LANE_READERS = CFG_MINIMAL.lanes;
  localparam int unsigned COPIES = 32'(CFG_MINIMAL.read_copies[0]);

  // Layer 1 of the minimal build has the most readers of any shipped store,
  // its engine's lanes and the other engine's projection ways with their
  // two-hit responses. The seed list is placed as well.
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

endmodule
