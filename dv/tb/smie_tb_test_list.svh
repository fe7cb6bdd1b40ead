class smie_tests;
  static function smie_test create(string name);
    smie_random_mixed_test mixed;
    case (name)
      "model_vectors": begin
        smie_model_vectors_test t = new(name);
        return t;
      end
      "top_port0", "top_port1", "top_port2", "top_port3": begin
        smie_port_alone_test t = new(name, int'(name[8]) - 48);
        return t;
      end
      "top_random_mixed": begin
        mixed = new(name);
        return mixed;
      end
      "top_random_init": begin
        mixed = new(name);
        mixed.upstream_pct = 50;
        mixed.downstream_pct = 60;
        return mixed;
      end
      "top_read_after_write": begin
        smie_read_after_write_test t = new(name);
        return t;
      end
      "top_read_behind_write": begin
        smie_read_behind_write_test t = new(name);
        return t;
      end
      "top_bit_flip": begin
        smie_bit_flip_test t = new(name);
        return t;
      end
      "top_fault_overflow": begin
        smie_fault_overflow_test t = new(name);
        return t;
      end
      "top_unbound_slot": begin
        smie_unbound_slot_test t = new(name);
        return t;
      end
      "top_burst": begin
        smie_burst_test t = new(name);
        return t;
      end
      "top_key_reload": begin
        smie_key_reload_test t = new(name);
        return t;
      end
      "top_partial_write": begin
        smie_partial_write_test t = new(name);
        return t;
      end
      "top_w_dep_read": begin
        smie_w_dep_test t = new(name);
        return t;
      end
      "top_unbound_first_cycle": begin
        smie_unbound_first_cycle_test t = new(name);
        return t;
      end
      "top_bind_refused": begin
        smie_bind_refused_test t = new(name);
        return t;
      end
      "top_release_rebind": begin
        smie_release_rebind_test t = new(name);
        return t;
      end
      "top_refused_between": begin
        smie_refused_between_test t = new(name);
        return t;
      end
      "top_release_busy": begin
        smie_release_busy_test t = new(name);
        return t;
      end
      "top_pwrite_progress": begin
        smie_pwrite_progress_test t = new(name);
        return t;
      end
      "top_reset_mid": begin
        smie_reset_mid_test t = new(name);
        return t;
      end
      "top_first_cycle": begin
        smie_first_cycle_test t = new(name);
        return t;
      end
      "top_dn_error": begin
        smie_dn_error_test t = new(name);
        return t;
      end
      "top_maint_cmds": begin
        smie_maint_cmds_test t = new(name);
        return t;
      end
      "top_throughput": begin
        smie_throughput_random_test t = new(name);
        return t;
      end
      "top_throughput_pool": begin
        smie_throughput_test t = new(name);
        return t;
      end
      "top_hot_line": begin
        smie_hot_line_test t = new(name);
        return t;
      end
      "top_latency": begin
        smie_latency_test t = new(name);
        return t;
      end
      "top_latency_mixed": begin
        smie_latency_mixed_test t = new(name);
        return t;
      end
      "top_latency_reorder": begin
        smie_latency_reorder_test t = new(name);
        return t;
      end
      "top_refusal_flood_release": begin
        smie_refusal_flood_release_test t = new(name);
        return t;
      end
      "top_latency_held": begin
        smie_latency_held_test t = new(name);
        return t;
      end
      "top_latency_held_burst": begin
        smie_latency_held_test t = new(name);
        t.together   = 1'b1;
        t.head_delay = 40;
        return t;
      end
      "top_latency_held_pairs": begin
        smie_latency_pairs_test t = new(name);
        return t;
      end
      "top_release_backpressure": begin
        smie_release_test t = new(name);
        return t;
      end
      "top_release_bursts": begin
        smie_release_test t = new(name);
        t.burst_permille    = 120;
        t.burst_beats_max   = 16;
        t.long_burst_period = 700;
        t.refusal_permille  = 30;
        t.closing_permille  = 40;
        t.stall_ports       = 4'b1010;
        t.stall_max         = 150;
        return t;
      end
      "top_keyload_rready_stall": begin
        smie_keyload_rready_stall_test t = new(name);
        return t;
      end
      "top_fairness": begin
        smie_fairness_test t = new(name);
        return t;
      end
      "top_fairness_debt": begin
        smie_fairness_debt_test t = new(name);
        return t;
      end
      "top_rate_one_class": begin
        smie_rate_one_class_test t = new(name);
        return t;
      end
      "top_rate_weights": begin
        smie_rate_weights_test t = new(name);
        return t;
      end
      "top_refusal_flood": begin
        smie_refusal_flood_test t = new(name);
        return t;
      end
      "top_maint_weight": begin
        smie_maint_weight_test t = new(name);
        return t;
      end
      "top_refusal_share": begin
        smie_refusal_share_test t = new(name);
        return t;
      end
      "top_cap_return": begin
        smie_cap_return_test t = new(name);
        return t;
      end
      "top_cap_partial_share": begin
        smie_cap_partial_share_test t = new(name);
        return t;
      end
      "top_refusal_debt": begin
        smie_refusal_debt_test t = new(name);
        return t;
      end
      "top_refusal_closing": begin
        smie_refusal_closing_test t = new(name);
        return t;
      end
      "top_cap_slots": begin
        smie_cap_slots_test t = new(name);
        return t;
      end
      "top_cap_slots_return": begin
        smie_cap_slots_return_test t = new(name);
        return t;
      end
      "top_cap_random": begin
        smie_cap_random_test t = new(name);
        return t;
      end
      "top_cap_random_change": begin
        smie_cap_random_change_test t = new(name);
        return t;
      end
      "top_write_share": begin
        smie_write_share_test t = new(name);
        return t;
      end
      "top_order_hot_pool": begin
        smie_order_hot_pool_test t = new(name);
        return t;
      end
      "top_order_same_cycle": begin
        smie_order_same_cycle_test t = new(name);
        return t;
      end
      "top_model_m1": begin
        smie_model_m1_test t = new(name);
        return t;
      end
      "top_model_m2": begin
        smie_model_m2_test t = new(name);
        return t;
      end
      "top_model_m3": begin
        smie_model_m3_test t = new(name);
        return t;
      end
      "top_model_m4": begin
        smie_model_m4_test t = new(name);
        return t;
      end
      "top_model_p1": begin
        smie_model_p1_test t = new(name);
        return t;
      end
      "top_model_p2": begin
        smie_model_p2_test t = new(name);
        return t;
      end
      "top_model_p3": begin
        smie_model_p3_test t = new(name);
        return t;
      end
      "top_model_p4": begin
        smie_model_p4_test t = new(name);
        return t;
      end
      "top_model_p5": begin
        smie_model_p5_test t = new(name);
        return t;
      end
      "top_model_p6": begin
        smie_model_p6_test t = new(name);
        return t;
      end
      "top_init_range": begin
        smie_init_range_test t = new(name);
        return t;
      end
      "top_init_race": begin
        smie_init_race_test t = new(name);
        return t;
      end
      "top_init_two_pages": begin
        smie_init_two_pages_test t = new(name);
        return t;
      end
      "top_init_release": begin
        smie_init_release_test t = new(name);
        return t;
      end
      "top_init_keyload": begin
        smie_init_keyload_test t = new(name);
        return t;
      end
      "top_init_rate": begin
        smie_init_rate_test t = new(name);
        return t;
      end
      "top_scrub_fault": begin
        smie_scrub_fault_test t = new(name);
        return t;
      end
      "top_scrub_overflow": begin
        smie_scrub_overflow_test t = new(name);
        return t;
      end
      "top_scrub_order": begin
        smie_scrub_order_test t = new(name);
        return t;
      end
      "top_keyload_scrub": begin
        smie_keyload_scrub_test t = new(name);
        return t;
      end
      "top_scrub_race": begin
        smie_scrub_race_test t = new(name);
        return t;
      end
      "top_scrub_release": begin
        smie_scrub_release_test t = new(name);
        return t;
      end
      "top_scrub_regs": begin
        smie_scrub_regs_test t = new(name);
        return t;
      end
      "top_reset_maint": begin
        smie_reset_maint_test t = new(name);
        return t;
      end
      "top_search_fix": begin
        smie_search_fix_test t = new(name);
        return t;
      end
      "top_search_dn_error": begin
        smie_search_dn_error_test t = new(name);
        return t;
      end
      "top_search_w1_time": begin
        smie_search_time_test t = new(name, 1, '{300}, '{}, 0, 200000);
        return t;
      end
      "top_search_w2_time": begin
        smie_search_time_test t = new(name, 2, '{127, 128}, '{}, 135000, 400000);
        return t;
      end
      "top_search_w3_time": begin
        smie_search_time_test t = new(name, 3, '{5, 260, 500}, '{}, 0, 30000000);
        return t;
      end
      "top_search_w2_none": begin
        smie_search_w2_none_test t = new(name);
        return t;
      end
      "top_search_two_domains": begin
        smie_search_two_domains_test t = new(name);
        return t;
      end
      "top_search_eight_domains": begin
        smie_search_eight_domains_test t = new(name);
        return t;
      end
      "top_search_cmd_status": begin
        smie_search_cmd_status_test t = new(name);
        return t;
      end
      "top_search_ambiguous": begin
        smie_search_ambiguous_test t = new(name);
        return t;
      end
      "top_search_stale": begin
        smie_search_stale_test t = new(name);
        return t;
      end
      "top_search_stale_key": begin
        smie_search_stale_key_test t = new(name);
        return t;
      end
      "top_search_stale_release": begin
        smie_search_stale_release_test t = new(name);
        return t;
      end
      "top_search_not_stale": begin
        smie_search_not_stale_test t = new(name);
        return t;
      end
      "top_search_reset": begin
        smie_search_reset_test t = new(name);
        return t;
      end
      "top_search_unsupported": begin
        smie_search_unsupported_test t = new(name);
        return t;
      end
      "top_model_m5": begin
        smie_model_m5_test t = new(name);
        return t;
      end
      "top_model_m6": begin
        smie_model_m6_test t = new(name);
        return t;
      end
      "top_model_m7": begin
        smie_model_m7_test t = new(name);
        return t;
      end
      "top_model_m8": begin
        smie_model_m8_test t = new(name);
        return t;
      end
      "top_model_m10": begin
        smie_model_m10_test t = new(name);
        return t;
      end
      "top_soak": begin
        smie_soak_test t = new(name);
        return t;
      end
      "top_soak_reset": begin
        smie_soak_test t = new(name, 3);
        return t;
      end
      "top_dn_exact": begin
        smie_dn_exact_test t = new(name);
        return t;
      end
      "top_burst_wire": begin
        smie_burst_wire_test t = new(name);
        return t;
      end
      "top_wlast_free": begin
        smie_burst_wire_test t = new(name, 1'b1);
        return t;
      end
      "top_cap_hold": begin
        smie_cap_hold_test t = new(name);
        return t;
      end
      "top_cmd_busy": begin
        smie_cmd_busy_test t = new(name);
        return t;
      end
      "top_fault_irq": begin
        smie_fault_irq_test t = new(name);
        return t;
      end
      "top_time_wrap": begin
        smie_time_wrap_test t = new(name);
        return t;
      end
      "top_id_spacing": begin
        smie_id_spacing_test t = new(name);
        return t;
      end
      "top_search_wback_isolation": begin
        smie_search_wback_isolation_test t = new(name);
        return t;
      end
      "top_search_release_wait": begin
        smie_search_release_wait_test t = new(name);
        return t;
      end
      "top_search_fixed_wait_load": begin
        smie_search_fixed_wait_test t = new(name);
        return t;
      end
      "top_release_maint_pending": begin
        smie_release_maint_pending_test t = new(name);
        return t;
      end
      "top_drops_saturate": begin
        smie_drops_saturate_test t = new(name);
        return t;
      end
      "top_fault_same_cycle": begin
        smie_fault_same_cycle_test t = new(name);
        return t;
      end
      "top_keyload_same_drain": begin
        smie_keyload_same_drain_test t = new(name);
        return t;
      end
      "top_optable_full": begin
        smie_optable_full_test t = new(name);
        return t;
      end
      "top_fault_rebind": begin
        smie_fault_rebind_test t = new(name);
        return t;
      end
      "top_release_rebind_now": begin
        smie_release_rebind_now_test t = new(name);
        return t;
      end
      "top_write_cap_b": begin
        smie_write_cap_b_test t = new(name);
        return t;
      end
      "top_search_wback_keyload": begin
        smie_search_wback_keyload_test t = new(name);
        return t;
      end
      "top_search_wback_b_held": begin
        smie_search_wback_b_held_test t = new(name);
        return t;
      end
      "top_reg_map": begin
        smie_reg_map_test t = new(name);
        return t;
      end
      "top_page_isolation": begin
        smie_page_isolation_test t = new(name);
        return t;
      end
      "top_reset_state": begin
        smie_reset_state_test t = new(name);
        return t;
      end
      "top_keyload_queued": begin
        smie_keyload_queued_test t = new(name);
        return t;
      end
      "top_dn_resp_codes": begin
        smie_dn_resp_codes_test t = new(name);
        return t;
      end
      "top_refuse_mark": begin
        smie_refuse_mark_test t = new(name);
        return t;
      end
      "top_search_stale_sources": begin
        smie_search_stale_sources_test t = new(name);
        return t;
      end
      "top_axi_bursts": begin
        smie_axi_bursts_test t = new(name);
        return t;
      end
      "top_axi_fields": begin
        smie_axi_fields_test t = new(name);
        return t;
      end
      "top_axi_trackers": begin
        smie_axi_trackers_test t = new(name);
        return t;
      end
      "top_axi_id_order": begin
        smie_axi_id_order_test t = new(name);
        return t;
      end
      "top_axi_backpressure": begin
        smie_axi_backpressure_test t = new(name);
        return t;
      end
      "top_wready_wvalid": begin
        smie_wready_wvalid_test t = new(name);
        return t;
      end
      "top_axi_comb_paths": begin
        smie_comb_paths_test t = new(name);
        return t;
      end
      "top_key_staging": begin
        smie_key_staging_test t = new(name);
        return t;
      end
      "top_search_lanes": begin
        smie_search_lanes_test t = new(name);
        return t;
      end
      "top_back_to_back": begin
        smie_back_to_back_test t = new(name);
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
