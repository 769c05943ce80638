../../rtl/pkg/lst_pkg.sv
../tb/tb_top_pkg.sv
../tb/tb_perf.sv
../tb/tb_apb_master.sv
../tb/tb_axis_source.sv
../tb/tb_axis_sink.sv
../tb/tb_top.sv
lst_top.sv
tb_netlist.sv
