// Budget figures of a top-level run, printed as PERF lines at the end.

// The testbench triggers the report before it ends, pass or fail
package tb_perf_pkg;
  event report;
endpackage

// SEQUENCER
// Fill to start per event, and start to release per engine
module tb_perf_evseq
  import lst_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic         [LAYERS-1:0] evt_valid,
    input lst_ing_evt_t [LAYERS-1:0] evt,
    input logic                      ev_start,
    input lst_evctx_t                ev_ctx,
    input logic         [       1:0] ev_done
);

  int unsigned closes[256];
  longint unsigned filled_at[256];
  longint unsigned cycle;
  longint unsigned started_at;
  logic [1:0] running;

  longint unsigned wait_sum;
  longint unsigned wait_max;
  int unsigned wait_events;
  longint unsigned release_sum[2];
  longint unsigned release_max[2];
  int unsigned release_events[2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (closes[t]) closes[t] = 0;
      running = '0;
    end else begin
      for (int j = 0; j < LAYERS; j++) begin
        if (evt_valid[j] && (evt[j].kind != ING_OPEN)) begin
          closes[evt[j].tag]++;
          if (closes[evt[j].tag] == LAYERS) filled_at[evt[j].tag] = cycle;
        end
      end

      for (int e = 0; e < 2; e++) begin
        if (ev_done[e] && running[e]) begin
          release_sum[e] += cycle - started_at;
          if (cycle - started_at > release_max[e]) release_max[e] = cycle - started_at;
          release_events[e]++;
          running[e] = 1'b0;
        end
      end

      if (ev_start) begin
        if (closes[ev_ctx.tag] >= LAYERS) begin
          wait_sum += cycle - filled_at[ev_ctx.tag];
          if (cycle - filled_at[ev_ctx.tag] > wait_max) wait_max = cycle - filled_at[ev_ctx.tag];
          wait_events++;
        end
        closes[ev_ctx.tag] = 0;
        started_at = cycle;
        running = 2'b11;
      end
    end
    cycle++;
  end

  always @(tb_perf_pkg::report) begin
    for (int e = 0; e < 2; e++) begin
      if (release_events[e] != 0) begin
        $display("PERF engine %s: start to release mean %0.1f, max %0d cycles over %0d events",
                 e == 0 ? "A" : "B", real'(release_sum[e]) / release_events[e], release_max[e],
                 release_events[e]);
      end
    end
    if (wait_events != 0) begin
      $display("PERF fill to start: mean %0.1f, max %0d cycles over %0d events",
               real'(wait_sum) / wait_events, wait_max, wait_events);
    end
  end

endmodule

// ENGINE
// Loop rate from the end markers, as the counters report it
module tb_perf_engine
  import lst_pkg::*;
#(
    parameter bit ENGINE = 1'b0
) (
    input logic      clk,
    input logic      rst_n,
    input logic      out_valid,
    input logic      out_ready,
    input lst_item_t out
);

  longint unsigned seeds;
  longint unsigned loop_cycles;

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready && (out.kind == ITEM_END)) begin
      seeds += 64'(out.mark.seeds[ENGINE]);
      loop_cycles += 64'(out.mark.loop_cycles[ENGINE]);
    end
  end

  always @(tb_perf_pkg::report) begin
    if (loop_cycles != 0) begin
      $display("PERF engine %s: loop rate %0.3f (%0d seed hits in %0d loop cycles)",
               ENGINE ? "B" : "A", real'(seeds) / loop_cycles, seeds, loop_cycles);
    end
  end

endmodule

// STORE
// A bank returns at most one hit per cycle, so its hits over the processing
// cycles give its busy fraction.
module tb_perf_store
  import lst_pkg::*;
#(
    parameter int unsigned READERS = 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     proc_valid,
    input logic       [READERS-1:0] rd_rsp_valid,
    input logic       [READERS-1:0] rd_rsp_ready,
    input lst_rdrsp_t [READERS-1:0] rd_rsp
);

  localparam int unsigned WINDOW = 8;  // cycles in which readers count as meeting on a bank

  longint unsigned bank_hits[2];
  longint unsigned proc_cycles;
  longint unsigned cycle;
  longint unsigned served_at[2][READERS];  // cycle of the last hit, 0 for never
  int unsigned met_max[2];  // most readers served by one bank within WINDOW cycles

  // Layer number from the instance path, g_layer[j] holds layer j+1
  function automatic int layer_number();
    string path = $sformatf("%m");
    for (int i = 0; i + 8 < path.len(); i++) begin
      if (path.substr(i, i + 7) == "g_layer[") return int'(path.getc(i + 8)) - int'("0") + 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    int unsigned met;
    cycle++;
    if (rst_n) begin
      if (proc_valid) proc_cycles++;
      for (int r = 0; r < READERS; r++) begin
        if (rd_rsp_valid[r] && rd_rsp_ready[r]) begin
          bank_hits[rd_rsp[r].hit.bin[0]]++;
          served_at[rd_rsp[r].hit.bin[0]][r] = cycle;
        end
      end

      // Readers served by one bank within a few cycles were waiting on it together
      for (int b = 0; b < 2; b++) begin
        met = 0;
        for (int r = 0; r < READERS; r++) begin
          if (served_at[b][r] != 0 && served_at[b][r] + 64'(WINDOW) > cycle) met++;
        end
        if (met > met_max[b]) met_max[b] = met;
      end
    end
  end

  always @(tb_perf_pkg::report) begin
    if (proc_cycles != 0) begin
      $display(
          "PERF store layer %0d: bank busy %0.3f (even bins), %0.3f (odd bins) of %0d processing cycles",
          layer_number(), real'(bank_hits[0]) / proc_cycles, real'(bank_hits[1]) / proc_cycles,
          proc_cycles);
      if (READERS > 1) begin
        $display(
            "PERF store layer %0d: at most %0d (even bins), %0d (odd bins) of %0d readers served within %0d cycles",
            layer_number(), met_max[0], met_max[1], READERS, WINDOW);
      end
    end
  end

endmodule

bind lst_evseq tb_perf_evseq u_perf (
    .clk      (clk),
    .rst_n    (rst_n),
    .evt_valid(evt_valid),
    .evt      (evt),
    .ev_start (ev_start),
    .ev_ctx   (ev_ctx),
    .ev_done  (ev_done)
);

bind lst_engine tb_perf_engine #(
    .ENGINE(ENGINE)
) u_perf (
    .clk      (clk),
    .rst_n    (rst_n),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out      (out)
);

bind lst_store tb_perf_store #(
    .READERS(READERS)
) u_perf (
    .clk         (clk),
    .rst_n       (rst_n),
    .proc_valid  (proc_valid),
    .rd_rsp_valid(rd_rsp_valid),
    .rd_rsp_ready(rd_rsp_ready),
    .rd_rsp      (rd_rsp)
);
