bind smie_arb smie_arb_chk u_arb_chk (.*);
