// Synchronous valid/ready FIFO in flops with a flush.
module lst_fifo #(
    parameter  type         T     = logic             [7:0],
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CW    = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,

    output logic out_valid,
    input  logic out_ready,
    output T     out_data,

    output logic [CW-1:0] count
);

  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  T              mem    [DEPTH];
  logic [AW-1:0] wr_ptr;
  logic [AW-1:0] rd_ptr;
  logic          push;
  logic          pop;

  assign in_ready  = (count < CW'(DEPTH));
  assign out_valid = (count != '0);
  assign out_data  = mem[rd_ptr];
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;

  function automatic logic [AW-1:0] next_ptr(input logic [AW-1:0] ptr);
    return (ptr == AW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else if (flush) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) wr_ptr <= next_ptr(wr_ptr);
      if (pop) rd_ptr <= next_ptr(rd_ptr);
      count <= count + CW'(push) - CW'(pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) mem[wr_ptr] <= in_data;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Where DEPTH fills the count field the range check is a constant
  if ((2 ** CW) - 1 > DEPTH) begin : g_count_range
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) count <= CW'(DEPTH));
  end
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  a_ptr_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_ptr == rd_ptr) == ((count == '0) || (count == CW'(DEPTH))));
`endif

endmodule
