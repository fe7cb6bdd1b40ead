bind smie_regs smie_regs_chk u_regs_chk (.*);
bind smie_regs_cmd smie_regs_cmd_chk u_regs_cmd_chk (.*);
