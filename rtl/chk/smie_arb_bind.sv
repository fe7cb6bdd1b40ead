bind smie_arb smie_arb_chk u_arb_chk (.*);
bind smie_arb_group smie_arb_group_chk u_arb_group_chk (.*);
