// Cover points of the event start rules, bound into lst_evseq.
module lst_cover_evseq (
    input logic clk,
    input logic rst_n,
    input logic head_ready,
    input logic engines_free,
    input logic dedup_free
);

  // COVER POINTS
  // A start that only waits for the emission of event k-3
  c_start_held_emission :
  cover property (@(posedge clk) disable iff (!rst_n) head_ready && engines_free && !dedup_free);

endmodule

bind lst_evseq lst_cover_evseq u_cover_evseq (
    .clk         (clk),
    .rst_n       (rst_n),
    .head_ready  ((count_q != '0) && (head.cut || (&owner_q[head.buf_sel].closed))),
    .engines_free(engines_free),
    .dedup_free  (dedup_free)
);
