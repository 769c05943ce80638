// Cover points of the dedup event buffers, bound into lst_dedup.
module lst_cover_dedup (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] buf_used
);

  // COVER POINTS
  // Buffers are taken in turn, so the third one alone is in use every third
  // event. The point asks for all three held at once instead.
  c_dedup_third_buffer :
  cover property (@(posedge clk) disable iff (!rst_n) &buf_used);

endmodule

// The connection lists exactly DEDUP_BUFFERS (3) buffers
bind lst_dedup lst_cover_dedup u_cover_dedup (
    .clk     (clk),
    .rst_n   (rst_n),
    .buf_used({buf_state[2] != BUF_FREE, buf_state[1] != BUF_FREE, buf_state[0] != BUF_FREE})
);
