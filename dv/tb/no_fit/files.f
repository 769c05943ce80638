-F ../files.f
tb_top_no_fit.sv
