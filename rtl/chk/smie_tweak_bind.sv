bind smie_tweak smie_tweak_chk u_smie_tweak_chk (
    .clk(clk),
    .rst_n(rst_n),
    .optable_tweak_grant_valid(optable_tweak_grant_valid),
    .optable_tweak_grant(optable_tweak_grant),
    .tweak_keystore_rd_en(tweak_keystore_rd_en),
    .tweak_keystore_rd_slot(tweak_keystore_rd_slot),
    .tweak_dnport_ar_valid(tweak_dnport_ar_valid),
    .tweak_dnport_ar(tweak_dnport_ar),
    .tweak_wpath_wtag_valid(tweak_wpath_wtag_valid),
    .tweak_wpath_wtag(tweak_wpath_wtag)
);
