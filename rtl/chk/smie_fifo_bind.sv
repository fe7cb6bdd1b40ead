bind smie_fifo smie_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_fifo_chk (.*);
