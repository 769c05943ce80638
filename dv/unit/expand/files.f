../../../rtl/pkg/lst_pkg.sv
../../../rtl/common/lst_fifo.sv
../../../rtl/common/lst_rr_arb.sv
../../../rtl/common/lst_ram_sp.sv
../../../rtl/common/lst_ram_1r1w.sv
../../../rtl/macro/fakeram7_128x64.sv
../../../rtl/macro/fakeram7_64x256.sv
../../../rtl/macro/fakeregfile_128x64.sv
../../../rtl/store/lst_store_fill.sv
../../../rtl/store/lst_store_copy.sv
../../../rtl/store/lst_store_seed.sv
../../../rtl/store/lst_store_reader.sv
../../../rtl/store/lst_store.sv
../../../rtl/engine/lst_expand_plan.sv
../../../rtl/engine/lst_expand_hits.sv
../../../rtl/engine/lst_expand_trip.sv
../../../rtl/engine/lst_expand.sv
../../../rtl/engine/lst_pse.sv
../../../rtl/engine/lst_lane.sv
../engine/tb_seed_model_pkg.sv
../engine/tb_store_reader.sv
tb_expand.sv
