bind smie_optable smie_optable_chk u_optable_chk (.*);
