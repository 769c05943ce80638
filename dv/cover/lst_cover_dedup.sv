// Cover points of the dedup event buffers, bound into lst_dedup.
module lst_cover_dedup (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] buf_used
);

  if (lst_pkg::DEDUP_BUFFERS != 3) begin : g_buffer_check
    $error("lst_cover_dedup: the bind lists 3 dedup buffers, not %0d", lst_pkg::DEDUP_BUFFERS);
  end

  // COVER POINTS
  // Buffers are taken in turn, so the third one alone is in use every third
  // event. The point asks for all three held at once instead.
  c_dedup_third_buffer :
  cover property (@(posedge clk) disable iff (!rst_n) &buf_used);

endmodule

bind lst_dedup lst_cover_dedup u_cover_dedup (
    .clk     (clk),
    .rst_n   (rst_n),
    .buf_used({buf_state[2] != BUF_FREE, buf_state[1] != BUF_FREE, buf_state[0] != BUF_FREE})
);
