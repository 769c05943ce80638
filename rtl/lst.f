pkg/lst_pkg.sv
common/lst_fifo.sv
common/lst_rr_arb.sv
common/lst_ram_sp.sv
common/lst_ram_1r1w.sv
common/lst_reset_sync.sv
common/lst_tab_reg.sv
macro/fakeram7_128x64.sv
macro/fakeram7_64x256.sv
macro/fakeregfile_128x64.sv
ingest/lst_ingest.sv
store/lst_store_fill.sv
store/lst_store_copy.sv
store/lst_store_seed.sv
store/lst_store_reader.sv
store/lst_store.sv
evseq/lst_evseq.sv
engine/lst_shifter.sv
engine/lst_align.sv
engine/lst_coinc.sv
engine/lst_pse.sv
engine/lst_expand_plan.sv
engine/lst_expand_hits.sv
engine/lst_expand_trip.sv
engine/lst_expand.sv
engine/lst_expand_par.sv
engine/lst_project_search.sv
engine/lst_project_way.sv
engine/lst_project.sv
engine/lst_lane.sv
engine/lst_deal.sv
engine/lst_seed_table.sv
engine/lst_engine.sv
back/lst_fit_resid.sv
back/lst_fit_update.sv
back/lst_fit_chi.sv
back/lst_fit.sv
back/lst_dedup_buffer.sv
back/lst_dedup_survive.sv
back/lst_dedup.sv
back/lst_egress.sv
csr/lst_csr_pkg.sv
csr/lst_csr_tables.sv
csr/lst_csr_counters.sv
csr/lst_csr.sv
lst_top.sv
