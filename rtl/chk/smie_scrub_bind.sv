bind smie_scrub smie_scrub_chk #(
    .MAX_READS_IN_FLIGHT(MAX_READS_IN_FLIGHT),
    .INFLIGHT_W(INFLIGHT_W)
) u_scrub_chk (.*);
