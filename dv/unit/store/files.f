+incdir+../../formal/store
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
../../formal/store/lst_store_shadow.sv
../../formal/store/lst_store_check.sv
../../formal/store/lst_store_reader_inv.sv
../../formal/store/lst_store_shape_check.sv
../../formal/store/lst_store_view.sv
store_bench.sv
../common/tb_bench_final.sv
tb_store.sv
