-F ../../rtl/lst.f
tb_top_pkg.sv
tb_perf.sv
tb_apb_master.sv
tb_axis_source.sv
tb_axis_sink.sv
tb_top.sv
