[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS lst_pkg.sv lst_pse.sv pse_formal.sv --top pse_formal
prep -top pse_formal

[files]
../../../rtl/pkg/lst_pkg.sv
../../../rtl/engine/lst_pse.sv
pse_formal.sv
