// Bin reads of every reader against the documented order of each request.
module lst_store_check
  import lst_pkg::*;
#(
    parameter  lst_cfg_t    CFG     = CFG_FORMAL,
    parameter  int unsigned READERS = 2,
    parameter  int unsigned DEPTH   = 8,                      // outstanding requests per reader
    localparam int unsigned HITS    = CFG.hit_count,
    localparam int unsigned BW      = $clog2(CFG.bin_count),
    localparam int unsigned IW      = $clog2(HITS),
    localparam int unsigned QW      = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // store ports
    input logic                      proc_buf,
    input logic                      rd_flush,
    input logic        [READERS-1:0] rd_req_valid,
    input logic        [READERS-1:0] rd_req_ready,
    input lst_rdreq_t  [READERS-1:0] rd_req,
    input logic        [READERS-1:0] rd_rsp_valid,
    input logic        [READERS-1:0] rd_rsp_ready,
    input lst_rdpair_t [READERS-1:0] rd_rsp,

    // shadow of every fill and clear
    input cnt_t     [1:0]           filled,
    input lst_hit_t [1:0][HITS-1:0] hits,

    output logic [READERS-1:0][QW-1:0] outstanding
);

  typedef logic [BW-1:0] bin_index_t;

  logic [READERS-1:0] reader_ok;
  logic               ok;  // every property, for proofs that assume this check

  for (genvar r = 0; r < READERS; r++) begin : g_reader
    lst_rdreq_t [DEPTH-1:0] queue_q;  // accepted requests without their last hit
    logic       [   QW-1:0] count_q;
    logic                   phase_q;  // bin K of a two-bin request is being returned
    logic                   started_q;  // a hit of the current bin has been returned
    logic       [   IW-1:0] last_id_q;

    logic                   req_take;
    logic                   rsp_take;
    logic                   pop;
    lst_rdreq_t             head;
    logic                   two_bins;
    bin_index_t             bin;  // the bin being returned
    logic                   expect_found;
    logic       [   IW-1:0] expect_id;
    logic                   expect_oldest;
    logic                   expect_last;
    lst_hit_t               expect_hit;

    assign req_take = rd_req_valid[r] && rd_req_ready[r] && !rd_flush;
    assign rsp_take = rd_rsp_valid[r] && rd_rsp_ready[r];
    assign pop      = rsp_take && rd_rsp[r].last;
    assign head     = queue_q[0];
    assign two_bins = head.rd_k && head.rd_km1;
    assign bin      = bin_index_t'(head.bin) - bin_index_t'(head.rd_km1 && !phase_q);

    // EXPECTED HIT
    // The newest hit of the bin first, then each next older one.
    always_comb begin
      expect_found  = 1'b0;
      expect_id     = '0;
      expect_oldest = 1'b1;
      for (int i = 0; i < HITS; i++) begin
        if ((CNT_W'(i) < filled[proc_buf]) && (bin_index_t'(hits[proc_buf][i].bin) == bin)
            && (!started_q || (IW'(i) < last_id_q))) begin
          expect_found = 1'b1;
          expect_id    = IW'(i);
        end
      end
      for (int i = 0; i < HITS; i++) begin
        if ((CNT_W'(i) < filled[proc_buf]) && (bin_index_t'(hits[proc_buf][i].bin) == bin)
            && (IW'(i) < expect_id)) begin
          expect_oldest = 1'b0;
        end
      end
    end

    assign expect_hit  = hits[proc_buf][expect_id];
    assign expect_last = expect_oldest && (phase_q || !two_bins);

    // REQUEST QUEUE AND PROGRESS
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_q   <= '0;
        count_q   <= '0;
        phase_q   <= 1'b0;
        started_q <= 1'b0;
        last_id_q <= '0;
      end else if (rd_flush) begin
        count_q   <= '0;
        phase_q   <= 1'b0;
        started_q <= 1'b0;
      end else begin
        for (int j = 0; j < DEPTH; j++) begin
          if (pop && (j + 1 < DEPTH)) begin
            queue_q[j] <= queue_q[j+1];
          end
          if (req_take && (QW'(j) == count_q - QW'(pop))) begin
            queue_q[j] <= rd_req[r];
          end
        end
        count_q <= count_q + QW'(req_take) - QW'(pop);

        if (rsp_take) begin
          if (rd_rsp[r].last) begin
            phase_q   <= 1'b0;
            started_q <= 1'b0;
          end else if (expect_oldest) begin
            phase_q   <= 1'b1;
            started_q <= 1'b0;
          end else begin
            started_q <= 1'b1;
            last_id_q <= rd_rsp[r].hit[0].id[IW-1:0];
          end
        end
      end
    end

    assign outstanding[r] = count_q;

    // PROPERTIES
    logic response_ok;
    logic room_ok;

    assign response_ok = !rd_rsp_valid[r] || ((count_q != '0) && expect_found
        && (rd_rsp[r].valid == 2'b01) && (rd_rsp[r].hit[0] == expect_hit)
        && (rd_rsp[r].last == expect_last));
    assign room_ok = !req_take || (count_q < QW'(DEPTH)) || pop;
    assign reader_ok[r] = response_ok && room_ok;

    p_response :
    assert property (@(posedge clk) !rst_n || response_ok);
    p_queue_room :
    assert property (@(posedge clk) !rst_n || room_ok);
  end

  assign ok = &reader_ok;

endmodule
