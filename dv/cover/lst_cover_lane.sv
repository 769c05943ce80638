// Cover points of one encoder lane, bound into every lst_lane.
module lst_cover_lane (
    input logic clk,
    input logic rst_n,
    input logic load,
    input logic load_valid,
    input logic road_ready
);

  // COVER POINTS
  // The report keeps c_lane_vector apart for every lane instance
  c_lane_vector :
  cover property (@(posedge clk) disable iff (!rst_n) load && load_valid);
  c_road_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) !road_ready);

endmodule

bind lst_lane lst_cover_lane u_cover_lane (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (load),
    .load_valid(load_valid),
    .road_ready(pse_out_ready)
);
