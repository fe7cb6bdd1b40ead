`timescale 1ns / 1ps

// The stitched netlist has no arbiter module to bind to.
`ifndef SMIE_GATE
bind smie_arb smie_tb_grant_mon u_grant_mon (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .optable_arb_append_valid(optable_arb_append_valid),
    .optable_arb_append_list (optable_arb_append_list),
    .optable_arb_wback_stale (optable_arb_wback_stale),
    .keystore_arb_slot_usable(keystore_arb_slot_usable),
    .keystore_arb_slot_hold  (keystore_arb_slot_hold),
    .keystore_arb_slot_max_rd(keystore_arb_slot_max_rd),
    .keystore_arb_slot_max_wr(keystore_arb_slot_max_wr),
    .regs_arb_src_weight     (regs_arb_src_weight),
    .ingress_arb_rdone_valid (ingress_arb_rdone_valid),
    .ingress_arb_rdone_slot  (ingress_arb_rdone_slot),
    .ingress_arb_bdone_valid (ingress_arb_bdone_valid),
    .ingress_arb_bdone_slot  (ingress_arb_bdone_slot),
    .arb_optable_pick_valid  (arb_optable_pick_valid),
    .arb_optable_pick_list   (arb_optable_pick_list),
    .arb_optable_pick_refuse (arb_optable_pick_refuse)
);
`endif
