bind smie_top smie_top_chk u_top_chk (
  .*,
  .keystore_live_free    (u_keystore.live_free),
  .keystore_live_slot    (u_keystore.live_slot_q),
  .optable_entry_valid   (u_optable.entry_valid_q),
  .optable_entry_refuse  (u_optable.entry_refuse_q),
  .optable_entry_slot    (u_optable.entry_slot_q),
  .optable_entry_src     (u_optable.entry_src_q),
  .optable_merge_valid_m0(u_optable.merge_valid_m0_q),
  .optable_merge_req_m0  (u_optable.merge_req_m0_q),
  .optable_merge_valid_m1(u_optable.merge_valid_m1_q),
  .optable_merge_src_m1  (u_optable.merge_src_m1_q),
  .optable_merge_slot_m1 (u_optable.merge_slot_m1_q)
);
