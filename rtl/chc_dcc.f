chc_pkg.sv
chc_ram_1r1w.sv
chc_fifo.sv
chc_rr_arb.sv
chc_group_arb.sv
chc_data_array.sv
chc_bank_pkg.sv
chc_plru.sv
chc_bank_tags.sv
chc_bank_decide.sv
chc_bank_park.sv
chc_bank_rspq.sv
chc_bank.sv
chc_mshr_pool.sv
chc_mshr_pick.sv
chc_mshr.sv
chc_wbt_outq.sv
chc_wbt.sv
chc_snoop.sv
chc_link.sv
chc_own_hbm.sv
chc_own_regs.sv
chc_own_flip.sv
chc_own.sv
chc_port_buf.sv
chc_port_alloc.sv
chc_port_order.sv
chc_port_split.sv
chc_port_line_order.sv
chc_port_issue.sv
chc_port_rsp.sv
chc_port_read.sv
chc_port_write.sv
chc_port.sv
chc_dcc.sv
