bind smie_wpath smie_wpath_chk #(.MERGE_Q_DEPTH(MERGE_Q_DEPTH)) u_smie_wpath_chk (.*);
