../../../rtl/pkg/lst_pkg.sv
../../../rtl/common/lst_fifo.sv
../../../rtl/common/lst_ram_1r1w.sv
../../../rtl/macro/fakeregfile_128x64.sv
../../../rtl/engine/lst_expand_plan.sv
../../../rtl/engine/lst_expand_hits.sv
../../../rtl/engine/lst_expand_trip.sv
../../../rtl/engine/lst_expand.sv
../engine/tb_seed_model_pkg.sv
../engine/tb_store_reader.sv
tb_expand.sv
