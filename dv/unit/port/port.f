+incdir+../../../rtl
../../../rtl/chc_pkg.sv
../../../rtl/chc_ram_1r1w.sv
../../../rtl/chc_fifo.sv
../../../rtl/chc_port_line_order.sv
../../../rtl/macro_models/fakeregfile_32x46.v
../../../rtl/macro_models/fakeregfile_64x64.v
../../../rtl/macro_models/fakeregfile_128x64.v
tb_port_line_order.sv
