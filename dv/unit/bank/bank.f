+incdir+../../../rtl
../../../rtl/chc_pkg.sv
../../../rtl/chc_ram_1r1w.sv
../../../rtl/chc_fifo.sv
../../../rtl/chc_data_array.sv
../../../rtl/chc_bank_pkg.sv
../../../rtl/chc_plru.sv
../../../rtl/chc_bank_tags.sv
../../../rtl/chc_bank_decide.sv
../../../rtl/chc_bank_park.sv
../../../rtl/chc_bank_rspq.sv
../../../rtl/chc_bank.sv
../../../rtl/macro_models/fakeregfile_32x46.v
../../../rtl/macro_models/fakeregfile_64x64.v
../../../rtl/macro_models/fakeregfile_128x64.v
tb_bank_if.sv
tb_bank_pkg.sv
tb_bank_trackers.sv
tb_bank_table.sv
tb_bank.sv
