// Start checks of the event sequencer, bound into lst_evseq in simulation.
module lst_evseq_complete_check
  import lst_pkg::*;
#(
    parameter int unsigned QUEUE = 4,
    parameter int unsigned ENGINE_BOUND = 432,  // two event periods
    parameter int unsigned EMIT_BOUND = 300,  // dedup emission once it may
    parameter int unsigned HEAD_BOUND = (ENGINE_BOUND > EMIT_BOUND) ? ENGINE_BOUND : EMIT_BOUND,
    parameter int unsigned START_BOUND = QUEUE * (HEAD_BOUND + 1) - 1
) (
    input logic clk,
    input logic rst_n,

    input logic       ev_start,
    input logic [1:0] ev_done,
    input logic       ev_emitted,
    input logic       start,

    // the queue in start order and the buffer owners
    input logic [$clog2(QUEUE+1)-1:0] queue_count,
    input logic [          QUEUE-1:0] queue_cut,
    input logic [          QUEUE-1:0] queue_buf,
    input logic [                1:0] owner_full    // owned and closed on every layer
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned OWED_W = $clog2(DEDUP_BUFFERS + 1) + 1;

  typedef logic [COUNT_W-1:0] count_t;

  // ENGINES AND DUPLICATE REMOVAL
  logic   [       1:0] engine_busy;
  count_t [       1:0] engine_age;
  logic   [OWED_W-1:0] emit_owed;
  logic                emit_may;
  count_t              emit_age;
  logic                engines_held;  // an engine still holds the last started event
  logic                dedup_full;
  logic                late;  // the bounds the start bounds rest on did not hold

  assign emit_may = (emit_owed > OWED_W'(1)) || ((emit_owed == OWED_W'(1)) && (engine_busy == '0));
  assign engines_held = ((engine_busy | {2{ev_start}}) & ~ev_done) != '0;
  assign dedup_full = ((emit_owed + OWED_W'(ev_start)) >= OWED_W'(DEDUP_BUFFERS)) && !ev_emitted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_busy <= '0;
      engine_age  <= '0;
      emit_owed   <= '0;
      emit_age    <= '0;
      late        <= 1'b0;
    end else begin
      engine_busy <= (engine_busy | {2{ev_start}}) & ~ev_done;
      for (int e = 0; e < 2; e++) begin
        engine_age[e] <= ev_start ? '0 : engine_age[e] + count_t'(engine_busy[e]);
      end
      emit_owed <= emit_owed + OWED_W'(ev_start) - OWED_W'(ev_emitted);
      emit_age  <= (ev_emitted || !emit_may) ? '0 : emit_age + 1'b1;
      for (int e = 0; e < 2; e++) begin
        if (!late && engine_busy[e] && !ev_done[e]
            && (engine_age[e] >= count_t'(ENGINE_BOUND - 1))) begin
          $display("%m: engine %0d took over %0d cycles, start bounds no longer checked", e,
                   ENGINE_BOUND);
          late <= 1'b1;
        end
      end
      if (!late && emit_may && !ev_emitted && (emit_age >= count_t'(EMIT_BOUND))) begin
        $display("%m: emission took over %0d cycles, start bounds no longer checked", EMIT_BOUND);
        late <= 1'b1;
      end
    end
  end

  // WAITS
  logic   [QUEUE-1:0] ready_to;  // entries up to this one may start
  logic   [      1:0] waiting;
  count_t [      1:0] wait_age;

  always_comb begin
    logic ahead_ready;
    ahead_ready = 1'b1;
    waiting = '0;
    for (int s = 0; s < int'(QUEUE); s++) begin
      ahead_ready = ahead_ready && (queue_cut[s] || owner_full[queue_buf[s]]);
      ready_to[s] = ahead_ready && (s < int'(queue_count));
      if (ready_to[s] && !queue_cut[s]) waiting[queue_buf[s]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_age <= '0;
    end else begin
      for (int b = 0; b < 2; b++) wait_age[b] <= waiting[b] ? wait_age[b] + 1'b1 : '0;
    end
  end

  // ASSERTIONS
  // The head waits only for an engine or for a dedup buffer
  a_head_waits_for_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    ready_to[0] && !start |-> engines_held || dedup_full);

  // The start bounds hold while the engines and dedup keep their own bounds
  a_head_starts :
  assert property (@(posedge clk) disable iff (!rst_n || late)
    ready_to[0] && !start |-> ##[1:HEAD_BOUND] start);

  for (genvar b = 0; b < 2; b++) begin : g_buffer
    a_filled_starts :
    assert property (@(posedge clk) disable iff (!rst_n || late)
      waiting[b] |-> wait_age[b] < count_t'(START_BOUND));
  end

  // Emission keeps the bound that the start bounds rest on
  a_emitted_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    emit_may && !ev_emitted |-> emit_age < count_t'(EMIT_BOUND));

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(queue_count) <= QUEUE);

endmodule
