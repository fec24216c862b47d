chc_link_if.sv
chc_hbm_if.sv
chc_axi_if.sv
chc_bhome_pkg.sv
chc_env_pkg.sv
chc_link_checker.sv
chc_state_checker.sv
chc_event_monitor.sv
chc_tb_top.sv
