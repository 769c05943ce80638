// Engine testbench, engines A and B side by side.
module tb_engine;
  import lst_pkg::*;

  localparam int WATCHDOG = 1_000_000;

  // Exit status without the simulator's own abort message after the result line
  import "DPI-C" function void exit(input int status);

  logic clk;
  int   passed[2];
  int   failed[2];
  bit   done  [2];
  int   cycle;

  // A run picks its random stream with +seed
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    clk = 1'b0;
  end

  always #5 clk = !clk;

  tb_engine_bench #(
      .ENGINE(1'b0)
  ) u_bench_a (
      .clk   (clk),
      .passed(passed[0]),
      .failed(failed[0]),
      .done  (done[0])
  );

  tb_engine_bench #(
      .ENGINE(1'b1)
  ) u_bench_b (
      .clk   (clk),
      .passed(passed[1]),
      .failed(failed[1]),
      .done  (done[1])
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("watchdog: no end after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed[0] + passed[1], failed[0] + failed[1] + 1);
      exit(1);
    end
    if (done[0] && done[1]) begin
      $display("%0d passed, %0d failed", passed[0] + passed[1], failed[0] + failed[1]);
      if (failed[0] + failed[1] != 0) exit(1);
      $finish;
    end
  end

endmodule
