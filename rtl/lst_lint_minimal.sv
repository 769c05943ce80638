// Top level in a build other than the default, for lint only.
module lst_lint_minimal;

`ifndef LST_TOP
  `define LST_TOP lst_top
`endif
`ifndef LST_CFG
  `define LST_CFG lst_pkg::CFG_MINIMAL
`endif

  // Ports stay open because lint only needs the parameterized hierarchy
  `LST_TOP #(.CFG(`LST_CFG)) u_top ();

endmodule
