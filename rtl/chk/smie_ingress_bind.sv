bind smie_ingress smie_ingress_chk #(.PORT(PORT)) u_ingress_chk (.*);
