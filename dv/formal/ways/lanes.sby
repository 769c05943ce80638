[tasks]
a_one
a_two
b_two

[options]
mode bmc
# With the completion properties, step 32 alone took 950 to 1,380 s, so
# steps 32 to 35 no longer fit the 30-minute limit of a task
depth 32

[engines]
abc bmc3

[script]
a_one: read_slang -DSYNTHESIS -F engine.f lst_way_check.sv lst_way_bind.sv --top lst_engine_complete_fv -G ENGINE=0
a_two: read_slang -DSYNTHESIS -F engine.f lst_way_check.sv lst_way_bind.sv --top lst_engine_complete_fv -G ENGINE=0 -G WAYS=2
b_two: read_slang -DSYNTHESIS -F engine.f lst_way_check.sv lst_way_bind.sv --top lst_engine_complete_fv -G ENGINE=1 -G WAYS=2
prep -top lst_engine_complete_fv
flatten
# Products and the projection's carry-save sums become free values, as in
# the completion proofs
cutpoint -noscopeinfo t:$mul
cutpoint -noscopeinfo w:*.u_way.g_part?*?.phi_part w:*.u_way.g_part?*?.z_part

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
