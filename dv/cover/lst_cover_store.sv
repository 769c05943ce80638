// Cover points of the shared head and count lookup, bound into lst_store.
module lst_cover_store #(
    parameter int unsigned READERS = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [READERS-1:0][1:0] lookup_need
);

  // READERS PER LOOKUP PORT
  logic [1:0] port_shared;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      int wanted;
      wanted = 0;
      for (int r = 0; r < READERS; r++) wanted += int'(lookup_need[r][p]);
      port_shared[p] = (wanted >= 2);
    end
  end

  // COVER POINTS
  c_lookup_two_readers :
  cover property (@(posedge clk) disable iff (!rst_n) |port_shared);

endmodule

bind lst_store lst_cover_store #(
    .READERS(READERS)
) u_cover_store (
    .clk        (clk),
    .rst_n      (rst_n),
    .lookup_need(lookup_need)
);
