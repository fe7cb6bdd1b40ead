bind smie_dnport smie_dnport_chk u_dnport_chk (.*);
