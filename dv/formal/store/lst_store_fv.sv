// Formal harness of the store's bin reads at the formal sizes, inputs free under the sequencer's rules.
module lst_store_fv
  import lst_pkg::*;
#(
    parameter int unsigned READERS      = 3,
    parameter int unsigned COPIES       = 2,
    parameter int unsigned LANE_READERS = 2,  // reader 2 takes two-hit responses
    parameter int unsigned PART         = 0   // see PROOF PARTS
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
  localparam int unsigned QUEUE = 9;  // checker queue
  localparam int unsigned QUEUE_W = $clog2(QUEUE + 1);

  logic                                init_q = 1'b1;
  logic                                rst_n;
  logic        [   BINS-1:0]           bitmap;
  cnt_t                                count;
  logic        [READERS-1:0]           rd_req_ready;
  logic        [READERS-1:0]           rd_rsp_valid;
  lst_rdpair_t [READERS-1:0]           rd_rsp;
  lst_hit_t                            seed_rd_hit;
  logic        [READERS-1:0][  QUEUE_W-1:0] outstanding;
  cnt_t        [        1:0]           filled;
  lst_hit_t    [        1:0][HITS-1:0] hits;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  lst_store #(
      .CFG         (CFG),
      .SEED_LIST   (1'b0),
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
      .seed_rd_en  (1'b0),
      .seed_rd_idx ('0),
      .seed_rd_hit (seed_rd_hit)
  );

  // SHADOW AND BUFFER CONTENTS
  // The store's contents, its write stage and the shadow are checked in the
  // view bound into the store
  assign filled = u_store.u_view.filled;
  assign hits   = u_store.u_view.hits;

  // ORDER OF EVERY READER
  lst_store_check #(
      .CFG    (CFG),
      .READERS(READERS),
      .LANES  (LANE_READERS),
      .DEPTH  (QUEUE)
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
  `include "lst_store_reader_taps.svh"

  // TURNS
  // A reader that keeps asking gets a lookup port and each bank of its copy
  // before it has waited as many cycles as the copy has readers. A bank
  // grant is its arbiter's grant and a lookup grant includes it, so the
  // bound follows from the arbiter's own bound, which the checker bound into
  // lst_rr_arb makes inductive. Two steps of induction tie the two waits.
  function automatic int unsigned copy_share(input int unsigned reader);
    int unsigned share = 0;
    for (int unsigned r = 0; r < READERS; r++) begin
      if (reader_copy(COPIES, LANE_READERS, r) == reader_copy(COPIES, LANE_READERS, reader)) begin
        share++;
      end
    end
    return share;
  endfunction

  for (genvar r = 0; r < READERS; r++) begin : g_turn
    localparam int unsigned SHARE = copy_share(r);

    logic [2:0]      want;  // lookup, bank 0, bank 1
    logic [2:0]      served;
    logic [2:0][3:0] wait_q;
    logic [2:0]      turn_ok;

    assign want   = {u_store.reader_req[r], u_store.lookup_need[r] != '0};
    assign served = {u_store.reader_grant[r], u_store.lookup_grant[r]};

    always_ff @(posedge clk) begin
      for (int a = 0; a < 3; a++) begin
        wait_q[a] <= (!init_q && want[a] && !served[a]) ? wait_q[a] + 1'b1 : '0;
      end
    end

    for (genvar a = 0; a < 3; a++) begin : g_port
      assign turn_ok[a] = (wait_q[a] < 4'(SHARE))
          && (!want[a] || served[a] || (wait_q[a] + 4'd1 < 4'(SHARE)));
    end

    p_turn :
    assert property (@(posedge clk) init_q || (&turn_ok));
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
  // 1-induction. The turn bounds need no other property and are proved with
  // PART 0 and every other assertion removed.
  localparam int unsigned PARTS = 1 + 3 * READERS;

  logic [PARTS-1:0] part_ok;
  logic [PARTS-1:0] part_ok_q;

  assign part_ok[0] = u_store.u_view.ok && proc_ok;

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
