module slb_sch_top (
  clk,
  rst_n,
  enq_valid,
  enq_queue,
  gnt_valid,
  gnt_queue,
  gnt_discard,
  rpt_valid,
  rpt_queue,
  rpt_bytes,
  rpt_discard,
  egr_eligible,
  egr_flush,
  paddr,
  psel,
  penable,
  pwrite,
  pwdata,
  pstrb,
  pprot,
  pready,
  prdata,
  pslverr,
  ready,
  irq
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_sch_defs.vh"

  localparam STAT_BYTES_W = 16;
  localparam PICK_KIND_W = 2;

  input wire clk;
  input wire rst_n;

  // enqueue lanes
  input wire [NUM_LANES-1:0] enq_valid;
  input wire [NUM_LANES*QUEUE_W-1:0] enq_queue;

  // grant lanes
  output wire [NUM_LANES-1:0] gnt_valid;
  output wire [NUM_LANES*QUEUE_W-1:0] gnt_queue;
  output wire [NUM_LANES-1:0] gnt_discard;

  // report lanes
  input wire [NUM_LANES-1:0] rpt_valid;
  input wire [NUM_LANES*QUEUE_W-1:0] rpt_queue;
  input wire [NUM_LANES*BYTES_W-1:0] rpt_bytes;
  input wire [NUM_LANES-1:0] rpt_discard;

  // eligibility from the engine
  input wire [NUM_QUEUES-1:0] egr_eligible;
  input wire [NUM_QUEUES-1:0] egr_flush;

  // apb4
  input wire [APB_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_DATA_W-1:0] pwdata;
  input wire [APB_STRB_W-1:0] pstrb;
  input wire [2:0] pprot;
  output wire pready;
  output wire [APB_DATA_W-1:0] prdata;
  output wire pslverr;

  // status
  output wire ready;
  output wire irq;

  wire rst_sync_n;

  // configuration
  wire [NUM_QUEUES-1:0] cfg_dwrr;
  wire [NUM_QUEUES-1:0] cfg_q_shaper;
  wire [NUM_QUEUES*QUANTUM_W-1:0] cfg_quantum;
  wire [NUM_QUEUES*EST_W-1:0] cfg_estimate;
  wire [NUM_QUEUES*RATE_W-1:0] cfg_q_rate;
  wire [NUM_QUEUES*BURST_W-1:0] cfg_q_burst;
  wire [NUM_PORTS-1:0] cfg_p_shaper;
  wire [NUM_PORTS*RATE_W-1:0] cfg_p_rate;
  wire [NUM_PORTS*BURST_W-1:0] cfg_p_burst;
  wire [OVERHEAD_W-1:0] cfg_overhead;

  // input stage and issue
  wire [NUM_QUEUES-1:0] alloc_elig_s1;
  wire [NUM_QUEUES-1:0] alloc_flush_s1;
  wire [NUM_LANES-1:0] alloc_rpt_valid_s1;
  wire [NUM_LANES*QUEUE_W-1:0] alloc_rpt_queue_s1;
  wire [NUM_LANES*BYTES_W-1:0] alloc_rpt_bytes_s1;
  wire [NUM_LANES-1:0] alloc_rpt_discard_s1;
  wire [NUM_PORTS*PKTS_W-1:0] alloc_issue_pkts;
  wire [NUM_PORTS-1:0] alloc_issue_discard;
  wire [NUM_PORTS-1:0] alloc_cancel;
  wire [NUM_PORTS-1:0] alloc_free;
  wire alloc_err_rpt_zero;

  // candidates
  wire [NUM_PORTS-1:0] port_cand_valid;
  wire [NUM_PORTS*PRIO_W-1:0] port_cand_tc;
  wire [NUM_PORTS*PKTS_W-1:0] port_cand_pkts;
  wire [NUM_PORTS-1:0] port_cand_elig;
  wire [NUM_PORTS-1:0] port_cand_flush;
  wire [NUM_PORTS*PKTS_W-1:0] port_charge_pkts;
  wire [NUM_PORTS*EST_W-1:0] port_charge_bytes;
  wire [NUM_PORTS*NUM_LANES*CORR_W-1:0] port_corr;
  wire [NUM_QUEUES*PKTS_W-1:0] port_q_take;
  wire [NUM_QUEUES*PKTS_W-1:0] port_q_return;
  wire [NUM_QUEUES-1:0] port_q_round;
  wire [NUM_QUEUES*PKTS_W-1:0] port_q_issue_normal;
  wire [NUM_QUEUES*PKTS_W-1:0] port_q_issue_discard;
  wire [NUM_QUEUES*PKTS_W-1:0] port_q_cand_pkts;

  // the pick of this clock is read only by the bound checkers
  wire [NUM_PORTS-1:0] port_pick_valid;
  wire [NUM_PORTS*PRIO_W-1:0] port_pick_tc;
  wire [NUM_PORTS*PKTS_W-1:0] port_pick_pkts;
  wire [NUM_PORTS*PICK_KIND_W-1:0] port_pick_kind;

  // queue state
  wire [NUM_QUEUES*COUNT_W-1:0] queue_count;
  wire [NUM_QUEUES*OUT_W-1:0] queue_outstanding;
  wire [NUM_QUEUES*DEFICIT_W-1:0] queue_deficit;
  wire [NUM_QUEUES-1:0] queue_count_nz;
  wire [NUM_QUEUES-1:0] queue_count_two;
  wire [NUM_QUEUES-1:0] queue_out_ok;
  wire [NUM_QUEUES-1:0] queue_in_credit;
  wire [NUM_QUEUES-1:0] queue_credit_after_round;
  wire [NUM_QUEUES*NUM_LANES*CORR_W-1:0] queue_rpt_corr;
  wire [NUM_QUEUES*STAT_BYTES_W-1:0] queue_stat_bytes;
  wire [NUM_QUEUES-1:0] queue_err_enq_full;
  wire [NUM_QUEUES-1:0] queue_err_rpt_unexpected;

  // token buckets
  wire [NUM_QUEUES*BUCKET_W-1:0] shaper_q_bucket;
  wire [NUM_QUEUES-1:0] shaper_q_conform;
  wire [NUM_PORTS*BUCKET_W-1:0] shaper_p_bucket;
  wire [NUM_PORTS-1:0] shaper_p_conform;

  slb_rst_sync u_rst_sync (
    .clk(clk),
    .rst_n(rst_n),
    .rst_sync_n(rst_sync_n),
    .ready(ready)
  );

  slb_sch_csr #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_csr (
    .clk(clk),
    .rst_n(rst_sync_n),
    .ready(ready),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pprot(pprot),
    .pready(pready),
    .prdata(prdata),
    .pslverr(pslverr),
    .q_count(queue_count),
    .q_outstanding(queue_outstanding),
    .q_cand_pkts(port_q_cand_pkts),
    .q_deficit(queue_deficit),
    .q_bucket(shaper_q_bucket),
    .p_bucket(shaper_p_bucket),
    .ev_normal(port_q_issue_normal),
    .ev_discard(port_q_issue_discard),
    .ev_bytes(queue_stat_bytes),
    .ev_enq_full(queue_err_enq_full),
    .ev_rpt_unexpected(queue_err_rpt_unexpected),
    .ev_rpt_zero(alloc_err_rpt_zero),
    .cfg_dwrr(cfg_dwrr),
    .cfg_q_shaper(cfg_q_shaper),
    .cfg_quantum(cfg_quantum),
    .cfg_estimate(cfg_estimate),
    .cfg_q_rate(cfg_q_rate),
    .cfg_q_burst(cfg_q_burst),
    .cfg_p_shaper(cfg_p_shaper),
    .cfg_p_rate(cfg_p_rate),
    .cfg_p_burst(cfg_p_burst),
    .cfg_overhead(cfg_overhead),
    .irq(irq)
  );

  slb_sch_alloc #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_alloc (
    .clk(clk),
    .rst_n(rst_sync_n),
    .ready(ready),
    .egr_eligible(egr_eligible),
    .egr_flush(egr_flush),
    .rpt_valid(rpt_valid),
    .rpt_queue(rpt_queue),
    .rpt_bytes(rpt_bytes),
    .rpt_discard(rpt_discard),
    .cand_valid(port_cand_valid),
    .cand_tc(port_cand_tc),
    .cand_pkts(port_cand_pkts),
    .cand_elig(port_cand_elig),
    .cand_flush(port_cand_flush),
    .elig_s1(alloc_elig_s1),
    .flush_s1(alloc_flush_s1),
    .rpt_valid_s1(alloc_rpt_valid_s1),
    .rpt_queue_s1(alloc_rpt_queue_s1),
    .rpt_bytes_s1(alloc_rpt_bytes_s1),
    .rpt_discard_s1(alloc_rpt_discard_s1),
    .issue_pkts(alloc_issue_pkts),
    .issue_discard(alloc_issue_discard),
    .cancel(alloc_cancel),
    .free(alloc_free),
    .gnt_valid(gnt_valid),
    .gnt_queue(gnt_queue),
    .gnt_discard(gnt_discard),
    .err_rpt_zero(alloc_err_rpt_zero)
  );

  genvar p;
  genvar q;
  generate
    // ports and their buckets
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      slb_sch_port #(
        .NUM_PORTS(NUM_PORTS),
        .NUM_PRIOS(NUM_PRIOS)
      ) u_port (
        .clk(clk),
        .rst_n(rst_sync_n),
        .q_count_nz(queue_count_nz[p*NUM_PRIOS+:NUM_PRIOS]),
        .q_count_two(queue_count_two[p*NUM_PRIOS+:NUM_PRIOS]),
        .q_out_ok(queue_out_ok[p*NUM_PRIOS+:NUM_PRIOS]),
        .q_in_credit(queue_in_credit[p*NUM_PRIOS+:NUM_PRIOS]),
        .q_credit_after_round(queue_credit_after_round[p*NUM_PRIOS+:NUM_PRIOS]),
        .q_conform(shaper_q_conform[p*NUM_PRIOS+:NUM_PRIOS]),
        .q_dwrr(cfg_dwrr[p*NUM_PRIOS+:NUM_PRIOS]),
        .q_estimate(cfg_estimate[p*NUM_PRIOS*EST_W+:NUM_PRIOS*EST_W]),
        .q_rpt_corr(queue_rpt_corr[p*NUM_PRIOS*NUM_LANES*CORR_W+:NUM_PRIOS*NUM_LANES*CORR_W]),
        .elig_s1(alloc_elig_s1[p*NUM_PRIOS+:NUM_PRIOS]),
        .flush_s1(alloc_flush_s1[p*NUM_PRIOS+:NUM_PRIOS]),
        .egr_eligible(egr_eligible[p*NUM_PRIOS+:NUM_PRIOS]),
        .egr_flush(egr_flush[p*NUM_PRIOS+:NUM_PRIOS]),
        .port_conform(shaper_p_conform[p]),
        .issue_pkts(alloc_issue_pkts[p*PKTS_W+:PKTS_W]),
        .issue_discard(alloc_issue_discard[p]),
        .cancel(alloc_cancel[p]),
        .free(alloc_free[p]),
        .cand_valid(port_cand_valid[p]),
        .cand_tc(port_cand_tc[p*PRIO_W+:PRIO_W]),
        .cand_pkts(port_cand_pkts[p*PKTS_W+:PKTS_W]),
        .cand_elig(port_cand_elig[p]),
        .cand_flush(port_cand_flush[p]),
        .pick_valid(port_pick_valid[p]),
        .pick_tc(port_pick_tc[p*PRIO_W+:PRIO_W]),
        .pick_pkts(port_pick_pkts[p*PKTS_W+:PKTS_W]),
        .pick_kind(port_pick_kind[p*PICK_KIND_W+:PICK_KIND_W]),
        .q_take(port_q_take[p*NUM_PRIOS*PKTS_W+:NUM_PRIOS*PKTS_W]),
        .q_return(port_q_return[p*NUM_PRIOS*PKTS_W+:NUM_PRIOS*PKTS_W]),
        .q_round(port_q_round[p*NUM_PRIOS+:NUM_PRIOS]),
        .q_issue_normal(port_q_issue_normal[p*NUM_PRIOS*PKTS_W+:NUM_PRIOS*PKTS_W]),
        .q_issue_discard(port_q_issue_discard[p*NUM_PRIOS*PKTS_W+:NUM_PRIOS*PKTS_W]),
        .q_cand_pkts(port_q_cand_pkts[p*NUM_PRIOS*PKTS_W+:NUM_PRIOS*PKTS_W]),
        .port_charge_pkts(port_charge_pkts[p*PKTS_W+:PKTS_W]),
        .port_charge_bytes(port_charge_bytes[p*EST_W+:EST_W]),
        .port_corr(port_corr[p*NUM_LANES*CORR_W+:NUM_LANES*CORR_W])
      );

      slb_sch_shaper #(
        .NUM_PORTS(NUM_PORTS),
        .NUM_PRIOS(NUM_PRIOS)
      ) u_shaper (
        .clk(clk),
        .rst_n(rst_sync_n),
        .cfg_enable(cfg_p_shaper[p]),
        .cfg_rate(cfg_p_rate[p*RATE_W+:RATE_W]),
        .cfg_burst(cfg_p_burst[p*BURST_W+:BURST_W]),
        .charge_pkts(port_charge_pkts[p*PKTS_W+:PKTS_W]),
        .charge_bytes(port_charge_bytes[p*EST_W+:EST_W]),
        .corr(port_corr[p*NUM_LANES*CORR_W+:NUM_LANES*CORR_W]),
        .bucket(shaper_p_bucket[p*BUCKET_W+:BUCKET_W]),
        .conform(shaper_p_conform[p])
      );
    end

    // queues and their buckets
    for (q = 0; q < NUM_QUEUES; q = q + 1) begin : g_queue
      slb_sch_queue #(
        .NUM_PORTS(NUM_PORTS),
        .NUM_PRIOS(NUM_PRIOS),
        .QUEUE_INDEX(q)
      ) u_queue (
        .clk(clk),
        .rst_n(rst_sync_n),
        .ready(ready),
        .enq_valid(enq_valid),
        .enq_queue(enq_queue),
        .take(port_q_take[q*PKTS_W+:PKTS_W]),
        .give_back(port_q_return[q*PKTS_W+:PKTS_W]),
        .round(port_q_round[q]),
        .issue_normal(port_q_issue_normal[q*PKTS_W+:PKTS_W]),
        .issue_discard(port_q_issue_discard[q*PKTS_W+:PKTS_W]),
        .cand_pkts(port_q_cand_pkts[q*PKTS_W+:PKTS_W]),
        .rpt_valid_s1(alloc_rpt_valid_s1),
        .rpt_queue_s1(alloc_rpt_queue_s1),
        .rpt_bytes_s1(alloc_rpt_bytes_s1),
        .rpt_discard_s1(alloc_rpt_discard_s1),
        .cfg_dwrr(cfg_dwrr[q]),
        .cfg_quantum(cfg_quantum[q*QUANTUM_W+:QUANTUM_W]),
        .cfg_estimate(cfg_estimate[q*EST_W+:EST_W]),
        .cfg_overhead(cfg_overhead),
        .count(queue_count[q*COUNT_W+:COUNT_W]),
        .outstanding(queue_outstanding[q*OUT_W+:OUT_W]),
        .deficit(queue_deficit[q*DEFICIT_W+:DEFICIT_W]),
        .count_nz(queue_count_nz[q]),
        .count_two(queue_count_two[q]),
        .out_ok(queue_out_ok[q]),
        .in_credit(queue_in_credit[q]),
        .credit_after_round(queue_credit_after_round[q]),
        .rpt_corr(queue_rpt_corr[q*NUM_LANES*CORR_W+:NUM_LANES*CORR_W]),
        .stat_bytes(queue_stat_bytes[q*STAT_BYTES_W+:STAT_BYTES_W]),
        .err_enq_full(queue_err_enq_full[q]),
        .err_rpt_unexpected(queue_err_rpt_unexpected[q])
      );

      // a queue bucket is charged with the port's normal grants of this queue
      slb_sch_shaper #(
        .NUM_PORTS(NUM_PORTS),
        .NUM_PRIOS(NUM_PRIOS)
      ) u_shaper (
        .clk(clk),
        .rst_n(rst_sync_n),
        .cfg_enable(cfg_q_shaper[q]),
        .cfg_rate(cfg_q_rate[q*RATE_W+:RATE_W]),
        .cfg_burst(cfg_q_burst[q*BURST_W+:BURST_W]),
        .charge_pkts(port_q_issue_normal[q*PKTS_W+:PKTS_W]),
        .charge_bytes(cfg_estimate[q*EST_W+:EST_W]),
        .corr(queue_rpt_corr[q*NUM_LANES*CORR_W+:NUM_LANES*CORR_W]),
        .bucket(shaper_q_bucket[q*BUCKET_W+:BUCKET_W]),
        .conform(shaper_q_conform[q])
      );
    end
  endgenerate

endmodule
