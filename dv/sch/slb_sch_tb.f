-f rtl/slb_sch_top.f
+incdir+rtl
+incdir+dv/sch
dv/sch/slb_sch_if.sv
dv/sch/env/slb_sch_reg_pkg.sv
dv/sch/env/slb_sch_rand.sv
dv/sch/env/slb_sch_items.sv
dv/sch/env/slb_sch_qm_model.sv
dv/sch/env/slb_sch_elig_driver.sv
dv/sch/env/slb_sch_apb_master.sv
dv/sch/env/slb_sch_reset_driver.sv
dv/sch/env/slb_sch_grant_monitor.sv
dv/sch/model/slb_sch_model.sv
dv/sch/env/slb_sch_plan_coverage.sv
dv/sch/model/slb_sch_scoreboard.sv
dv/sch/env/slb_sch_env.sv
dv/sch/env/slb_sch_traffic.sv
dv/sch/checkers/slb_sch_grant_checker.sv
dv/sch/checkers/slb_sch_issue_checker.sv
dv/sch/checkers/slb_sch_pick_checker.sv
dv/sch/checkers/slb_sch_queue_checker.sv
dv/sch/checkers/slb_sch_shaper_checker.sv
dv/sch/checkers/slb_sch_binds.sv
dv/sch/checkers/slb_sch_formal_props.sv
dv/sch/checkers/slb_sch_formal_binds.sv
dv/sch/tests/slb_sch_base_test.sv
-f dv/sch/tests/budget.f
dv/sch/tests/slb_sch_random_test.sv
dv/sch/tests/slb_sch_eligibility_test.sv
dv/sch/tests/slb_sch_strict_priority_test.sv
dv/sch/tests/slb_sch_errors_test.sv
dv/sch/tests/slb_sch_apb_map_test.sv
dv/sch/tests/slb_sch_stats_test.sv
dv/sch/tests/slb_sch_config_traffic_test.sv
dv/sch/tests/slb_sch_reset_traffic_test.sv
-f dv/sch/tests/corner.f
dv/sch/tests/slb_sch_test_select.sv
dv/sch/slb_sch_tb.sv
