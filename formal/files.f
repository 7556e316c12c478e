+incdir+rtl
rtl/slb_adm.v
rtl/slb_adm_fwd.v
rtl/slb_adm_room.v
rtl/slb_adm_cand.v
rtl/slb_adm_take.v
rtl/slb_adm_read.v
rtl/slb_adm_resolve.v
rtl/slb_adm_sign.v
rtl/slb_lane_sum.v
rtl/slb_adm_alpha.v
rtl/slb_rel.v
rtl/slb_sum.v
rtl/slb_prefix_add.v
rtl/slb_csa.v
rtl/slb_cnt.v
rtl/slb_pfctx.v
rtl/slb_egr.v
rtl/slb_egr_queue.v
rtl/slb_egr_wd.v
checkers/slb_xon_level_checker.sv
slb_adm_harness.sv
slb_cons_harness.sv
slb_rel_harness.sv
slb_pfctx_harness.sv
slb_egr_harness.sv
