// Behavioral bin reader of one store, with random latency and stalls.
module tb_store_reader
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG   = CFG_DEFAULT,
    parameter int       QUEUE = 8             // requests held at once
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // layer content in id order, and the knobs
    input lst_hit_t hits       [CFG.hit_count],
    input int       hit_total,
    input int       latency_min,
    input int       latency_max,
    input int       req_stall,                   // percent of cycles
    input int       rsp_stall,

    input  logic       req_valid,
    output logic       req_ready,
    input  lst_rdreq_t req,
    output logic       rsp_valid,
    input  logic       rsp_ready,
    output lst_rdrsp_t rsp,

    output int errors,
    output int requests,
    output int served
);

  // Two queues side by side, because Verilator names an unpacked struct
  // after the first instance and clashes across parameter sets
  lst_rdrsp_t pending    [$];
  longint     pending_due[$];
  int     queued;
  longint cycle;
  longint last_due;

  function automatic bit occupied(input int bin);
    for (int i = 0; i < hit_total; i++) begin
      if (int'(hits[i].bin) == bin) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Hits of bin K-1 then bin K, newest first within a bin
  task automatic accept(input lst_rdreq_t r);
    lst_rdrsp_t items   [$];
    longint     due;
    int         bin_list[$];
    if (r.rd_km1) bin_list.push_back(int'(r.bin) - 1);
    if (r.rd_k) bin_list.push_back(int'(r.bin));
    if (bin_list.size() == 0) begin
      errors++;
      $display("store model: request of bin %0d names no bin", r.bin);
    end
    foreach (bin_list[b]) begin
      if (bin_list[b] < 0 || bin_list[b] >= int'(CFG.bin_count) || !occupied(bin_list[b])) begin
        errors++;
        $display("store model: request names empty bin %0d", bin_list[b]);
      end
      for (int i = hit_total - 1; i >= 0; i--) begin
        if (int'(hits[i].bin) == bin_list[b]) begin
          lst_rdrsp_t item;
          item.hit  = hits[i];
          item.last = 1'b0;
          items.push_back(item);
        end
      end
    end
    if (items.size() == 0) begin
      // Keep the stream framed so that a bad request cannot hang the bench
      lst_rdrsp_t item;
      item = '0;
      items.push_back(item);
    end
    items[items.size()-1].last = 1'b1;
    due = cycle + longint'($urandom_range(latency_max, latency_min));
    if (due < last_due) due = last_due;
    last_due = due;
    foreach (items[i]) begin
      pending.push_back(items[i]);
      pending_due.push_back(due);
    end
    queued++;
    requests++;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
      pending_due.delete();
      queued   = 0;
      cycle    = 0;
      last_due = 0;
      errors   = 0;
      requests = 0;
      served   = 0;
      req_ready <= 1'b0;
      rsp_valid <= 1'b0;
      rsp       <= '0;
    end else begin
      cycle = cycle + 1;
      if (flush) begin
        pending.delete();
        pending_due.delete();
        queued = 0;
        rsp_valid <= 1'b0;
        req_ready <= 1'b0;
      end else begin
        if (rsp_valid && rsp_ready) begin
          if (pending[0].last) queued--;
          void'(pending.pop_front());
          void'(pending_due.pop_front());
          served++;
        end
        if (req_valid && req_ready) accept(req);

        if (rsp_valid && !rsp_ready) begin
          rsp_valid <= 1'b1;
        end else if (pending.size() != 0 && pending_due[0] <= cycle && $urandom_range(
                99
            ) >= rsp_stall) begin
          rsp_valid <= 1'b1;
          rsp       <= pending[0];
        end else begin
          rsp_valid <= 1'b0;
        end
        req_ready <= (queued < QUEUE) && ($urandom_range(99) >= req_stall);
      end
    end
  end

endmodule
