// Top-level testbench on the synthesized netlist at CFG_NETLIST.
module tb_netlist;

  tb_top #(.CFG(lst_pkg::CFG_NETLIST)) u_tb ();

endmodule
