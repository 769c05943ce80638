../../../rtl/pkg/lst_pkg.sv
../../../rtl/engine/lst_coinc.sv
../common/tb_stream_if.sv
../common/tb_stream_pkg.sv
coinc_bench.sv
tb_coinc.sv
