../../../rtl/pkg/lst_pkg.sv
../../../rtl/common/lst_ram_1r1w.sv
../../../rtl/macro/fakeregfile_128x64.sv
../../../rtl/back/lst_egress.sv
tb_egress.sv
