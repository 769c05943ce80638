// Top-level testbench on the minimal build.
module tb_top_minimal;

  tb_top #(.CFG(lst_pkg::CFG_MINIMAL)) u_tb ();

endmodule
