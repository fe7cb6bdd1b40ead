bind smie_rverify smie_rverify_chk u_smie_rverify_chk (.*);
