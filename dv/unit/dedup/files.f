../../../rtl/pkg/lst_pkg.sv
../common/lst_bench_pkg.sv
../../../rtl/common/lst_tab_reg.sv
../../../rtl/common/lst_ram_sp.sv
../../../rtl/macro/fakeram7_128x64.sv
../../../rtl/back/lst_dedup_buffer.sv
../../../rtl/back/lst_dedup_survive.sv
../../../rtl/back/lst_dedup.sv
tb_dedup.sv
