+incdir+rtl
rtl/slb_rst_sync.v
rtl/slb_sync_cell.v
rtl/slb_csr.v
rtl/slb_csr_bank.v
rtl/slb_csr_ecn.v
rtl/slb_csr_stat.v
rtl/slb_csr_stat_cnt.v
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
rtl/slb_ecn.v
rtl/slb_csa.v
rtl/slb_cnt.v
rtl/slb_qtick.v
rtl/slb_pfcrx.v
rtl/slb_egr.v
rtl/slb_egr_queue.v
rtl/slb_egr_wd.v
rtl/slb_pfctx.v
rtl/slb_top.v
