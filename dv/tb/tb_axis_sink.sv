module tb_axis_sink #(
    parameter int SHOWN_ERRORS = 10
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        tvalid,
    output logic        tready,
    input  logic [63:0] tdata,
    input  logic        tlast
);

  localparam logic [2:0] HEADER_TYPE = 3'd1;
  localparam logic [2:0] TRAILER_TYPE = 3'd7;

  int unsigned errors;
  int          ready_pct;
  int          stall_cycles;
  logic [ 2:0] stall_type;  // word type that starts the first stall
  int          seed;
  bit          stall_done;
  int          stall_left;
  int          pulse_every;  // tready high in one cycle of this many
  int          drop_every;  // tready low in one cycle of this many
  int          stall_period;
  int          stall_length;  // low for the first cycles of every stall period
  int          hold_header;  // cycles each header is offered before it is taken
  int          hold_trailer;
  int          hold_every;  // holds apply to one event in this many
  int          pattern_cycle;
  logic        ready_drawn;  // tready before the holds of the offered word
  int          held;  // cycles the offered word has waited
  int          headers_taken;
  logic        word_hold;

  // BACKPRESSURE
  // With a stall programmed, tready stays low until the first word of the
  // given type has been offered and held for that many cycles. For a header
  // tready is low from the start, for any other type from the first cycle
  // that word is offered. Then tready is drawn each cycle with the given
  // percentage and the cycle patterns.
  initial begin
    ready_pct     = int'(tb_top_pkg::arg_int("ready_pct", 100));
    stall_cycles  = int'(tb_top_pkg::arg_int("stall_at_first", 0));
    stall_type    = 3'(tb_top_pkg::arg_int("stall_first_type", 64'(HEADER_TYPE)));
    seed          = int'(tb_top_pkg::arg_int("seed", 1));
    pulse_every   = int'(tb_top_pkg::arg_int("ready_pulse", 0));
    drop_every    = int'(tb_top_pkg::arg_int("ready_drop", 0));
    stall_period  = int'(tb_top_pkg::arg_int("stall_period", 0));
    stall_length  = int'(tb_top_pkg::arg_int("stall_length", 0));
    hold_header   = int'(tb_top_pkg::arg_int("hold_header", 0));
    hold_trailer  = int'(tb_top_pkg::arg_int("hold_trailer", 0));
    hold_every    = int'(tb_top_pkg::arg_int("hold_every", 1));
    process::self().srandom(seed);
    stall_done    = (stall_cycles <= 0);
    stall_left    = stall_cycles;
    pattern_cycle = 0;
    ready_drawn   = 1'b0;
    forever begin
      @(posedge clk);
      if (!stall_done) begin
        if (tvalid && (stall_left < stall_cycles || tdata[63:61] == stall_type)) stall_left--;
        if (stall_left <= 0) stall_done = 1'b1;
      end
      if (!stall_done && (stall_type == HEADER_TYPE || stall_left < stall_cycles))
        ready_drawn <= 1'b0;
      else if (ready_pct >= 100) ready_drawn <= pattern_ready(pattern_cycle);
      else ready_drawn <= ($urandom % 100) < ready_pct && pattern_ready(pattern_cycle);
      pattern_cycle++;
    end
  end

  function automatic logic pattern_ready(int count);
    if (pulse_every > 1 && count % pulse_every != 0) return 1'b0;
    if (drop_every > 1 && count % drop_every == 0) return 1'b0;
    if (stall_period > 0 && count % stall_period < stall_length) return 1'b0;
    return 1'b1;
  endfunction

  // HOLDS AT HEADER AND TRAILER
  // tready falls in the first cycle that a header or trailer is offered, so
  // the hold depends on tvalid and tdata in the same cycle. AXI4-Stream lets
  // a receiver wait for tvalid, and the block must not wait for tready.
  function automatic int hold_for(logic [2:0] word_type, int taken);
    int event_index;
    event_index = (word_type == HEADER_TYPE) ? taken : taken - 1;
    if (hold_every > 1 && event_index % hold_every != 0) return 0;
    if (word_type == HEADER_TYPE) return hold_header;
    if (word_type == TRAILER_TYPE) return hold_trailer;
    return 0;
  endfunction

  always_comb
    word_hold = tvalid && (held < hold_for(tdata[63:61], headers_taken) ||
                           (!stall_done && stall_type != HEADER_TYPE && tdata[63:61] == stall_type));
  assign tready = ready_drawn && !word_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held          <= 0;
      headers_taken <= 0;
    end else if (tvalid && tready) begin
      held <= 0;
      if (tdata[63:61] == HEADER_TYPE) headers_taken <= headers_taken + 1;
    end else if (tvalid) begin
      held <= held + 1;
    end
  end

  // AXI4-STREAM RULES
`ifndef SYNTHESIS
  property p_held_while_stalled;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
        tdata
    ) && $stable(
        tlast
    );
  endproperty

  a_held_while_stalled :
  assert property (p_held_while_stalled)
  else begin
    errors++;
    if (errors <= SHOWN_ERRORS) begin
      $display("FAIL track output changed or dropped a word that was not taken");
    end
  end
`endif

endmodule
