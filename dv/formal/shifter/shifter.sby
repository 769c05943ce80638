[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS lst_pkg.sv lst_shifter.sv shifter_formal.sv --top shifter_formal
prep -top shifter_formal

[files]
../../../rtl/pkg/lst_pkg.sv
../../../rtl/engine/lst_shifter.sv
shifter_formal.sv
