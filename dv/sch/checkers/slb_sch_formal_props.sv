module slb_sch_formal_props (
  clk,
  rst_n,
  ready,
  enq_valid,
  enq_queue,
  egr_eligible,
  egr_flush,
  gnt_valid,
  gnt_queue,
  gnt_discard,
  rpt_valid,
  rpt_queue,
  issue_pkts,
  pick_valid,
  pick_tc,
  q_take,
  q_return,
  q_cand_pkts,
  q_count,
  q_outstanding,
  q_deficit,
  q_conform,
  p_conform,
  cfg_dwrr
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_sch_defs.vh"

  // clocks from the first clock of a wait to the last in which its grant can appear
  localparam int PROGRESS_BOUND = 2 * NUM_PORTS - 1;
  localparam int WAIT_W = $clog2(PROGRESS_BOUND + 1);
  localparam int BALANCE_W = COUNT_W + 2;
  localparam int OUT_BALANCE_W = OUT_W + 1;

  input logic clk;
  input logic rst_n;
  input logic ready;
  input logic [NUM_LANES-1:0] enq_valid;
  input logic [NUM_LANES*QUEUE_W-1:0] enq_queue;
  input logic [NUM_QUEUES-1:0] egr_eligible;
  input logic [NUM_QUEUES-1:0] egr_flush;
  input logic [NUM_LANES-1:0] gnt_valid;
  input logic [NUM_LANES*QUEUE_W-1:0] gnt_queue;
  input logic [NUM_LANES-1:0] gnt_discard;
  input logic [NUM_LANES-1:0] rpt_valid;
  input logic [NUM_LANES*QUEUE_W-1:0] rpt_queue;
  input logic [NUM_PORTS*PKTS_W-1:0] issue_pkts;
  input logic [NUM_PORTS-1:0] pick_valid;
  input logic [NUM_PORTS*PRIO_W-1:0] pick_tc;
  input logic [NUM_QUEUES*PKTS_W-1:0] q_take;
  input logic [NUM_QUEUES*PKTS_W-1:0] q_return;
  input logic [NUM_QUEUES*PKTS_W-1:0] q_cand_pkts;
  input logic [NUM_QUEUES*COUNT_W-1:0] q_count;
  input logic [NUM_QUEUES*OUT_W-1:0] q_outstanding;
  input logic [NUM_QUEUES*DEFICIT_W-1:0] q_deficit;
  input logic [NUM_QUEUES-1:0] q_conform;
  input logic [NUM_PORTS-1:0] p_conform;
  input logic [NUM_QUEUES-1:0] cfg_dwrr;

  // bits e(c) and f(c), and those of the grant's issue clock
  logic [NUM_QUEUES-1:0] eligible_1;
  logic [NUM_QUEUES-1:0] eligible_2;
  logic [NUM_QUEUES-1:0] flush_1;
  logic [NUM_QUEUES-1:0] flush_2;

  // report lanes applied at this clock
  logic [NUM_LANES-1:0] applied_valid;
  logic [NUM_LANES*QUEUE_W-1:0] applied_queue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_valid <= '0;
      applied_queue <= '0;
    end else begin
      applied_valid <= ready ? rpt_valid : '0;
      applied_queue <= rpt_queue;
    end
  end

  always_ff @(posedge clk) begin
    eligible_1 <= egr_eligible;
    eligible_2 <= eligible_1;
    flush_1 <= egr_flush;
    flush_2 <= flush_1;
  end

  // events of this clock by queue
  logic [NUM_QUEUES*BALANCE_W-1:0] enq_kept;
  logic [NUM_QUEUES*PKTS_W-1:0] granted;
  logic [NUM_QUEUES*PKTS_W-1:0] accepted;
  logic [NUM_QUEUES-1:0] lanes_bad;
  logic [NUM_QUEUES-1:0] granted_any;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [BALANCE_W-1:0] sum;
      logic [PKTS_W-1:0] taken;
      logic [PKTS_W-1:0] lanes;
      logic [OUT_W-1:0] outstanding;

      // the count saturates and the packets beyond it are lost
      sum = BALANCE_W'(q_count[q*COUNT_W+:COUNT_W]) + BALANCE_W'(q_return[q*PKTS_W+:PKTS_W]) -
            BALANCE_W'(q_take[q*PKTS_W+:PKTS_W]);
      taken = '0;
      for (int k = 0; k < NUM_LANES; k++)
        if (ready && enq_valid[k] && enq_queue[k*QUEUE_W+:QUEUE_W] == QUEUE_W'(q)) taken = taken + 1'b1;
      sum = sum + BALANCE_W'(taken);
      enq_kept[q*BALANCE_W+:BALANCE_W] = BALANCE_W'(taken);
      if (sum > BALANCE_W'(COUNT_MAX))
        enq_kept[q*BALANCE_W+:BALANCE_W] = BALANCE_W'(taken) - (sum - BALANCE_W'(COUNT_MAX));

      lanes = '0;
      lanes_bad[q] = 1'b0;
      for (int k = 0; k < NUM_LANES; k++) begin
        if (gnt_valid[k] && gnt_queue[k*QUEUE_W+:QUEUE_W] == QUEUE_W'(q)) begin
          lanes = lanes + 1'b1;
          if (gnt_discard[k] ? !flush_2[q] : !eligible_2[q] || flush_2[q]) lanes_bad[q] = 1'b1;
        end
      end
      granted[q*PKTS_W+:PKTS_W] = lanes;
      granted_any[q] = lanes != '0;

      // report lanes in lane order against the outstanding count
      outstanding = q_outstanding[q*OUT_W+:OUT_W];
      accepted[q*PKTS_W+:PKTS_W] = '0;
      for (int k = 0; k < NUM_LANES; k++)
        if (applied_valid[k] && applied_queue[k*QUEUE_W+:QUEUE_W] == QUEUE_W'(q) &&
            OUT_W'(accepted[q*PKTS_W+:PKTS_W]) < outstanding)
          accepted[q*PKTS_W+:PKTS_W] = accepted[q*PKTS_W+:PKTS_W] + 1'b1;
    end
  end

  // packets kept less packets granted, and grants less accepted reports
  logic [NUM_QUEUES*BALANCE_W-1:0] balance;
  logic [NUM_QUEUES*OUT_BALANCE_W-1:0] out_balance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      balance <= '0;
      out_balance <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        balance[q*BALANCE_W+:BALANCE_W] <= balance[q*BALANCE_W+:BALANCE_W] + enq_kept[q*BALANCE_W+:BALANCE_W] -
            BALANCE_W'(granted[q*PKTS_W+:PKTS_W]);
        out_balance[q*OUT_BALANCE_W+:OUT_BALANCE_W] <= out_balance[q*OUT_BALANCE_W+:OUT_BALANCE_W] +
            OUT_BALANCE_W'(granted[q*PKTS_W+:PKTS_W]) - OUT_BALANCE_W'(accepted[q*PKTS_W+:PKTS_W]);
      end
    end
  end

  logic [NUM_QUEUES-1:0] packets_ok;
  logic [NUM_QUEUES-1:0] grants_ok;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      packets_ok[q] = balance[q*BALANCE_W+:BALANCE_W] - BALANCE_W'(granted[q*PKTS_W+:PKTS_W]) ==
          BALANCE_W'(q_count[q*COUNT_W+:COUNT_W]) + BALANCE_W'(q_cand_pkts[q*PKTS_W+:PKTS_W]);
      grants_ok[q] = out_balance[q*OUT_BALANCE_W+:OUT_BALANCE_W] + OUT_BALANCE_W'(granted[q*PKTS_W+:PKTS_W]) ==
          OUT_BALANCE_W'(q_outstanding[q*OUT_W+:OUT_W]);
    end
  end

  // queue states of the rules
  logic [NUM_QUEUES-1:0] ready_q;
  logic [NUM_QUEUES-1:0] flushable;
  logic [NUM_QUEUES-1:0] in_credit;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic backlog;
      logic room;
      backlog = q_count[q*COUNT_W+:COUNT_W] != '0;
      room = q_outstanding[q*OUT_W+:OUT_W] < OUT_W'(OUT_LIMIT);
      ready_q[q] = backlog && room && eligible_1[q] && !flush_1[q] && q_conform[q] && p_conform[q/NUM_PRIOS];
      flushable[q] = backlog && room && flush_1[q];
      in_credit[q] = $signed(q_deficit[q*DEFICIT_W+:DEFICIT_W]) > 0;
    end
  end

  // strict priority at forming, and one or two packets per port
  logic [NUM_PORTS-1:0] order_ok;
  logic [NUM_PORTS-1:0] port_lanes_ok;
  logic [PKTS_W+1:0] issued;

  always_comb begin
    issued = '0;
    order_ok = '1;
    port_lanes_ok = '1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      int picked;
      int lanes;
      picked = p * NUM_PRIOS + int'(pick_tc[p*PRIO_W+:PRIO_W]);
      if (pick_valid[p] && !flush_1[picked]) begin
        for (int i = 0; i < NUM_PRIOS; i++)
          if (ready_q[p*NUM_PRIOS+i] && !cfg_dwrr[p*NUM_PRIOS+i] &&
              (cfg_dwrr[picked] || i > int'(pick_tc[p*PRIO_W+:PRIO_W])))
            order_ok[p] = 1'b0;
      end
      lanes = 0;
      for (int k = 0; k < NUM_LANES; k++)
        if (gnt_valid[k] && int'(gnt_queue[k*QUEUE_W+:QUEUE_W]) / NUM_PRIOS == p) lanes++;
      port_lanes_ok[p] = lanes <= 2;
      issued = issued + (PKTS_W + 2)'(issue_pkts[p*PKTS_W+:PKTS_W]);
    end
  end

  // a queue waits while it is ready, in credit if DWRR, and the pick rules of
  // its port name it whenever the port is free
  logic [NUM_QUEUES-1:0] waiting;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      int p;
      int tc;
      p = q / NUM_PRIOS;
      tc = q % NUM_PRIOS;
      waiting[q] = ready_q[q] && (!cfg_dwrr[q] || in_credit[q]);
      for (int i = 0; i < NUM_PRIOS; i++) begin
        int other;
        other = p * NUM_PRIOS + i;
        if (i != tc) begin
          if (flushable[other]) waiting[q] = 1'b0;
          if (ready_q[other] && !cfg_dwrr[other] && (cfg_dwrr[q] || i > tc)) waiting[q] = 1'b0;
          if (ready_q[other] && cfg_dwrr[other] && in_credit[other] && cfg_dwrr[q]) waiting[q] = 1'b0;
        end
      end
    end
  end

  // clocks waited up to the last clock, and clocks without a grant up to this one
  logic [NUM_QUEUES*WAIT_W-1:0] waited;
  logic [NUM_QUEUES*WAIT_W-1:0] ungranted;
  logic [NUM_QUEUES-1:0] progress_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited <= '0;
      ungranted <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (!waiting[q]) waited[q*WAIT_W+:WAIT_W] <= '0;
        else if (waited[q*WAIT_W+:WAIT_W] != WAIT_W'(PROGRESS_BOUND))
          waited[q*WAIT_W+:WAIT_W] <= waited[q*WAIT_W+:WAIT_W] + 1'b1;
        if (granted_any[q]) ungranted[q*WAIT_W+:WAIT_W] <= '0;
        else if (ungranted[q*WAIT_W+:WAIT_W] != WAIT_W'(PROGRESS_BOUND))
          ungranted[q*WAIT_W+:WAIT_W] <= ungranted[q*WAIT_W+:WAIT_W] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      progress_ok[q] = granted_any[q] || waited[q*WAIT_W+:WAIT_W] != WAIT_W'(PROGRESS_BOUND) ||
          ungranted[q*WAIT_W+:WAIT_W] < WAIT_W'(PROGRESS_BOUND - 1);
    end
  end

  a_packets: assert property (@(posedge clk)
    !rst_n || packets_ok == '1)
    else $error("packets enqueued differ from count, candidate and grants, queues 0b%b", ~$sampled(packets_ok));

  a_grants: assert property (@(posedge clk)
    !rst_n || grants_ok == '1)
    else $error("grants differ from accepted reports and outstanding, queues 0b%b", ~$sampled(grants_ok));

  a_issue_bits: assert property (@(posedge clk)
    !rst_n || lanes_bad == '0)
    else $error("grant against the bits two clocks before, queues 0b%b", $sampled(lanes_bad));

  a_strict_order: assert property (@(posedge clk)
    !rst_n || order_ok == '1)
    else $error("pick below a ready strict-priority class, ports 0b%b", ~$sampled(order_ok));

  a_lanes: assert property (@(posedge clk)
    !rst_n || (issued <= (PKTS_W + 2)'(NUM_LANES) && port_lanes_ok == '1))
    else $error("%0d packets issued, ports over two grants 0b%b", $sampled(issued), ~$sampled(port_lanes_ok));

  a_progress: assert property (@(posedge clk)
    !rst_n || progress_ok == '1)
    else $error("no grant within %0d clocks of waiting, queues 0b%b", PROGRESS_BOUND, ~$sampled(progress_ok));

`ifndef FORMAL
  // from the second edge, because the first can come before rst_n has acted
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    a_packets_sva: assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> packets_ok[q])
      else $error("queue %0d: packets enqueued differ from count, candidate and grants", q);

    a_grants_sva: assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> grants_ok[q])
      else $error("queue %0d: grants differ from accepted reports and outstanding", q);

    a_issue_bits_sva: assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 ##1 granted_any[q] |-> !lanes_bad[q])
      else $error("queue %0d: grant against eligible %b flush %b two clocks before", q,
                  $sampled(eligible_2[q]), $sampled(flush_2[q]));

    a_progress_sva: assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 ##1 waiting[q] ##1 (waiting[q] && !granted_any[q]) [* PROGRESS_BOUND - 1] |=> granted_any[q])
      else $error("queue %0d: no grant within %0d clocks of waiting", q, PROGRESS_BOUND);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_strict_order_sva: assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 ##1 pick_valid[p] |-> order_ok[p])
      else $error("port %0d: pick of class %0d below a ready strict-priority class", p,
                  $sampled(pick_tc[p*PRIO_W+:PRIO_W]));

    a_port_lanes_sva: assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 ##1 gnt_valid != '0 |-> port_lanes_ok[p])
      else $error("port %0d: three grants in one clock", p);
  end

  a_issued_sva: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 issue_pkts != '0 |-> issued <= (PKTS_W + 2)'(NUM_LANES))
    else $error("%0d packets issued in one clock", $sampled(issued));
`endif
endmodule
