module slb_sch_port (
  clk,
  rst_n,
  q_count_nz,
  q_count_two,
  q_out_ok,
  q_in_credit,
  q_credit_after_round,
  q_conform,
  q_dwrr,
  q_estimate,
  q_rpt_corr,
  elig_s1,
  flush_s1,
  egr_eligible,
  egr_flush,
  port_conform,
  issue_pkts,
  issue_discard,
  cancel,
  free,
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
  port_charge_pkts,
  port_charge_bytes,
  port_corr
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_sch_defs.vh"

  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_FLUSH = 2'd0;
  localparam [KIND_W-1:0] KIND_STRICT = 2'd1;
  localparam [KIND_W-1:0] KIND_CREDIT = 2'd2;
  localparam [KIND_W-1:0] KIND_ROUND = 2'd3;
  localparam [PKTS_W-1:0] PKTS_ONE = 2'd1;
  localparam [PKTS_W-1:0] PKTS_TWO = 2'd2;

  input wire clk;
  input wire rst_n;

  // queue flags of the port, by class
  input wire [NUM_PRIOS-1:0] q_count_nz;
  input wire [NUM_PRIOS-1:0] q_count_two;
  input wire [NUM_PRIOS-1:0] q_out_ok;
  input wire [NUM_PRIOS-1:0] q_in_credit;
  input wire [NUM_PRIOS-1:0] q_credit_after_round;
  input wire [NUM_PRIOS-1:0] q_conform;
  input wire [NUM_PRIOS-1:0] q_dwrr;
  input wire [NUM_PRIOS*EST_W-1:0] q_estimate;
  input wire [NUM_PRIOS*NUM_LANES*CORR_W-1:0] q_rpt_corr;

  // sampled bits and port shaper
  input wire [NUM_PRIOS-1:0] elig_s1;
  input wire [NUM_PRIOS-1:0] flush_s1;
  input wire port_conform;

  // the port's slice of the top ports, for the candidate's own bits
  input wire [NUM_PRIOS-1:0] egr_eligible;
  input wire [NUM_PRIOS-1:0] egr_flush;

  // allocator outputs of this port
  input wire [PKTS_W-1:0] issue_pkts;
  input wire issue_discard;
  input wire cancel;
  input wire free;

  // candidate register
  output wire cand_valid;
  output wire [PRIO_W-1:0] cand_tc;
  output wire [PKTS_W-1:0] cand_pkts;
  output wire cand_elig;
  output wire cand_flush;

  // candidate formed at this clock
  output wire pick_valid;
  output wire [PRIO_W-1:0] pick_tc;
  output wire [PKTS_W-1:0] pick_pkts;
  output wire [KIND_W-1:0] pick_kind;

  // queue updates, by class
  output wire [NUM_PRIOS*PKTS_W-1:0] q_take;
  output wire [NUM_PRIOS*PKTS_W-1:0] q_return;
  output wire [NUM_PRIOS-1:0] q_round;
  output wire [NUM_PRIOS*PKTS_W-1:0] q_issue_normal;
  output wire [NUM_PRIOS*PKTS_W-1:0] q_issue_discard;
  output wire [NUM_PRIOS*PKTS_W-1:0] q_cand_pkts;

  // port shaper charges
  output wire [PKTS_W-1:0] port_charge_pkts;
  output wire [EST_W-1:0] port_charge_bytes;
  output wire [NUM_LANES*CORR_W-1:0] port_corr;

  genvar prio;
  genvar lane;

  // one-hot of the lowest set bit, each bit from its own reduction
  function [NUM_PRIOS-1:0] lowest;
    input [NUM_PRIOS-1:0] requests;
    reg [NUM_PRIOS-1:0] below;
    integer index;
    begin
      below = {NUM_PRIOS{1'b0}};
      for (index = 0; index < NUM_PRIOS; index = index + 1) begin
        lowest[index] = requests[index] && (requests & below) == {NUM_PRIOS{1'b0}};
        below[index] = 1'b1;
      end
    end
  endfunction

  // one-hot of the highest set bit
  function [NUM_PRIOS-1:0] highest;
    input [NUM_PRIOS-1:0] requests;
    reg [NUM_PRIOS-1:0] above;
    integer index;
    begin
      above = {NUM_PRIOS{1'b0}};
      for (index = NUM_PRIOS - 1; index >= 0; index = index - 1) begin
        highest[index] = requests[index] && (requests & above) == {NUM_PRIOS{1'b0}};
        above[index] = 1'b1;
      end
    end
  endfunction

  // one-hot of the first set bit at or after start, wrapping
  function [NUM_PRIOS-1:0] first_from;
    input [NUM_PRIOS-1:0] requests;
    input [PRIO_W-1:0] start;
    reg [NUM_PRIOS-1:0] upper;
    integer index;
    begin
      for (index = 0; index < NUM_PRIOS; index = index + 1) begin
        upper[index] = requests[index] && index >= start;
      end
      first_from = (upper != {NUM_PRIOS{1'b0}}) ? lowest(upper) : lowest(requests);
    end
  endfunction

  // class of a one-hot vector
  function [PRIO_W-1:0] class_of;
    input [NUM_PRIOS-1:0] hot;
    integer index;
    begin
      class_of = {PRIO_W{1'b0}};
      for (index = 0; index < NUM_PRIOS; index = index + 1) begin
        if (hot[index]) begin
          class_of = class_of | index[PRIO_W-1:0];
        end
      end
    end
  endfunction

  // candidate and pointers
  reg port_cand_valid;
  reg [PRIO_W-1:0] port_cand_tc;
  reg [PKTS_W-1:0] port_cand_pkts;
  reg port_cand_elig;
  reg port_cand_flush;
  reg [PRIO_W-1:0] port_flush_ptr;
  reg [PRIO_W-1:0] port_dwrr_ptr;

  // queue classes at this clock
  wire [NUM_PRIOS-1:0] port_ready;
  wire [NUM_PRIOS-1:0] port_flushable;
  wire [NUM_PRIOS-1:0] port_strict;
  wire [NUM_PRIOS-1:0] port_weighted;
  wire [NUM_PRIOS-1:0] port_credit;
  wire [NUM_PRIOS-1:0] port_after_round;

  assign port_ready = q_count_nz & q_out_ok & elig_s1 & ~flush_s1 & q_conform &
      {NUM_PRIOS{port_conform}};
  assign port_flushable = flush_s1 & q_count_nz & q_out_ok;
  assign port_strict = port_ready & ~q_dwrr;
  assign port_weighted = port_ready & q_dwrr;
  assign port_credit = port_weighted & q_in_credit;
  assign port_after_round = port_weighted & q_credit_after_round;

  // choice of each step, all from registers
  wire [NUM_PRIOS-1:0] port_flush_hot;
  wire [NUM_PRIOS-1:0] port_strict_hot;
  wire [NUM_PRIOS-1:0] port_credit_hot;
  wire [NUM_PRIOS-1:0] port_round_hot;
  wire port_has_flush;
  wire port_has_strict;
  wire port_has_credit;
  wire port_has_weighted;

  assign port_flush_hot = first_from(port_flushable, port_flush_ptr);
  assign port_strict_hot = highest(port_strict);
  assign port_credit_hot = first_from(port_credit, port_dwrr_ptr);
  assign port_round_hot = first_from(port_after_round, port_dwrr_ptr);
  assign port_has_flush = port_flushable != {NUM_PRIOS{1'b0}};
  assign port_has_strict = port_strict != {NUM_PRIOS{1'b0}};
  assign port_has_credit = port_credit != {NUM_PRIOS{1'b0}};
  assign port_has_weighted = port_weighted != {NUM_PRIOS{1'b0}};

  // pick in step order, with the packets of each step found beside it
  reg [NUM_PRIOS-1:0] port_pick_hot;
  reg [KIND_W-1:0] port_pick_kind;
  reg port_pick_two;
  reg port_round_due;

  always @(*) begin
    port_pick_hot = {NUM_PRIOS{1'b0}};
    port_pick_kind = KIND_FLUSH;
    port_pick_two = 1'b0;
    port_round_due = 1'b0;
    if (port_has_flush) begin
      port_pick_hot = port_flush_hot;
      port_pick_two = (port_flush_hot & q_count_two) != {NUM_PRIOS{1'b0}};
    end else if (port_has_strict) begin
      port_pick_hot = port_strict_hot;
      port_pick_kind = KIND_STRICT;
      port_pick_two = (port_strict_hot & q_count_two) != {NUM_PRIOS{1'b0}};
    end else if (port_has_credit) begin
      port_pick_hot = port_credit_hot;
      port_pick_kind = KIND_CREDIT;
      port_pick_two = (port_credit_hot & q_count_two) != {NUM_PRIOS{1'b0}};
    end else if (port_has_weighted) begin
      port_pick_hot = port_round_hot;
      port_pick_kind = KIND_ROUND;
      port_pick_two = (port_round_hot & q_count_two) != {NUM_PRIOS{1'b0}};
      port_round_due = 1'b1;
    end
  end

  wire port_pick_any;
  wire [PRIO_W-1:0] port_pick_tc;
  wire [PKTS_W-1:0] port_pick_pkts;
  wire [PRIO_W-1:0] port_flush_after;

  assign port_pick_any = port_has_flush || port_has_strict || port_has_credit ||
      port_after_round != {NUM_PRIOS{1'b0}};
  assign port_pick_tc = class_of(port_pick_hot);
  assign port_pick_pkts = port_pick_two ? PKTS_TWO : PKTS_ONE;
  assign port_flush_after = class_of({port_flush_hot[NUM_PRIOS-2:0], port_flush_hot[NUM_PRIOS-1]});

  // Free comes late from the allocator's walk. Everything above is formed
  // from registers, and free only selects between prepared values.

  // bits of the candidate's queue for the next clock, by the class it will hold
  wire [NUM_PRIOS-1:0] port_cand_hot;
  wire port_pick_elig;
  wire port_pick_flush;
  wire port_kept_elig;
  wire port_kept_flush;

  assign port_pick_elig = (port_pick_hot & egr_eligible) != {NUM_PRIOS{1'b0}};
  assign port_pick_flush = (port_pick_hot & egr_flush) != {NUM_PRIOS{1'b0}};
  assign port_kept_elig = (port_cand_hot & egr_eligible) != {NUM_PRIOS{1'b0}};
  assign port_kept_flush = (port_cand_hot & egr_flush) != {NUM_PRIOS{1'b0}};

  // candidate and pointer update
  reg port_cand_valid_next;
  reg [PRIO_W-1:0] port_cand_tc_next;
  reg [PKTS_W-1:0] port_cand_pkts_next;
  reg port_cand_elig_next;
  reg port_cand_flush_next;
  reg [PRIO_W-1:0] port_flush_ptr_next;
  reg [PRIO_W-1:0] port_dwrr_ptr_next;

  // A port that is not free holds a valid candidate, so the kept bits need no
  // valid term, and both bits are low whenever the candidate is invalid.
  always @(*) begin
    port_cand_valid_next = port_cand_valid;
    port_cand_tc_next = port_cand_tc;
    port_cand_pkts_next = port_cand_pkts - issue_pkts;
    port_cand_elig_next = port_kept_elig;
    port_cand_flush_next = port_kept_flush;
    port_flush_ptr_next = port_flush_ptr;
    port_dwrr_ptr_next = port_dwrr_ptr;
    if (free) begin
      port_cand_valid_next = port_pick_any;
      port_cand_tc_next = port_pick_tc;
      port_cand_pkts_next = port_pick_any ? port_pick_pkts : {PKTS_W{1'b0}};
      port_cand_elig_next = port_pick_elig;
      port_cand_flush_next = port_pick_flush;
      if (port_has_flush) begin
        port_flush_ptr_next = port_flush_after;
      end else if (!port_has_strict && port_pick_any) begin
        port_dwrr_ptr_next = port_pick_tc;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_cand_valid <= 1'b0;
      port_cand_tc <= {PRIO_W{1'b0}};
      port_cand_pkts <= {PKTS_W{1'b0}};
      port_cand_elig <= 1'b0;
      port_cand_flush <= 1'b0;
      port_flush_ptr <= {PRIO_W{1'b0}};
      port_dwrr_ptr <= {PRIO_W{1'b0}};
    end else begin
      port_cand_valid <= port_cand_valid_next;
      port_cand_tc <= port_cand_tc_next;
      port_cand_pkts <= port_cand_pkts_next;
      port_cand_elig <= port_cand_elig_next;
      port_cand_flush <= port_cand_flush_next;
      port_flush_ptr <= port_flush_ptr_next;
      port_dwrr_ptr <= port_dwrr_ptr_next;
    end
  end

  // per-class decode
  reg [EST_W-1:0] port_cand_estimate;
  integer index;

  always @(*) begin
    port_cand_estimate = {EST_W{1'b0}};
    for (index = 0; index < NUM_PRIOS; index = index + 1) begin
      if (port_cand_hot[index]) begin
        port_cand_estimate = q_estimate[index*EST_W+:EST_W];
      end
    end
  end

  generate
    for (prio = 0; prio < NUM_PRIOS; prio = prio + 1) begin : g_prio
      localparam [31:0] PRIO_INDEX = prio;
      wire cand_here = port_cand_valid && port_cand_hot[prio];

      assign port_cand_hot[prio] = port_cand_tc == PRIO_INDEX[PRIO_W-1:0];

      // the picked class's own count bit, not the pick's, which ORs all classes
      assign q_take[prio*PKTS_W+:PKTS_W] = {free && port_pick_hot[prio] && q_count_two[prio],
          free && port_pick_hot[prio] && !q_count_two[prio]};
      assign q_return[prio*PKTS_W+:PKTS_W] = (cancel && cand_here) ?
          port_cand_pkts : {PKTS_W{1'b0}};
      assign q_round[prio] = free && port_round_due && port_weighted[prio];
      assign q_issue_normal[prio*PKTS_W+:PKTS_W] = (cand_here && !issue_discard) ?
          issue_pkts : {PKTS_W{1'b0}};
      assign q_issue_discard[prio*PKTS_W+:PKTS_W] = (cand_here && issue_discard) ?
          issue_pkts : {PKTS_W{1'b0}};
      assign q_cand_pkts[prio*PKTS_W+:PKTS_W] = cand_here ? port_cand_pkts : {PKTS_W{1'b0}};
    end
  endgenerate

  // report corrections, at most one class per lane
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      reg [CORR_W-1:0] corr;
      integer j;

      always @(*) begin
        corr = {CORR_W{1'b0}};
        for (j = 0; j < NUM_PRIOS; j = j + 1) begin
          corr = corr | q_rpt_corr[(j*NUM_LANES+lane)*CORR_W+:CORR_W];
        end
      end

      assign port_corr[lane*CORR_W+:CORR_W] = corr;
    end
  endgenerate

  assign cand_valid = port_cand_valid;
  assign cand_tc = port_cand_tc;
  assign cand_pkts = port_cand_pkts;
  assign cand_elig = port_cand_elig;
  assign cand_flush = port_cand_flush;
  assign pick_valid = free && port_pick_any;
  assign pick_tc = port_pick_tc;
  assign pick_pkts = port_pick_pkts;
  assign pick_kind = port_pick_kind;
  assign port_charge_pkts = issue_discard ? {PKTS_W{1'b0}} : issue_pkts;
  assign port_charge_bytes = port_cand_estimate;

endmodule
