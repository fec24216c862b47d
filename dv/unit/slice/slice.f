+incdir+../../../rtl
+incdir+.
../../../rtl/chc_pkg.sv
../../../rtl/chc_home_pkg.sv
../../../rtl/chc_bank_pkg.sv
../../../rtl/chc_home_slice_pkg.sv
../../../rtl/chc_ram_1r1w.sv
../../../rtl/chc_fifo.sv
../../../rtl/chc_rr_arb.sv
../../../rtl/chc_home_pick.sv
../../../rtl/chc_plru.sv
../../../rtl/chc_home_slice_data.sv
../../../rtl/chc_home_slice_decide.sv
../../../rtl/chc_home_slice_filter.sv
../../../rtl/chc_home_slice_intake.sv
../../../rtl/chc_home_slice_mem.sv
../../../rtl/chc_home_slice_out.sv
../../../rtl/chc_home_slice_lane.sv
../../../rtl/chc_home_slice_snp_lane.sv
../../../rtl/chc_home_slice_send.sv
../../../rtl/chc_home_slice_spare.sv
../../../rtl/chc_home_slice_srsp.sv
../../../rtl/chc_home_slice_txn.sv
../../../rtl/chc_home_slice.sv
../../../rtl/macro_models/fakeregfile_32x46.v
../../../rtl/macro_models/fakeregfile_64x64.v
../../../rtl/macro_models/fakeregfile_128x64.v
tb_slice_if.sv
tb_slice_pkg.sv
tb_slice.sv

