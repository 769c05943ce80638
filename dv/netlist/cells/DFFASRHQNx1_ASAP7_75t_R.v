// Flop with asynchronous set and reset of the ASAP7 library, for Verilator.
// The two are folded into one asynchronous load, because Yosys takes no
// more than one. Both low gives QN = 0, as in the platform's UDP table.
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);

  wire load = !(RESETN && SETN);

  always @(posedge CLK or posedge load) begin
    if (load) QN <= SETN;
    else QN <= ~D;
  end

endmodule
