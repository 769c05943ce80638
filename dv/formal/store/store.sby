[tasks]
fill
read

[options]
fill: mode prove
fill: depth 3
read: mode bmc
read: depth 11

[engines]
smtbmc bitwuzla

[script]
fill: read_slang -DSYNTHESIS lst_pkg.sv lst_fifo.sv lst_rr_arb.sv lst_ram_sp.sv fakeram7_128x64.sv fakeram7_64x256.sv lst_store.sv lst_store_shape_check.sv lst_store_fill_fv.sv --top lst_store_fill_fv
read: read_slang -DSYNTHESIS lst_pkg.sv lst_fifo.sv lst_rr_arb.sv lst_ram_sp.sv fakeram7_128x64.sv fakeram7_64x256.sv lst_store.sv lst_store_check.sv lst_store_fv.sv --top lst_store_fv
fill: prep -top lst_store_fill_fv
read: prep -top lst_store_fv

[files]
../../../rtl/pkg/lst_pkg.sv
../../../rtl/common/lst_fifo.sv
../../../rtl/common/lst_rr_arb.sv
../../../rtl/common/lst_ram_sp.sv
../../../rtl/macro/fakeram7_128x64.sv
../../../rtl/macro/fakeram7_64x256.sv
../../../rtl/store/lst_store.sv
lst_store_check.sv
lst_store_shape_check.sv
lst_store_fill_fv.sv
lst_store_fv.sv
