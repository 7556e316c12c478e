module slb_sch_queue_checker (
  clk,
  rst_n,
  ready,
  enq_valid,
  enq_queue,
  take,
  give_back,
  round,
  issue_normal,
  issue_discard,
  cand_pkts,
  rpt_valid_s1,
  rpt_queue_s1,
  rpt_bytes_s1,
  rpt_discard_s1,
  cfg_dwrr,
  cfg_quantum,
  cfg_estimate,
  cfg_overhead,
  count,
  outstanding,
  deficit,
  count_nz,
  count_two,
  out_ok,
  in_credit,
  credit_after_round,
  rpt_corr,
  err_enq_full,
  err_rpt_unexpected
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  parameter QUEUE_INDEX = 0;
  `include "slb_sch_defs.vh"

  localparam longint DEFICIT_MAX = (longint'(1) << (DEFICIT_W - 1)) - 1;
  localparam longint DEFICIT_MIN = -(longint'(1) << (DEFICIT_W - 1));

  input logic clk;
  input logic rst_n;
  input logic ready;
  input logic [NUM_LANES-1:0] enq_valid;
  input logic [NUM_LANES*QUEUE_W-1:0] enq_queue;
  input logic [PKTS_W-1:0] take;
  input logic [PKTS_W-1:0] give_back;
  input logic round;
  input logic [PKTS_W-1:0] issue_normal;
  input logic [PKTS_W-1:0] issue_discard;
  input logic [PKTS_W-1:0] cand_pkts;
  input logic [NUM_LANES-1:0] rpt_valid_s1;
  input logic [NUM_LANES*QUEUE_W-1:0] rpt_queue_s1;
  input logic [NUM_LANES*BYTES_W-1:0] rpt_bytes_s1;
  input logic [NUM_LANES-1:0] rpt_discard_s1;
  input logic cfg_dwrr;
  input logic [QUANTUM_W-1:0] cfg_quantum;
  input logic [EST_W-1:0] cfg_estimate;
  input logic [OVERHEAD_W-1:0] cfg_overhead;
  input logic [COUNT_W-1:0] count;
  input logic [OUT_W-1:0] outstanding;
  input logic [DEFICIT_W-1:0] deficit;
  input logic count_nz;
  input logic count_two;
  input logic out_ok;
  input logic in_credit;
  input logic credit_after_round;
  input logic [NUM_LANES*CORR_W-1:0] rpt_corr;
  input logic err_enq_full;
  input logic err_rpt_unexpected;

  // events of this clock on the queue
  int enqueued;
  int lost;
  int granted;
  int accepted;
  int correction[NUM_LANES];
  longint corrections;
  logic unexpected;
  logic [NUM_LANES*CORR_W-1:0] corr_expected;
  longint deficit_sum;
  longint deficit_step;

  always_comb begin
    int filled;

    enqueued = 0;
    for (int k = 0; k < NUM_LANES; k++) begin
      if (ready && enq_valid[k] && int'(enq_queue[k*QUEUE_W+:QUEUE_W]) == QUEUE_INDEX) enqueued++;
    end
    filled = int'(count) + enqueued + int'(give_back) - int'(take);
    lost = filled > int'(COUNT_MAX) ? filled - int'(COUNT_MAX) : 0;
    granted = int'(issue_normal) + int'(issue_discard);

    // report lanes in lane order against the outstanding count
    accepted = 0;
    corrections = 0;
    unexpected = 1'b0;
    corr_expected = '0;
    for (int k = 0; k < NUM_LANES; k++) begin
      correction[k] = 0;
      if (rpt_valid_s1[k] && int'(rpt_queue_s1[k*QUEUE_W+:QUEUE_W]) == QUEUE_INDEX) begin
        if (accepted < int'(outstanding)) begin
          accepted++;
          if (!rpt_discard_s1[k]) begin
            correction[k] = int'(rpt_bytes_s1[k*BYTES_W+:BYTES_W]) + int'(cfg_overhead) - int'(cfg_estimate);
          end
        end else begin
          unexpected = 1'b1;
        end
      end
      corr_expected[k*CORR_W+:CORR_W] = CORR_W'(correction[k]);
      corrections += longint'(correction[k]);
    end

    // deficit of the next clock
    deficit_sum = longint'($signed(deficit)) + (round ? longint'(cfg_quantum) : 0) -
        longint'(issue_normal) * longint'(cfg_estimate) - corrections;
    if (!cfg_dwrr) deficit_step = 0;
    else if (count == '0 && outstanding == '0 && cand_pkts == '0)
      deficit_step = $signed(deficit) > 0 ? 0 : longint'($signed(deficit));
    else if (deficit_sum > DEFICIT_MAX) deficit_step = DEFICIT_MAX;
    else if (deficit_sum < DEFICIT_MIN) deficit_step = DEFICIT_MIN;
    else deficit_step = deficit_sum;
  end

  // totals since reset
  longint enqueued_total;
  longint lost_total;
  longint granted_total;
  longint accepted_total;
  longint deficit_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enqueued_total <= 0;
      lost_total <= 0;
      granted_total <= 0;
      accepted_total <= 0;
      deficit_expected <= 0;
    end else begin
      enqueued_total <= enqueued_total + longint'(enqueued);
      lost_total <= lost_total + longint'(lost);
      granted_total <= granted_total + longint'(granted);
      accepted_total <= accepted_total + longint'(accepted);
      deficit_expected <= deficit_step;
    end
  end

  // packets and grants
  a_conservation: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> enqueued_total - lost_total == longint'(count) + longint'(cand_pkts) + granted_total)
    else $error("queue %0d: %0d enqueued less %0d lost against count %0d, candidate %0d and %0d granted",
                QUEUE_INDEX, $sampled(enqueued_total), $sampled(lost_total), $sampled(count), $sampled(cand_pkts),
                $sampled(granted_total));

  a_outstanding: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> granted_total - accepted_total == longint'(outstanding))
    else $error("queue %0d: %0d granted less %0d reports accepted against outstanding %0d", QUEUE_INDEX,
                $sampled(granted_total), $sampled(accepted_total), $sampled(outstanding));

  a_outstanding_bound: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> int'(outstanding) <= OUT_LIMIT + NUM_LANES)
    else $error("queue %0d: outstanding %0d above %0d", QUEUE_INDEX, $sampled(outstanding),
                $sampled(OUT_LIMIT + NUM_LANES));

  a_take_available: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> int'(take) <= int'(count))
    else $error("queue %0d: %0d packets taken from a count of %0d", QUEUE_INDEX, $sampled(take), $sampled(count));

  // events
  a_enq_full_event: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> err_enq_full == (lost != 0))
    else $error("queue %0d: enqueue overflow event %b with %0d packets lost", QUEUE_INDEX, $sampled(err_enq_full),
                $sampled(lost));

  a_unexpected_event: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> err_rpt_unexpected == unexpected)
    else $error("queue %0d: unexpected report event %b, expected %b", QUEUE_INDEX, $sampled(err_rpt_unexpected),
                $sampled(unexpected));

  // flags for the pick, corrections and the deficit
  a_flags: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> count_nz == (count != '0) && count_two == (count >= 2) && out_ok == (int'(outstanding) < OUT_LIMIT) &&
    in_credit == ($signed(deficit) > 0) &&
    credit_after_round == (longint'($signed(deficit)) + longint'(cfg_quantum) > 0))
    else $error("queue %0d: flags %b%b%b%b%b for count %0d, outstanding %0d, deficit %0d", QUEUE_INDEX,
                $sampled(count_nz), $sampled(count_two), $sampled(out_ok), $sampled(in_credit),
                $sampled(credit_after_round), $sampled(count), $sampled(outstanding), $sampled($signed(deficit)));

  a_corrections: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> rpt_corr == corr_expected)
    else $error("queue %0d: corrections %h, expected %h", QUEUE_INDEX, $sampled(rpt_corr), $sampled(corr_expected));

  a_deficit_step: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> longint'($signed(deficit)) == deficit_expected)
    else $error("queue %0d: deficit %0d, expected %0d", QUEUE_INDEX, $sampled($signed(deficit)),
                $sampled(deficit_expected));
endmodule
