// cover points of the test plan, read from the ports and unit buses of the design
// The hits are also tallied by name and printed at the end of a run, because the second
// simulator writes no coverage data of its own.
package slb_sch_cover_pkg;
  int hits[string];

  function automatic void declare(string name);
    if (!hits.exists(name)) hits[name] = 0;
  endfunction

  function automatic void hit(string name);
    if (hits.exists(name)) hits[name] = hits[name] + 1;
    else hits[name] = 1;
  endfunction

  function automatic void report();
    int missed = 0;
    foreach (hits[name]) begin
      if (hits[name] == 0) missed++;
      $display("COVER %s %0d", name, hits[name]);
    end
    $display("COVER %0d of %0d points hit", hits.num() - missed, hits.num());
  endfunction
endpackage

module slb_sch_plan_coverage (
  clk,
  rst_n,
  ready,
  enq_valid,
  enq_queue,
  rpt_valid,
  gnt_valid,
  gnt_queue,
  gnt_discard,
  psel,
  pready,
  pslverr,
  irq
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_sch_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic ready;
  input logic [NUM_LANES-1:0] enq_valid;
  input logic [NUM_LANES*QUEUE_W-1:0] enq_queue;
  input logic [NUM_LANES-1:0] rpt_valid;
  input logic [NUM_LANES-1:0] gnt_valid;
  input logic [NUM_LANES*QUEUE_W-1:0] gnt_queue;
  input logic [NUM_LANES-1:0] gnt_discard;
  input logic psel;
  input logic pready;
  input logic pslverr;
  input logic irq;

  initial begin
    slb_sch_cover_pkg::declare("grants_on_three_lanes");
    slb_sch_cover_pkg::declare("grants_two_of_one_port");
    slb_sch_cover_pkg::declare("grants_normal_and_discard");
    slb_sch_cover_pkg::declare("three_enqueues_one_queue");
    slb_sch_cover_pkg::declare("reset_after_grants");
    slb_sch_cover_pkg::declare("reset_in_apb_transfer");
    slb_sch_cover_pkg::declare("first_ready_clock_enqueue");
    slb_sch_cover_pkg::declare("first_ready_clock_report");
    slb_sch_cover_pkg::declare("first_ready_clock_apb");
    slb_sch_cover_pkg::declare("irq_asserted");
    slb_sch_cover_pkg::declare("apb_error_response");
  end

  final slb_sch_cover_pkg::report();

  // two lanes of one port
  logic same_port;

  always_comb begin
    same_port = 1'b0;
    for (int k = 0; k < NUM_LANES; k++) begin
      for (int j = k + 1; j < NUM_LANES; j++) begin
        if (gnt_valid[k] && gnt_valid[j] &&
            int'(gnt_queue[k*QUEUE_W+:QUEUE_W]) / NUM_PRIOS == int'(gnt_queue[j*QUEUE_W+:QUEUE_W]) / NUM_PRIOS)
          same_port = 1'b1;
      end
    end
  end

  // grant lanes
  grants_on_three_lanes: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 gnt_valid == 3'b111)
    slb_sch_cover_pkg::hit("grants_on_three_lanes");

  grants_two_of_one_port: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 same_port)
    slb_sch_cover_pkg::hit("grants_two_of_one_port");

  grants_normal_and_discard: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 (gnt_valid & gnt_discard) != '0 && (gnt_valid & ~gnt_discard) != '0)
    slb_sch_cover_pkg::hit("grants_normal_and_discard");

  three_enqueues_one_queue: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 ready && enq_valid == 3'b111 && enq_queue[0+:QUEUE_W] == enq_queue[QUEUE_W+:QUEUE_W] &&
    enq_queue[0+:QUEUE_W] == enq_queue[2*QUEUE_W+:QUEUE_W])
    slb_sch_cover_pkg::hit("three_enqueues_one_queue");

  // resets in mid-operation
  reset_after_grants: cover property (@(posedge clk)
    rst_n && gnt_valid != '0 ##1 !rst_n)
    slb_sch_cover_pkg::hit("reset_after_grants");

  reset_in_apb_transfer: cover property (@(posedge clk)
    rst_n && ready && psel ##1 !rst_n)
    slb_sch_cover_pkg::hit("reset_in_apb_transfer");

  // the first clock after a reset ends
  first_ready_clock_enqueue: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 !ready ##1 ready && enq_valid != '0)
    slb_sch_cover_pkg::hit("first_ready_clock_enqueue");

  first_ready_clock_report: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 !ready ##1 ready && rpt_valid != '0)
    slb_sch_cover_pkg::hit("first_ready_clock_report");

  first_ready_clock_apb: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 !ready ##1 ready && psel)
    slb_sch_cover_pkg::hit("first_ready_clock_apb");

  // interrupt and apb error
  irq_asserted: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 !irq ##1 irq)
    slb_sch_cover_pkg::hit("irq_asserted");

  apb_error_response: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 pready && pslverr)
    slb_sch_cover_pkg::hit("apb_error_response");
endmodule

module slb_sch_alloc_plan_coverage (
  clk,
  rst_n,
  rpt_valid_s1,
  rpt_queue_s1,
  cand_valid,
  cand_pkts,
  issue_pkts,
  cancel,
  err_rpt_zero
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_sch_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [NUM_LANES-1:0] rpt_valid_s1;
  input logic [NUM_LANES*QUEUE_W-1:0] rpt_queue_s1;
  input logic [NUM_PORTS-1:0] cand_valid;
  input logic [NUM_PORTS*PKTS_W-1:0] cand_pkts;
  input logic [NUM_PORTS*PKTS_W-1:0] issue_pkts;
  input logic [NUM_PORTS-1:0] cancel;
  input logic err_rpt_zero;

  initial begin
    slb_sch_cover_pkg::declare("split_candidate");
    slb_sch_cover_pkg::declare("split_rest_issued_next_clock");
    slb_sch_cover_pkg::declare("two_splits_in_a_row");
    slb_sch_cover_pkg::declare("cancel_at_issue");
    slb_sch_cover_pkg::declare("issuable_left_waiting");
    slb_sch_cover_pkg::declare("error_zero_byte_report");
    slb_sch_cover_pkg::declare("three_reports_one_clock");
    slb_sch_cover_pkg::declare("three_reports_one_queue");
  end

  // ports split or left waiting in this clock
  logic [NUM_PORTS-1:0] split;
  logic [NUM_PORTS-1:0] waiting;
  logic [NUM_PORTS-1:0] issued;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      split[p] = cand_valid[p] && cand_pkts[p*PKTS_W+:PKTS_W] == 2'd2 && issue_pkts[p*PKTS_W+:PKTS_W] == 2'd1;
      waiting[p] = cand_valid[p] && !cancel[p] && issue_pkts[p*PKTS_W+:PKTS_W] == 2'd0;
      issued[p] = issue_pkts[p*PKTS_W+:PKTS_W] != 2'd0;
    end
  end

  logic [NUM_PORTS-1:0] split_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) split_last <= '0;
    else split_last <= split;
  end

  split_candidate: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 split != '0)
    slb_sch_cover_pkg::hit("split_candidate");

  split_rest_issued_next_clock: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 (split_last & issued) != '0)
    slb_sch_cover_pkg::hit("split_rest_issued_next_clock");

  two_splits_in_a_row: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 split_last != '0 && split != '0)
    slb_sch_cover_pkg::hit("two_splits_in_a_row");

  cancel_at_issue: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 cancel != '0)
    slb_sch_cover_pkg::hit("cancel_at_issue");

  issuable_left_waiting: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 waiting != '0)
    slb_sch_cover_pkg::hit("issuable_left_waiting");

  error_zero_byte_report: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 err_rpt_zero)
    slb_sch_cover_pkg::hit("error_zero_byte_report");

  three_reports_one_clock: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 rpt_valid_s1 == 3'b111)
    slb_sch_cover_pkg::hit("three_reports_one_clock");

  three_reports_one_queue: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 rpt_valid_s1 == 3'b111 && rpt_queue_s1[0+:QUEUE_W] == rpt_queue_s1[QUEUE_W+:QUEUE_W] &&
    rpt_queue_s1[0+:QUEUE_W] == rpt_queue_s1[2*QUEUE_W+:QUEUE_W])
    slb_sch_cover_pkg::hit("three_reports_one_queue");
endmodule

module slb_sch_port_plan_coverage (
  clk,
  rst_n,
  q_count_nz,
  q_out_ok,
  q_in_credit,
  q_conform,
  q_dwrr,
  elig_s1,
  flush_s1,
  port_conform,
  issue_pkts,
  issue_discard,
  cancel,
  cand_valid,
  cand_pkts,
  pick_valid,
  pick_pkts,
  pick_kind,
  q_round
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_sch_defs.vh"

  localparam logic [1:0] KIND_FLUSH = 2'd0;
  localparam logic [1:0] KIND_STRICT = 2'd1;
  localparam logic [1:0] KIND_CREDIT = 2'd2;
  localparam logic [1:0] KIND_ROUND = 2'd3;

  input logic clk;
  input logic rst_n;
  input logic [NUM_PRIOS-1:0] q_count_nz;
  input logic [NUM_PRIOS-1:0] q_out_ok;
  input logic [NUM_PRIOS-1:0] q_in_credit;
  input logic [NUM_PRIOS-1:0] q_conform;
  input logic [NUM_PRIOS-1:0] q_dwrr;
  input logic [NUM_PRIOS-1:0] elig_s1;
  input logic [NUM_PRIOS-1:0] flush_s1;
  input logic port_conform;
  input logic [PKTS_W-1:0] issue_pkts;
  input logic issue_discard;
  input logic cancel;
  input logic cand_valid;
  input logic [PKTS_W-1:0] cand_pkts;
  input logic pick_valid;
  input logic [PKTS_W-1:0] pick_pkts;
  input logic [1:0] pick_kind;
  input logic [NUM_PRIOS-1:0] q_round;

  initial begin
    slb_sch_cover_pkg::declare("pick_flush");
    slb_sch_cover_pkg::declare("pick_strict_priority");
    slb_sch_cover_pkg::declare("pick_dwrr_in_credit");
    slb_sch_cover_pkg::declare("pick_in_round_clock");
    slb_sch_cover_pkg::declare("pick_in_credit_after_round");
    slb_sch_cover_pkg::declare("pick_two_packets");
    slb_sch_cover_pkg::declare("round_without_pick");
    slb_sch_cover_pkg::declare("round_of_two_queues");
    slb_sch_cover_pkg::declare("strict_over_dwrr_in_credit");
    slb_sch_cover_pkg::declare("flush_over_ready_queue");
    slb_sch_cover_pkg::declare("flush_rose_on_candidate");
    slb_sch_cover_pkg::declare("flush_fell_on_candidate");
    slb_sch_cover_pkg::declare("flush_candidate_cancelled");
    slb_sch_cover_pkg::declare("pick_in_issue_clock");
    slb_sch_cover_pkg::declare("pick_in_cancel_clock");
    slb_sch_cover_pkg::declare("port_shaper_holds_port");
    slb_sch_cover_pkg::declare("queue_shaper_holds_queue");
  end

  wire [NUM_PRIOS-1:0] waiting = q_count_nz & q_out_ok & elig_s1 & ~flush_s1;
  wire [NUM_PRIOS-1:0] ready = waiting & q_conform & {NUM_PRIOS{port_conform}};
  wire issued_full = cand_valid && !cancel && issue_pkts == cand_pkts;

  // kind of the pending candidate's pick, and a round in the last clock
  logic [1:0] cand_kind;
  logic round_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_kind <= KIND_FLUSH;
      round_last <= 1'b0;
    end else begin
      if (pick_valid) cand_kind <= pick_kind;
      round_last <= q_round != '0;
    end
  end

  // picks
  pick_flush: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 pick_valid && pick_kind == KIND_FLUSH)
    slb_sch_cover_pkg::hit("pick_flush");

  pick_strict_priority: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 pick_valid && pick_kind == KIND_STRICT)
    slb_sch_cover_pkg::hit("pick_strict_priority");

  pick_dwrr_in_credit: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 pick_valid && pick_kind == KIND_CREDIT)
    slb_sch_cover_pkg::hit("pick_dwrr_in_credit");

  pick_in_round_clock: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 pick_valid && pick_kind == KIND_ROUND)
    slb_sch_cover_pkg::hit("pick_in_round_clock");

  pick_in_credit_after_round: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 round_last && pick_valid && pick_kind == KIND_CREDIT)
    slb_sch_cover_pkg::hit("pick_in_credit_after_round");

  pick_two_packets: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 pick_valid && pick_pkts == 2'd2)
    slb_sch_cover_pkg::hit("pick_two_packets");

  // rounds
  round_without_pick: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 q_round != '0 && !pick_valid)
    slb_sch_cover_pkg::hit("round_without_pick");

  round_of_two_queues: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 $countones(q_round) >= 2)
    slb_sch_cover_pkg::hit("round_of_two_queues");

  // order between the kinds
  strict_over_dwrr_in_credit: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 pick_valid && pick_kind == KIND_STRICT && (ready & q_dwrr & q_in_credit) != '0)
    slb_sch_cover_pkg::hit("strict_over_dwrr_in_credit");

  flush_over_ready_queue: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 pick_valid && pick_kind == KIND_FLUSH && ready != '0)
    slb_sch_cover_pkg::hit("flush_over_ready_queue");

  // flush changing under a pending candidate
  flush_rose_on_candidate: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 cand_valid && cand_kind != KIND_FLUSH && issue_discard && !cancel && issue_pkts != '0)
    slb_sch_cover_pkg::hit("flush_rose_on_candidate");

  flush_fell_on_candidate: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 cand_valid && cand_kind == KIND_FLUSH && !issue_discard && !cancel && issue_pkts != '0)
    slb_sch_cover_pkg::hit("flush_fell_on_candidate");

  flush_candidate_cancelled: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 cand_valid && cand_kind == KIND_FLUSH && cancel)
    slb_sch_cover_pkg::hit("flush_candidate_cancelled");

  // a new pick in the clock that frees the port
  pick_in_issue_clock: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 issued_full && pick_valid)
    slb_sch_cover_pkg::hit("pick_in_issue_clock");

  pick_in_cancel_clock: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 cand_valid && cancel && pick_valid)
    slb_sch_cover_pkg::hit("pick_in_cancel_clock");

  // shapers holding back otherwise ready queues
  port_shaper_holds_port: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 !port_conform && (waiting & q_conform) != '0)
    slb_sch_cover_pkg::hit("port_shaper_holds_port");

  queue_shaper_holds_queue: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 (waiting & ~q_conform) != '0)
    slb_sch_cover_pkg::hit("queue_shaper_holds_queue");
endmodule

module slb_sch_queue_plan_coverage (
  clk,
  rst_n,
  round,
  issue_normal,
  issue_discard,
  cand_pkts,
  cfg_dwrr,
  cfg_quantum,
  cfg_estimate,
  count,
  outstanding,
  deficit,
  rpt_corr,
  err_enq_full,
  err_rpt_unexpected
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_sch_defs.vh"

  localparam longint DEFICIT_MAX = (longint'(1) << (DEFICIT_W - 1)) - 1;
  localparam longint DEFICIT_MIN = -(longint'(1) << (DEFICIT_W - 1));

  input logic clk;
  input logic rst_n;
  input logic round;
  input logic [PKTS_W-1:0] issue_normal;
  input logic [PKTS_W-1:0] issue_discard;
  input logic [PKTS_W-1:0] cand_pkts;
  input logic cfg_dwrr;
  input logic [QUANTUM_W-1:0] cfg_quantum;
  input logic [EST_W-1:0] cfg_estimate;
  input logic [COUNT_W-1:0] count;
  input logic [OUT_W-1:0] outstanding;
  input logic [DEFICIT_W-1:0] deficit;
  input logic [NUM_LANES*CORR_W-1:0] rpt_corr;
  input logic err_enq_full;
  input logic err_rpt_unexpected;

  initial begin
    slb_sch_cover_pkg::declare("outstanding_at_limit");
    slb_sch_cover_pkg::declare("outstanding_above_limit");
    slb_sch_cover_pkg::declare("count_at_maximum");
    slb_sch_cover_pkg::declare("error_enqueue_overflow");
    slb_sch_cover_pkg::declare("error_unexpected_report");
    slb_sch_cover_pkg::declare("report_refused_after_accepted");
    slb_sch_cover_pkg::declare("grant_and_report_one_queue");
    slb_sch_cover_pkg::declare("round_grant_report_one_deficit");
    slb_sch_cover_pkg::declare("round_saturates_deficit");
    slb_sch_cover_pkg::declare("idle_credit_cleared");
    slb_sch_cover_pkg::declare("idle_debt_kept");
    slb_sch_cover_pkg::declare("report_below_estimate");
  end

  // corrections of this clock and the deficit before saturation
  longint corrections;
  logic below_estimate;
  longint deficit_sum;

  always_comb begin
    corrections = 0;
    below_estimate = 1'b0;
    for (int k = 0; k < NUM_LANES; k++) begin
      corrections += longint'($signed(rpt_corr[k*CORR_W+:CORR_W]));
      if ($signed(rpt_corr[k*CORR_W+:CORR_W]) < 0) below_estimate = 1'b1;
    end
    deficit_sum = longint'($signed(deficit)) + (round ? longint'(cfg_quantum) : 0) -
        longint'(issue_normal) * longint'(cfg_estimate) - corrections;
  end

  wire idle = cfg_dwrr && count == '0 && outstanding == '0 && cand_pkts == '0;

  // outstanding grants and counts at their limits
  outstanding_at_limit: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 int'(outstanding) == OUT_LIMIT)
    slb_sch_cover_pkg::hit("outstanding_at_limit");

  outstanding_above_limit: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 int'(outstanding) > OUT_LIMIT)
    slb_sch_cover_pkg::hit("outstanding_above_limit");

  count_at_maximum: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 count == COUNT_MAX)
    slb_sch_cover_pkg::hit("count_at_maximum");

  // error events
  error_enqueue_overflow: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 err_enq_full)
    slb_sch_cover_pkg::hit("error_enqueue_overflow");

  error_unexpected_report: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 err_rpt_unexpected)
    slb_sch_cover_pkg::hit("error_unexpected_report");

  // a lane accepted and a later one refused on the same queue
  report_refused_after_accepted: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 err_rpt_unexpected && outstanding != '0)
    slb_sch_cover_pkg::hit("report_refused_after_accepted");

  // terms meeting on the queue
  grant_and_report_one_queue: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 (issue_normal != '0 || issue_discard != '0) && rpt_corr != '0)
    slb_sch_cover_pkg::hit("grant_and_report_one_queue");

  round_grant_report_one_deficit: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 round && issue_normal != '0 && corrections != 0)
    slb_sch_cover_pkg::hit("round_grant_report_one_deficit");

  round_saturates_deficit: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 cfg_dwrr && round && (deficit_sum > DEFICIT_MAX || deficit_sum < DEFICIT_MIN))
    slb_sch_cover_pkg::hit("round_saturates_deficit");

  idle_credit_cleared: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 idle && $signed(deficit) > 0)
    slb_sch_cover_pkg::hit("idle_credit_cleared");

  idle_debt_kept: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 idle && $signed(deficit) < 0)
    slb_sch_cover_pkg::hit("idle_debt_kept");

  report_below_estimate: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 below_estimate)
    slb_sch_cover_pkg::hit("report_below_estimate");
endmodule

module slb_sch_shaper_plan_coverage (
  clk,
  rst_n,
  cfg_enable,
  cfg_rate,
  cfg_burst,
  charge_pkts,
  charge_bytes,
  corr,
  bucket
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_sch_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic cfg_enable;
  input logic [RATE_W-1:0] cfg_rate;
  input logic [BURST_W-1:0] cfg_burst;
  input logic [PKTS_W-1:0] charge_pkts;
  input logic [EST_W-1:0] charge_bytes;
  input logic [NUM_LANES*CORR_W-1:0] corr;
  input logic [BUCKET_W-1:0] bucket;

  initial begin
    slb_sch_cover_pkg::declare("bucket_capped_at_burst");
    slb_sch_cover_pkg::declare("bucket_below_zero");
    slb_sch_cover_pkg::declare("bucket_cut_by_burst");
    slb_sch_cover_pkg::declare("charge_and_correction_one_bucket");
  end

  longint full;
  longint level;
  longint refilled;

  always_comb begin
    longint charge;

    charge = longint'(charge_pkts) * longint'(charge_bytes);
    for (int k = 0; k < NUM_LANES; k++) charge += longint'($signed(corr[k*CORR_W+:CORR_W]));
    full = longint'(cfg_burst) << RATE_FRAC_W;
    level = longint'($signed(bucket));
    refilled = level + longint'(cfg_rate) - (charge << RATE_FRAC_W);
  end

  bucket_capped_at_burst: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 cfg_enable && level < full && refilled > full)
    slb_sch_cover_pkg::hit("bucket_capped_at_burst");

  bucket_below_zero: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 cfg_enable && level < 0)
    slb_sch_cover_pkg::hit("bucket_below_zero");

  bucket_cut_by_burst: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 cfg_enable && level > full)
    slb_sch_cover_pkg::hit("bucket_cut_by_burst");

  charge_and_correction_one_bucket: cover property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 cfg_enable && charge_pkts != '0 && corr != '0)
    slb_sch_cover_pkg::hit("charge_and_correction_one_bucket");
endmodule
