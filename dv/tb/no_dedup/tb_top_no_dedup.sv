// Top-level testbench on the build without duplicate removal.
module tb_top_no_dedup;

  tb_top #(.CFG(lst_pkg::CFG_NO_DEDUP)) u_tb ();

endmodule
