module slb_sch_queue (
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
  stat_bytes,
  err_enq_full,
  err_rpt_unexpected
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  parameter QUEUE_INDEX = 0;
  `include "slb_sch_defs.vh"

  localparam STAT_BYTES_W = 16;
  localparam ENQ_COUNT_W = 2;
  localparam ACCEPT_W = 2;
  localparam DEFICIT_SUM_W = DEFICIT_W + 1;
  localparam LOW_W = 3;
  localparam LOW_SUM_W = LOW_W + 2;
  localparam [QUEUE_W-1:0] QUEUE_ID = QUEUE_INDEX[QUEUE_W-1:0];
  localparam [OUT_W-1:0] OUT_LIMIT_VALUE = OUT_LIMIT[OUT_W-1:0];
  localparam [DEFICIT_W-1:0] DEFICIT_MAX = {1'b0, {(DEFICIT_W - 1) {1'b1}}};
  localparam [DEFICIT_W-1:0] DEFICIT_MIN = {1'b1, {(DEFICIT_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire ready;

  // enqueue lanes
  input wire [NUM_LANES-1:0] enq_valid;
  input wire [NUM_LANES*QUEUE_W-1:0] enq_queue;

  // port decisions of this clock
  input wire [PKTS_W-1:0] take;
  input wire [PKTS_W-1:0] give_back;
  input wire round;
  input wire [PKTS_W-1:0] issue_normal;
  input wire [PKTS_W-1:0] issue_discard;
  input wire [PKTS_W-1:0] cand_pkts;

  // report lanes applied at this clock
  input wire [NUM_LANES-1:0] rpt_valid_s1;
  input wire [NUM_LANES*QUEUE_W-1:0] rpt_queue_s1;
  input wire [NUM_LANES*BYTES_W-1:0] rpt_bytes_s1;
  input wire [NUM_LANES-1:0] rpt_discard_s1;

  // settings
  input wire cfg_dwrr;
  input wire [QUANTUM_W-1:0] cfg_quantum;
  input wire [EST_W-1:0] cfg_estimate;
  input wire [OVERHEAD_W-1:0] cfg_overhead;

  // state
  output wire [COUNT_W-1:0] count;
  output wire [OUT_W-1:0] outstanding;
  output wire [DEFICIT_W-1:0] deficit;

  // flags for the pick
  output wire count_nz;
  output wire count_two;
  output wire out_ok;
  output wire in_credit;
  output wire credit_after_round;

  // report results
  output wire [NUM_LANES*CORR_W-1:0] rpt_corr;
  output wire [STAT_BYTES_W-1:0] stat_bytes;

  // events
  output wire err_enq_full;
  output wire err_rpt_unexpected;

  reg [COUNT_W-1:0] queue_count;
  reg [OUT_W-1:0] queue_outstanding;
  reg [DEFICIT_W-1:0] queue_deficit;

  genvar lane;

  // enqueues on this queue
  wire [NUM_LANES-1:0] queue_enq_hit;
  reg [ENQ_COUNT_W-1:0] queue_enq_count;
  integer enq_lane;

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_enq
      assign queue_enq_hit[lane] = ready && enq_valid[lane] &&
          enq_queue[lane*QUEUE_W+:QUEUE_W] == QUEUE_ID;
    end
  endgenerate

  always @(*) begin
    queue_enq_count = {ENQ_COUNT_W{1'b0}};
    for (enq_lane = 0; enq_lane < NUM_LANES; enq_lane = enq_lane + 1) begin
      queue_enq_count = queue_enq_count + {{(ENQ_COUNT_W - 1) {1'b0}}, queue_enq_hit[enq_lane]};
    end
  end

  // count, saturating high
  wire [COUNT_W-1:0] queue_count_sum;
  wire [COUNT_W-1:0] queue_count_next;
  wire [LOW_SUM_W-1:0] queue_count_low;
  wire queue_count_top;

  // The lanes move the count by -2 to +5, so only the low bits wait for them, and
  // the upper bits are selected from copies formed from the register alone.
  wire [COUNT_W-LOW_W-1:0] queue_count_high = queue_count[COUNT_W-1:LOW_W];
  wire [COUNT_W-LOW_W-1:0] queue_count_high_up = queue_count_high + 1'b1;
  wire [COUNT_W-LOW_W-1:0] queue_count_high_down = queue_count_high - 1'b1;

  assign queue_count_sum = {
    queue_count_low[LOW_SUM_W-1] ? queue_count_high_down :
        (queue_count_low[LOW_W] ? queue_count_high_up : queue_count_high),
    queue_count_low[LOW_W-1:0]
  };
  assign queue_count_next = err_enq_full ? COUNT_MAX : queue_count_sum;

  // the overflow from the low bits alone, since the change is at most 5
  assign queue_count_top = queue_count[COUNT_W-1:LOW_W] == {(COUNT_W - LOW_W) {1'b1}};
  assign queue_count_low = {{(LOW_SUM_W - LOW_W) {1'b0}}, queue_count[LOW_W-1:0]} +
      {{(LOW_SUM_W - ENQ_COUNT_W) {1'b0}}, queue_enq_count} +
      {{(LOW_SUM_W - PKTS_W) {1'b0}}, give_back} - {{(LOW_SUM_W - PKTS_W) {1'b0}}, take};
  assign err_enq_full = queue_count_top && !queue_count_low[LOW_SUM_W-1] &&
      queue_count_low[LOW_W];

  // report lanes on this queue, accepted in lane order against the outstanding count
  wire [NUM_LANES-1:0] queue_rpt_hit;
  wire [NUM_LANES-1:0] queue_rpt_accept;
  wire [NUM_LANES-1:0] queue_rpt_normal;
  wire queue_out_one;
  wire queue_out_two;
  wire queue_out_three;
  wire [ACCEPT_W-1:0] queue_accept_count;

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_rpt_hit
      assign queue_rpt_hit[lane] = rpt_valid_s1[lane] &&
          rpt_queue_s1[lane*QUEUE_W+:QUEUE_W] == QUEUE_ID;
    end
  endgenerate

  assign queue_out_one = queue_outstanding != {OUT_W{1'b0}};
  assign queue_out_two = queue_outstanding[OUT_W-1:1] != {(OUT_W - 1) {1'b0}};
  assign queue_out_three = queue_outstanding[OUT_W-1:2] != {(OUT_W - 2) {1'b0}} ||
      queue_outstanding[1:0] == 2'b11;

  // a lane is accepted while fewer lanes below it hit the queue than are outstanding
  assign queue_rpt_accept[0] = queue_rpt_hit[0] && queue_out_one;
  assign queue_rpt_accept[1] = queue_rpt_hit[1] &&
      (queue_rpt_hit[0] ? queue_out_two : queue_out_one);
  assign queue_rpt_accept[2] = queue_rpt_hit[2] && (queue_rpt_hit[0] && queue_rpt_hit[1] ?
      queue_out_three : (queue_rpt_hit[0] || queue_rpt_hit[1] ? queue_out_two : queue_out_one));

  assign queue_rpt_normal = queue_rpt_accept & ~rpt_discard_s1;
  assign queue_accept_count = {1'b0, queue_rpt_accept[0]} + {1'b0, queue_rpt_accept[1]} +
      {1'b0, queue_rpt_accept[2]};
  assign err_rpt_unexpected = (queue_rpt_hit & ~queue_rpt_accept) != {NUM_LANES{1'b0}};

  // corrections, bytes + overhead - estimate, and reported bytes
  wire [NUM_LANES*BYTES_W-1:0] queue_normal_bytes;
  wire [ACCEPT_W-1:0] queue_normal_count;

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_corr
      assign queue_normal_bytes[lane*BYTES_W+:BYTES_W] =
          queue_rpt_normal[lane] ? rpt_bytes_s1[lane*BYTES_W+:BYTES_W] : {BYTES_W{1'b0}};
      assign rpt_corr[lane*CORR_W+:CORR_W] = queue_rpt_normal[lane] ?
          {{(CORR_W - BYTES_W) {1'b0}}, rpt_bytes_s1[lane*BYTES_W+:BYTES_W]} +
          {{(CORR_W - OVERHEAD_W) {1'b0}}, cfg_overhead} -
          {{(CORR_W - EST_W) {1'b0}}, cfg_estimate} : {CORR_W{1'b0}};
    end
  endgenerate

  assign stat_bytes = {{(STAT_BYTES_W - BYTES_W) {1'b0}}, queue_normal_bytes[0+:BYTES_W]} +
      {{(STAT_BYTES_W - BYTES_W) {1'b0}}, queue_normal_bytes[BYTES_W+:BYTES_W]} +
      {{(STAT_BYTES_W - BYTES_W) {1'b0}}, queue_normal_bytes[2*BYTES_W+:BYTES_W]};
  assign queue_normal_count = {1'b0, queue_rpt_normal[0]} + {1'b0, queue_rpt_normal[1]} +
      {1'b0, queue_rpt_normal[2]};

  // outstanding grants
  wire [OUT_W-1:0] queue_outstanding_next;

  assign queue_outstanding_next = queue_outstanding -
      {{(OUT_W - ACCEPT_W) {1'b0}}, queue_accept_count} +
      {{(OUT_W - PKTS_W) {1'b0}}, issue_normal} + {{(OUT_W - PKTS_W) {1'b0}}, issue_discard};

  // Deficit D - X + r x quantum - m x estimate, exact in one bit more, then saturated. X is
  // summed from the bytes, overhead and estimate of the lanes rather than from rpt_corr, so
  // that synthesis builds one adder tree for the whole update.
  wire [DEFICIT_SUM_W-1:0] queue_deficit_wide;
  wire [DEFICIT_SUM_W-1:0] queue_deficit_sum;
  wire [DEFICIT_W-1:0] queue_deficit_sat;
  wire queue_idle;
  reg [DEFICIT_W-1:0] queue_deficit_next;

  assign queue_deficit_wide = {queue_deficit[DEFICIT_W-1], queue_deficit};
  assign queue_deficit_sum = queue_deficit_wide +
      (round ? {{(DEFICIT_SUM_W - QUANTUM_W) {1'b0}}, cfg_quantum} : {DEFICIT_SUM_W{1'b0}}) +
      {{(DEFICIT_SUM_W - EST_W) {1'b0}}, cfg_estimate} *
      {{(DEFICIT_SUM_W - ACCEPT_W) {1'b0}}, queue_normal_count} -
      {{(DEFICIT_SUM_W - EST_W) {1'b0}}, cfg_estimate} *
      {{(DEFICIT_SUM_W - PKTS_W) {1'b0}}, issue_normal} -
      {{(DEFICIT_SUM_W - OVERHEAD_W) {1'b0}}, cfg_overhead} *
      {{(DEFICIT_SUM_W - ACCEPT_W) {1'b0}}, queue_normal_count} -
      {{(DEFICIT_SUM_W - BYTES_W) {1'b0}}, queue_normal_bytes[0+:BYTES_W]} -
      {{(DEFICIT_SUM_W - BYTES_W) {1'b0}}, queue_normal_bytes[BYTES_W+:BYTES_W]} -
      {{(DEFICIT_SUM_W - BYTES_W) {1'b0}}, queue_normal_bytes[2*BYTES_W+:BYTES_W]};

  assign queue_deficit_sat = (queue_deficit_sum[DEFICIT_W] == queue_deficit_sum[DEFICIT_W-1]) ?
      queue_deficit_sum[DEFICIT_W-1:0] :
      (queue_deficit_sum[DEFICIT_W] ? DEFICIT_MIN : DEFICIT_MAX);

  assign queue_idle = queue_count == {COUNT_W{1'b0}} && queue_outstanding == {OUT_W{1'b0}} &&
      cand_pkts == {PKTS_W{1'b0}};

  always @(*) begin
    if (!cfg_dwrr) begin
      queue_deficit_next = {DEFICIT_W{1'b0}};
    end else if (queue_idle) begin
      queue_deficit_next = queue_deficit[DEFICIT_W-1] ? queue_deficit : {DEFICIT_W{1'b0}};
    end else begin
      queue_deficit_next = queue_deficit_sat;
    end
  end

  // state registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count <= {COUNT_W{1'b0}};
      queue_outstanding <= {OUT_W{1'b0}};
      queue_deficit <= {DEFICIT_W{1'b0}};
    end else begin
      queue_count <= queue_count_next;
      queue_outstanding <= queue_outstanding_next;
      queue_deficit <= queue_deficit_next;
    end
  end

  // flags from the registers
  wire [DEFICIT_SUM_W-1:0] queue_deficit_quantum;

  assign queue_deficit_quantum = queue_deficit_wide +
      {{(DEFICIT_SUM_W - QUANTUM_W) {1'b0}}, cfg_quantum};

  assign count = queue_count;
  assign outstanding = queue_outstanding;
  assign deficit = queue_deficit;
  assign count_nz = queue_count != {COUNT_W{1'b0}};
  assign count_two = queue_count[COUNT_W-1:1] != {(COUNT_W - 1) {1'b0}};
  assign out_ok = queue_outstanding < OUT_LIMIT_VALUE;
  assign in_credit = !queue_deficit[DEFICIT_W-1] && queue_deficit != {DEFICIT_W{1'b0}};
  assign credit_after_round = $signed(queue_deficit_quantum) > $signed({DEFICIT_SUM_W{1'b0}});

endmodule
