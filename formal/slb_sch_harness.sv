module slb_sch_harness (
  clk,
  rst_n,
  enq_valid,
  enq_queue,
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
  pprot
);
  parameter NUM_PORTS = 2;
  parameter NUM_PRIOS = 2;
  `include "slb_sch_defs.vh"

  localparam int MODEL_W = OUT_W + 1;

  input logic clk;
  input logic rst_n;
  input logic [NUM_LANES-1:0] enq_valid;
  input logic [NUM_LANES*QUEUE_W-1:0] enq_queue;
  input logic [NUM_LANES-1:0] rpt_valid;
  input logic [NUM_LANES*QUEUE_W-1:0] rpt_queue;
  input logic [NUM_LANES*BYTES_W-1:0] rpt_bytes;
  input logic [NUM_LANES-1:0] rpt_discard;
  input logic [NUM_QUEUES-1:0] egr_eligible;
  input logic [NUM_QUEUES-1:0] egr_flush;
  input logic [APB_ADDR_W-1:0] paddr;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [APB_DATA_W-1:0] pwdata;
  input logic [APB_STRB_W-1:0] pstrb;
  input logic [2:0] pprot;

  logic [NUM_LANES-1:0] gnt_valid;
  logic [NUM_LANES*QUEUE_W-1:0] gnt_queue;
  logic [NUM_LANES-1:0] gnt_discard;
  logic pready;
  logic [APB_DATA_W-1:0] prdata;
  logic pslverr;
  logic ready;
  logic irq;

  slb_sch_top #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_top (
    .clk(clk),
    .rst_n(rst_n),
    .enq_valid(enq_valid),
    .enq_queue(enq_queue),
    .gnt_valid(gnt_valid),
    .gnt_queue(gnt_queue),
    .gnt_discard(gnt_discard),
    .rpt_valid(rpt_valid),
    .rpt_queue(rpt_queue),
    .rpt_bytes(rpt_bytes),
    .rpt_discard(rpt_discard),
    .egr_eligible(egr_eligible),
    .egr_flush(egr_flush),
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
    .ready(ready),
    .irq(irq)
  );

  // properties on the top ports and the unit buses
  slb_sch_formal_props #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_props (
    .clk(clk),
    .rst_n(rst_n),
    .ready(ready),
    .enq_valid(enq_valid),
    .enq_queue(enq_queue),
    .egr_eligible(egr_eligible),
    .egr_flush(egr_flush),
    .gnt_valid(gnt_valid),
    .gnt_queue(gnt_queue),
    .gnt_discard(gnt_discard),
    .rpt_valid(rpt_valid),
    .rpt_queue(rpt_queue),
    .issue_pkts(u_top.alloc_issue_pkts),
    .pick_valid(u_top.port_pick_valid),
    .pick_tc(u_top.port_pick_tc),
    .q_take(u_top.port_q_take),
    .q_return(u_top.port_q_return),
    .q_cand_pkts(u_top.port_q_cand_pkts),
    .q_count(u_top.queue_count),
    .q_outstanding(u_top.queue_outstanding),
    .q_deficit(u_top.queue_deficit),
    .q_conform(u_top.shaper_q_conform),
    .p_conform(u_top.shaper_p_conform),
    .cfg_dwrr(u_top.cfg_dwrr)
  );

  // reset in the first clock only
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  a_reset_first: assume property (@(posedge clk) started != !rst_n);

  // apb4 master: an access follows its setup clock and holds its fields until pready
  logic apb_open = 1'b0;
  logic [APB_ADDR_W-1:0] paddr_q;
  logic pwrite_q;
  logic [APB_DATA_W-1:0] pwdata_q;
  logic [APB_STRB_W-1:0] pstrb_q;

  always_ff @(posedge clk) begin
    apb_open <= psel && !(penable && pready);
    paddr_q <= paddr;
    pwrite_q <= pwrite;
    pwdata_q <= pwdata;
    pstrb_q <= pstrb;
  end

  a_apb_access: assume property (@(posedge clk)
    !penable || (psel && apb_open));

  a_apb_hold: assume property (@(posedge clk)
    !apb_open || (psel && penable && paddr == paddr_q && pwrite == pwrite_q && pwdata == pwdata_q &&
                  pstrb == pstrb_q));

  // Every report answers a grant on the lanes at least one clock before it, of
  // its queue and with its discard bit, and carries 1 to 16,383 bytes. Lanes
  // presented while ready is low are not taken and answer nothing.
  logic [NUM_QUEUES*MODEL_W-1:0] open_normal;
  logic [NUM_QUEUES*MODEL_W-1:0] open_discard;
  logic [NUM_QUEUES*MODEL_W-1:0] open_normal_next;
  logic [NUM_QUEUES*MODEL_W-1:0] open_discard_next;
  logic [NUM_QUEUES-1:0] reports_ok;
  logic [NUM_LANES-1:0] bytes_ok;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [MODEL_W-1:0] normal;
      logic [MODEL_W-1:0] discard;
      logic [MODEL_W-1:0] normal_reports;
      logic [MODEL_W-1:0] discard_reports;
      normal = open_normal[q*MODEL_W+:MODEL_W];
      discard = open_discard[q*MODEL_W+:MODEL_W];
      normal_reports = '0;
      discard_reports = '0;
      for (int k = 0; k < NUM_LANES; k++) begin
        if (gnt_valid[k] && gnt_queue[k*QUEUE_W+:QUEUE_W] == QUEUE_W'(q)) begin
          if (gnt_discard[k]) discard = discard + 1'b1;
          else normal = normal + 1'b1;
        end
        if (ready && rpt_valid[k] && rpt_queue[k*QUEUE_W+:QUEUE_W] == QUEUE_W'(q)) begin
          if (rpt_discard[k]) discard_reports = discard_reports + 1'b1;
          else normal_reports = normal_reports + 1'b1;
        end
      end
      reports_ok[q] = normal_reports <= open_normal[q*MODEL_W+:MODEL_W] &&
          discard_reports <= open_discard[q*MODEL_W+:MODEL_W];
      open_normal_next[q*MODEL_W+:MODEL_W] = normal - normal_reports;
      open_discard_next[q*MODEL_W+:MODEL_W] = discard - discard_reports;
    end
    for (int k = 0; k < NUM_LANES; k++) bytes_ok[k] = !rpt_valid[k] || rpt_bytes[k*BYTES_W+:BYTES_W] != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_normal <= '0;
      open_discard <= '0;
    end else begin
      open_normal <= open_normal_next;
      open_discard <= open_discard_next;
    end
  end

  a_reports: assume property (@(posedge clk)
    !rst_n || (reports_ok == '1 && bytes_ok == '1));

`ifdef HELPERS
  // Helper invariants for the induction, on the unit buses. The grant lanes
  // carry the packets issued in the clock before, the input stage holds the
  // reports of the clock before, each candidate holds one or two packets of
  // its own queue and the sampled bits of that queue, the grants that the
  // model still expects reports for are the outstanding ones less the
  // reports on their way in and the grants of this clock, and a queue's
  // outstanding grants and candidate packets stay within OUT_LIMIT + 3.
  logic [NUM_PORTS-1:0] cand_ok;
  logic [NUM_QUEUES-1:0] open_ok;
  logic [NUM_QUEUES-1:0] out_bound_ok;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [PKTS_W-1:0] pkts;
      logic [PRIO_W-1:0] tc;
      pkts = u_top.port_cand_pkts[p*PKTS_W+:PKTS_W];
      tc = u_top.port_cand_tc[p*PRIO_W+:PRIO_W];
      cand_ok[p] = 1'b1;
      if (u_top.port_cand_valid[p] && (pkts == 2'd0 || pkts == 2'd3)) cand_ok[p] = 1'b0;
      if (u_top.port_cand_elig[p] != (u_top.port_cand_valid[p] && u_props.eligible_1[p*NUM_PRIOS+int'(tc)]))
        cand_ok[p] = 1'b0;
      if (u_top.port_cand_flush[p] != (u_top.port_cand_valid[p] && u_props.flush_1[p*NUM_PRIOS+int'(tc)]))
        cand_ok[p] = 1'b0;
      for (int i = 0; i < NUM_PRIOS; i++)
        if (u_top.port_q_cand_pkts[(p*NUM_PRIOS+i)*PKTS_W+:PKTS_W] !=
            (u_top.port_cand_valid[p] && int'(tc) == i ? pkts : 2'd0))
          cand_ok[p] = 1'b0;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [MODEL_W+1:0] arriving;
      arriving = '0;
      for (int k = 0; k < NUM_LANES; k++) begin
        if (u_props.applied_valid[k] && u_props.applied_queue[k*QUEUE_W+:QUEUE_W] == QUEUE_W'(q))
          arriving = arriving + 1'b1;
        if (gnt_valid[k] && gnt_queue[k*QUEUE_W+:QUEUE_W] == QUEUE_W'(q)) arriving = arriving + 1'b1;
      end
      out_bound_ok[q] = int'(u_top.queue_outstanding[q*OUT_W+:OUT_W]) +
          int'(u_top.port_q_cand_pkts[q*PKTS_W+:PKTS_W]) <= OUT_LIMIT + NUM_LANES;
      open_ok[q] = (MODEL_W + 2)'(u_top.queue_outstanding[q*OUT_W+:OUT_W]) ==
          (MODEL_W + 2)'(open_normal[q*MODEL_W+:MODEL_W]) + (MODEL_W + 2)'(open_discard[q*MODEL_W+:MODEL_W]) +
          arriving;
    end
  end

  // grants on the lanes are the packets issued in the clock before
  logic [NUM_QUEUES*PKTS_W-1:0] issued_normal_q;
  logic [NUM_QUEUES*PKTS_W-1:0] issued_discard_q;
  logic [NUM_QUEUES-1:0] lanes_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_normal_q <= '0;
      issued_discard_q <= '0;
    end else begin
      issued_normal_q <= u_top.port_q_issue_normal;
      issued_discard_q <= u_top.port_q_issue_discard;
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [PKTS_W-1:0] normal;
      logic [PKTS_W-1:0] discard;
      normal = '0;
      discard = '0;
      for (int k = 0; k < NUM_LANES; k++) begin
        if (gnt_valid[k] && gnt_queue[k*QUEUE_W+:QUEUE_W] == QUEUE_W'(q)) begin
          if (gnt_discard[k]) discard = discard + 1'b1;
          else normal = normal + 1'b1;
        end
      end
      lanes_ok[q] = normal == issued_normal_q[q*PKTS_W+:PKTS_W] && discard == issued_discard_q[q*PKTS_W+:PKTS_W];
    end
  end

  a_lanes_ok: assert property (@(posedge clk) !rst_n || lanes_ok == '1);

  // the input stage holds the report lanes presented in the clock before
  logic applied_ok;

  always_comb begin
    applied_ok = u_props.applied_valid == u_top.alloc_rpt_valid_s1;
    for (int k = 0; k < NUM_LANES; k++)
      if (u_props.applied_valid[k] &&
          u_props.applied_queue[k*QUEUE_W+:QUEUE_W] != u_top.alloc_rpt_queue_s1[k*QUEUE_W+:QUEUE_W])
        applied_ok = 1'b0;
  end

  a_applied_ok: assert property (@(posedge clk) !rst_n || applied_ok);

  // the reset synchronizer, once released, stays released until rst_n falls
  a_sync_ok: assert property (@(posedge clk)
    !rst_n || ((!u_top.u_rst_sync.u_sync.sync_s2 || u_top.u_rst_sync.u_sync.meta_s1) &&
               (!ready || u_top.u_rst_sync.u_sync.sync_s2)));

  a_cand_ok: assert property (@(posedge clk) !rst_n || cand_ok == '1);

  a_open_ok: assert property (@(posedge clk) !rst_n || open_ok == '1);

  a_out_bound: assert property (@(posedge clk) !rst_n || out_bound_ok == '1);
`endif

`ifdef COVER
  // the cases that the bounded depths must reach
  logic [NUM_PORTS-1:0] split;
  logic [NUM_PORTS-1:0] strict_over_dwrr;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      int picked;
      picked = p * NUM_PRIOS + int'(u_top.port_pick_tc[p*PRIO_W+:PRIO_W]);
      split[p] = u_top.port_cand_pkts[p*PKTS_W+:PKTS_W] == 2'd2 &&
          u_top.alloc_issue_pkts[p*PKTS_W+:PKTS_W] == 2'd1;
      strict_over_dwrr[p] = 1'b0;
      for (int i = 0; i < NUM_PRIOS; i++)
        if (u_top.port_pick_valid[p] && !u_top.cfg_dwrr[picked] && u_top.cfg_dwrr[p*NUM_PRIOS+i] &&
            u_props.ready_q[p*NUM_PRIOS+i] && u_props.in_credit[p*NUM_PRIOS+i])
          strict_over_dwrr[p] = 1'b1;
    end
  end

  c_issued: cover property (@(posedge clk) rst_n && gnt_valid[0] && !gnt_discard[0]);

  c_discard: cover property (@(posedge clk) rst_n && gnt_valid[0] && gnt_discard[0]);

  c_split: cover property (@(posedge clk) rst_n && split != '0);

  c_cancel: cover property (@(posedge clk) rst_n && u_top.alloc_cancel != '0);

  c_strict: cover property (@(posedge clk) rst_n && strict_over_dwrr != '0);

  c_report: cover property (@(posedge clk) rst_n && u_top.queue_outstanding != '0 &&
                            u_top.alloc_rpt_valid_s1 != '0);

  // a wait that ends with its grant in the last clock of the bound
  localparam int BOUND = 2 * NUM_PORTS - 1;
  localparam int WAIT_W = $clog2(BOUND + 1);

  c_progress_bound: cover property (@(posedge clk) rst_n && u_props.waited[WAIT_W-1:0] == WAIT_W'(BOUND) &&
      u_props.ungranted[WAIT_W-1:0] == WAIT_W'(BOUND - 1) && u_props.granted_any[0]);
`endif
endmodule
