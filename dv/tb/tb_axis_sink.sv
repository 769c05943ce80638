module tb_axis_sink #(
    parameter int SHOWN_ERRORS = 10
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        block_ready,  // the block is out of reset
    input  logic        opened,       // a link has sent a header since the block left reset
    input  logic        hold,         // tready low whatever the patterns draw
    input  logic        tvalid,
    output logic        tready,
    input  logic [63:0] tdata,
    input  logic        tlast
);

  localparam logic [2:0] HEADER_TYPE = 3'd1;
  localparam logic [2:0] TRAILER_TYPE = 3'd7;
  localparam logic [2:0] TRACK0_TYPE = 3'd2;
  localparam logic [2:0] TRACK1_TYPE = 3'd3;
  localparam logic [2:0] TRACK2_TYPE = 3'd4;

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
  int          hold_word;  // cycles every word is offered before it is taken
  int          pattern_cycle;
  logic        ready_drawn;  // tready before the holds of the offered word
  int          held;  // cycles the offered word has waited
  int          headers_taken;
  logic        word_hold;
  longint      held_total;  // cycles a valid word waited on a header, trailer or word hold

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
    hold_word     = int'(tb_top_pkg::arg_int("hold_word", 0));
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
    int hold_cycles;
    event_index = (word_type == HEADER_TYPE) ? taken : taken - 1;
    hold_cycles = 0;
    if (hold_every <= 1 || event_index % hold_every == 0) begin
      if (word_type == HEADER_TYPE) hold_cycles = hold_header;
      if (word_type == TRAILER_TYPE) hold_cycles = hold_trailer;
    end
    return hold_cycles > hold_word ? hold_cycles : hold_word;
  endfunction

  always_comb
    word_hold = tvalid && (held < hold_for(tdata[63:61], headers_taken) ||
                           (!stall_done && stall_type != HEADER_TYPE && tdata[63:61] == stall_type));
  assign tready = ready_drawn && !word_hold && !hold;

  always @(posedge clk) if (block_ready && word_hold) held_total++;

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

  // EVENT FRAMING
  // Each event is a header, three track words per track in type order and a
  // trailer whose tag and track count match. Every reset starts again at a
  // header, since a word offered in reset is lost.
  logic [2:0] next_type;  // type of the next word, a header or trailer after a track 2
  logic [7:0] event_tag;
  int         event_tracks;

  function automatic void framing_error(string message);
    errors++;
    if (errors <= SHOWN_ERRORS) $display("FAIL track output: %s", message);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_type    <= HEADER_TYPE;
      event_tag    <= '0;
      event_tracks <= 0;
    end else if (block_ready && tvalid && tready) begin
      case (tdata[63:61])
        HEADER_TYPE: begin
          if (next_type != HEADER_TYPE)
            framing_error($sformatf("header %016h inside event tag %0d", tdata, event_tag));
          next_type    <= TRACK0_TYPE;
          event_tag    <= tdata[60:53];
          event_tracks <= 0;
        end
        TRAILER_TYPE: begin
          if (next_type != TRACK0_TYPE)
            framing_error($sformatf("trailer %016h where a word of type %0d was due", tdata,
                                    next_type));
          if (tdata[60:53] != event_tag || int'(tdata[52:45]) != event_tracks)
            framing_error($sformatf(
                          "trailer %016h after header tag %0d and %0d tracks",
                          tdata,
                          event_tag,
                          event_tracks
                          ));
          next_type <= HEADER_TYPE;
        end
        TRACK0_TYPE, TRACK1_TYPE, TRACK2_TYPE: begin
          if (tdata[63:61] != next_type)
            framing_error($sformatf("word %016h where a word of type %0d was due", tdata,
                                    next_type));
          if (tdata[63:61] == TRACK2_TYPE) begin
            next_type    <= TRACK0_TYPE;
            event_tracks <= event_tracks + 1;
          end else begin
            next_type <= 3'(tdata[63:61] + 3'd1);
          end
        end
        default: framing_error($sformatf("word %016h of an unknown type", tdata));
      endcase
    end
  end

  // AXI4-STREAM RULES
`ifndef SYNTHESIS
  // Nothing leaves before a link has sent a header after the reset
  a_quiet_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) block_ready && tvalid |-> opened)
  else framing_error($sformatf("word %016h offered before any header since the reset", tdata));

  a_last_on_trailer :
  assert property (@(posedge clk) disable iff (!rst_n)
    block_ready && tvalid |-> tlast == (tdata[63:61] == TRAILER_TYPE))
  else framing_error($sformatf("tlast %0b on word %016h", tlast, tdata));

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
