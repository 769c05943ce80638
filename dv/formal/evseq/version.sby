[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS lst_pkg.sv lst_tab_reg.sv lst_ingest.sv lst_evseq.sv lst_evseq_dut.sv lst_evseq_harness.sv lst_evseq_version_fv.sv --top lst_evseq_version_fv
prep -top lst_evseq_version_fv
# The sequencer takes free headers and events, as from any ingest units, so
# the harness's own units are cut off and drop out of the model
flatten
cutpoint -noscopeinfo w:u_harness.u_dut.hdr_valid w:u_harness.u_dut.hdr_tag w:u_harness.u_dut.hdr_first w:u_harness.u_dut.evt_valid w:u_harness.u_dut.evt
opt_clean

[files]
../../../rtl/pkg/lst_pkg.sv
../../../rtl/common/lst_tab_reg.sv
../../../rtl/ingest/lst_ingest.sv
../../../rtl/evseq/lst_evseq.sv
lst_evseq_dut.sv
lst_evseq_harness.sv
lst_evseq_version_fv.sv
