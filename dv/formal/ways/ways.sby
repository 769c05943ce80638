[tasks]
one
two
four
two_cover cover

[options]
~cover: mode prove
~cover: depth 3
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
one: read_slang -DSYNTHESIS -DLST_LANES_FREE -F engine.f lst_way_check.sv lst_way_bind.sv --top lst_engine_complete_fv -G WAYS=1
two: read_slang -DSYNTHESIS -DLST_LANES_FREE -F engine.f lst_way_check.sv lst_way_bind.sv --top lst_engine_complete_fv -G WAYS=2
four: read_slang -DSYNTHESIS -DLST_LANES_FREE -F engine.f lst_way_check.sv lst_way_bind.sv --top lst_engine_complete_fv -G WAYS=4
two_cover: read_slang -DSYNTHESIS -DLST_LANES_FREE -F engine.f lst_way_check.sv lst_way_bind.sv --top lst_engine_complete_fv -G WAYS=2
prep -top lst_engine_complete_fv
flatten
# The lane outputs, the flush and the projection's input ready become free
# values. The harness assumptions on stores and the other engine then no
# longer reach the checker and are dropped with the logic behind them, and
# the lanes are held to the checker's lane contract.
cutpoint -noscopeinfo w:u_engine.lane_out_valid w:u_engine.lane_out w:u_engine.flush w:u_engine.trip_ready
chformal -assume -remove
chformal -assert2assume n:*.a_lane_*
cutpoint -noscopeinfo t:$mul
opt_clean

[files]
../complete/engine.f
../../../rtl/pkg/lst_pkg.sv
../../../rtl/common/lst_fifo.sv
../../../rtl/common/lst_rr_arb.sv
../../../rtl/common/lst_ram_sp.sv
../../../rtl/common/lst_ram_1r1w.sv
../../../rtl/common/lst_tab_reg.sv
../../../rtl/macro/fakeram7_128x64.sv
../../../rtl/macro/fakeram7_64x256.sv
../../../rtl/macro/fakeregfile_128x64.sv
../../../rtl/store/lst_store_fill.sv
../../../rtl/store/lst_store_copy.sv
../../../rtl/store/lst_store_seed.sv
../../../rtl/store/lst_store_reader.sv
../../../rtl/store/lst_store.sv
../../../rtl/engine/lst_shifter.sv
../../../rtl/engine/lst_align.sv
../../../rtl/engine/lst_coinc.sv
../../../rtl/engine/lst_pse.sv
../../../rtl/engine/lst_expand_plan.sv
../../../rtl/engine/lst_expand_hits.sv
../../../rtl/engine/lst_expand_trip.sv
../../../rtl/engine/lst_expand.sv
../../../rtl/engine/lst_expand_par.sv
../../../rtl/engine/lst_project_search.sv
../../../rtl/engine/lst_project_way.sv
../../../rtl/engine/lst_project.sv
../../../rtl/engine/lst_lane.sv
../../../rtl/engine/lst_deal.sv
../../../rtl/engine/lst_seed_table.sv
../../../rtl/engine/lst_engine.sv
../complete/lst_engine_complete_fv.sv
lst_way_check.sv
lst_way_bind.sv
