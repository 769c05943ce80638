interface tb_stream_if;
  logic clk;
  logic rst_n;
  logic flush;
  logic in_valid;
  logic in_ready;
  logic out_valid;
  logic out_ready;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

endinterface
