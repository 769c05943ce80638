# CLOCK
set clk_period 2780
create_clock -name clk -period $clk_period [get_ports clk]

# PORT DELAYS
# A unit port faces a neighbour's flop or a short handshake term, so each
# side of a boundary gets a quarter of the period at the slow corner. The
# minimum input delay is a fast-corner clock-to-output, and the minimum
# output delay stands for the receiving flop's hold time.
set io_max [expr {0.25 * $clk_period}]
set in_min 40
set out_min -20

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $in_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# EXCEPTIONS
# lst_top takes rst_n straight from the pad and releases it through its
# reset synchronizer, so the port has no cycle relation to clk. The units
# get the synchronized reset, which is timed like any other input.
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) eq "lst_top"} {
  set_false_path -from [get_ports rst_n]
}
