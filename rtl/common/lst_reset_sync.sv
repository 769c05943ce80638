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
  a_release_sync :
  assert property (@(posedge clk) $rose(rst_n_out) |-> $past(chain[STAGES-2]));
`endif

endmodule
