bind slb_top slb_cnt_checker #(
  .NUM_PORTS(NUM_PORTS),
  .NUM_PRIOS(NUM_PRIOS)
) u_cnt_checker (
  .clk(clk),
  .rst_n(rst_n),
  .rst_sync_n(rst_sync_n),
  .adm_cm_valid(adm_cm_valid),
  .adm_cm_pg(adm_cm_pg),
  .adm_cm_pool(adm_cm_pool),
  .adm_cm_queue(adm_cm_queue),
  .adm_cm_bucket(adm_cm_bucket),
  .adm_cm_cells(adm_cm_cells),
  .rel_cm_valid(rel_cm_valid),
  .rel_cm_pg(rel_cm_pg),
  .rel_cm_pool(rel_cm_pool),
  .rel_cm_queue(rel_cm_queue),
  .rel_cm_min(rel_cm_min),
  .rel_cm_shared(rel_cm_shared),
  .rel_cm_hdrm(rel_cm_hdrm),
  .rel_cm_ghdrm(rel_cm_ghdrm),
  .rel_cm_qcells(rel_cm_qcells),
  .cnt_pg_min(cnt_pg_min),
  .cnt_pg_shared(cnt_pg_shared),
  .cnt_pg_hdrm(cnt_pg_hdrm),
  .cnt_pg_ghdrm(cnt_pg_ghdrm),
  .cnt_pg_level(cnt_pg_level),
  .cnt_q_depth(cnt_q_depth),
  .cnt_pool_used(cnt_pool_used),
  .cnt_ghdrm_used(cnt_ghdrm_used),
  .cnt_total(cnt_total),
  .cnt_pg_pool(cnt_pg_pool),
  .adm_rv_valid(adm_rv_valid),
  .adm_rv_pg(adm_rv_pg),
  .adm_rv_queue(adm_rv_queue),
  .adm_pg_busy(adm_pg_busy),
  .rel_rsp_valid(rel_rsp_valid),
  .rel_rsp_uflow(rel_rsp_uflow)
);

bind slb_top slb_pfctx_checker #(
  .NUM_PORTS(NUM_PORTS),
  .NUM_PRIOS(NUM_PRIOS)
) u_pfctx_checker (
  .clk(clk),
  .rst_n(rst_n),
  .rst_sync_n(rst_sync_n),
  .ready(ready),
  .adm_cm_valid(adm_cm_valid),
  .adm_cm_pg(adm_cm_pg),
  .adm_cm_bucket(adm_cm_bucket),
  .adm_cm_xoff(adm_cm_xoff),
  .cnt_pg_shared(cnt_pg_shared),
  .cnt_pg_hdrm(cnt_pg_hdrm),
  .cnt_pg_ghdrm(cnt_pg_ghdrm),
  .cfg_xoff_thr(cfg_xoff_thr),
  .cfg_xon_thr(cfg_xon_thr),
  .cfg_lossless(cfg_lossless),
  .cfg_port_mode(cfg_port_mode),
  .cfg_port_en(cfg_port_en),
  .cfg_pause_time(cfg_pause_time),
  .cfg_min_gap(cfg_min_gap),
  .pg_xoff(pfctx_pg_xoff),
  .pg_owed(pfctx_pg_owed),
  .pfc_req_valid(pfc_req_valid),
  .pfc_req_ready(pfc_req_ready),
  .pfc_req_cev(pfc_req_cev),
  .pfc_req_time(pfc_req_time)
);

bind slb_top slb_port_checker #(
  .NUM_PORTS(NUM_PORTS),
  .NUM_PRIOS(NUM_PRIOS)
) u_port_checker (
  .clk(clk),
  .rst_n(rst_n),
  .ready(ready),
  .adm_req_valid(adm_req_valid),
  .adm_rsp_valid(adm_rsp_valid),
  .rel_req_valid(rel_req_valid),
  .rel_rsp_valid(rel_rsp_valid),
  .psel(psel),
  .penable(penable),
  .pwrite(pwrite),
  .pready(pready),
  .prdata(prdata),
  .pslverr(pslverr)
);

// the timer registers are reached inside the parser, and the block's own
// reset keeps the checker off before the synchronized reset has acted
bind slb_top slb_pfcrx_checker #(
  .NUM_PORTS(NUM_PORTS),
  .NUM_PRIOS(NUM_PRIOS)
) u_pfcrx_checker (
  .clk(clk),
  .rst_n(rst_n),
  .rst_sync_n(rst_sync_n),
  .ready(ready),
  .rx_tvalid(rx_tvalid),
  .rx_tready(rx_tready),
  .rx_tdata(rx_tdata),
  .rx_tkeep(rx_tkeep),
  .rx_tlast(rx_tlast),
  .rx_tuser(rx_tuser),
  .cfg_port_en(cfg_port_en),
  .cfg_rx_mode(cfg_rx_mode),
  .tick_yield(tick_yield),
  .tick_phase(tick_phase),
  .paused(pfcrx_paused),
  .evt_valid(pfcrx_evt_valid),
  .evt_port(pfcrx_evt_port),
  .evt_reason(pfcrx_evt_reason),
  .evt_pause(pfcrx_evt_pause),
  .timer_load(u_pfcrx.pfcrx_load_f2),
  .timer_run(u_pfcrx.pfcrx_run_f3),
  .timer_count(u_pfcrx.pfcrx_count_f3),
  .timer_start_phase(u_pfcrx.pfcrx_start_phase_f3)
);

// the block's own reset keeps the checker off before the synchronized reset has acted
bind slb_top slb_egr_checker #(
  .NUM_PORTS(NUM_PORTS),
  .NUM_PRIOS(NUM_PRIOS)
) u_egr_checker (
  .clk(clk),
  .rst_n(rst_n),
  .rst_sync_n(rst_sync_n),
  .ready(ready),
  .rel_req_valid(rel_req_valid),
  .rel_req_eg_port(rel_req_eg_port),
  .rel_req_tc(rel_req_tc),
  .rel_req_cells(rel_req_cells),
  .rel_req_discard(rel_req_discard),
  .crd_ret_valid(crd_ret_valid),
  .crd_ret_port(crd_ret_port),
  .crd_ret_tc(crd_ret_tc),
  .crd_ret_cells(crd_ret_cells),
  .rx_paused(pfcrx_paused),
  .cnt_q_depth(cnt_q_depth),
  .cfg_port_en(cfg_port_en),
  .cfg_crd_rsv_size(cfg_crd_rsv_size),
  .cfg_crd_shr_size(cfg_crd_shr_size),
  .cfg_elig_rsv_thr(cfg_elig_rsv_thr),
  .cfg_elig_shr_thr(cfg_elig_shr_thr),
  .cfg_wd_en(cfg_wd_en),
  .cfg_wd_drop(cfg_wd_drop),
  .eligible(egr_eligible),
  .flush(egr_flush),
  .evt_crd_err(egr_evt_crd_err),
  .evt_storm(egr_evt_storm),
  .rsv_used(egr_rsv_used),
  .borrow(egr_borrow),
  .shr_used(egr_shr_used),
  .recover(egr_recover)
);

// the same properties as the formal harness, stated on the ports
bind slb_top slb_spec_checker #(
  .NUM_PORTS(NUM_PORTS),
  .NUM_PRIOS(NUM_PRIOS)
) u_spec_checker (
  .clk(clk),
  .rst_n(rst_n),
  .adm_req_valid(adm_req_valid),
  .adm_req_in_port(adm_req_in_port),
  .adm_req_prio(adm_req_prio),
  .adm_req_eg_port(adm_req_eg_port),
  .adm_req_tc(adm_req_tc),
  .adm_req_cells(adm_req_cells),
  .adm_rsp_valid(adm_rsp_valid),
  .adm_rsp_admit(adm_rsp_admit),
  .adm_rsp_bucket(adm_rsp_bucket),
  .adm_rsp_reason(adm_rsp_reason),
  .rel_req_valid(rel_req_valid),
  .rel_req_in_port(rel_req_in_port),
  .rel_req_prio(rel_req_prio),
  .rel_req_eg_port(rel_req_eg_port),
  .rel_req_tc(rel_req_tc),
  .rel_req_cells(rel_req_cells),
  .rel_rsp_valid(rel_rsp_valid),
  .pfc_req_valid(pfc_req_valid),
  .pfc_req_cev(pfc_req_cev),
  .pfc_req_time(pfc_req_time),
  .paddr(paddr),
  .psel(psel),
  .penable(penable),
  .pwrite(pwrite),
  .pwdata(pwdata),
  .pstrb(pstrb),
  .pready(pready),
  .prdata(prdata),
  .pslverr(pslverr),
  .ready(ready)
);

bind slb_cnt slb_cnt_step_checker #(
  .NUM_PORTS(NUM_PORTS),
  .NUM_PRIOS(NUM_PRIOS)
) u_step_checker (
  .clk(clk),
  .rst_n(rst_n),
  .adm_cm_valid(adm_cm_valid),
  .adm_cm_pg(adm_cm_pg),
  .adm_cm_pool(adm_cm_pool),
  .adm_cm_queue(adm_cm_queue),
  .adm_cm_bucket(adm_cm_bucket),
  .adm_cm_cells(adm_cm_cells),
  .rel_cm_valid(rel_cm_valid),
  .rel_cm_pg(rel_cm_pg),
  .rel_cm_pool(rel_cm_pool),
  .rel_cm_queue(rel_cm_queue),
  .rel_cm_min(rel_cm_min),
  .rel_cm_shared(rel_cm_shared),
  .rel_cm_hdrm(rel_cm_hdrm),
  .rel_cm_ghdrm(rel_cm_ghdrm),
  .rel_cm_qcells(rel_cm_qcells),
  .rel_cm_level(rel_cm_level),
  .rel_cm_total(rel_cm_total),
  .pg_min(pg_min),
  .pg_shared(pg_shared),
  .pg_hdrm(pg_hdrm),
  .pg_ghdrm(pg_ghdrm),
  .pg_level(pg_level),
  .q_depth(q_depth),
  .pool_used(pool_used),
  .ghdrm_used(ghdrm_used),
  .total(total)
);
