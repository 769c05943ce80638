[tasks]
fill
read_shape read step
read_turn read
read_r0 read step
read_r0b0 read step
read_r0b1 read step
read_r1 read step
read_r1b0 read step
read_r1b1 read step
read_r2 read step
read_r2b0 read step
read_r2b1 read step

[options]
mode prove
fill: depth 3
step: depth 1
read_turn: depth 2

[engines]
smtbmc bitwuzla

[script]
fill: read_slang -DSYNTHESIS lst_pkg.sv lst_fifo.sv lst_rr_arb.sv lst_ram_sp.sv lst_ram_1r1w.sv fakeram7_128x64.sv fakeram7_64x256.sv fakeregfile_128x64.sv lst_store_fill.sv lst_store_copy.sv lst_store_seed.sv lst_store_reader.sv lst_store.sv lst_store_shadow.sv lst_store_shape_check.sv lst_store_view.sv lst_store_fill_fv.sv --top lst_store_fill_fv
read_shape: read_slang -DSYNTHESIS -G PART=1 lst_pkg.sv lst_fifo.sv lst_rr_arb.sv lst_ram_sp.sv lst_ram_1r1w.sv fakeram7_128x64.sv fakeram7_64x256.sv fakeregfile_128x64.sv lst_store_fill.sv lst_store_copy.sv lst_store_seed.sv lst_store_reader.sv lst_store.sv lst_store_shadow.sv lst_store_shape_check.sv lst_store_view.sv lst_store_check.sv lst_store_reader_inv.sv lst_store_fv.sv --top lst_store_fv
read_turn: read_slang -DSYNTHESIS -G PART=0 lst_pkg.sv lst_fifo.sv lst_rr_arb.sv lst_ram_sp.sv lst_ram_1r1w.sv fakeram7_128x64.sv fakeram7_64x256.sv fakeregfile_128x64.sv lst_store_fill.sv lst_store_copy.sv lst_store_seed.sv lst_store_reader.sv lst_store.sv lst_store_shadow.sv lst_store_shape_check.sv lst_store_view.sv lst_store_check.sv lst_store_reader_inv.sv lst_store_fv.sv lst_rr_arb_turn.sv --top lst_store_fv
read_r0: read_slang -DSYNTHESIS -G PART=2 lst_pkg.sv lst_fifo.sv lst_rr_arb.sv lst_ram_sp.sv lst_ram_1r1w.sv fakeram7_128x64.sv fakeram7_64x256.sv fakeregfile_128x64.sv lst_store_fill.sv lst_store_copy.sv lst_store_seed.sv lst_store_reader.sv lst_store.sv lst_store_shadow.sv lst_store_shape_check.sv lst_store_view.sv lst_store_check.sv lst_store_reader_inv.sv lst_store_fv.sv --top lst_store_fv
read_r0b0: read_slang -DSYNTHESIS -G PART=3 lst_pkg.sv lst_fifo.sv lst_rr_arb.sv lst_ram_sp.sv lst_ram_1r1w.sv fakeram7_128x64.sv fakeram7_64x256.sv fakeregfile_128x64.sv lst_store_fill.sv lst_store_copy.sv lst_store_seed.sv lst_store_reader.sv lst_store.sv lst_store_shadow.sv lst_store_shape_check.sv lst_store_view.sv lst_store_check.sv lst_store_reader_inv.sv lst_store_fv.sv --top lst_store_fv
read_r0b1: read_slang -DSYNTHESIS -G PART=4 lst_pkg.sv lst_fifo.sv lst_rr_arb.sv lst_ram_sp.sv lst_ram_1r1w.sv fakeram7_128x64.sv fakeram7_64x256.sv fakeregfile_128x64.sv lst_store_fill.sv lst_store_copy.sv lst_store_seed.sv lst_store_reader.sv lst_store.sv lst_store_shadow.sv lst_store_shape_check.sv lst_store_view.sv lst_store_check.sv lst_store_reader_inv.sv lst_store_fv.sv --top lst_store_fv
read_r1: read_slang -DSYNTHESIS -G PART=5 lst_pkg.sv lst_fifo.sv lst_rr_arb.sv lst_ram_sp.sv lst_ram_1r1w.sv fakeram7_128x64.sv fakeram7_64x256.sv fakeregfile_128x64.sv lst_store_fill.sv lst_store_copy.sv lst_store_seed.sv lst_store_reader.sv lst_store.sv lst_store_shadow.sv lst_store_shape_check.sv lst_store_view.sv lst_store_check.sv lst_store_reader_inv.sv lst_store_fv.sv --top lst_store_fv
read_r1b0: read_slang -DSYNTHESIS -G PART=6 lst_pkg.sv lst_fifo.sv lst_rr_arb.sv lst_ram_sp.sv lst_ram_1r1w.sv fakeram7_128x64.sv fakeram7_64x256.sv fakeregfile_128x64.sv lst_store_fill.sv lst_store_copy.sv lst_store_seed.sv lst_store_reader.sv lst_store.sv lst_store_shadow.sv lst_store_shape_check.sv lst_store_view.sv lst_store_check.sv lst_store_reader_inv.sv lst_store_fv.sv --top lst_store_fv
read_r1b1: read_slang -DSYNTHESIS -G PART=7 lst_pkg.sv lst_fifo.sv lst_rr_arb.sv lst_ram_sp.sv lst_ram_1r1w.sv fakeram7_128x64.sv fakeram7_64x256.sv fakeregfile_128x64.sv lst_store_fill.sv lst_store_copy.sv lst_store_seed.sv lst_store_reader.sv lst_store.sv lst_store_shadow.sv lst_store_shape_check.sv lst_store_view.sv lst_store_check.sv lst_store_reader_inv.sv lst_store_fv.sv --top lst_store_fv
read_r2: read_slang -DSYNTHESIS -G PART=8 lst_pkg.sv lst_fifo.sv lst_rr_arb.sv lst_ram_sp.sv lst_ram_1r1w.sv fakeram7_128x64.sv fakeram7_64x256.sv fakeregfile_128x64.sv lst_store_fill.sv lst_store_copy.sv lst_store_seed.sv lst_store_reader.sv lst_store.sv lst_store_shadow.sv lst_store_shape_check.sv lst_store_view.sv lst_store_check.sv lst_store_reader_inv.sv lst_store_fv.sv --top lst_store_fv
read_r2b0: read_slang -DSYNTHESIS -G PART=9 lst_pkg.sv lst_fifo.sv lst_rr_arb.sv lst_ram_sp.sv lst_ram_1r1w.sv fakeram7_128x64.sv fakeram7_64x256.sv fakeregfile_128x64.sv lst_store_fill.sv lst_store_copy.sv lst_store_seed.sv lst_store_reader.sv lst_store.sv lst_store_shadow.sv lst_store_shape_check.sv lst_store_view.sv lst_store_check.sv lst_store_reader_inv.sv lst_store_fv.sv --top lst_store_fv
read_r2b1: read_slang -DSYNTHESIS -G PART=10 lst_pkg.sv lst_fifo.sv lst_rr_arb.sv lst_ram_sp.sv lst_ram_1r1w.sv fakeram7_128x64.sv fakeram7_64x256.sv fakeregfile_128x64.sv lst_store_fill.sv lst_store_copy.sv lst_store_seed.sv lst_store_reader.sv lst_store.sv lst_store_shadow.sv lst_store_shape_check.sv lst_store_view.sv lst_store_check.sv lst_store_reader_inv.sv lst_store_fv.sv --top lst_store_fv
fill: prep -top lst_store_fill_fv
read: prep -top lst_store_fv
read: chformal -assert -early
read_shape: chformal -assert -remove n:* n:u_store.u_view.* n:a_proc_held %u %d
read_turn: chformal -assert -remove n:* n:g_turn?*?.* n:p_arb_turn %u %d
read_r0: chformal -assert -remove n:* n:u_check.g_reader?0?.* n:g_reader?0?.u_inv.* %u %d
read_r0: chformal -assert -remove n:g_reader?0?.u_inv.g_check_bank*
read_r0b0: chformal -assert -remove n:* n:g_reader?0?.u_inv.g_check_bank?0?.* %d
read_r0b1: chformal -assert -remove n:* n:g_reader?0?.u_inv.g_check_bank?1?.* %d
read_r1: chformal -assert -remove n:* n:u_check.g_reader?1?.* n:g_reader?1?.u_inv.* %u %d
read_r1: chformal -assert -remove n:g_reader?1?.u_inv.g_check_bank*
read_r1b0: chformal -assert -remove n:* n:g_reader?1?.u_inv.g_check_bank?0?.* %d
read_r1b1: chformal -assert -remove n:* n:g_reader?1?.u_inv.g_check_bank?1?.* %d
read_r2: chformal -assert -remove n:* n:u_check.g_reader?2?.* n:g_reader?2?.u_inv.* %u %d
read_r2: chformal -assert -remove n:g_reader?2?.u_inv.g_check_bank*
read_r2b0: chformal -assert -remove n:* n:g_reader?2?.u_inv.g_check_bank?0?.* %d
read_r2b1: chformal -assert -remove n:* n:g_reader?2?.u_inv.g_check_bank?1?.* %d

[files]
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
lst_store_shadow.sv
lst_store_shape_check.sv
lst_store_view.sv
lst_store_check.sv
lst_store_reader_inv.sv
lst_store_reader_taps.svh
lst_store_fill_fv.sv
lst_store_fv.sv
lst_rr_arb_turn.sv
