// Behavioral bin reader of one store, with random latency and stalls.
module tb_store_reader
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG   = CFG_DEFAULT,
    parameter int       QUEUE = 8,            // requests held at once
    parameter bit       PAIR  = 1'b0,         // projection reader, one hit per bank a response
    parameter type      rsp_t = lst_rdrsp_t   // lst_rdpair_t for PAIR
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
    input int       rsp_stall,                   // percent of cycles, per bank when PAIR

    input  logic        req_valid,
    output logic        req_ready,
    input  lst_rdreq_t  req,
    output logic        rsp_valid,
    input  logic        rsp_ready,
    output rsp_t        rsp,

    output int errors,
    output int requests,
    output int served                            // hits taken
);

  // Separate queues side by side, because Verilator names an unpacked struct
  // after the first instance and clashes across parameter sets
  lst_rdrsp_t pending    [$];
  longint     pending_due[$];
  lst_hit_t   bank_even  [$];
  lst_hit_t   bank_odd   [$];
  int         read_even  [$];                    // hits left per read and bank
  int         read_odd   [$];
  longint     read_due   [$];
  lst_rdpair_t pair;
  int          queued;
  longint      cycle;
  longint      last_due;

  function automatic bit occupied(input int bin);
    for (int i = 0; i < hit_total; i++) begin
      if (int'(hits[i].bin) == bin) return 1'b1;
    end
    return 1'b0;
  endfunction

  // LANE READ
  // Hits of bin K-1 then bin K, newest first within a bin
  task automatic accept_lane(input int bin_list[$], input longint due);
    lst_rdrsp_t items[$];
    foreach (bin_list[b]) begin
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
    foreach (items[i]) begin
      pending.push_back(items[i]);
      pending_due.push_back(due);
    end
  endtask

  // PROJECTION READ
  // Each bank chases its own bin, newest first
  task automatic accept_pair(input int bin_list[$], input longint due);
    int even = 0;
    int odd = 0;
    foreach (bin_list[b]) begin
      for (int i = hit_total - 1; i >= 0; i--) begin
        if (int'(hits[i].bin) == bin_list[b]) begin
          if (bin_list[b] % 2 == 0) begin
            bank_even.push_back(hits[i]);
            even++;
          end else begin
            bank_odd.push_back(hits[i]);
            odd++;
          end
        end
      end
    end
    if (even + odd == 0) begin
      // A zero hit on the even bank keeps the read framed
      lst_hit_t blank;
      blank = '0;
      bank_even.push_back(blank);
      even = 1;
    end
    read_even.push_back(even);
    read_odd.push_back(odd);
    read_due.push_back(due);
  endtask

  task automatic accept(input lst_rdreq_t r);
    longint due;
    int     bin_list[$];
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
    end
    due = cycle + longint'($urandom_range(latency_max, latency_min));
    if (due < last_due) due = last_due;
    last_due = due;
    if (PAIR) accept_pair(bin_list, due);
    else accept_lane(bin_list, due);
    queued++;
    requests++;
  endtask

  // Next response of the front read, or none when both banks stall
  task automatic form_pair(output bit formed, output lst_rdpair_t next);
    next   = '0;
    formed = 1'b0;
    if (read_due.size() == 0 || read_due[0] > cycle) return;
    if (read_even[0] != 0 && $urandom_range(99) >= rsp_stall) begin
      next.valid[0] = 1'b1;
      next.hit[0]   = bank_even.pop_front();
      read_even[0]--;
    end
    if (read_odd[0] != 0 && $urandom_range(99) >= rsp_stall) begin
      next.valid[1] = 1'b1;
      next.hit[1]   = bank_odd.pop_front();
      read_odd[0]--;
    end
    if (next.valid == 2'b00) return;
    formed = 1'b1;
    if (read_even[0] == 0 && read_odd[0] == 0) begin
      next.last = 1'b1;
      void'(read_even.pop_front());
      void'(read_odd.pop_front());
      void'(read_due.pop_front());
    end
  endtask

  task automatic clear();
    pending.delete();
    pending_due.delete();
    bank_even.delete();
    bank_odd.delete();
    read_even.delete();
    read_odd.delete();
    read_due.delete();
    queued = 0;
  endtask

  // A lane reader in the one-hit format gets hit 0 only
  if ($bits(rsp_t) == $bits(lst_rdpair_t)) begin : g_pair
    assign rsp = pair;
  end else begin : g_single
    assign rsp = '{hit: pair.hit[0], last: pair.last};
  end

  initial begin
    if (PAIR && $bits(rsp_t) != $bits(lst_rdpair_t)) begin
      $fatal(1, "store model: a projection reader needs the lst_rdpair_t response");
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear();
      cycle    = 0;
      last_due = 0;
      errors   = 0;
      requests = 0;
      served   = 0;
      req_ready <= 1'b0;
      rsp_valid <= 1'b0;
      pair      <= '0;
    end else begin
      cycle = cycle + 1;
      if (flush) begin
        clear();
        rsp_valid <= 1'b0;
        req_ready <= 1'b0;
      end else begin
        // Response taken
        if (rsp_valid && rsp_ready) begin
          if (pair.last) queued--;
          if (!PAIR) begin
            void'(pending.pop_front());
            void'(pending_due.pop_front());
          end
          served += int'(pair.valid[0]) + int'(pair.valid[1]);
        end
        if (req_valid && req_ready) accept(req);

        // Next response
        if (rsp_valid && !rsp_ready) begin
          rsp_valid <= 1'b1;
        end else if (PAIR) begin
          bit          formed;
          lst_rdpair_t next;
          form_pair(formed, next);
          rsp_valid <= formed;
          if (formed) pair <= next;
        end else if (pending.size() != 0 && pending_due[0] <= cycle && $urandom_range(
                99
            ) >= rsp_stall) begin
          rsp_valid       <= 1'b1;
          pair.valid      <= 2'b01;
          pair.hit[0]     <= pending[0].hit;
          pair.hit[1]     <= '0;
          pair.last       <= pending[0].last;
        end else begin
          rsp_valid <= 1'b0;
        end
        req_ready <= (queued < QUEUE) && ($urandom_range(99) >= req_stall);
      end
    end
  end

endmodule
