../../../rtl/pkg/lst_pkg.sv
../../../rtl/engine/lst_pse.sv
../common/tb_stream_if.sv
../common/tb_stream_pkg.sv
pse_bench.sv
tb_pse.sv
