module tb_axis_sink #(
    parameter int SHOWN_ERRORS = 10
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        tvalid,
    output logic        tready,
    input  logic [63:0] tdata,
    input  logic        tlast
);

  localparam logic [2:0] HEADER_TYPE = 3'd1;

  int unsigned errors;
  int          ready_pct;
  int          stall_cycles;
  int          seed;
  bit          stall_done;
  int          stall_left;

  // BACKPRESSURE
  // With a stall programmed, tready stays low until the first header has
  // been offered and held for that many cycles. Then tready is drawn each
  // cycle with the given percentage.
  initial begin
    ready_pct    = int'(tb_top_pkg::arg_int("ready_pct", 100));
    stall_cycles = int'(tb_top_pkg::arg_int("stall_at_first", 0));
    seed         = int'(tb_top_pkg::arg_int("seed", 1));
    process::self().srandom(seed);
    stall_done = (stall_cycles <= 0);
    stall_left = stall_cycles;
    tready     = 1'b0;
    forever begin
      @(posedge clk);
      if (!stall_done) begin
        if (tvalid && (stall_left < stall_cycles || tdata[63:61] == HEADER_TYPE)) stall_left--;
        if (stall_left <= 0) stall_done = 1'b1;
      end
      if (!stall_done) tready <= 1'b0;
      else if (ready_pct >= 100) tready <= 1'b1;
      else tready <= ($urandom % 100) < ready_pct;
    end
  end

  // AXI4-STREAM RULES
`ifndef SYNTHESIS
  property p_held_while_stalled;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
        tdata
    ) && $stable(
        tlast
    );
  endproperty

  a_held_while_stalled :
  assert property (p_held_while_stalled)
  else begin
    errors++;
    if (errors <= SHOWN_ERRORS) begin
      $display("FAIL track output changed or dropped a word that was not taken");
    end
  end
`endif

endmodule
