../../../rtl/pkg/lst_pkg.sv
../common/lst_bench_pkg.sv
../../../rtl/common/lst_rr_arb.sv
../../../rtl/common/lst_tab_reg.sv
../../../rtl/common/lst_ram_sp.sv
../../../rtl/macro/fakeram7_64x256.sv
../../../rtl/back/lst_fit_resid.sv
../../../rtl/back/lst_fit_update.sv
../../../rtl/back/lst_fit_chi.sv
../../../rtl/back/lst_fit.sv
tb_fit.sv
