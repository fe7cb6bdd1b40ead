bind smie_rverify smie_rverify_chk #(
    .RBUF_BANKS     (RBUF_BANKS),
    .RBUF_BANK_IDX_W(RBUF_BANK_IDX_W)
) u_smie_rverify_chk (
    .*
);
