bind smie_maint smie_maint_chk u_maint_chk (.*);
