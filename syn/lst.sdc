# CLOCK
# 360 MHz, a period of 2777.78 ps
set clk_period [expr {1.0e6 / 360.0}]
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

# A unit layout refers its port delays to the clock as it arrives at one of
# its own flops, because in the chip the flops across each boundary are
# leaves of the same balanced tree. The ideal edge would instead leave the
# whole insertion delay of the unit's tree to hold repair at every input.
# The flop is the end of the shortest path from a data input other than the
# reset, so it is placed next to the ports, and the netlist fixes the
# choice. Before CTS its clock pin is ideal, as is the edge. The top keeps
# the ideal edge at its pads.
set reference {}
if {[info exists ::env(DESIGN_NAME)] && [string match lst_*_layout $::env(DESIGN_NAME)]} {
  set sources {}
  foreach port $data_inputs {
    if {[get_name $port] ne "rst_n"} {
      lappend sources $port
    }
  }
  # Macros are registers to the timer as well, and the layer search's pin
  # sits its own insertion delay ahead of its flops, so only cells of the
  # standard cell library can give the reference.
  set flop {}
  foreach path [find_timing_paths -unconstrained -path_delay min -group_path_count 1000 \
                  -endpoint_path_count 1 -from $sources -to [all_registers -edge_triggered -data_pins]] {
    set cell [get_cells -of_objects [get_property $path endpoint]]
    if {![[sta::sta_to_db_inst $cell] isBlock]} {
      set flop $cell
      break
    }
  }
  if {$flop eq ""} {
    error "lst.sdc: no flop is reached from a data input"
  }
  set clock_pin [get_pins -of_objects $flop -filter "is_clock==1"]
  if {[llength $clock_pin] != 1} {
    error "lst.sdc: flop [get_name $flop] has no single clock pin"
  }
  set reference [list -reference_pin $clock_pin]
}

set_input_delay -max $io_max -clock clk {*}$reference $data_inputs
set_input_delay -min $in_min -clock clk {*}$reference $data_inputs
set_output_delay -max $io_max -clock clk {*}$reference [all_outputs]
set_output_delay -min $out_min -clock clk {*}$reference [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# EXCEPTIONS
# lst_top takes rst_n straight from the pad and releases it through its
# reset synchronizer, so the port has no cycle relation to clk. The units
# get the synchronized reset, which is timed like any other input.
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) eq "lst_top"} {
  set_false_path -from [get_ports rst_n]
}
