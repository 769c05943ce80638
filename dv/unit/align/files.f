../../../rtl/pkg/lst_pkg.sv
../../../rtl/engine/lst_shifter.sv
../../../rtl/engine/lst_align.sv
align_bench.sv
tb_align.sv
