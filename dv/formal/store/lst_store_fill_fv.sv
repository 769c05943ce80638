// Formal harness of the store's buffer contents at the formal sizes.
module lst_store_fill_fv
  import lst_pkg::*;
#(
    parameter int unsigned READERS = 5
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

  logic                                               init_q = 1'b1;
  logic                                               rst_n;
  logic       [   BINS-1:0]                           bitmap;
  cnt_t                                               count;
  logic       [READERS-1:0]                           rd_req_ready;
  logic       [READERS-1:0]                           rd_rsp_valid;
  lst_rdrsp_t [READERS-1:0]                           rd_rsp;
  lst_hit_t                                           seed_rd_hit;

  logic       [        1:0][HITS-1:0][    63:0]       seed_state;
  logic       [        1:0][     1:0][HITS-1:0][63:0] word_state;
  logic       [        1:0][BINS-1:0][  IW-1:0]       head_state;
  logic       [        1:0][BINS-1:0][  IW-1:0]       remain_state;

  cnt_t       [        1:0]                           filled;
  lst_hit_t   [        1:0][HITS-1:0]                 hits;
  logic       [  CNT_W-1:0]                           fill_index;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  lst_store #(
      .CFG      (CFG),
      .SEED_LIST(1'b1),
      .READERS  (READERS)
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
  for (genvar b = 0; b < 2; b++) begin : g_buf
    // A fill in its write stage is not in the RAMs yet
    for (genvar k = 0; k < BINS; k++) begin : g_bin
      logic [2*IW-1:0] entry;

      assign entry = (u_store.stage_valid_q && (u_store.stage_q.buf_sel == 1'(b))
                      && (u_store.stage_bin == $clog2(
          BINS
      )'(k))) ? u_store.stage_new : u_store.g_buf[b].g_bank[k%2].u_table.g_flops.mem[k/2];
      assign head_state[b][k] = entry[2*IW-1:IW];
      assign remain_state[b][k] = entry[IW-1:0];
    end
    for (genvar i = 0; i < HITS; i++) begin : g_hit
      assign word_state[b][0][i] = (u_store.stage_valid_q && (u_store.stage_q.buf_sel == 1'(b))
          && (u_store.stage_bank == 1'b0) && (u_store.stage_q.id == ID_W'(i))) ? u_store.stage_word
          : u_store.g_buf[b].g_bank[0].u_ram.g_flops.mem[i];
      assign word_state[b][1][i] = (u_store.stage_valid_q && (u_store.stage_q.buf_sel == 1'(b))
          && (u_store.stage_bank == 1'b1) && (u_store.stage_q.id == ID_W'(i))) ? u_store.stage_word
          : u_store.g_buf[b].g_bank[1].u_ram.g_flops.mem[i];
      assign seed_state[b][i] = u_store.g_seed.g_buf[b].u_ram.g_flops.mem[i];
    end
  end

  lst_store_shadow #(
      .CFG(CFG)
  ) u_shadow (
      .clk        (clk),
      .rst_n      (rst_n),
      .fill_valid (fill_valid),
      .fill       (fill),
      .clear_valid(clear_valid),
      .clear_buf  (clear_buf),
      .filled     (filled),
      .hits       (hits)
  );

  lst_store_shape_check #(
      .CFG      (CFG),
      .SEED_LIST(1'b1)
  ) u_shape (
      .clk         (clk),
      .rst_n       (rst_n),
      .filled      (filled),
      .hits        (hits),
      .bitmap_state(u_store.bitmap_q),
      .hits_state  (u_store.hits_q),
      .head_state  (head_state),
      .remain_state(remain_state),
      .word_state  (word_state),
      .seed_state  (seed_state)
  );

  // WRITE STAGE
  // A fill in its write stage is the newest hit of its buffer
  lst_hit_t stage_hit;
  logic     stage_ok;

  assign stage_hit = '{
          id: u_store.stage_q.id,
          bin: u_store.stage_q.bin,
          phi: u_store.stage_q.phi,
          z: u_store.stage_q.z
      };
  assign stage_ok = !u_store.stage_valid_q
      || ((CNT_W'(u_store.stage_q.id) + 1'b1 == filled[u_store.stage_q.buf_sel])
          && (hits[u_store.stage_q.buf_sel][IW'(u_store.stage_q.id)] == stage_hit));

  a_stage :
  assert property (@(posedge clk) !rst_n || stage_ok);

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
