function automatic slb_base_test slb_select_test(string name, slb_env env, int unsigned seed);
  slb_base_test test;
  case (name)
    "adm_full_rate": begin
      slb_adm_full_rate_test t = new(name, env, seed);
      test = t;
    end
    "adm_min_shared_boundary": begin
      slb_adm_min_shared_boundary_test t = new(name, env, seed);
      test = t;
    end
    "adm_alpha_sweep": begin
      slb_adm_alpha_sweep_test t = new(name, env, seed);
      test = t;
    end
    "adm_fill_buckets": begin
      slb_adm_fill_buckets_test t = new(name, env, seed);
      test = t;
    end
    "adm_buffer_churn": begin
      slb_adm_buffer_churn_test t = new(name, env, seed);
      test = t;
    end
    "apb_strobes": begin
      slb_apb_strobes_test t = new(name, env, seed);
      test = t;
    end
    "adm_bad_len_port_off": begin
      slb_adm_bad_len_port_off_test t = new(name, env, seed);
      test = t;
    end
    "commit_mid_burst": begin
      slb_commit_mid_burst_test t = new(name, env, seed);
      test = t;
    end
    "rel_drain_underflow": begin
      slb_rel_drain_underflow_test t = new(name, env, seed);
      test = t;
    end
    "rel_lane_collisions": begin
      slb_rel_lane_collisions_test t = new(name, env, seed);
      test = t;
    end
    "reset_under_traffic": begin
      slb_reset_under_traffic_test t = new(name, env, seed);
      test = t;
    end
    "apb_errors": begin
      slb_apb_errors_test t = new(name, env, seed);
      test = t;
    end
    "random_regression": begin
      slb_random_regression_test t = new(name, env, seed);
      test = t;
    end
    "pfc_xoff_latency": begin
      slb_pfc_xoff_latency_test t = new(name, env, seed);
      test = t;
    end
    "pfc_xoff_after_xon": begin
      slb_pfc_xoff_after_xon_test t = new(name, env, seed);
      test = t;
    end
    "pfc_xoff_after_refresh": begin
      slb_pfc_xoff_after_refresh_test t = new(name, env, seed);
      test = t;
    end
    "pfc_port_reenable": begin
      slb_pfc_port_reenable_test t = new(name, env, seed);
      test = t;
    end
    "pfc_xon_owed": begin
      slb_pfc_xon_owed_test t = new(name, env, seed);
      test = t;
    end
    "pfc_merge_gap_refresh": begin
      slb_pfc_merge_gap_refresh_test t = new(name, env, seed);
      test = t;
    end
    "pfc_backpressure_random": begin
      slb_pfc_backpressure_random_test t = new(name, env, seed);
      test = t;
    end
    "ecn_ramp": begin
      slb_ecn_ramp_test t = new(name, env, seed);
      test = t;
    end
    "ecn_random": begin
      slb_ecn_random_test t = new(name, env, seed);
      test = t;
    end
    "incast_8to1_lossless": begin
      slb_incast_8to1_lossless_test t = new(name, env, seed);
      test = t;
    end
    "stat_counters": begin
      slb_stat_counters_test t = new(name, env, seed);
      test = t;
    end
    "int_causes": begin
      slb_int_causes_test t = new(name, env, seed);
      test = t;
    end
    "commit_all_ports": begin
      slb_commit_all_ports_test t = new(name, env, seed);
      test = t;
    end
    "reset_apb_write", "reset_apb_read": begin
      slb_reset_apb_test t = new(name, env, seed);
      test = t;
    end
    "apb_map": begin
      slb_apb_map_test t = new(name, env, seed);
      test = t;
    end
    "pfc_rx_storm", "pfc_rx_storm_400g", "pfc_rx_storm_100g", "pfc_rx_storm_50g": begin
      slb_pfc_rx_storm_test t = new(name, env, seed);
      test = t;
    end
    "pfc_rx_directed": begin
      slb_pfc_rx_directed_test t = new(name, env, seed);
      test = t;
    end
    "egr_watchdog": begin
      slb_egr_watchdog_test t = new(name, env, seed);
      test = t;
    end
    "egr_credit": begin
      slb_egr_credit_test t = new(name, env, seed);
      test = t;
    end
    "egr_mode_change": begin
      slb_egr_mode_change_test t = new(name, env, seed);
      test = t;
    end
    "egr_reset": begin
      slb_egr_reset_test t = new(name, env, seed);
      test = t;
    end
    "egr_contract": begin
      slb_egr_contract_test t = new(name, env, seed);
      test = t;
    end
    "egr_contract_tight": begin
      slb_egr_contract_tight_test t = new(name, env, seed);
      test = t;
    end
    "egr_shared_hog": begin
      slb_egr_shared_hog_test t = new(name, env, seed);
      test = t;
    end
    "egr_reserved_only": begin
      slb_egr_reserved_only_test t = new(name, env, seed);
      test = t;
    end
    "egr_zero_latency_mac": begin
      slb_egr_zero_latency_mac_test t = new(name, env, seed);
      test = t;
    end
    "incast_8to1_ghdrm": begin
      slb_incast_8to1_ghdrm_test t = new(name, env, seed);
      test = t;
    end
    default: test = null;
  endcase
  return test;
endfunction
