// Cover points of the encoder lane dispatcher and the projection ways, bound into lst_engine.
module lst_cover_engine #(
    parameter int unsigned LANES = 4,
    parameter int unsigned WAYS  = 1,
    parameter int unsigned WAY_W = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 vector_valid,
    input logic                 noroad,
    input logic [    LANES-1:0] lane_free,
    input logic [    LANES-1:0] lane_out_valid,
    input logic [LANES-1:0][WAY_W-1:0] lane_target,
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

  // WAY CHOICE
  logic [WAYS-1:0] shared;  // two lanes offer items to one way
  logic [LANES-1:0] moved;  // a lane offers to a way other than its index modulo P

  for (genvar w = 0; w < WAYS; w++) begin : g_share
    logic [LANES-1:0] offer;
    for (genvar i = 0; i < LANES; i++) begin : g_offer
      assign offer[i] = lane_out_valid[i] && (int'(lane_target[i]) == w);
    end
    assign shared[w] = $countones(offer) >= 2;
  end

  for (genvar i = 0; i < LANES; i++) begin : g_moved
    assign moved[i] = lane_out_valid[i] && (int'(lane_target[i]) != i % WAYS);
  end

  assign waiting = trip_valid & ~trip_ready;
  assign moving  = trip_valid & trip_ready;

  // COVER POINTS
  c_dispatch_stall :
  cover property (@(posedge clk) disable iff (!rst_n) vector_valid && !noroad && (lane_free == '0));

  // These need two ways, so they are hit only in builds with P > 1
  c_two_ways_reading :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(reading) >= 2);
  c_lanes_share_way :
  cover property (@(posedge clk) disable iff (!rst_n) shared != '0);
  c_lane_off_its_way :
  cover property (@(posedge clk) disable iff (!rst_n) moved != '0);
  c_way_stalled_other_moves :
  cover property (@(posedge clk) disable iff (!rst_n) (waiting != '0) && (moving != '0));

endmodule

bind lst_engine lst_cover_engine #(
    .LANES(LANES),
    .WAYS (WAYS),
    .WAY_W(WAY_W)
) u_cover_engine (
    .clk           (clk),
    .rst_n         (rst_n),
    .vector_valid  (coinc_out_valid),
    .noroad        (noroad),
    .lane_free     (lane_free),
    .lane_out_valid(lane_out_valid),
    .lane_target   (lane_target),
    .trip_valid    (trip_valid),
    .trip_ready    (trip_ready),
    .proj_rsp_valid(proj_rsp_valid),
    .proj_rsp_ready(proj_rsp_ready)
);
