// Top-level testbench on the build without the fitter.
module tb_top_no_fit;

  tb_top #(.CFG(lst_pkg::CFG_NO_FIT)) u_tb ();

endmodule
