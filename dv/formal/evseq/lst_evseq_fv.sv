// Proof harness of the six ingest units and the event sequencer on free links.
module lst_evseq_fv
  import lst_pkg::*;
#(
    parameter int unsigned ENGINE_BOUND = 0,  // end marker at most this after the start, if not 0
    parameter int unsigned EMIT_BOUND = 0,  // emission at most this after it may go
    parameter int unsigned HEAD_BOUND = (ENGINE_BOUND > EMIT_BOUND) ? ENGINE_BOUND : EMIT_BOUND,
    parameter int unsigned START_BOUND = 0  // checked when not 0
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic         [LAYERS-1:0]       s_tvalid,
    input logic         [LAYERS-1:0][63:0] s_tdata,
    input lst_ing_tab_t [LAYERS-1:0]       tab_shadow,
    input ver_t                            tab_shadow_version,
    input logic                            tab_force,
    input logic         [       1:0]       ev_done,
    input logic                            ev_emitted,
    input logic                            commit_pending,
    input ver_t                            tab_version
);

  localparam int unsigned QUEUE = 4;  // the sequencer's queue of events waiting to start
  // The count is one bit wider than the buffers need, so an overrun shows.
  localparam int unsigned OWED_W = $clog2(DEDUP_BUFFERS + 1) + 1;

  logic      [LAYERS-1:0] fill_valid;
  lst_fill_t [LAYERS-1:0] fill;
  logic      [LAYERS-1:0] clear_valid;
  logic      [LAYERS-1:0] clear_buf;
  logic                   proc_valid;
  logic                   proc_buf;
  logic                   ev_start;
  logic      [       1:0] engine_busy;
  logic      [OWED_W-1:0] emit_owed;

  lst_evseq_harness #(
      .OWED_W(OWED_W)
  ) u_harness (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_tvalid          (s_tvalid),
      .s_tdata           (s_tdata),
      .tab_shadow        (tab_shadow),
      .tab_shadow_version(tab_shadow_version),
      .tab_force         (tab_force),
      .commit_pending    (commit_pending),
      .tab_version       (tab_version),
      .commit_bind       (),
      .hdr_grant         (),
      .fill_valid        (fill_valid),
      .fill              (fill),
      .clear_valid       (clear_valid),
      .clear_buf         (clear_buf),
      .proc_valid        (proc_valid),
      .proc_buf          (proc_buf),
      .ev_start          (ev_start),
      .ev_done           (ev_done),
      .ev_emitted        (ev_emitted),
      .idle              (),
      .engine_busy       (engine_busy),
      .emit_owed         (emit_owed)
  );

  // SEQUENCER STATE
  typedef struct packed {
    logic       cut;
    logic       buf_sel;
    lst_evctx_t ctx;
  } entry_t;

  entry_t [QUEUE-1:0] queue;
  int                 queued;
  logic   [      1:0] owned;
  logic   [      1:0] closed;  // on every layer
  logic               start;

  assign queue  = u_harness.u_dut.u_evseq.queue_q;
  assign queued = int'(u_harness.u_dut.u_evseq.count_q);
  assign start  = u_harness.u_dut.u_evseq.start;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      owned[b]  = u_harness.u_dut.u_evseq.owner_q[b].owned;
      closed[b] = &u_harness.u_dut.u_evseq.owner_q[b].closed;
    end
  end

  // FILL AND PROCESS BUFFERS APART
  // The store writes each fill into its hit RAM a cycle later, in its write
  // stage, which must miss the processing buffer as well.
  logic [LAYERS-1:0] stage_valid;
  logic [LAYERS-1:0] stage_buf;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
      stage_buf   <= '0;
    end else begin
      stage_valid <= fill_valid;
      for (int j = 0; j < LAYERS; j++) stage_buf[j] <= fill[j].buf_sel;
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int j = 0; j < LAYERS; j++) begin
        assert (!(fill_valid[j] && proc_valid && (fill[j].buf_sel == proc_buf)));
        assert (!(stage_valid[j] && proc_valid && (stage_buf[j] == proc_buf)));
        assert (!(clear_valid[j] && proc_valid && (clear_buf[j] == proc_buf)));
      end
    end
  end

  // EVERY STARTED EVENT HAS A DEDUP BUFFER
  always_comb begin
    if (rst_n) assert (emit_owed <= OWED_W'(DEDUP_BUFFERS));
  end

  // A FULL QUEUE MOVES WITHOUT ANOTHER HEADER
  // With four events waiting, the oldest is cut or filled, so it starts
  // once the engines and dedup let it.
  always_comb begin
    if (rst_n && (queued == QUEUE)) assert (queue[0].cut || closed[queue[0].buf_sel]);
  end

  // START BOUNDS
  // With engines and dedup held to bounds, the head of the queue and every
  // filled event start in bounded time.
  if (ENGINE_BOUND != 0) begin : g_bounded
    localparam int unsigned AGE_W = 8;

    // ENGINES
    // Each engine sends the end marker of a started event once, at least a
    // cycle and at most ENGINE_BOUND cycles after the start, cut or not.
    logic [1:0][AGE_W-1:0] engine_age;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        engine_age <= '0;
      end else begin
        for (int e = 0; e < 2; e++) begin
          engine_age[e] <= ev_start ? '0 : engine_age[e] + AGE_W'(engine_busy[e]);
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        for (int e = 0; e < 2; e++) begin
          assume (!ev_done[e] || (engine_busy[e] && !ev_start));
          assume (!(engine_busy[e] && !ev_start && (engine_age[e] >= AGE_W'(ENGINE_BOUND - 1))
                    && !ev_done[e]));
        end
      end
    end

    // DUPLICATE REMOVAL
    // Events are emitted in start order. The oldest one may go once both
    // engines have released it, and goes at most EMIT_BOUND cycles after the
    // first cycle in which it may.
    logic             emit_may;
    logic [AGE_W-1:0] emit_age;

    assign emit_may = (emit_owed > OWED_W'(1))
        || ((emit_owed == OWED_W'(1)) && (engine_busy == '0));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        emit_age <= '0;
      end else begin
        emit_age <= (ev_emitted || !emit_may) ? '0 : emit_age + 1'b1;
      end
    end

    always_comb begin
      if (rst_n) begin
        assume (!ev_emitted || emit_may);
        assume (!(emit_may && (emit_age >= AGE_W'(EMIT_BOUND)) && !ev_emitted));
      end
    end

    // WAIT OF A FILLED EVENT
    // An event waits from the cycle in which it is filled and every event
    // ahead of it is filled or cut, so that no wait on a link is counted.
    logic [      1:0]            owner_full;
    logic [QUEUE-1:0]            ready_to;  // entries up to this one may start
    logic [      1:0]            waiting;
    logic [      1:0][AGE_W-1:0] wait_age;

    always_comb begin
      logic ahead_ready;
      for (int b = 0; b < 2; b++) begin
        owner_full[b] = owned[b] && closed[b];
      end
      ahead_ready = 1'b1;
      waiting = '0;
      for (int s = 0; s < int'(QUEUE); s++) begin
        ahead_ready = ahead_ready && (queue[s].cut || owner_full[queue[s].buf_sel]);
        ready_to[s] = ahead_ready && (s < queued);
        if (ready_to[s] && !queue[s].cut) waiting[queue[s].buf_sel] = 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_age <= '0;
      end else begin
        for (int b = 0; b < 2; b++) begin
          wait_age[b] <= waiting[b] ? wait_age[b] + 1'b1 : '0;
        end
      end
    end

    // WAIT OF THE HEAD
    logic             head_ready;
    logic [AGE_W-1:0] head_age;
    logic             engines_held;  // an engine still holds the last started event
    logic             dedup_full;

    assign head_ready = ready_to[0];
    assign engines_held = ((engine_busy | {2{ev_start}}) & ~ev_done) != '0;
    assign dedup_full = ((emit_owed + OWED_W'(ev_start)) >= OWED_W'(DEDUP_BUFFERS)) && !ev_emitted;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_age <= '0;
      end else begin
        head_age <= (head_ready && !start) ? head_age + 1'b1 : '0;
      end
    end

    // PROPERTIES
    always_comb begin
      if (rst_n) begin
        assert (queued <= QUEUE);
        assert (!(head_ready && !start) || engines_held || dedup_full);
        assert (head_age <= AGE_W'(HEAD_BOUND));
        if (START_BOUND != 0) begin
          for (int b = 0; b < 2; b++) begin
            assert (wait_age[b] <= AGE_W'(START_BOUND));
          end
        end
      end
    end
  end

endmodule
