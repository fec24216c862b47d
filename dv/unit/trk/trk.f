../../../rtl/chc_pkg.sv
../../../rtl/chc_ram_1r1w.sv
../../../rtl/chc_rr_arb.sv
../../../rtl/chc_group_arb.sv
../../../rtl/chc_mshr_pool.sv
../../../rtl/chc_mshr_pick.sv
../../../rtl/chc_mshr.sv
../../../rtl/chc_wbt_outq.sv
../../../rtl/chc_wbt.sv
../../../rtl/macro_models/fakeregfile_32x46.v
../../../rtl/macro_models/fakeregfile_64x64.v
../../../rtl/macro_models/fakeregfile_128x64.v
../../../formal/chc_mshr_check.sv
../../../formal/chc_wbt_check.sv
trk_if.sv
trk_tb_pkg.sv
tb_trk.sv
trk_bind.sv
