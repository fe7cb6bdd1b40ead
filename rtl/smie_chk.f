rtl/chk/smie_top_chk.sv
rtl/chk/smie_mac_chk.sv
rtl/chk/smie_tweak_chk.sv
rtl/chk/smie_keystore_chk.sv
rtl/chk/smie_regs_chk.sv
rtl/chk/smie_regs_cmd_chk.sv
rtl/chk/smie_ingress_chk.sv
rtl/chk/smie_dnport_chk.sv
rtl/chk/smie_optable_chk.sv
rtl/chk/smie_arb_chk.sv
rtl/chk/smie_arb_group_chk.sv
rtl/chk/smie_wpath_chk.sv
rtl/chk/smie_rverify_chk.sv
rtl/chk/smie_faultq_chk.sv
rtl/chk/smie_search_chk.sv
rtl/chk/smie_ram_1r1w_chk.sv
rtl/chk/smie_maint_chk.sv
rtl/chk/smie_init_chk.sv
rtl/chk/smie_scrub_chk.sv
rtl/chk/smie_fifo_chk.sv
rtl/chk/smie_top_bind.sv
rtl/chk/smie_mac_bind.sv
rtl/chk/smie_tweak_bind.sv
rtl/chk/smie_keystore_bind.sv
rtl/chk/smie_regs_bind.sv
rtl/chk/smie_ingress_bind.sv
rtl/chk/smie_dnport_bind.sv
rtl/chk/smie_optable_bind.sv
rtl/chk/smie_arb_bind.sv
rtl/chk/smie_wpath_bind.sv
rtl/chk/smie_rverify_bind.sv
rtl/chk/smie_faultq_bind.sv
rtl/chk/smie_search_bind.sv
rtl/chk/smie_ram_1r1w_bind.sv
rtl/chk/smie_maint_bind.sv
rtl/chk/smie_init_bind.sv
rtl/chk/smie_scrub_bind.sv
rtl/chk/smie_fifo_bind.sv
