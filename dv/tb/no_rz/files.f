-F ../files.f
tb_top_no_rz.sv
