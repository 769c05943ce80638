[tasks]
emit prove
emit_keep_all prove
emit_cover
order prove

[options]
prove: mode prove
prove: depth 4
emit_cover: mode cover
emit_cover: depth 24

[engines]
prove: smtbmc yices
emit_cover: smtbmc yices

[script]
emit: read_slang -DSYNTHESIS lst_pkg.sv lst_tab_reg.sv lst_ram_sp.sv fakeram7_128x64.sv fakeram7_64x256.sv lst_dedup_buffer.sv lst_dedup_survive.sv lst_dedup.sv lst_dedup_emit_check.sv lst_dedup_fv.sv --top lst_dedup_fv
emit_cover: read_slang -DSYNTHESIS lst_pkg.sv lst_tab_reg.sv lst_ram_sp.sv fakeram7_128x64.sv fakeram7_64x256.sv lst_dedup_buffer.sv lst_dedup_survive.sv lst_dedup.sv lst_dedup_emit_check.sv lst_dedup_fv.sv --top lst_dedup_fv
emit_keep_all: read_slang -DSYNTHESIS lst_pkg.sv lst_tab_reg.sv lst_ram_sp.sv fakeram7_128x64.sv fakeram7_64x256.sv lst_dedup_buffer.sv lst_dedup_survive.sv lst_dedup.sv lst_dedup_emit_check.sv lst_dedup_fv.sv --top lst_dedup_fv -G DEDUP_EN=0
# The order proof counts, for every pair of entries, the entries ahead of
# each. At 8 candidates per buffer its induction step ran past 10 minutes,
# so it runs at 4, with the emission invariants and three buffers as above.
order: read_slang -DSYNTHESIS lst_pkg.sv lst_tab_reg.sv lst_ram_sp.sv fakeram7_128x64.sv fakeram7_64x256.sv lst_dedup_buffer.sv lst_dedup_survive.sv lst_dedup.sv lst_dedup_emit_check.sv lst_dedup_fv.sv --top lst_dedup_fv -G ORDER=1 -G CANDS=4
prep -top lst_dedup_fv
# Whether a track survives changes no word's timing, so the survivor bit is
# cut to a free value. That keeps the candidates' fields out of the proof.
flatten
cutpoint -noscopeinfo w:u_dedup.o2_kept

[files]
../../../rtl/pkg/lst_pkg.sv
../../../rtl/common/lst_tab_reg.sv
../../../rtl/common/lst_ram_sp.sv
../../../rtl/macro/fakeram7_128x64.sv
../../../rtl/macro/fakeram7_64x256.sv
../../../rtl/back/lst_dedup_buffer.sv
../../../rtl/back/lst_dedup_survive.sv
../../../rtl/back/lst_dedup.sv
lst_dedup_emit_check.sv
lst_dedup_fv.sv
