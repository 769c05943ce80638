// One-read one-write RAM wrapper, one cycle read latency.
module lst_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             re,
    input  logic [   AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata,
    input  logic             we,
    input  logic [   AW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata
);

  localparam int unsigned BITS = WIDTH * DEPTH;

  if (BITS > 4096 && WIDTH == 64 && DEPTH % 128 == 0) begin : g_regfile
    // Depth is made of 128-row macros side by side in address
    localparam int unsigned PARTS = DEPTH / 128;
    logic [PARTS-1:0][63:0] part_rdata;
    logic [   AW-1:0]       raddr_q;

    for (genvar p = 0; p < PARTS; p++) begin : g_part
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (re && ((32'(raddr) >> 7) == 32'(p))),
          .raddr_in (raddr[6:0]),
          .rdata_out(part_rdata[p]),
          .wclk     (clk),
          .wen_in   (we && ((32'(waddr) >> 7) == 32'(p))),
          .waddr_in (waddr[6:0]),
          .wdata_in (wdata),
          .wmask_in ('1)
      );
    end

    always_ff @(posedge clk) begin
      if (re) raddr_q <= raddr;
    end

    assign rdata = part_rdata[32'(raddr_q)>>7];
  end else begin : g_flops
    if (BITS > 4096) begin : g_no_macro
      $error("lst_ram_1r1w: no macro for this shape");
    end

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) mem[waddr] <= wdata;
      if (re) rdata <= mem[raddr];
    end
  end

endmodule
