bind slb_sch_top slb_sch_grant_checker #(
  .NUM_PORTS(NUM_PORTS),
  .NUM_PRIOS(NUM_PRIOS)
) u_grant_checker (
  .clk(clk),
  .rst_n(rst_n),
  .ready(ready),
  .egr_eligible(egr_eligible),
  .egr_flush(egr_flush),
  .gnt_valid(gnt_valid),
  .gnt_queue(gnt_queue),
  .gnt_discard(gnt_discard),
  .psel(psel),
  .penable(penable),
  .pready(pready)
);

bind slb_sch_alloc slb_sch_issue_checker #(
  .NUM_PORTS(NUM_PORTS),
  .NUM_PRIOS(NUM_PRIOS)
) u_issue_checker (
  .clk(clk),
  .rst_n(rst_n),
  .cand_valid(cand_valid),
  .cand_tc(cand_tc),
  .cand_pkts(cand_pkts),
  .elig_s1(elig_s1),
  .flush_s1(flush_s1),
  .issue_pkts(issue_pkts),
  .issue_discard(issue_discard),
  .cancel(cancel),
  .free(free),
  .gnt_valid(gnt_valid),
  .gnt_queue(gnt_queue),
  .gnt_discard(gnt_discard)
);

bind slb_sch_port slb_sch_pick_checker #(
  .NUM_PORTS(NUM_PORTS),
  .NUM_PRIOS(NUM_PRIOS)
) u_pick_checker (
  .clk(clk),
  .rst_n(rst_n),
  .q_count_nz(q_count_nz),
  .q_count_two(q_count_two),
  .q_out_ok(q_out_ok),
  .q_in_credit(q_in_credit),
  .q_credit_after_round(q_credit_after_round),
  .q_conform(q_conform),
  .q_dwrr(q_dwrr),
  .elig_s1(elig_s1),
  .flush_s1(flush_s1),
  .port_conform(port_conform),
  .issue_pkts(issue_pkts),
  .issue_discard(issue_discard),
  .cancel(cancel),
  .cand_valid(cand_valid),
  .cand_tc(cand_tc),
  .cand_pkts(cand_pkts),
  .cand_elig(cand_elig),
  .cand_flush(cand_flush),
  .pick_valid(pick_valid),
  .pick_tc(pick_tc),
  .pick_pkts(pick_pkts),
  .pick_kind(pick_kind),
  .q_take(q_take),
  .q_return(q_return),
  .q_round(q_round),
  .q_issue_normal(q_issue_normal),
  .q_issue_discard(q_issue_discard),
  .q_cand_pkts(q_cand_pkts),
  .q_estimate(q_estimate),
  .q_rpt_corr(q_rpt_corr),
  .port_charge_pkts(port_charge_pkts),
  .port_charge_bytes(port_charge_bytes),
  .port_corr(port_corr)
);

bind slb_sch_queue slb_sch_queue_checker #(
  .NUM_PORTS(NUM_PORTS),
  .NUM_PRIOS(NUM_PRIOS),
  .QUEUE_INDEX(QUEUE_INDEX)
) u_queue_checker (
  .clk(clk),
  .rst_n(rst_n),
  .ready(ready),
  .enq_valid(enq_valid),
  .enq_queue(enq_queue),
  .take(take),
  .give_back(give_back),
  .round(round),
  .issue_normal(issue_normal),
  .issue_discard(issue_discard),
  .cand_pkts(cand_pkts),
  .rpt_valid_s1(rpt_valid_s1),
  .rpt_queue_s1(rpt_queue_s1),
  .rpt_bytes_s1(rpt_bytes_s1),
  .rpt_discard_s1(rpt_discard_s1),
  .cfg_dwrr(cfg_dwrr),
  .cfg_quantum(cfg_quantum),
  .cfg_estimate(cfg_estimate),
  .cfg_overhead(cfg_overhead),
  .count(count),
  .outstanding(outstanding),
  .deficit(deficit),
  .count_nz(count_nz),
  .count_two(count_two),
  .out_ok(out_ok),
  .in_credit(in_credit),
  .credit_after_round(credit_after_round),
  .rpt_corr(rpt_corr),
  .err_enq_full(err_enq_full),
  .err_rpt_unexpected(err_rpt_unexpected)
);

bind slb_sch_shaper slb_sch_shaper_checker #(
  .NUM_PORTS(NUM_PORTS),
  .NUM_PRIOS(NUM_PRIOS)
) u_shaper_checker (
  .clk(clk),
  .rst_n(rst_n),
  .cfg_enable(cfg_enable),
  .cfg_rate(cfg_rate),
  .cfg_burst(cfg_burst),
  .charge_pkts(charge_pkts),
  .charge_bytes(charge_bytes),
  .corr(corr),
  .bucket(bucket),
  .conform(conform)
);

// cover points of the test plan
bind slb_sch_top slb_sch_plan_coverage #(
  .NUM_PORTS(NUM_PORTS),
  .NUM_PRIOS(NUM_PRIOS)
) u_plan_coverage (
  .clk(clk),
  .rst_n(rst_n),
  .ready(ready),
  .enq_valid(enq_valid),
  .enq_queue(enq_queue),
  .rpt_valid(rpt_valid),
  .gnt_valid(gnt_valid),
  .gnt_queue(gnt_queue),
  .gnt_discard(gnt_discard),
  .psel(psel),
  .pready(pready),
  .pslverr(pslverr),
  .irq(irq)
);

bind slb_sch_alloc slb_sch_alloc_plan_coverage #(
  .NUM_PORTS(NUM_PORTS),
  .NUM_PRIOS(NUM_PRIOS)
) u_plan_coverage (
  .clk(clk),
  .rst_n(rst_n),
  .rpt_valid_s1(rpt_valid_s1),
  .rpt_queue_s1(rpt_queue_s1),
  .cand_valid(cand_valid),
  .cand_pkts(cand_pkts),
  .issue_pkts(issue_pkts),
  .cancel(cancel),
  .err_rpt_zero(err_rpt_zero)
);

bind slb_sch_port slb_sch_port_plan_coverage #(
  .NUM_PORTS(NUM_PORTS),
  .NUM_PRIOS(NUM_PRIOS)
) u_plan_coverage (
  .clk(clk),
  .rst_n(rst_n),
  .q_count_nz(q_count_nz),
  .q_out_ok(q_out_ok),
  .q_in_credit(q_in_credit),
  .q_conform(q_conform),
  .q_dwrr(q_dwrr),
  .elig_s1(elig_s1),
  .flush_s1(flush_s1),
  .port_conform(port_conform),
  .issue_pkts(issue_pkts),
  .issue_discard(issue_discard),
  .cancel(cancel),
  .cand_valid(cand_valid),
  .cand_pkts(cand_pkts),
  .pick_valid(pick_valid),
  .pick_pkts(pick_pkts),
  .pick_kind(pick_kind),
  .q_round(q_round)
);

bind slb_sch_queue slb_sch_queue_plan_coverage #(
  .NUM_PORTS(NUM_PORTS),
  .NUM_PRIOS(NUM_PRIOS)
) u_plan_coverage (
  .clk(clk),
  .rst_n(rst_n),
  .round(round),
  .issue_normal(issue_normal),
  .issue_discard(issue_discard),
  .cand_pkts(cand_pkts),
  .cfg_dwrr(cfg_dwrr),
  .cfg_quantum(cfg_quantum),
  .cfg_estimate(cfg_estimate),
  .count(count),
  .outstanding(outstanding),
  .deficit(deficit),
  .rpt_corr(rpt_corr),
  .err_enq_full(err_enq_full),
  .err_rpt_unexpected(err_rpt_unexpected)
);

bind slb_sch_shaper slb_sch_shaper_plan_coverage #(
  .NUM_PORTS(NUM_PORTS),
  .NUM_PRIOS(NUM_PRIOS)
) u_plan_coverage (
  .clk(clk),
  .rst_n(rst_n),
  .cfg_enable(cfg_enable),
  .cfg_rate(cfg_rate),
  .cfg_burst(cfg_burst),
  .charge_pkts(charge_pkts),
  .charge_bytes(charge_bytes),
  .corr(corr),
  .bucket(bucket)
);
