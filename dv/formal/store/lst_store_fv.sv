// Formal harness of the store's bin reads at the formal sizes, inputs free under the sequencer's rules.
module lst_store_fv
  import lst_pkg::*;
#(
    parameter int unsigned READERS = 3,
    parameter int unsigned PART    = 0  // see PROOF PARTS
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
    input logic       [READERS-1:0] rd_rsp_ready
);

  localparam lst_cfg_t CFG = CFG_FORMAL;
  localparam int unsigned BINS = CFG.bin_count;
  localparam int unsigned HITS = CFG.hit_count;
  localparam int unsigned BW = $clog2(BINS);
  localparam int unsigned IW = $clog2(HITS);
  localparam int unsigned DEPTH = 9;  // checker queue
  localparam int unsigned QW = $clog2(DEPTH + 1);

  logic                                               init_q = 1'b1;
  logic                                               rst_n;
  logic       [   BINS-1:0]                           bitmap;
  cnt_t                                               count;
  logic       [READERS-1:0]                           rd_req_ready;
  logic       [READERS-1:0]                           rd_rsp_valid;
  lst_rdrsp_t [READERS-1:0]                           rd_rsp;
  lst_hit_t                                           seed_rd_hit;
  logic       [READERS-1:0][  QW-1:0]                 outstanding;

  cnt_t       [        1:0]                           filled;
  lst_hit_t   [        1:0][HITS-1:0]                 hits;
  logic       [        1:0][     1:0][HITS-1:0][63:0] word_state;
  logic       [        1:0][BINS-1:0][  IW-1:0]       head_state;
  logic       [        1:0][BINS-1:0][  IW-1:0]       remain_state;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  lst_store #(
      .CFG      (CFG),
      .SEED_LIST(1'b0),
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
      .seed_rd_en  (1'b0),
      .seed_rd_idx ('0),
      .seed_rd_hit (seed_rd_hit)
  );

  // SHADOW AND BUFFER CONTENTS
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
    end
  end

  lst_store_shape_check #(
      .CFG      (CFG),
      .SEED_LIST(1'b0)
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
      .seed_state  ('0)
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

  // ORDER OF EVERY READER
  lst_store_check #(
      .CFG    (CFG),
      .READERS(READERS),
      .DEPTH  (DEPTH)
  ) u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .proc_buf    (proc_buf),
      .rd_flush    (rd_flush),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req      (rd_req),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_ready(rd_rsp_ready),
      .rd_rsp      (rd_rsp),
      .filled      (filled),
      .hits        (hits),
      .outstanding (outstanding)
  );

  // READER INVARIANTS
  for (genvar r = 0; r < READERS; r++) begin : g_reader
    lst_store_reader_inv #(
        .CFG  (CFG),
        .DEPTH(DEPTH)
    ) u_inv (
        .clk(clk),
        .rst_n(rst_n),
        .proc_buf(proc_buf),
        .flush(rd_flush),
        .filled(filled),
        .hits(hits),
        .requests(u_check.g_reader[r].queue_q),
        .queue_count(u_check.g_reader[r].count_q),
        .check_phase(u_check.g_reader[r].phase_q),
        .check_started(u_check.g_reader[r].started_q),
        .check_last_id(u_check.g_reader[r].last_id_q),
        .queue_pop(u_check.g_reader[r].pop),
        .req_mem({
          u_store.g_reader[r].u_reader.u_req_fifo.mem[3],
          u_store.g_reader[r].u_reader.u_req_fifo.mem[2],
          u_store.g_reader[r].u_reader.u_req_fifo.mem[1],
          u_store.g_reader[r].u_reader.u_req_fifo.mem[0]
        }),
        .req_rd_ptr(u_store.g_reader[r].u_reader.u_req_fifo.rd_ptr),
        .req_wr_ptr(u_store.g_reader[r].u_reader.u_req_fifo.wr_ptr),
        .req_count(u_store.g_reader[r].u_reader.u_req_fifo.count),
        .seg_mem({
          u_store.g_reader[r].u_reader.u_seg_fifo.mem[4],
          u_store.g_reader[r].u_reader.u_seg_fifo.mem[3],
          u_store.g_reader[r].u_reader.u_seg_fifo.mem[2],
          u_store.g_reader[r].u_reader.u_seg_fifo.mem[1],
          u_store.g_reader[r].u_reader.u_seg_fifo.mem[0]
        }),
        .seg_rd_ptr(u_store.g_reader[r].u_reader.u_seg_fifo.rd_ptr),
        .seg_wr_ptr(u_store.g_reader[r].u_reader.u_seg_fifo.wr_ptr),
        .seg_count(u_store.g_reader[r].u_reader.u_seg_fifo.count),
        .phase(u_store.g_reader[r].u_reader.phase_q),
        .dispatch(u_store.g_reader[r].u_reader.dispatch),
        .need(u_store.g_reader[r].u_reader.need),
        .chain_mem({
          u_store.g_reader[r].u_reader.g_chain[1].u_chain_fifo.mem[2],
          u_store.g_reader[r].u_reader.g_chain[1].u_chain_fifo.mem[1],
          u_store.g_reader[r].u_reader.g_chain[1].u_chain_fifo.mem[0],
          u_store.g_reader[r].u_reader.g_chain[0].u_chain_fifo.mem[2],
          u_store.g_reader[r].u_reader.g_chain[0].u_chain_fifo.mem[1],
          u_store.g_reader[r].u_reader.g_chain[0].u_chain_fifo.mem[0]
        }),
        .chain_rd_ptr({
          u_store.g_reader[r].u_reader.g_chain[1].u_chain_fifo.rd_ptr,
          u_store.g_reader[r].u_reader.g_chain[0].u_chain_fifo.rd_ptr
        }),
        .chain_wr_ptr({
          u_store.g_reader[r].u_reader.g_chain[1].u_chain_fifo.wr_ptr,
          u_store.g_reader[r].u_reader.g_chain[0].u_chain_fifo.wr_ptr
        }),
        .chain_count({
          u_store.g_reader[r].u_reader.g_chain[1].u_chain_fifo.count,
          u_store.g_reader[r].u_reader.g_chain[0].u_chain_fifo.count
        }),
        .lookup_wait(u_store.g_reader[r].u_reader.lookup_wait_q),
        .lookup_buf(u_store.lookup_buf_q),
        .lookup_entry({
          u_store.g_reader[r].u_reader.lookup_head[1],
          u_store.g_reader[r].u_reader.lookup_remain[1],
          u_store.g_reader[r].u_reader.lookup_head[0],
          u_store.g_reader[r].u_reader.lookup_remain[0]
        }),
        .started({
          u_store.g_reader[r].u_reader.g_chain[1].started_q,
          u_store.g_reader[r].u_reader.g_chain[0].started_q
        }),
        .pointer({
          u_store.g_reader[r].u_reader.g_chain[1].pointer_q,
          u_store.g_reader[r].u_reader.g_chain[0].pointer_q
        }),
        .remain({
          u_store.g_reader[r].u_reader.g_chain[1].remain_q,
          u_store.g_reader[r].u_reader.g_chain[0].remain_q
        }),
        .data_mem({
          u_store.g_reader[r].u_reader.g_chain[1].u_data_fifo.mem[3],
          u_store.g_reader[r].u_reader.g_chain[1].u_data_fifo.mem[2],
          u_store.g_reader[r].u_reader.g_chain[1].u_data_fifo.mem[1],
          u_store.g_reader[r].u_reader.g_chain[1].u_data_fifo.mem[0],
          u_store.g_reader[r].u_reader.g_chain[0].u_data_fifo.mem[3],
          u_store.g_reader[r].u_reader.g_chain[0].u_data_fifo.mem[2],
          u_store.g_reader[r].u_reader.g_chain[0].u_data_fifo.mem[1],
          u_store.g_reader[r].u_reader.g_chain[0].u_data_fifo.mem[0]
        }),
        .data_rd_ptr({
          u_store.g_reader[r].u_reader.g_chain[1].u_data_fifo.rd_ptr,
          u_store.g_reader[r].u_reader.g_chain[0].u_data_fifo.rd_ptr
        }),
        .data_wr_ptr({
          u_store.g_reader[r].u_reader.g_chain[1].u_data_fifo.wr_ptr,
          u_store.g_reader[r].u_reader.g_chain[0].u_data_fifo.wr_ptr
        }),
        .data_count({
          u_store.g_reader[r].u_reader.g_chain[1].u_data_fifo.count,
          u_store.g_reader[r].u_reader.g_chain[0].u_data_fifo.count
        }),
        .grant(u_store.reader_grant[r]),
        .fresh(u_store.fresh[r]),
        .read_hit(u_store.read_hit),
        .read_next(u_store.read_next),
        .read_end(u_store.read_last_q),
        .read_buf(u_store.read_buf_q)
    );
  end

  // ENVIRONMENT
  logic                     proc_valid_q;
  logic                     proc_buf_q;
  logic       [READERS-1:0] req_wait_q;  // request held from the last cycle
  lst_rdreq_t [READERS-1:0] req_q;
  logic                     idle;
  logic       [  CNT_W-1:0] fill_index;

  always_ff @(posedge clk) begin
    proc_valid_q <= proc_valid;
    proc_buf_q   <= proc_buf;
    req_q        <= rd_req;
    for (int r = 0; r < READERS; r++) begin
      req_wait_q[r] <= !init_q && rd_req_valid[r] && !rd_req_ready[r] && !rd_flush;
    end
  end

  assign idle       = (outstanding == '0);
  assign fill_index = (clear_valid && (clear_buf == fill.buf_sel)) ? '0 : filled[fill.buf_sel];

  // Requests are outstanding only while the processing buffer is held
  logic proc_ok;

  assign proc_ok = init_q || idle || proc_valid_q;

  a_proc_held :
  assert property (@(posedge clk) proc_ok);

  // PROOF PARTS
  // With PART 0 one induction step checks every property, which bitwuzla
  // did not finish within 45 minutes. The proof is therefore split: PART 1
  // proves the shadow, the buffer contents and the held processing buffer,
  // PART 2 + 3r the order check and request queues of reader r, and
  // PART 3 + 3r + p the chains of reader r in bank p. Each part assumes
  // every other part one cycle earlier, so the parts together make the same
  // 1-induction.
  localparam int unsigned PARTS = 1 + 3 * READERS;

  logic [PARTS-1:0] part_ok;
  logic [PARTS-1:0] part_ok_q;

  assign part_ok[0] = u_shadow.ok && u_shape.ok && stage_ok && proc_ok;

  for (genvar r = 0; r < READERS; r++) begin : g_part_ok
    assign part_ok[1+3*r] = u_check.reader_ok[r] && g_reader[r].u_inv.base_ok;
    assign part_ok[2+3*r] = g_reader[r].u_inv.bank_ok[0];
    assign part_ok[3+3*r] = g_reader[r].u_inv.bank_ok[1];
  end

  always_ff @(posedge clk) begin
    part_ok_q <= init_q ? '1 : part_ok;
  end

  if (PART != 0) begin : g_part
    for (genvar i = 0; i < PARTS; i++) begin : g_other
      if (i != PART - 1) begin : g_assume
        always_comb begin
          f_part : assume (part_ok_q[i]);
        end
      end
    end
  end

  f_fill_id :
  assume property (@(posedge clk)
    !fill_valid || ((CNT_W'(fill.id) == fill_index) && (fill_index < CNT_W'(HITS))));
  f_fill_bin :
  assume property (@(posedge clk) !fill_valid || (32'(fill.bin) < BINS));
  f_fill_other :
  assume property (@(posedge clk) !(fill_valid && proc_valid && (fill.buf_sel == proc_buf)));
  // The write stage of a fill, one cycle after it, stays off the processing buffer too
  f_stage_other :
  assume property (@(posedge clk)
    !(u_store.stage_valid_q && proc_valid && (u_store.stage_q.buf_sel == proc_buf)));
  f_clear_other :
  assume property (@(posedge clk) !(clear_valid && proc_valid && (clear_buf == proc_buf)));
  f_proc_held :
  assume property (@(posedge clk)
    init_q || idle || ((proc_valid == proc_valid_q) && (proc_buf == proc_buf_q)));

  for (genvar r = 0; r < READERS; r++) begin : g_env
    f_req_proc :
    assume property (@(posedge clk) !rd_req_valid[r] || proc_valid);
    f_req_named :
    assume property (@(posedge clk)
      !rd_req_valid[r] || ((rd_req[r].rd_k || rd_req[r].rd_km1) && (32'(rd_req[r].bin) < BINS)));
    f_req_k :
    assume property (@(posedge clk)
      !(rd_req_valid[r] && rd_req[r].rd_k) || bitmap[rd_req[r].bin[BW-1:0]]);
    f_req_km1 :
    assume property (@(posedge clk)
      !(rd_req_valid[r] && rd_req[r].rd_km1)
      || ((rd_req[r].bin != '0) && bitmap[rd_req[r].bin[BW-1:0] - 1'b1]));
    f_req_stable :
    assume property (@(posedge clk)
      !req_wait_q[r] || rd_flush || (rd_req_valid[r] && (rd_req[r] == req_q[r])));
  end

endmodule
