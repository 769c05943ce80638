// Budget figures of a top-level run, printed as PERF lines at the end.

// The testbench triggers the report before it ends, pass or fail. Every
// bound module counts the same clock from time 0, so their cycle numbers
// agree, and the last triplet to leave each engine's lanes is shared here.
package tb_perf_pkg;
  event report;
  longint unsigned lanes_last_at[2];

  // Index of a generate scope in an instance path, as in g_layer[j]
  function automatic int unsigned path_index(input string path, input string scope);
    for (int i = 0; i + scope.len() < path.len(); i++) begin
      if (path.substr(i, i + scope.len() - 1) == scope)
        return int'(path.getc(i + scope.len())) - int'("0");
    end
    return 0;
  endfunction
endpackage

// SEQUENCER
// Fill to start per event, start to release per engine, and each event's
// window from its fill to the first header of the event two after it
module tb_perf_evseq
  import lst_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic         [LAYERS-1:0] hdr_valid,
    input tag_t         [LAYERS-1:0] hdr_tag,
    input logic         [LAYERS-1:0] evt_valid,
    input lst_ing_evt_t [LAYERS-1:0] evt,
    input logic                      ev_start,
    input lst_evctx_t                ev_ctx,
    input logic         [       1:0] ev_done
);

  localparam int unsigned EVENTS = 8192;  // events kept for the window figures

  typedef struct {
    tag_t            tag;
    bit              started;
    bit              filled;
    bit              due;             // a header of the event two later has arrived
    bit [1:0]        released;
    longint unsigned filled_at;
    longint unsigned started_at;
    longint unsigned due_at;
    longint unsigned released_at[2];
  } event_t;

  event_t events[EVENTS];
  int unsigned event_count;
  int event_of_tag[256];  // latest event opened under a tag, -1 for none
  int running_event;
  int unsigned closes[256];
  longint unsigned cycle;
  logic [1:0] running;

  longint unsigned wait_sum;
  longint unsigned wait_max;
  int unsigned wait_events;
  longint unsigned release_sum[2];
  longint unsigned release_max[2];
  int release_max_event[2];
  int unsigned release_events[2];

  initial begin
    foreach (event_of_tag[t]) event_of_tag[t] = -1;
    release_max_event = '{-1, -1};
    running_event = -1;
  end

  // A header opens a new event unless its tag belongs to one still filling
  function automatic void open_event(input tag_t tag);
    int index = event_of_tag[tag];
    if (index >= 0 && !events[index].started) return;
    if (event_count >= EVENTS) return;
    events[event_count].tag = tag;
    event_of_tag[tag] = int'(event_count);
    if (event_count >= 2 && !events[event_count-2].due) begin
      events[event_count-2].due    = 1'b1;
      events[event_count-2].due_at = cycle;
    end
    event_count++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (closes[t]) closes[t] = 0;
      running = '0;
      running_event = -1;
    end else begin
      for (int j = 0; j < LAYERS; j++) begin
        if (hdr_valid[j]) open_event(hdr_tag[j]);
      end

      for (int j = 0; j < LAYERS; j++) begin
        if (evt_valid[j] && (evt[j].kind != ING_OPEN)) begin
          closes[evt[j].tag]++;
          if (closes[evt[j].tag] == LAYERS && event_of_tag[evt[j].tag] >= 0) begin
            events[event_of_tag[evt[j].tag]].filled    = 1'b1;
            events[event_of_tag[evt[j].tag]].filled_at = cycle;
          end
        end
      end

      for (int e = 0; e < 2; e++) begin
        if (ev_done[e] && running[e]) begin
          release_sum[e] += cycle - events[running_event].started_at;
          if (cycle - events[running_event].started_at > release_max[e]) begin
            release_max[e] = cycle - events[running_event].started_at;
            release_max_event[e] = running_event;
          end
          release_events[e]++;
          events[running_event].released[e] = 1'b1;
          events[running_event].released_at[e] = cycle;
          running[e] = 1'b0;
        end
      end

      if (ev_start && event_of_tag[ev_ctx.tag] >= 0) begin
        running_event = event_of_tag[ev_ctx.tag];
        if (events[running_event].filled) begin
          wait_sum += cycle - events[running_event].filled_at;
          if (cycle - events[running_event].filled_at > wait_max) begin
            wait_max = cycle - events[running_event].filled_at;
          end
          wait_events++;
        end
        closes[ev_ctx.tag] = 0;
        events[running_event].started = 1'b1;
        events[running_event].started_at = cycle;
        running = 2'b11;
      end
    end
    cycle++;
  end

  // Window of an event, 0 where the run ended before the event two later
  function automatic longint window_of(input int index);
    if (index < 0 || !events[index].due || !events[index].filled) return 0;
    return longint'(events[index].due_at) - longint'(events[index].filled_at);
  endfunction

  always @(tb_perf_pkg::report) begin
    for (int e = 0; e < 2; e++) begin
      longint margin_min;
      longint window_min;
      int late;

      margin_min = -1;
      window_min = -1;
      late = 0;

      if (release_events[e] == 0) continue;
      for (int i = 0; i < int'(event_count); i++) begin
        if (!events[i].due || !events[i].filled || !events[i].released[e]) continue;
        if (window_min < 0 || window_of(i) < window_min) window_min = window_of(i);
        if (events[i].released_at[e] >= events[i].due_at) late++;
        else if (margin_min < 0 || longint'(events[i].due_at - events[i].released_at[e]) < margin_min)
          margin_min = longint'(events[i].due_at - events[i].released_at[e]);
      end

      $display("PERF engine %s: start to release mean %0.1f, max %0d cycles over %0d events",
               e == 0 ? "A" : "B", real'(release_sum[e]) / release_events[e], release_max[e],
               release_events[e]);
      $display(
          "PERF engine %s: slowest event (tag %0d) start to release %0d cycles, window %0d cycles from its fill to the first header of event k+2",
          e == 0 ? "A" : "B", events[release_max_event[e]].tag, release_max[e], window_of(
          release_max_event[e]));
      $display(
          "PERF engine %s: narrowest window %0d cycles, least margin from release to the k+2 header %0d cycles, %0d releases at or after it",
          e == 0 ? "A" : "B", window_min, margin_min, late);
    end
    if (wait_events != 0) begin
      $display("PERF fill to start: mean %0.1f, max %0d cycles over %0d events",
               real'(wait_sum) / wait_events, wait_max, wait_events);
    end
  end

endmodule

// ENGINE
// Loop rate from the end markers, as the counters report it, and where the
// slowest event spent its time: the loop from start to its last seed hit
// taken, the lanes from there to their last triplet, and projection and
// drain from there to the release
module tb_perf_engine
  import lst_pkg::*;
#(
    parameter bit ENGINE = 1'b0
) (
    input logic      clk,
    input logic      rst_n,
    input logic      ev_start,
    input logic      ev_done,
    input logic      loop_timed,
    input logic      out_valid,
    input logic      out_ready,
    input lst_item_t out
);

  longint unsigned seeds;
  longint unsigned loop_cycles;
  longint unsigned cycle;
  longint unsigned started_at;
  longint unsigned loop_end_at;
  logic running;
  logic loop_timed_q;

  longint unsigned slowest;
  longint unsigned slowest_loop;
  longint unsigned slowest_lanes;
  longint unsigned slowest_drain;

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready && (out.kind == ITEM_END)) begin
      seeds += 64'(out.mark.seeds[ENGINE]);
      loop_cycles += 64'(out.mark.loop_cycles[ENGINE]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running = 1'b0;
      loop_timed_q = 1'b0;
    end else begin
      if (loop_timed && !loop_timed_q && running) loop_end_at = cycle;
      loop_timed_q = loop_timed;

      if (ev_done && running) begin
        longint unsigned lanes_end;
        running = 1'b0;
        if (cycle - started_at > slowest) begin
          lanes_end = tb_perf_pkg::lanes_last_at[ENGINE];
          if (lanes_end < loop_end_at) lanes_end = loop_end_at;
          slowest       = cycle - started_at;
          slowest_loop  = loop_end_at - started_at;
          slowest_lanes = lanes_end - loop_end_at;
          slowest_drain = cycle - lanes_end;
        end
      end

      if (ev_start) begin
        running = 1'b1;
        started_at = cycle;
        loop_end_at = cycle;
      end
    end
    cycle++;
  end

  always @(tb_perf_pkg::report) begin
    if (loop_cycles != 0) begin
      $display("PERF engine %s: loop rate %0.3f (%0d seed hits in %0d loop cycles)",
               ENGINE ? "B" : "A", real'(seeds) / loop_cycles, seeds, loop_cycles);
    end
    if (slowest != 0) begin
      $display(
          "PERF engine %s: slowest event %0d cycles: loop %0d, lanes after the loop %0d, projection and drain %0d",
          ENGINE ? "B" : "A", slowest, slowest_loop, slowest_lanes, slowest_drain);
    end
  end

endmodule

// SEED-PARAMETER STAGE
// Its input is the merged output of the lanes
module tb_perf_expand_par
  import lst_pkg::*;
#(
    parameter int unsigned WAYS = 1
) (
    input logic            clk,
    input logic            rst_n,
    input logic [WAYS-1:0] in_valid,
    input logic [WAYS-1:0] in_ready
);

  longint unsigned cycle;
  int unsigned engine;

  initial engine = tb_perf_pkg::path_index($sformatf("%m"), "g_engine[");

  always @(posedge clk) begin
    if (rst_n && ((in_valid & in_ready) != '0)) tb_perf_pkg::lanes_last_at[engine] = cycle;
    cycle++;
  end

endmodule

// PROJECTION
// Hits read per projected triplet on each projection layer, and the share
// of the triplets that each way took
module tb_perf_project
  import lst_pkg::*;
#(
    parameter bit          ENGINE = 1'b0,
    parameter int unsigned WAYS   = 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic      [WAYS-1:0]      in_valid,
    input logic      [WAYS-1:0]      in_ready,
    input lst_trip_t [WAYS-1:0]      in,
    input logic      [WAYS-1:0][2:0] rd_rsp_valid,
    input logic      [WAYS-1:0][2:0] rd_rsp_ready
);

  localparam int unsigned FIRST_LAYER = ENGINE ? 1 : 4;

  longint unsigned triplets[WAYS];
  longint unsigned reads[3];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int w = 0; w < WAYS; w++) begin
        if (in_valid[w] && in_ready[w] && !in[w].none) triplets[w]++;
        for (int k = 0; k < 3; k++) begin
          if (rd_rsp_valid[w][k] && rd_rsp_ready[w][k]) reads[k]++;
        end
      end
    end
  end

  always @(tb_perf_pkg::report) begin
    longint unsigned total;
    string shares;

    total  = 0;
    shares = "";
    foreach (triplets[w]) total += triplets[w];
    if (total != 0) begin
      $display(
          "PERF engine %s: reads per projected triplet %0.3f (layer %0d), %0.3f (layer %0d), %0.3f (layer %0d) over %0d triplets",
          ENGINE ? "B" : "A", real'(reads[0]) / total, FIRST_LAYER, real'(reads[1]) / total,
          FIRST_LAYER + 1, real'(reads[2]) / total, FIRST_LAYER + 2, total);
      foreach (triplets[w]) begin
        if (w != 0) shares = {shares, ", "};
        shares = {shares, $sformatf("%0.3f (way %0d)", real'(triplets[w]) / total, w)};
      end
      $display("PERF engine %s: projected triplets per way %s", ENGINE ? "B" : "A", shares);
    end
  end

endmodule

// STORE
// A bank copy returns at most one hit per cycle, so its hits over the
// processing cycles give its busy fraction. Reader r reads copy
// reader_copy(COPIES, LANE_READERS, r).
module tb_perf_store
  import lst_pkg::*;
#(
    parameter int unsigned READERS      = 1,
    parameter int unsigned COPIES       = 1,
    parameter int unsigned LANE_READERS = 0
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
  longint unsigned copy_hits[COPIES][2];
  longint unsigned proc_cycles;
  longint unsigned cycle;
  longint unsigned served_at[2][READERS];  // cycle of the last hit, 0 for never
  int unsigned met_max[2];  // most readers served by one bank within WINDOW cycles
  int unsigned layer;

  // g_layer[j] holds layer j+1
  initial layer = tb_perf_pkg::path_index($sformatf("%m"), "g_layer[") + 1;

  always @(posedge clk) begin
    int unsigned met;
    cycle++;
    if (rst_n) begin
      if (proc_valid) proc_cycles++;
      for (int r = 0; r < READERS; r++) begin
        if (rd_rsp_valid[r] && rd_rsp_ready[r]) begin
          bank_hits[rd_rsp[r].hit.bin[0]]++;
          copy_hits[reader_copy(COPIES, LANE_READERS, r)][rd_rsp[r].hit.bin[0]]++;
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
          layer, real'(bank_hits[0]) / proc_cycles, real'(bank_hits[1]) / proc_cycles, proc_cycles);
      for (int c = 0; c < COPIES; c++) begin
        $display("PERF store layer %0d copy %0d: busy %0.3f (even bins), %0.3f (odd bins)", layer,
                 c, real'(copy_hits[c][0]) / proc_cycles, real'(copy_hits[c][1]) / proc_cycles);
      end
      if (READERS > 1) begin
        $display(
            "PERF store layer %0d: at most %0d (even bins), %0d (odd bins) of %0d readers served within %0d cycles",
            layer, met_max[0], met_max[1], READERS, WINDOW);
      end
    end
  end

endmodule

bind lst_evseq tb_perf_evseq u_perf (
    .clk      (clk),
    .rst_n    (rst_n),
    .hdr_valid(hdr_valid),
    .hdr_tag  (hdr_tag),
    .evt_valid(evt_valid),
    .evt      (evt),
    .ev_start (ev_start),
    .ev_ctx   (ev_ctx),
    .ev_done  (ev_done)
);

bind lst_engine tb_perf_engine #(
    .ENGINE(ENGINE)
) u_perf (
    .clk       (clk),
    .rst_n     (rst_n),
    .ev_start  (ev_start),
    .ev_done   (ev_done),
    .loop_timed(loop_timed),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out       (out)
);

bind lst_expand_par tb_perf_expand_par #(
    .WAYS(WAYS)
) u_perf (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready)
);

bind lst_project tb_perf_project #(
    .ENGINE(ENGINE),
    .WAYS  (CFG.proj_ways)
) u_perf (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_ready    (in_ready),
    .in          (in),
    .rd_rsp_valid(rd_rsp_valid),
    .rd_rsp_ready(rd_rsp_ready)
);

bind lst_store tb_perf_store #(
    .READERS     (READERS),
    .COPIES      (COPIES),
    .LANE_READERS(LANE_READERS)
) u_perf (
    .clk         (clk),
    .rst_n       (rst_n),
    .proc_valid  (proc_valid),
    .rd_rsp_valid(rd_rsp_valid),
    .rd_rsp_ready(rd_rsp_ready),
    .rd_rsp      (rd_rsp)
);
