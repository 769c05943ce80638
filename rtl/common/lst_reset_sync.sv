// Asynchronous-assert, synchronous-release reset synchronizer.
module lst_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic [STAGES-1:0] chain;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      chain <= '0;
    end else begin
      chain <= {chain[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_out = chain[STAGES-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  // Clock edges seen with the input released, counted up to STAGES
  int unsigned released;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      released <= 0;
    end else if (released < STAGES) begin
      released <= released + 1;
    end
  end

  // The output leaves reset exactly STAGES edges after the input and never
  // early, so every flop behind it sees a full synchronizer chain
  a_release_after_stages :
  assert property (@(posedge clk) disable iff (!rst_n_in) rst_n_out == (released == STAGES));
`endif

endmodule
