chc_pkg.sv
chc_home_pkg.sv
chc_bank_pkg.sv
chc_home_slice_pkg.sv
chc_ram_1r1w.sv
chc_fifo.sv
chc_rr_arb.sv
chc_home_pick.sv
chc_plru.sv
chc_home_link_lists.sv
chc_home_link_return.sv
chc_home_link_send.sv
chc_home_link.sv
chc_home_host_order.sv
chc_home_host_issue.sv
chc_home_host.sv
chc_home_region_walk.sv
chc_home_region.sv
chc_home_regs.sv
chc_home_slice_filter.sv
chc_home_slice_decide.sv
chc_home_slice_intake.sv
chc_home_slice_spare.sv
chc_home_slice_txn.sv
chc_home_slice_data.sv
chc_home_slice_out.sv
chc_home_slice_lane.sv
chc_home_slice_snp_lane.sv
chc_home_slice_mem.sv
chc_home_slice_srsp.sv
chc_home_slice_send.sv
chc_home_slice.sv
chc_home.sv
