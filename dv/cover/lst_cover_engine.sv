// Cover points of the encoder lane dispatcher and the projection deal, bound into lst_engine.
module lst_cover_engine #(
    parameter int unsigned LANES = 4,
    parameter int unsigned WAYS  = 1
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            vector_valid,
    input logic                            noroad,
    input logic [LANES-1:0]                lane_free,
    input logic [LANES-1:0]                lane_take,
    input logic [LANES-1:0]                lane_closing,
    input logic [ WAYS-1:0][    LANES-1:0] way_grant,
    input logic [ WAYS-1:0]                trip_valid,
    input logic [ WAYS-1:0]                trip_ready,
    input logic [ WAYS-1:0][          2:0] proj_rsp_valid,
    input logic [ WAYS-1:0][          2:0] proj_rsp_ready
);

  localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;

  // WAY ACTIVITY
  logic [WAYS-1:0] reading;
  logic [WAYS-1:0] dealt;
  logic [WAYS-1:0] waiting;
  logic [WAYS-1:0] moving;

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    assign reading[w] = ((proj_rsp_valid[w] & proj_rsp_ready[w]) != '0);
    assign dealt[w]   = (way_grant[w] != '0);
  end

  assign waiting = trip_valid & ~trip_ready;
  assign moving  = trip_valid & trip_ready;

  // SEED HIT OVER SEVERAL WAYS
  // A lane whose next item of the same seed hit goes to another way
  logic [LANES-1:0]            lane_dealt;
  logic [LANES-1:0][WAY_W-1:0] lane_way;
  logic [LANES-1:0][WAY_W-1:0] last_way;
  logic [LANES-1:0]            open;  // an item of the lane's seed hit was dealt
  logic [LANES-1:0]            spread;

  always_comb begin
    lane_dealt = '0;
    lane_way   = '0;
    for (int w = 0; w < WAYS; w++) begin
      for (int i = 0; i < LANES; i++) begin
        if (way_grant[w][i]) begin
          lane_dealt[i] = 1'b1;
          lane_way[i]   = WAY_W'(w);
        end
      end
    end
  end

  for (genvar i = 0; i < LANES; i++) begin : g_spread
    assign spread[i] = lane_dealt[i] && open[i] && (lane_way[i] != last_way[i]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open     <= '0;
      last_way <= '0;
    end else begin
      for (int i = 0; i < LANES; i++) begin
        if (lane_dealt[i]) last_way[i] <= lane_way[i];
        if (lane_take[i]) open[i] <= lane_dealt[i] && !lane_closing[i];
      end
    end
  end

  // COVER POINTS
  c_dispatch_stall :
  cover property (@(posedge clk) disable iff (!rst_n) vector_valid && !noroad && (lane_free == '0));

  // These need two ways, so they are hit only in builds with P > 1
  c_two_ways_reading :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(reading) >= 2);
  c_two_items_dealt :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(dealt) >= 2);
  c_seed_hit_spread :
  cover property (@(posedge clk) disable iff (!rst_n) spread != '0);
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
    .lane_take     (lane_take),
    .lane_closing  (lane_closing),
    .way_grant     (way_grant),
    .trip_valid    (trip_valid),
    .trip_ready    (trip_ready),
    .proj_rsp_valid(proj_rsp_valid),
    .proj_rsp_ready(proj_rsp_ready)
);
