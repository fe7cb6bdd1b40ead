bind smie_regs smie_regs_chk u_regs_chk (.*);
