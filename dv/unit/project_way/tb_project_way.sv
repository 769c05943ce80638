// Unit testbench of one projection way, engines A and B, default and minimal builds.
module tb_project_way;
  import lst_pkg::*;

  localparam int WATCHDOG = 400_000;
  localparam int BENCHES = 4;

  // Exit status without the simulator's own abort message after the result line
  import "DPI-C" function void exit(input int status);

  logic clk;
  int   passed [BENCHES];
  int   failed [BENCHES];
  bit   done   [BENCHES];
  int   cycle;
  int   pass_sum;
  int   fail_sum;

  initial clk = 1'b0;
  always #5 clk = !clk;

  for (genvar b = 0; b < BENCHES; b++) begin : g_bench
    tb_project_way_bench #(
        .CFG   ((b < 2) ? CFG_DEFAULT : CFG_MINIMAL),
        .ENGINE(1'(b % 2))
    ) u_bench (
        .clk   (clk),
        .passed(passed[b]),
        .failed(failed[b]),
        .done  (done[b])
    );
  end

  always_comb begin
    pass_sum = 0;
    fail_sum = 0;
    for (int b = 0; b < BENCHES; b++) begin
      pass_sum += passed[b];
      fail_sum += failed[b];
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("watchdog: no end after %0d cycles", cycle);
      $display("%0d passed, %0d failed", pass_sum, fail_sum + 1);
      exit(1);
    end
    if (done.and()) begin
      $display("%0d passed, %0d failed", pass_sum, fail_sum);
      if (fail_sum != 0) exit(1);
      $finish;
    end
  end

endmodule
