module slb_sch_pick_checker (
  clk,
  rst_n,
  q_count_nz,
  q_count_two,
  q_out_ok,
  q_in_credit,
  q_credit_after_round,
  q_conform,
  q_dwrr,
  elig_s1,
  flush_s1,
  port_conform,
  issue_pkts,
  issue_discard,
  cancel,
  cand_valid,
  cand_tc,
  cand_pkts,
  cand_elig,
  cand_flush,
  pick_valid,
  pick_tc,
  pick_pkts,
  pick_kind,
  q_take,
  q_return,
  q_round,
  q_issue_normal,
  q_issue_discard,
  q_cand_pkts,
  q_estimate,
  q_rpt_corr,
  port_charge_pkts,
  port_charge_bytes,
  port_corr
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
  input logic [NUM_PRIOS-1:0] q_count_two;
  input logic [NUM_PRIOS-1:0] q_out_ok;
  input logic [NUM_PRIOS-1:0] q_in_credit;
  input logic [NUM_PRIOS-1:0] q_credit_after_round;
  input logic [NUM_PRIOS-1:0] q_conform;
  input logic [NUM_PRIOS-1:0] q_dwrr;
  input logic [NUM_PRIOS-1:0] elig_s1;
  input logic [NUM_PRIOS-1:0] flush_s1;
  input logic port_conform;
  input logic [PKTS_W-1:0] issue_pkts;
  input logic issue_discard;
  input logic cancel;
  input logic cand_valid;
  input logic [PRIO_W-1:0] cand_tc;
  input logic [PKTS_W-1:0] cand_pkts;
  input logic cand_elig;
  input logic cand_flush;
  input logic pick_valid;
  input logic [PRIO_W-1:0] pick_tc;
  input logic [PKTS_W-1:0] pick_pkts;
  input logic [1:0] pick_kind;
  input logic [NUM_PRIOS*PKTS_W-1:0] q_take;
  input logic [NUM_PRIOS*PKTS_W-1:0] q_return;
  input logic [NUM_PRIOS-1:0] q_round;
  input logic [NUM_PRIOS*PKTS_W-1:0] q_issue_normal;
  input logic [NUM_PRIOS*PKTS_W-1:0] q_issue_discard;
  input logic [NUM_PRIOS*PKTS_W-1:0] q_cand_pkts;
  input logic [NUM_PRIOS*EST_W-1:0] q_estimate;
  input logic [NUM_PRIOS*NUM_LANES*CORR_W-1:0] q_rpt_corr;
  input logic [PKTS_W-1:0] port_charge_pkts;
  input logic [EST_W-1:0] port_charge_bytes;
  input logic [NUM_LANES*CORR_W-1:0] port_corr;

  // queue states of this clock, from the port's inputs
  wire [NUM_PRIOS-1:0] ready = q_count_nz & q_out_ok & elig_s1 & ~flush_s1 & q_conform & {NUM_PRIOS{port_conform}};
  wire [NUM_PRIOS-1:0] flushable = flush_s1 & q_count_nz & q_out_ok;
  wire [NUM_PRIOS-1:0] ready_strict = ready & ~q_dwrr;
  wire [NUM_PRIOS-1:0] ready_dwrr = ready & q_dwrr;
  wire [NUM_PRIOS-1:0] ready_credit = ready_dwrr & q_in_credit;
  wire [NUM_PRIOS-1:0] ready_after_round = ready_dwrr & q_credit_after_round;
  wire issued_full = cand_valid && issue_pkts == cand_pkts;
  wire free = !cand_valid || cancel || issued_full;
  wire round_due = free && flushable == '0 && ready_strict == '0 && ready_credit == '0 && ready_dwrr != '0;
  wire pick_due = free && (flushable != '0 || ready_strict != '0 || ready_credit != '0 ||
                           ready_after_round != '0);
  wire pick_known = int'(pick_tc) < NUM_PRIOS;

  // strict-priority classes above the picked one that are ready
  logic [NUM_PRIOS-1:0] strict_above;

  always_comb begin
    strict_above = '0;
    for (int i = 0; i < NUM_PRIOS; i++) if (i > int'(pick_tc)) strict_above[i] = ready_strict[i];
  end

  // per-class buses expected from the candidate, the pick and the issue
  logic [NUM_PRIOS*PKTS_W-1:0] take_expected;
  logic [NUM_PRIOS*PKTS_W-1:0] return_expected;
  logic [NUM_PRIOS*PKTS_W-1:0] cand_expected;
  logic [NUM_PRIOS*PKTS_W-1:0] normal_expected;
  logic [NUM_PRIOS*PKTS_W-1:0] discard_expected;

  always_comb begin
    take_expected = '0;
    return_expected = '0;
    cand_expected = '0;
    normal_expected = '0;
    discard_expected = '0;
    for (int i = 0; i < NUM_PRIOS; i++) begin
      if (pick_valid && int'(pick_tc) == i) take_expected[i*PKTS_W+:PKTS_W] = pick_pkts;
      if (cand_valid && int'(cand_tc) == i) begin
        cand_expected[i*PKTS_W+:PKTS_W] = cand_pkts;
        if (cancel) return_expected[i*PKTS_W+:PKTS_W] = cand_pkts;
        else if (issue_discard) discard_expected[i*PKTS_W+:PKTS_W] = issue_pkts;
        else normal_expected[i*PKTS_W+:PKTS_W] = issue_pkts;
      end
    end
  end

  // charges of the port bucket
  // A report lane names one queue, so at most one class has a correction on it.
  logic [PKTS_W-1:0] charge_expected;
  logic [EST_W-1:0] estimate_expected;
  logic [NUM_LANES*CORR_W-1:0] corr_expected;

  always_comb begin
    charge_expected = (cand_valid && !cancel && !issue_discard) ? issue_pkts : '0;
    estimate_expected = '0;
    corr_expected = '0;
    for (int i = 0; i < NUM_PRIOS; i++) begin
      if (int'(cand_tc) == i) estimate_expected = q_estimate[i*EST_W+:EST_W];
      corr_expected = corr_expected | q_rpt_corr[i*NUM_LANES*CORR_W+:NUM_LANES*CORR_W];
    end
  end

  // candidate register expected at the next clock
  logic next_valid;
  logic [PRIO_W-1:0] next_tc;
  logic [PKTS_W-1:0] next_pkts;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
      next_tc <= '0;
      next_pkts <= '0;
    end else if (free) begin
      next_valid <= pick_valid;
      next_tc <= pick_tc;
      next_pkts <= pick_pkts;
    end else begin
      next_valid <= 1'b1;
      next_tc <= cand_tc;
      next_pkts <= cand_pkts - issue_pkts;
    end
  end

  // order of the pick
  a_pick_when_free: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 pick_valid |-> free)
    else $error("%m: pick of class %0d while the candidate of class %0d is pending", $sampled(pick_tc),
                $sampled(cand_tc));

  a_pick_made: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 pick_due |-> pick_valid)
    else $error("%m: free port with flushable %b, ready %b, in credit %b picks nothing", $sampled(flushable),
                $sampled(ready),
                $sampled(q_in_credit));

  a_flush_first: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 pick_valid && pick_kind != KIND_FLUSH |-> flushable == '0)
    else $error("%m: pick of kind %0d while classes %b are flushable", $sampled(pick_kind), $sampled(flushable));

  a_flush_pick: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 pick_valid && pick_kind == KIND_FLUSH |-> pick_known && flushable[pick_tc])
    else $error("%m: flush pick of class %0d, flushable %b", $sampled(pick_tc), $sampled(flushable));

  a_strict_before_dwrr: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 pick_valid && pick_kind[1] |-> ready_strict == '0)
    else $error("%m: dwrr pick of class %0d while strict-priority classes %b are ready", $sampled(pick_tc),
                $sampled(ready_strict));

  a_strict_order: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 pick_valid && pick_kind == KIND_STRICT |-> pick_known && ready_strict[pick_tc] && strict_above == '0)
    else $error("%m: strict-priority pick of class %0d, ready strict-priority classes %b", $sampled(pick_tc),
                $sampled(ready_strict));

  a_credit_pick: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 pick_valid && pick_kind == KIND_CREDIT |-> pick_known && ready_credit[pick_tc] && q_round == '0)
    else $error("%m: dwrr pick of class %0d, ready in credit %b, round %b", $sampled(pick_tc),
                $sampled(ready_credit), $sampled(q_round));

  a_round_pick: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 pick_valid && pick_kind == KIND_ROUND |-> pick_known && ready_after_round[pick_tc] && q_round != '0)
    else $error("%m: pick after a round of class %0d, credit after the round %b, round %b", $sampled(pick_tc),
                $sampled(ready_after_round), $sampled(q_round));

  // the round
  a_round_clock: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 q_round != '0 |-> round_due && (!pick_valid || pick_kind == KIND_ROUND))
    else $error("%m: round %b in a clock with free %b, flushable %b, strict %b, in credit %b, pick kind %0d",
                $sampled(q_round), $sampled(free), $sampled(flushable), $sampled(ready_strict),
                $sampled(ready_credit), $sampled(pick_kind));

  a_round_taken: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 round_due |-> q_round == ready_dwrr)
    else $error("%m: round %b against ready dwrr classes %b", $sampled(q_round), $sampled(ready_dwrr));

  // candidates of one or two packets
  a_pick_pkts: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 pick_valid |-> pick_known && pick_pkts == (q_count_two[pick_tc] ? 2'd2 : 2'd1))
    else $error("%m: pick of %0d packets of class %0d", $sampled(pick_pkts), $sampled(pick_tc));

  a_cand_pkts: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 cand_valid |-> cand_pkts == 2'd1 || cand_pkts == 2'd2)
    else $error("%m: candidate of %0d packets", $sampled(cand_pkts));

  a_cand_register: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> cand_valid == next_valid && (!cand_valid || (cand_tc == next_tc && cand_pkts == next_pkts)))
    else $error("%m: candidate valid %b class %0d of %0d packets, expected %b class %0d of %0d",
                $sampled(cand_valid),
                $sampled(cand_tc), $sampled(cand_pkts), $sampled(next_valid), $sampled(next_tc),
                $sampled(next_pkts));

  a_cand_bits: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> cand_elig == (cand_valid && int'(cand_tc) < NUM_PRIOS && elig_s1[cand_tc]) &&
    cand_flush == (cand_valid && int'(cand_tc) < NUM_PRIOS && flush_s1[cand_tc]))
    else $error("%m: candidate bits eligible %b flush %b for class %0d, valid %b, sampled %b %b",
                $sampled(cand_elig), $sampled(cand_flush), $sampled(cand_tc), $sampled(cand_valid),
                $sampled(elig_s1), $sampled(flush_s1));

  // per-class buses to the queues
  a_class_buses: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> q_take == take_expected && q_return == return_expected && q_cand_pkts == cand_expected &&
    q_issue_normal == normal_expected && q_issue_discard == discard_expected)
    else $error("%m: take %h return %h candidate %h normal %h discard %h, expected %h %h %h %h %h",
                $sampled(q_take),
                $sampled(q_return), $sampled(q_cand_pkts), $sampled(q_issue_normal), $sampled(q_issue_discard),
                $sampled(take_expected), $sampled(return_expected),
                $sampled(cand_expected), $sampled(normal_expected), $sampled(discard_expected));

  // port bucket charges
  a_port_charge: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> port_charge_pkts == charge_expected &&
    (charge_expected == '0 || port_charge_bytes == estimate_expected) && port_corr == corr_expected)
    else $error("%m: port charge %0d of %0d bytes, corrections %h, expected %0d of %0d and %h",
                $sampled(port_charge_pkts), $sampled(port_charge_bytes), $sampled(port_corr),
                $sampled(charge_expected), $sampled(estimate_expected), $sampled(corr_expected));
endmodule
