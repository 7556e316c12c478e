-f rtl/slb_top.f
checkers/slb_cfg_track.sv
checkers/slb_commit_track.sv
checkers/slb_latency_checker.sv
checkers/slb_counter_read_checker.sv
checkers/slb_adm_view_checker.sv
checkers/slb_xon_level_checker.sv
checkers/slb_xoff_request_checker.sv
checkers/slb_spec_checker.sv
slb_formal_top.sv
