+incdir+../../rtl
+incdir+../tb
+incdir+.
../tb/chc_link_if.sv
../tb/chc_hbm_if.sv
../tb/chc_axi_if.sv
../tb/chc_bhome_pkg.sv
../tb/chc_env_pkg.sv
../tb/chc_link_checker.sv
../tb/chc_state_checker.sv
../tb/chc_event_monitor.sv
tb_home_mem_if.sv
tb_home_ctl_if.sv
tb_home_credit_hold.sv
tb_home_pkg.sv
chc_home_tb_top.sv
