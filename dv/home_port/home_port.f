+incdir+../../rtl
+incdir+.
hport_link_if.sv
hport_host_if.sv
hport_mem_if.sv
hport_ctl_if.sv
hport_pkg.sv
chc_hport_tb_top.sv
