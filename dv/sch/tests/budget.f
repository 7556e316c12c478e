dv/sch/tests/slb_sch_budget_base_test.sv
dv/sch/tests/slb_sch_full_rate_test.sv
dv/sch/tests/slb_sch_one_port_test.sv
dv/sch/tests/slb_sch_two_port_flush_test.sv
dv/sch/tests/slb_sch_first_grant_test.sv
dv/sch/tests/slb_sch_dwrr_shares_test.sv
dv/sch/tests/slb_sch_dwrr_min_quantum_test.sv
dv/sch/tests/slb_sch_reset_values_test.sv
dv/sch/tests/slb_sch_shaper_rates_test.sv
dv/sch/tests/slb_sch_bucket_tracker.sv
dv/sch/tests/slb_sch_shaper_burst_one_test.sv
dv/sch/tests/slb_sch_shaper_burst_floor_test.sv
dv/sch/tests/slb_sch_grant_rate_estimates_test.sv
dv/sch/tests/slb_sch_budget_select.sv
