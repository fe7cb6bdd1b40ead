bind smie_init smie_init_chk #(
    .MAX_LINES_IN_FLIGHT(MAX_LINES_IN_FLIGHT),
    .INFLIGHT_W(INFLIGHT_W)
) u_init_chk (.*);
