// Formal harness of the store's bin reads at the formal sizes, inputs free under the sequencer's rules.
module lst_store_fv
  import lst_pkg::*;
(
    input logic             clk,
    input logic             fill_valid,
    input lst_fill_t        fill,
    input logic             clear_valid,
    input logic             clear_buf,
    input logic             proc_valid,
    input logic             proc_buf,
    input logic             rd_flush,
    input logic       [1:0] rd_req_valid,
    input lst_rdreq_t [1:0] rd_req,
    input logic       [1:0] rd_rsp_ready,
    input hit_id_t          track_id,
    input logic       [1:0] track_pick
);

  localparam lst_cfg_t CFG = CFG_FORMAL;
  localparam int unsigned BINS = CFG.bin_count;
  localparam int unsigned HITS = CFG.hit_count;
  localparam int unsigned BW = $clog2(BINS);

  logic                                init_q = 1'b1;
  logic                                rst_n;
  logic       [CFG.bin_count-1:0]      bitmap;
  cnt_t                                count;
  logic       [              1:0]      rd_req_ready;
  logic       [              1:0]      rd_rsp_valid;
  lst_rdrsp_t [              1:0]      rd_rsp;
  lst_hit_t                            seed_rd_hit;
  logic       [              1:0][7:0] outstanding;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  lst_store #(
      .CFG      (CFG),
      .SEED_LIST(1'b0)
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

  lst_store_check u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .fill_valid  (fill_valid),
      .fill        (fill),
      .clear_valid (clear_valid),
      .clear_buf   (clear_buf),
      .proc_buf    (proc_buf),
      .rd_flush    (rd_flush),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req      (rd_req),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_ready(rd_rsp_ready),
      .rd_rsp      (rd_rsp),
      .track_id    (track_id),
      .track_pick  (track_pick),
      .outstanding (outstanding)
  );

  // ENVIRONMENT
  logic       [      1:0][CNT_W-1:0] filled_q;  // hits per buffer since its clear
  logic                              proc_valid_q;
  logic                              proc_buf_q;
  hit_id_t                           track_id_q;
  logic       [      1:0]            req_wait_q;  // request held from the last cycle
  lst_rdreq_t [      1:0]            req_q;
  logic                              idle;
  logic       [CNT_W-1:0]            fill_index;

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (init_q) begin
        filled_q[b] <= '0;
      end else begin
        filled_q[b] <= ((clear_valid && (clear_buf == 1'(b))) ? '0 : filled_q[b])
                     + CNT_W'(fill_valid && (fill.buf_sel == 1'(b)));
      end
    end
    proc_valid_q <= proc_valid;
    proc_buf_q   <= proc_buf;
    track_id_q   <= track_id;
    req_q        <= rd_req;
    for (int r = 0; r < 2; r++) begin
      req_wait_q[r] <= !init_q && rd_req_valid[r] && !rd_req_ready[r] && !rd_flush;
    end
  end

  assign idle       = (outstanding[0] == '0) && (outstanding[1] == '0);
  assign fill_index = (clear_valid && (clear_buf == fill.buf_sel)) ? '0 : filled_q[fill.buf_sel];

  f_track_held :
  assume property (@(posedge clk) init_q || (track_id == track_id_q));
  f_fill_id :
  assume property (@(posedge clk)
    !fill_valid || ((CNT_W'(fill.id) == fill_index) && (fill_index < CNT_W'(HITS))));
  f_fill_bin :
  assume property (@(posedge clk) !fill_valid || (32'(fill.bin) < BINS));
  f_fill_other :
  assume property (@(posedge clk) !(fill_valid && proc_valid && (fill.buf_sel == proc_buf)));
  f_clear_other :
  assume property (@(posedge clk) !(clear_valid && proc_valid && (clear_buf == proc_buf)));
  f_proc_held :
  assume property (@(posedge clk)
    init_q || idle || ((proc_valid == proc_valid_q) && (proc_buf == proc_buf_q)));

  for (genvar r = 0; r < 2; r++) begin : g_reader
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
