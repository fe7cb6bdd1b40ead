bind smie_keystore smie_keystore_chk u_keystore_chk (.*);
