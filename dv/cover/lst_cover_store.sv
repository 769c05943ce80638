// Cover points of the shared head and count lookup and of the read copies, bound into lst_store.
module lst_cover_store #(
    parameter int unsigned READERS = 2,
    parameter int unsigned COPIES  = 1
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

  // Two readers served by two copies of one bank in the same cycle
  if (COPIES > 1) begin : g_copies
    logic [1:0][COPIES-1:0] copy_read;

    for (genvar c = 0; c < COPIES; c++) begin : g_copy
      assign copy_read[0][c] = lst_store.g_copy[c].read_en[0];
      assign copy_read[1][c] = lst_store.g_copy[c].read_en[1];
    end

    c_bank_two_copies :
    cover property (@(posedge clk) disable iff (!rst_n) ($countones(
        copy_read[0]
    ) >= 2) || ($countones(
        copy_read[1]
    ) >= 2));
  end

endmodule

bind lst_store lst_cover_store #(
    .READERS(READERS),
    .COPIES (COPIES)
) u_cover_store (
    .clk        (clk),
    .rst_n      (rst_n),
    .lookup_need(lookup_need)
);
