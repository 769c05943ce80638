lst_pkg.sv
lst_fifo.sv
lst_rr_arb.sv
lst_ram_sp.sv
lst_ram_1r1w.sv
lst_tab_reg.sv
fakeram7_128x64.sv
fakeram7_64x256.sv
fakeregfile_128x64.sv
lst_store_fill.sv
lst_store_copy.sv
lst_store_seed.sv
lst_store_reader.sv
lst_store.sv
lst_shifter.sv
lst_align.sv
lst_coinc.sv
lst_pse.sv
lst_expand_plan.sv
lst_expand_hits.sv
lst_expand_trip.sv
lst_expand.sv
lst_expand_par.sv
lst_project_search.sv
lst_project_way.sv
lst_project.sv
lst_lane.sv
lst_deal.sv
lst_seed_table.sv
lst_engine.sv
lst_engine_complete_fv.sv
