// Cover points of the encoder lane dispatcher, bound into lst_engine.
module lst_cover_engine #(
    parameter int unsigned LANES = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             vector_valid,
    input logic             noroad,
    input logic [LANES-1:0] lane_free
);

  // COVER POINTS
  c_dispatch_stall :
  cover property (@(posedge clk) disable iff (!rst_n) vector_valid && !noroad && (lane_free == '0));

endmodule

bind lst_engine lst_cover_engine #(
    .LANES(LANES)
) u_cover_engine (
    .clk         (clk),
    .rst_n       (rst_n),
    .vector_valid(coinc_out_valid),
    .noroad      (noroad),
    .lane_free   (lane_free)
);
