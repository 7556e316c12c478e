-f rtl/slb_top.f
+incdir+rtl
+incdir+dv
dv/slb_if.sv
dv/env/slb_reg_pkg.sv
dv/env/slb_rand.sv
dv/env/slb_items.sv
dv/env/slb_lane_driver.sv
dv/env/slb_adm_driver.sv
dv/env/slb_rel_driver.sv
dv/env/slb_apb_master.sv
dv/env/slb_mac_model.sv
dv/env/slb_reset_driver.sv
dv/env/slb_monitors.sv
dv/env/slb_rx_frame.sv
dv/env/slb_rx_driver.sv
dv/model/slb_side_events.sv
dv/model/slb_stats_model.sv
dv/model/slb_egress_model.sv
dv/model/slb_model.sv
dv/env/slb_plan_coverage.sv
dv/model/slb_scoreboard.sv
dv/env/slb_credit_driver.sv
dv/env/slb_env.sv
dv/env/slb_pfc_capture.sv
dv/env/slb_traffic.sv
dv/tests/slb_base_test.sv
dv/tests/slb_adm_full_rate_test.sv
dv/tests/slb_adm_min_shared_boundary_test.sv
dv/tests/slb_adm_alpha_sweep_test.sv
dv/tests/slb_adm_fill_buckets_test.sv
dv/tests/slb_adm_buffer_churn_test.sv
dv/tests/slb_adm_bad_len_port_off_test.sv
dv/tests/slb_commit_mid_burst_test.sv
dv/tests/slb_rel_drain_underflow_test.sv
dv/tests/slb_rel_lane_collisions_test.sv
dv/tests/slb_reset_under_traffic_test.sv
dv/tests/slb_apb_errors_test.sv
dv/tests/slb_apb_strobes_test.sv
dv/tests/slb_random_regression_test.sv
dv/tests/slb_pfc_base_test.sv
dv/tests/slb_pfc_xoff_latency_test.sv
dv/tests/slb_pfc_xoff_after_xon_test.sv
dv/tests/slb_pfc_xoff_after_refresh_test.sv
dv/tests/slb_pfc_port_reenable_test.sv
dv/tests/slb_pfc_xon_owed_test.sv
dv/tests/slb_pfc_merge_gap_refresh_test.sv
dv/tests/slb_pfc_backpressure_random_test.sv
dv/tests/slb_ecn_ramp_test.sv
dv/tests/slb_ecn_random_test.sv
dv/tests/slb_incast_8to1_lossless_test.sv
dv/tests/slb_stat_base_test.sv
dv/tests/slb_stat_counters_test.sv
dv/tests/slb_int_causes_test.sv
dv/tests/slb_commit_all_ports_test.sv
dv/tests/slb_reset_apb_test.sv
dv/tests/slb_apb_map_test.sv
dv/tests/slb_egr_base_test.sv
dv/tests/slb_pfc_rx_storm_test.sv
dv/tests/slb_pfc_rx_directed_test.sv
dv/tests/slb_egr_watchdog_test.sv
dv/tests/slb_egr_credit_test.sv
dv/tests/slb_egr_mode_change_test.sv
dv/tests/slb_egr_reset_test.sv
dv/tests/slb_egr_contract_test.sv
dv/tests/slb_egr_contract_tight_test.sv
dv/tests/slb_egr_shared_hog_test.sv
dv/tests/slb_egr_reserved_only_test.sv
dv/tests/slb_egr_zero_latency_mac_test.sv
dv/tests/slb_incast_8to1_ghdrm_test.sv
dv/tests/slb_test_select.sv
dv/checkers/slb_cnt_checker.sv
dv/checkers/slb_pfctx_checker.sv
dv/checkers/slb_port_checker.sv
dv/checkers/slb_pfcrx_checker.sv
dv/checkers/slb_egr_checker.sv
dv/checkers/slb_cfg_track.sv
dv/checkers/slb_commit_track.sv
dv/checkers/slb_latency_checker.sv
dv/checkers/slb_counter_read_checker.sv
dv/checkers/slb_adm_view_checker.sv
dv/checkers/slb_xon_level_checker.sv
dv/checkers/slb_xoff_request_checker.sv
dv/checkers/slb_spec_checker.sv
dv/checkers/slb_binds.sv
dv/slb_tb.sv
