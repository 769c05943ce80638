// One-port RAM wrapper, one cycle read latency, read data held between reads.
module lst_ram_sp #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  localparam int unsigned BITS = WIDTH * DEPTH;

  if (BITS > 4096 && WIDTH == 64 && DEPTH == 128) begin : g_ram_128x64
    fakeram7_128x64 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (en)
    );
  end else if (BITS > 4096 && WIDTH <= 256 && DEPTH == 64) begin : g_ram_64x256
    // The macro is wider than the row; its upper bits are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [255:0] macro_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    fakeram7_64x256 u_macro (
        .rd_out (macro_rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (256'(wdata)),
        .clk    (clk),
        .ce_in  (en)
    );

    assign rdata = macro_rdata[WIDTH-1:0];
  end else begin : g_flops
    if (BITS > 4096) begin : g_no_macro
      $error("lst_ram_sp: no macro for this shape");
    end

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end

endmodule
