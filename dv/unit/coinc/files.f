../../../rtl/pkg/lst_pkg.sv
../../../rtl/engine/lst_coinc.sv
coinc_bench.sv
tb_coinc.sv
