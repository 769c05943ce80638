../../../rtl/pkg/lst_pkg.sv
../../../rtl/engine/lst_expand_par.sv
../common/lst_bench_pkg.sv
tb_expand_par.sv
