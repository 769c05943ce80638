// Top-level testbench on the build without the R-z filter.
module tb_top_no_rz;

  tb_top #(.CFG(lst_pkg::CFG_NO_RZ)) u_tb ();

endmodule
