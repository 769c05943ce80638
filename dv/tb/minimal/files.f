-F ../files.f
tb_top_minimal.sv
