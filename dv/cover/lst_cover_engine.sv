// Cover points of the encoder lane dispatcher and the projection ways, bound into lst_engine.
module lst_cover_engine #(
    parameter int unsigned LANES = 4,
    parameter int unsigned WAYS  = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 vector_valid,
    input logic                 noroad,
    input logic [    LANES-1:0] lane_free,
    input logic [     WAYS-1:0] trip_valid,
    input logic [     WAYS-1:0] trip_ready,
    input logic [WAYS-1:0][2:0] proj_rsp_valid,
    input logic [WAYS-1:0][2:0] proj_rsp_ready
);

  // WAY ACTIVITY
  logic [WAYS-1:0] reading;
  logic [WAYS-1:0] waiting;
  logic [WAYS-1:0] moving;

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    assign reading[w] = ((proj_rsp_valid[w] & proj_rsp_ready[w]) != '0);
  end

  assign waiting = trip_valid & ~trip_ready;
  assign moving  = trip_valid & trip_ready;

  // COVER POINTS
  c_dispatch_stall :
  cover property (@(posedge clk) disable iff (!rst_n) vector_valid && !noroad && (lane_free == '0));

  // Both need two ways, so they are hit only in builds with P > 1
  c_two_ways_reading :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(reading) >= 2);
  c_way_stalled_other_moves :
  cover property (@(posedge clk) disable iff (!rst_n) (waiting != '0) && (moving != '0));

endmodule

bind lst_engine lst_cover_engine #(
    .LANES(LANES),
    .WAYS (WAYS)
) u_cover_engine (
    .clk           (clk),
    .rst_n         (rst_n),
    .vector_valid  (coinc_out_valid),
    .noroad        (noroad),
    .lane_free     (lane_free),
    .trip_valid    (trip_valid),
    .trip_ready    (trip_ready),
    .proj_rsp_valid(proj_rsp_valid),
    .proj_rsp_ready(proj_rsp_ready)
);
