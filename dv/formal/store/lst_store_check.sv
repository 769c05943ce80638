// Bin reads of every reader against the hits of each request, in lane order or per bank for pair readers.
module lst_store_check
  import lst_pkg::*;
#(
    parameter  lst_cfg_t    CFG     = CFG_FORMAL,
    parameter  int unsigned READERS = 2,
    parameter  int unsigned LANES   = READERS,                // leading readers that are lanes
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
    lst_rdreq_t [DEPTH-1:0]         queue_q;  // accepted requests without their last hit
    logic       [   QW-1:0]         count_q;
    // progress on the head request per bank, for the reader invariants
    logic       [      1:0]         bank_started;  // a hit of the bank's bin has been returned
    logic       [      1:0][IW-1:0] bank_last_id;
    logic       [      1:0]         bank_done;  // the bank's bin is complete

    logic                           req_take;
    logic                           rsp_take;
    logic                           pop;
    lst_rdreq_t                     head;
    logic                           response_ok;
    logic                           room_ok;

    assign req_take = rd_req_valid[r] && rd_req_ready[r] && !rd_flush;
    assign rsp_take = rd_rsp_valid[r] && rd_rsp_ready[r];
    assign pop      = rsp_take && rd_rsp[r].last;
    assign head     = queue_q[0];

    // REQUEST QUEUE
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_q <= '0;
        count_q <= '0;
      end else if (rd_flush) begin
        count_q <= '0;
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
      end
    end

    assign outstanding[r] = count_q;

    if (r < LANES) begin : g_lane
      logic                phase_q;  // bin K of a two-bin request is being returned
      logic                started_q;  // a hit of the current bin has been returned
      logic       [IW-1:0] last_id_q;
      logic                two_bins;
      bin_index_t          bin;  // the bin being returned
      logic                expect_found;
      logic       [IW-1:0] expect_id;
      logic                expect_oldest;
      logic                expect_last;
      lst_hit_t            expect_hit;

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

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phase_q   <= 1'b0;
          started_q <= 1'b0;
          last_id_q <= '0;
        end else if (rd_flush) begin
          phase_q   <= 1'b0;
          started_q <= 1'b0;
        end else if (rsp_take) begin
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

      for (genvar p = 0; p < 2; p++) begin : g_view
        assign bank_started[p] = started_q && (bin[0] == 1'(p));
        assign bank_last_id[p] = last_id_q;
        assign bank_done[p]    = phase_q && (bin[0] != 1'(p));
      end

      assign response_ok = !rd_rsp_valid[r] || ((count_q != '0) && expect_found
          && (rd_rsp[r].valid == 2'b01) && (rd_rsp[r].hit[0] == expect_hit)
          && (rd_rsp[r].last == expect_last));
    end else begin : g_pair
      // Each bank returns its bin of the request newest first, so every hit
      // of the request comes back exactly once.
      logic       [1:0]         started_q;
      logic       [1:0][IW-1:0] last_id_q;
      logic       [1:0]         done_q;
      logic       [1:0]         reads;  // banks the head request reads
      logic       [1:0]         expect_found;
      logic       [1:0][IW-1:0] expect_id;
      logic       [1:0]         expect_oldest;
      logic       [1:0]         hit_ok;
      logic       [1:0]         ends;  // banks whose bin ends with this response
      logic                     expect_last;
      bin_index_t               head_bin;

      assign head_bin = bin_index_t'(head.bin);

      for (genvar p = 0; p < 2; p++) begin : g_bank
        bin_index_t bin;

        assign bin = (head_bin[0] == 1'(p)) ? head_bin : head_bin - 1'b1;
        assign reads[p] = (head.rd_k && (head_bin[0] == 1'(p)))
            || (head.rd_km1 && (head_bin[0] != 1'(p)));

        always_comb begin
          expect_found[p]  = 1'b0;
          expect_id[p]     = '0;
          expect_oldest[p] = 1'b1;
          for (int i = 0; i < HITS; i++) begin
            if ((CNT_W'(i) < filled[proc_buf]) && (bin_index_t'(hits[proc_buf][i].bin) == bin)
                && (!started_q[p] || (IW'(i) < last_id_q[p]))) begin
              expect_found[p] = 1'b1;
              expect_id[p]    = IW'(i);
            end
          end
          for (int i = 0; i < HITS; i++) begin
            if ((CNT_W'(i) < filled[proc_buf]) && (bin_index_t'(hits[proc_buf][i].bin) == bin)
                && (IW'(i) < expect_id[p])) begin
              expect_oldest[p] = 1'b0;
            end
          end
        end

        assign hit_ok[p] = !rd_rsp[r].valid[p] || (reads[p] && !done_q[p] && expect_found[p]
            && (rd_rsp[r].hit[p] == hits[proc_buf][expect_id[p]]));
        assign ends[p] = rd_rsp[r].valid[p] && expect_oldest[p];

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            started_q[p] <= 1'b0;
            last_id_q[p] <= '0;
            done_q[p]    <= 1'b0;
          end else if (rd_flush || pop) begin
            started_q[p] <= 1'b0;
            done_q[p]    <= 1'b0;
          end else if (rsp_take && rd_rsp[r].valid[p]) begin
            started_q[p] <= !expect_oldest[p];
            done_q[p]    <= expect_oldest[p];
            last_id_q[p] <= rd_rsp[r].hit[p].id[IW-1:0];
          end
        end
      end

      assign expect_last = ((done_q | ends) & reads) == reads;
      assign bank_started = started_q;
      assign bank_last_id = last_id_q;
      assign bank_done = done_q;

      assign response_ok = !rd_rsp_valid[r] || ((count_q != '0) && (rd_rsp[r].valid != '0)
          && (&hit_ok) && (rd_rsp[r].last == expect_last));
    end

    // PROPERTIES
    assign room_ok = !req_take || (count_q < QW'(DEPTH)) || pop;
    assign reader_ok[r] = response_ok && room_ok;

    p_response :
    assert property (@(posedge clk) !rst_n || response_ok);
    p_queue_room :
    assert property (@(posedge clk) !rst_n || room_ok);
  end

  assign ok = &reader_ok;

endmodule
