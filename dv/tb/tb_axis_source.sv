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

  int unsigned errors;
  longint      sent;
  longint      cycle;  // stream cycle that the next edge starts
  int          index;
  bit          playing;

  // PLAYBACK
  // The word of stream cycle c is driven in the cycle that begins at the edge
  // where cycle == c. A word is gone after its cycle, so the link never waits.
  initial begin
    tvalid  = 1'b0;
    tdata   = '0;
    playing = 1'b0;
    forever begin
      @(posedge clk);
      if (!play) begin
        playing = 1'b0;
        tvalid <= 1'b0;
        continue;
      end
      if (!playing) begin
        playing = 1'b1;
        cycle   = 0;
        index   = 0;
      end
      if (index < tb_top_pkg::hit_cycle[LAYER-1].size() &&
          tb_top_pkg::hit_cycle[LAYER-1][index] == cycle) begin
        tvalid <= 1'b1;
        tdata  <= tb_top_pkg::hit_word[LAYER-1][index];
        index++;
        sent++;
      end else begin
        tvalid <= 1'b0;
      end
      cycle++;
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
