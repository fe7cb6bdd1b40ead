bind smie_top smie_top_chk u_top_chk (.*);
