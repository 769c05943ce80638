// Cover points of the shared head and count lookup, the read copies and two-hit responses, bound into lst_store.
module lst_cover_store #(
    parameter int unsigned READERS = 2,
    parameter int unsigned COPIES  = 1,
    parameter type         rsp_t   = lst_pkg::lst_rdpair_t
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [READERS-1:0][1:0] lookup_need,
    input logic [ COPIES-1:0][1:0] copy_read,
    input logic [READERS-1:0]      rd_rsp_valid,
    input logic [READERS-1:0]      rd_rsp_ready,
    input rsp_t [READERS-1:0]      rd_rsp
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

  // RESPONSES WITH A HIT OF EACH BANK
  logic [READERS-1:0] two_hits;

  for (genvar r = 0; r < READERS; r++) begin : g_reader
    assign two_hits[r] = rd_rsp_valid[r] && rd_rsp_ready[r] && (rd_rsp[r].valid == 2'b11);
  end

  // COVER POINTS
  c_lookup_two_readers :
  cover property (@(posedge clk) disable iff (!rst_n) |port_shared);

  c_rsp_two_hits :
  cover property (@(posedge clk) disable iff (!rst_n) |two_hits);

  // Two readers served by two copies of one bank in the same cycle
  if (COPIES > 1) begin : g_copies
    logic [1:0][COPIES-1:0] bank_read;

    for (genvar c = 0; c < COPIES; c++) begin : g_copy
      assign bank_read[0][c] = copy_read[c][0];
      assign bank_read[1][c] = copy_read[c][1];
    end

    c_bank_two_copies :
    cover property (@(posedge clk) disable iff (!rst_n) ($countones(
        bank_read[0]
    ) >= 2) || ($countones(
        bank_read[1]
    ) >= 2));
  end

endmodule

bind lst_store lst_cover_store #(
    .READERS(READERS),
    .COPIES (COPIES),
    .rsp_t  (rsp_t)
) u_cover_store (
    .clk         (clk),
    .rst_n       (rst_n),
    .lookup_need (lookup_need),
    .copy_read   (copy_read),
    .rd_rsp_valid(rd_rsp_valid),
    .rd_rsp_ready(rd_rsp_ready),
    .rd_rsp      (rd_rsp)
);
