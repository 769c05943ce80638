module tb_axis_source #(
    parameter int LAYER = 1,
    parameter int SHOWN_ERRORS = 10
) (
    input  logic        clk,
    input  logic        block_ready,  // the block is out of reset
    input  logic        play,
    output logic        tvalid,
    input  logic        tready,
    output logic [63:0] tdata
);

  logic        play_valid;
  logic [63:0] play_data;
  logic        junk_valid;  // a random word offered while the block is in reset
  logic [63:0] junk_data;
  bit          reset_junk;

  assign tvalid = play_valid || junk_valid;
  assign tdata  = junk_valid ? junk_data : play_data;

  int unsigned errors;
  longint      sent;
  longint      junk_sent;  // random words offered in reset
  longint      idle_changes;  // cycles without a valid word whose tdata changed
  longint      cycle;  // stream cycle that the next edge starts
  int          index;
  bit          playing;
  int          idle_data;  // tdata while tvalid is low: 0 held, 1 random, 2 the next word

  localparam int IDLE_HELD = 0;
  localparam int IDLE_RANDOM = 1;
  localparam int IDLE_NEXT = 2;

  // The word driven in a cycle without a valid word. A random word draws its
  // type field evenly, so headers and trailers of random tags appear too.
  function automatic logic [63:0] idle_word(logic [63:0] held);
    case (idle_data)
      IDLE_RANDOM: return {$urandom, $urandom};
      IDLE_NEXT: begin
        if (index < tb_top_pkg::hit_word[LAYER-1].size())
          return tb_top_pkg::hit_word[LAYER-1][index];
        return held;
      end
      default: return held;
    endcase
  endfunction

  // PLAYBACK
  // The word of stream cycle c is driven in the cycle that begins at the edge
  // where cycle == c. A word is gone after its cycle, so the link never waits.
  initial begin
    play_valid = 1'b0;
    play_data  = '0;
    playing    = 1'b0;
    idle_data = int'(tb_top_pkg::arg_int("idle_data", 64'(IDLE_HELD)));

    // Only the knobs that draw words seed, so the other runs keep their draws
    if (idle_data == IDLE_RANDOM)
      process::self().srandom(int'(tb_top_pkg::arg_int("seed", 1)) * 8 + LAYER);
    forever begin
      @(posedge clk);
      if (!play) begin
        playing = 1'b0;
        play_valid <= 1'b0;
        play_data  <= idle_word(play_data);
        continue;
      end
      if (!playing) begin
        playing = 1'b1;
        cycle   = 0;
        index   = 0;
      end
      if (index < tb_top_pkg::hit_cycle[LAYER-1].size() &&
          tb_top_pkg::hit_cycle[LAYER-1][index] == cycle) begin
        play_valid <= 1'b1;
        play_data  <= tb_top_pkg::hit_word[LAYER-1][index];
        index++;
        sent++;
      end else begin
        logic [63:0] idle;
        idle = idle_word(play_data);
        if (idle != play_data) idle_changes++;
        play_valid <= 1'b0;
        play_data  <= idle;
      end
      cycle++;
    end
  end

  // WORDS IN RESET
  // With reset_junk set, every cycle without a played word in which the block
  // is in reset carries a random valid word, the last cycles of the reset
  // synchronizer included. The block must take none of them. The choice is
  // made at the falling edge, where block_ready already holds its value for
  // the edge that samples the word.
  initial begin
    junk_valid = 1'b0;
    junk_data  = '0;
    reset_junk = tb_top_pkg::arg_int("reset_junk", 0) != 0;
    if (reset_junk) process::self().srandom(int'(tb_top_pkg::arg_int("seed", 1)) * 8 + LAYER + 64);
    while (reset_junk) begin
      @(negedge clk);
      junk_valid = !block_ready && !play_valid;
      junk_data  = {$urandom, $urandom};
      if (junk_valid) junk_sent++;
    end
  end

  // LINK CHECKS
`ifndef SYNTHESIS
  a_ready_out_of_reset :
  assert property (@(posedge clk) tvalid && block_ready |-> tready)
  else begin
    errors++;
    if (errors <= SHOWN_ERRORS)
      $display("FAIL layer %0d: tready low with a valid word out of reset", LAYER);
  end

  a_idle_in_reset :
  assert property (@(posedge clk) tvalid && !block_ready |-> !tready)
  else begin
    errors++;
    if (errors <= SHOWN_ERRORS) $display("FAIL layer %0d: tready high in reset", LAYER);
  end
`endif

endmodule
