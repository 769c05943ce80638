// Round-robin arbiter; the pointer moves past a granted requester when it is taken.
module lst_rr_arb #(
    parameter int unsigned N = 2
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic         take,   // the grant was used this cycle
    output logic [N-1:0] grant
);

  logic [N-1:0] priority_mask;  // requesters at or after the pointer
  logic [N-1:0] req_high;
  logic [N-1:0] grant_high;
  logic [N-1:0] grant_low;

  assign req_high = req & priority_mask;

  // LOWEST SET BIT
  always_comb begin
    grant_high = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (req_high[i]) grant_high = '0 | (N'(1) << i);
    end
    grant_low = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (req[i]) grant_low = '0 | (N'(1) << i);
    end
  end

  assign grant = (req_high != '0) ? grant_high : grant_low;

  // POINTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask <= '1;
    end else if (take && (grant != '0)) begin
      // Mask keeps every requester above the granted one
      priority_mask <= ~((grant << 1) - 1'b1) & ~grant;
      if (grant[N-1]) priority_mask <= '1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_grant_req :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> (grant != '0));
`endif

endmodule
