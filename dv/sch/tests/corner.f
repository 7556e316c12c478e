dv/sch/tests/slb_sch_bucket_zero_test.sv
dv/sch/tests/slb_sch_corners_test.sv
dv/sch/tests/slb_sch_corner_select.sv
