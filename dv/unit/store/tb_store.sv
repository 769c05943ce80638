// Unit testbench of the hit store at the default and the formal build sizes.
module tb_store;
  import lst_pkg::*;

  // Exit status without the simulator's own abort message after the result line
  import "DPI-C" function void exit(input int status);

  int         passed[2];
  int         failed[2];
  logic [1:0] done;

  store_bench #(
      .CFG (CFG_DEFAULT),
      .NAME("default"),
      .SEED(1)
  ) u_default (
      .passed(passed[0]),
      .failed(failed[0]),
      .done  (done[0])
  );

  store_bench #(
      .CFG (CFG_FORMAL),
      .NAME("formal"),
      .SEED(2)
  ) u_formal (
      .passed(passed[1]),
      .failed(failed[1]),
      .done  (done[1])
  );

  initial begin
    wait (done == 2'b11);
    $finish;
  end

  final begin
    $display("%0d passed, %0d failed", passed[0] + passed[1], failed[0] + failed[1]);
    if (failed[0] + failed[1] != 0) exit(1);
  end

endmodule
