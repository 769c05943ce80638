../../../rtl/pkg/lst_pkg.sv
../../../rtl/engine/lst_pse.sv
pse_bench.sv
tb_pse.sv
