// Turn bound of a round-robin arbiter whose grant is taken every cycle, bound into lst_rr_arb.
module lst_rr_arb_turn #(
    parameter int unsigned N = 2
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         take,
    input logic [N-1:0] grant,
    input logic [N-1:0] priority_mask
);

  localparam int unsigned CW = $clog2(N + 1) + 1;

  // FIRST REQUESTER IN TURN
  logic [CW-1:0] start;

  always_comb begin
    start = CW'(N);
    for (int i = N - 1; i >= 0; i--) begin
      if (priority_mask[i]) start = CW'(i);
    end
  end

  // WAITS
  // A requester that keeps asking waits less than N cycles. Its wait plus
  // its place after the pointer stays below N, which makes the bound
  // inductive.
  logic [N-1:0][CW-1:0] wait_q;
  logic [N-1:0]         turn_ok;

  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      wait_q[i] <= (rst_n && req[i] && !grant[i]) ? wait_q[i] + 1'b1 : '0;
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_req
    logic [CW-1:0] rank;

    assign rank = (CW'(i) >= start) ? CW'(i) - start : CW'(i + N) - start;
    assign turn_ok[i] = ((wait_q[i] == '0) || (wait_q[i] + rank < CW'(N)))
        && (!req[i] || grant[i] || (wait_q[i] + 1'b1 < CW'(N)));
  end

  p_arb_turn :
  assert property (@(posedge clk) !rst_n || !take
    || ((start < CW'(N)) && (priority_mask == ({N{1'b1}} << start)) && (&turn_ok)));

endmodule

bind lst_rr_arb lst_rr_arb_turn #(
    .N(N)
) u_turn (
    .clk          (clk),
    .rst_n        (rst_n),
    .req          (req),
    .take         (take),
    .grant        (grant),
    .priority_mask(priority_mask)
);
