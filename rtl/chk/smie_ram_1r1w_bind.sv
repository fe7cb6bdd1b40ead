// one checker per wrapper instance, bound in its user so that it takes the user's reset
bind smie_tweak smie_ram_1r1w_chk #(
    .ADDR_W($bits(mac_tweak_rd_op))
) u_tweak_ram_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (u_tweak_ram.wr_en),
    .wr_addr(u_tweak_ram.wr_addr),
    .rd_en  (u_tweak_ram.rd_en),
    .rd_addr(u_tweak_ram.rd_addr)
);

bind smie_wpath smie_ram_1r1w_chk #(
    .ADDR_W($bits(wbuf_rd_idx))
) u_wbuf_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (u_wbuf.wr_en),
    .wr_addr(u_wbuf.wr_addr),
    .rd_en  (u_wbuf.rd_en),
    .rd_addr(u_wbuf.rd_addr)
);

bind smie_wpath_lineq smie_ram_1r1w_chk #(
    .ADDR_W(PTR_W)
) u_ram_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (u_ram.wr_en),
    .wr_addr(u_ram.wr_addr),
    .rd_en  (u_ram.rd_en),
    .rd_addr(u_ram.rd_addr)
);

bind smie_dnport smie_ram_1r1w_chk #(
    .ADDR_W($bits(b_op_s1_q))
) u_wr_info_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (u_wr_info.wr_en),
    .wr_addr(u_wr_info.wr_addr),
    .rd_en  (u_wr_info.rd_en),
    .rd_addr(u_wr_info.rd_addr)
);

bind smie_rverify smie_ram_1r1w_chk #(
    .ADDR_W(RBUF_BANK_IDX_W)
) u_rbuf0_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (g_bank[0].u_rbuf.wr_en),
    .wr_addr(g_bank[0].u_rbuf.wr_addr),
    .rd_en  (g_bank[0].u_rbuf.rd_en),
    .rd_addr(g_bank[0].u_rbuf.rd_addr)
);

bind smie_rverify smie_ram_1r1w_chk #(
    .ADDR_W(RBUF_BANK_IDX_W)
) u_rbuf1_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (g_bank[1].u_rbuf.wr_en),
    .wr_addr(g_bank[1].u_rbuf.wr_addr),
    .rd_en  (g_bank[1].u_rbuf.rd_en),
    .rd_addr(g_bank[1].u_rbuf.rd_addr)
);

bind smie_faultq smie_ram_1r1w_chk #(
    .ADDR_W(DOMAIN_W + FQ_PTR_W)
) u_bank0_ram_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (g_bank[0].u_ram.wr_en),
    .wr_addr(g_bank[0].u_ram.wr_addr),
    .rd_en  (g_bank[0].u_ram.rd_en),
    .rd_addr(g_bank[0].u_ram.rd_addr)
);

bind smie_faultq smie_ram_1r1w_chk #(
    .ADDR_W(DOMAIN_W + FQ_PTR_W)
) u_bank1_ram_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (g_bank[1].u_ram.wr_en),
    .wr_addr(g_bank[1].u_ram.wr_addr),
    .rd_en  (g_bank[1].u_ram.rd_en),
    .rd_addr(g_bank[1].u_ram.rd_addr)
);
