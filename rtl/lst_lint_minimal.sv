// Minimal build of the top level, for lint only.
module lst_lint_minimal;

`ifndef LST_TOP
  `define LST_TOP lst_top
`endif

  // Ports stay open because lint only needs the parameterized hierarchy
  `LST_TOP #(.CFG(lst_pkg::CFG_MINIMAL)) u_top ();

endmodule
