--timescale 1ns/1ps
../../../rtl/pkg/lst_pkg.sv
../../../rtl/csr/lst_csr_pkg.sv
../../../rtl/csr/lst_csr_tables.sv
../../../rtl/csr/lst_csr_counters.sv
../../../rtl/csr/lst_csr.sv
../../tb/tb_apb_master.sv
tb_regs.sv
