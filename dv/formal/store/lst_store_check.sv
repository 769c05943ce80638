// Exactly-once check of the store's bin reads for one tracked hit id.
module lst_store_check
  import lst_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // store ports
    input logic             fill_valid,
    input lst_fill_t        fill,
    input logic             clear_valid,
    input logic             clear_buf,
    input logic             proc_buf,
    input logic             rd_flush,
    input logic       [1:0] rd_req_valid,
    input logic       [1:0] rd_req_ready,
    input lst_rdreq_t [1:0] rd_req,
    input logic       [1:0] rd_rsp_valid,
    input logic       [1:0] rd_rsp_ready,
    input lst_rdrsp_t [1:0] rd_rsp,

    // the hit id followed, held for the whole run
    input hit_id_t       track_id,
    // start following the request accepted in this cycle
    input logic    [1:0] track_pick,

    output logic [1:0][7:0] outstanding
);

  localparam int unsigned READERS = 2;

  // TRACKED HIT PER BUFFER
  logic     [1:0] held_q;  // the tracked id was filled since the last clear
  lst_hit_t [1:0] held_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q     <= '0;
      held_hit_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (clear_valid && (clear_buf == 1'(b))) begin
          held_q[b] <= 1'b0;
        end
        if (fill_valid && (fill.buf_sel == 1'(b)) && (fill.id == track_id)) begin
          held_q[b]         <= 1'b1;
          held_hit_q[b].id  <= fill.id;
          held_hit_q[b].bin <= fill.bin;
          held_hit_q[b].phi <= fill.phi;
          held_hit_q[b].z   <= fill.z;
        end
      end
    end
  end

  function automatic logic names_bin(input lst_rdreq_t request, input bin_t bin);
    return (request.rd_k && (request.bin == bin)) || (request.rd_km1 && (request.bin - 1'b1 == bin));
  endfunction

  // TRACKED REQUEST PER READER
  for (genvar r = 0; r < READERS; r++) begin : g_reader
    logic             req_take;
    logic             rsp_take;
    logic             rsp_done;
    logic             start;
    logic             in_window;  // this response belongs to the tracked request
    logic             id_match;
    logic       [1:0] seen_now;
    logic             bin_named;

    logic       [7:0] outstanding_q;
    logic             tracked_q;
    logic       [7:0] ahead_q;  // requests in front of the tracked one
    logic             expect_q;
    logic       [1:0] seen_q;
    logic             buf_q;
    lst_rdreq_t       request_q;

    assign req_take       = rd_req_valid[r] && rd_req_ready[r] && !rd_flush;
    assign rsp_take       = rd_rsp_valid[r] && rd_rsp_ready[r];
    assign rsp_done       = rsp_take && rd_rsp[r].last;
    assign start          = req_take && track_pick[r] && !tracked_q;
    assign in_window      = tracked_q && (ahead_q == '0);
    assign id_match       = rsp_take && (rd_rsp[r].hit.id == track_id);
    assign seen_now       = seen_q + 2'(in_window && id_match && (seen_q != 2'd3));
    assign bin_named      = names_bin(request_q, rd_rsp[r].hit.bin);

    assign outstanding[r] = outstanding_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        outstanding_q <= '0;
        tracked_q     <= 1'b0;
        ahead_q       <= '0;
        expect_q      <= 1'b0;
        seen_q        <= '0;
        buf_q         <= 1'b0;
        request_q     <= '0;
      end else if (rd_flush) begin
        outstanding_q <= '0;
        tracked_q     <= 1'b0;
        seen_q        <= '0;
      end else begin
        outstanding_q <= outstanding_q + 8'(req_take) - 8'(rsp_done);

        if (start) begin
          tracked_q <= 1'b1;
          ahead_q   <= outstanding_q - 8'(rsp_done);
          expect_q  <= held_q[proc_buf] && names_bin(rd_req[r], held_hit_q[proc_buf].bin);
          seen_q    <= '0;
          buf_q     <= proc_buf;
          request_q <= rd_req[r];
        end else if (tracked_q && rsp_done && (ahead_q != '0)) begin
          ahead_q <= ahead_q - 1'b1;
        end else if (in_window && rsp_done) begin
          tracked_q <= 1'b0;
        end

        if (in_window) begin
          seen_q <= seen_now;
        end
      end
    end

    // PROPERTIES
    p_exactly_once :
    assert property (@(posedge clk)
      !rst_n || !(in_window && rsp_done) || (seen_now == 2'(expect_q)));
    p_hit_data :
    assert property (@(posedge clk)
      !rst_n || !(in_window && id_match) || (held_q[buf_q] && (rd_rsp[r].hit == held_hit_q[buf_q])));
    p_bin_named :
    assert property (@(posedge clk) !rst_n || !(in_window && rsp_take) || bin_named);
    p_no_stray_response :
    assert property (@(posedge clk) !rst_n || !rd_rsp_valid[r] || (outstanding_q != '0));
  end

endmodule
