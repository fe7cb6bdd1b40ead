bind smie_faultq smie_faultq_chk #(.FQ_PTR_W(FQ_PTR_W)) u_smie_faultq_chk (.*);
