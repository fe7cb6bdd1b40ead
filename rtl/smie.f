rtl/smie_pkg.sv
rtl/smie_list_pkg.sv
rtl/smie_arb_pkg.sv
rtl/smie_regs_pkg.sv
rtl/smie_rst_sync.sv
rtl/smie_fifo.sv
rtl/smie_ram_1p.sv
rtl/smie_ram_1r1w.sv
rtl/smie_sbox.sv
rtl/smie_aes_round.sv
rtl/smie_aes_key_step.sv
rtl/smie_tweak.sv
rtl/smie_mac.sv
rtl/smie_keystore_keyuse.sv
rtl/smie_keystore.sv
rtl/smie_regs_cmd.sv
rtl/smie_regs.sv
rtl/smie_ingress_lowest.sv
rtl/smie_ingress_order.sv
rtl/smie_ingress_rr.sv
rtl/smie_ingress_rd.sv
rtl/smie_ingress_wr.sv
rtl/smie_ingress.sv
rtl/smie_dnport.sv
rtl/smie_optable_merge.sv
rtl/smie_optable_lists.sv
rtl/smie_optable_wake.sv
rtl/smie_optable.sv
rtl/smie_arb_group.sv
rtl/smie_arb_source.sv
rtl/smie_arb_answer.sv
rtl/smie_arb.sv
rtl/smie_wpath_lineq.sv
rtl/smie_wpath.sv
rtl/smie_rverify_pick.sv
rtl/smie_rverify.sv
rtl/smie_faultq.sv
rtl/smie_maint.sv
rtl/smie_init.sv
rtl/smie_scrub.sv
rtl/smie_search_pkg.sv
rtl/smie_search_aes.sv
rtl/smie_search_jobs.sv
rtl/smie_search_ctrl.sv
rtl/smie_search_ahead.sv
rtl/smie_search_feed.sv
rtl/smie_search.sv
rtl/smie_top.sv
