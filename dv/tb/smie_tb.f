dv/tb/smie_tb_ctl_if.sv
dv/tb/smie_tb_up_if.sv
dv/tb/smie_tb_dn_if.sv
dv/tb/smie_tb_apb_if.sv
dv/tb/smie_tb_grant_pkg.sv
dv/tb/smie_tb_grant_mon.sv
dv/tb/smie_tb_grant_bind.sv
dv/tb/smie_tb_pkg.sv
dv/tb/smie_tb_top.sv
