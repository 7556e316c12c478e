module slb_sch_alloc (
  clk,
  rst_n,
  ready,
  egr_eligible,
  egr_flush,
  rpt_valid,
  rpt_queue,
  rpt_bytes,
  rpt_discard,
  cand_valid,
  cand_tc,
  cand_pkts,
  cand_elig,
  cand_flush,
  elig_s1,
  flush_s1,
  rpt_valid_s1,
  rpt_queue_s1,
  rpt_bytes_s1,
  rpt_discard_s1,
  issue_pkts,
  issue_discard,
  cancel,
  free,
  gnt_valid,
  gnt_queue,
  gnt_discard,
  err_rpt_zero
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_sch_defs.vh"

  // lanes taken as a thermometer, bit k set for more than k lanes
  localparam USED_W = NUM_LANES;
  localparam [PKTS_W-1:0] PKTS_ONE = 2'd1;
  localparam [PKTS_W-1:0] PKTS_TWO = 2'd2;
  localparam [31:0] QUEUE_END = NUM_QUEUES;

  input wire clk;
  input wire rst_n;
  input wire ready;

  // eligibility and report lanes, as presented at the ports
  input wire [NUM_QUEUES-1:0] egr_eligible;
  input wire [NUM_QUEUES-1:0] egr_flush;
  input wire [NUM_LANES-1:0] rpt_valid;
  input wire [NUM_LANES*QUEUE_W-1:0] rpt_queue;
  input wire [NUM_LANES*BYTES_W-1:0] rpt_bytes;
  input wire [NUM_LANES-1:0] rpt_discard;

  // candidates of the ports
  input wire [NUM_PORTS-1:0] cand_valid;
  input wire [NUM_PORTS*PRIO_W-1:0] cand_tc;
  input wire [NUM_PORTS*PKTS_W-1:0] cand_pkts;
  input wire [NUM_PORTS-1:0] cand_elig;
  input wire [NUM_PORTS-1:0] cand_flush;

  // input stage
  output wire [NUM_QUEUES-1:0] elig_s1;
  output wire [NUM_QUEUES-1:0] flush_s1;
  output wire [NUM_LANES-1:0] rpt_valid_s1;
  output wire [NUM_LANES*QUEUE_W-1:0] rpt_queue_s1;
  output wire [NUM_LANES*BYTES_W-1:0] rpt_bytes_s1;
  output wire [NUM_LANES-1:0] rpt_discard_s1;

  // issue of each port at this clock
  output wire [NUM_PORTS*PKTS_W-1:0] issue_pkts;
  output wire [NUM_PORTS-1:0] issue_discard;
  output wire [NUM_PORTS-1:0] cancel;
  output wire [NUM_PORTS-1:0] free;

  // grant lanes
  output wire [NUM_LANES-1:0] gnt_valid;
  output wire [NUM_LANES*QUEUE_W-1:0] gnt_queue;
  output wire [NUM_LANES-1:0] gnt_discard;

  output wire err_rpt_zero;

  genvar port;
  genvar lane;

  // lanes a + b, held at NUM_LANES, written out for three lanes
  function [USED_W-1:0] used_add;
    input [USED_W-1:0] a;
    input [USED_W-1:0] b;
    begin
      used_add[0] = a[0] | b[0];
      used_add[1] = a[1] | b[1] | (a[0] & b[0]);
      used_add[2] = a[2] | b[2] | (a[1] & b[0]) | (a[0] & b[1]);
    end
  endfunction

  // S1: sampled bits, and report lanes taken while ready is high
  reg [NUM_QUEUES-1:0] alloc_elig_s1;
  reg [NUM_QUEUES-1:0] alloc_flush_s1;
  reg [NUM_LANES-1:0] alloc_rpt_valid_s1;
  reg [NUM_LANES*QUEUE_W-1:0] alloc_rpt_queue_s1;
  reg [NUM_LANES*BYTES_W-1:0] alloc_rpt_bytes_s1;
  reg [NUM_LANES-1:0] alloc_rpt_discard_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_elig_s1 <= {NUM_QUEUES{1'b0}};
      alloc_flush_s1 <= {NUM_QUEUES{1'b0}};
      alloc_rpt_valid_s1 <= {NUM_LANES{1'b0}};
      alloc_rpt_queue_s1 <= {NUM_LANES * QUEUE_W{1'b0}};
      alloc_rpt_bytes_s1 <= {NUM_LANES * BYTES_W{1'b0}};
      alloc_rpt_discard_s1 <= {NUM_LANES{1'b0}};
    end else begin
      alloc_elig_s1 <= egr_eligible;
      alloc_flush_s1 <= egr_flush;
      alloc_rpt_valid_s1 <= {NUM_LANES{ready}} & rpt_valid;
      alloc_rpt_queue_s1 <= rpt_queue;
      alloc_rpt_bytes_s1 <= rpt_bytes;
      alloc_rpt_discard_s1 <= rpt_discard;
    end
  end

  // zero-byte reports on queues in range
  wire [NUM_LANES-1:0] alloc_rpt_zero_s1;

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_rpt_lane
      wire [QUEUE_W:0] queue = {1'b0, alloc_rpt_queue_s1[lane*QUEUE_W+:QUEUE_W]};

      assign alloc_rpt_zero_s1[lane] = alloc_rpt_valid_s1[lane] && queue < QUEUE_END[QUEUE_W:0] &&
          alloc_rpt_bytes_s1[lane*BYTES_W+:BYTES_W] == {BYTES_W{1'b0}};
    end
  endgenerate

  // issuable candidates, from registers
  reg [NUM_PORTS-1:0] alloc_ptr_mask;
  wire [NUM_PORTS*QUEUE_W-1:0] alloc_cand_queue;
  wire [NUM_PORTS-1:0] alloc_issuable;
  wire [NUM_PORTS-1:0] alloc_two;
  wire [NUM_PORTS*USED_W-1:0] alloc_demand;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      localparam [31:0] QUEUE_BASE = port * NUM_PRIOS;
      wire [PRIO_W-1:0] tc = cand_tc[port*PRIO_W+:PRIO_W];

      assign alloc_cand_queue[port*QUEUE_W+:QUEUE_W] = QUEUE_BASE[QUEUE_W-1:0] +
          {{PORT_W{1'b0}}, tc};
      assign alloc_issuable[port] = cand_elig[port] || cand_flush[port];
      assign alloc_two[port] = cand_pkts[port*PKTS_W+:PKTS_W] == PKTS_TWO;
      assign alloc_demand[port*USED_W+:USED_W] = {1'b0, alloc_two[port] && alloc_issuable[port],
          alloc_issuable[port]};
    end
  endgenerate

  // The walk is one prefix of saturating lane counts over the ports at or
  // after the pointer followed by the ports below it, each in index order,
  // so no rotation is needed. The ports below the pointer find their lanes
  // ahead in the second half, without a total that fans out to every port.
  localparam SCAN_N = 2 * NUM_PORTS;
  reg [SCAN_N*USED_W-1:0] alloc_scan;
  integer span;
  integer scan_index;

  always @(*) begin
    for (scan_index = 0; scan_index < NUM_PORTS; scan_index = scan_index + 1) begin
      alloc_scan[scan_index*USED_W+:USED_W] = alloc_demand[scan_index*USED_W+:USED_W] &
          {USED_W{alloc_ptr_mask[scan_index]}};
      alloc_scan[(NUM_PORTS+scan_index)*USED_W+:USED_W] =
          alloc_demand[scan_index*USED_W+:USED_W] & {USED_W{!alloc_ptr_mask[scan_index]}};
    end
    for (span = 1; span < SCAN_N; span = span * 2) begin
      for (scan_index = SCAN_N - 1; scan_index >= span; scan_index = scan_index - 1) begin
        alloc_scan[scan_index*USED_W+:USED_W] = used_add(
            alloc_scan[scan_index*USED_W+:USED_W],
            alloc_scan[(scan_index-span)*USED_W+:USED_W]);
      end
    end
  end

  wire [USED_W-1:0] alloc_used;

  assign alloc_used = alloc_scan[(SCAN_N-1)*USED_W+:USED_W];

  // lanes taken ahead of and through each port in walk order
  wire [NUM_PORTS-1:0] alloc_last;
  wire [NUM_PORTS-1:0] alloc_keeps;
  wire [NUM_PORTS*PORT_W-1:0] alloc_ptr_vote;
  wire [NUM_LANES*NUM_PORTS-1:0] alloc_lane_hit;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_walk
      localparam [31:0] PORT_INDEX = port;
      localparam [31:0] PORT_NEXT = (port == NUM_PORTS - 1) ? 0 : port + 1;
      wire [USED_W-1:0] demand = alloc_demand[port*USED_W+:USED_W];
      wire [USED_W-1:0] upper_below;
      wire [USED_W-1:0] lower_below;
      wire [USED_W-1:0] ahead;
      wire [USED_W-1:0] through;

      if (port == 0) begin : g_first
        assign upper_below = {USED_W{1'b0}};
      end else begin : g_rest
        assign upper_below = alloc_scan[(port-1)*USED_W+:USED_W];
      end
      assign lower_below = alloc_scan[(NUM_PORTS+port-1)*USED_W+:USED_W];

      assign ahead = alloc_ptr_mask[port] ? upper_below : lower_below;
      assign through = used_add(ahead, demand);

      assign alloc_last[port] = through != ahead && through == alloc_used;
      assign alloc_keeps[port] = demand[1] && ahead[1] && !ahead[2];
      assign alloc_ptr_vote[port*PORT_W+:PORT_W] = !alloc_last[port] ? {PORT_W{1'b0}} :
          alloc_keeps[port] ? PORT_INDEX[PORT_W-1:0] : PORT_NEXT[PORT_W-1:0];

      // the port stays busy when too few lanes remain for its whole candidate
      assign free[port] = !(alloc_issuable[port] && (ahead[2] || alloc_two[port] && ahead[1]));
      assign issue_pkts[port*PKTS_W+:PKTS_W] = ahead[2] ? {PKTS_W{1'b0}} :
          alloc_keeps[port] ? PKTS_ONE : {demand[1], demand[0] && !demand[1]};

      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
        assign alloc_lane_hit[lane*NUM_PORTS+port] = !ahead[lane] && through[lane];
      end
    end
  endgenerate

  // The grant pointer A is kept as the mask of the ports at or after it, so
  // the walk starts from a register and not from a decode of A. The votes
  // are ORed as port numbers, because a vote as a mask is a prefix OR that
  // synthesis builds as a chain.
  reg [PORT_W-1:0] alloc_ptr_next;
  reg [NUM_PORTS-1:0] alloc_ptr_mask_next;
  integer vote_index;
  integer mask_index;

  always @(*) begin
    alloc_ptr_next = {PORT_W{1'b0}};
    for (vote_index = 0; vote_index < NUM_PORTS; vote_index = vote_index + 1) begin
      alloc_ptr_next = alloc_ptr_next | alloc_ptr_vote[vote_index*PORT_W+:PORT_W];
    end
    for (mask_index = 0; mask_index < NUM_PORTS; mask_index = mask_index + 1) begin
      alloc_ptr_mask_next[mask_index] = alloc_used[0] ?
          {1'b0, alloc_ptr_next} <= mask_index[PORT_W:0] : alloc_ptr_mask[mask_index];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_mask <= {NUM_PORTS{1'b1}};
    end else begin
      alloc_ptr_mask <= alloc_ptr_mask_next;
    end
  end

  // S2: grant lanes
  reg [NUM_LANES-1:0] alloc_gnt_valid_s2;
  reg [NUM_LANES*QUEUE_W-1:0] alloc_gnt_queue_s2;
  reg [NUM_LANES-1:0] alloc_gnt_discard_s2;
  reg [NUM_LANES-1:0] alloc_gnt_valid;
  reg [NUM_LANES*QUEUE_W-1:0] alloc_gnt_queue;
  reg [NUM_LANES-1:0] alloc_gnt_discard;
  integer lane_index;
  integer hit_index;

  always @(*) begin
    for (lane_index = 0; lane_index < NUM_LANES; lane_index = lane_index + 1) begin
      alloc_gnt_valid[lane_index] = alloc_used[lane_index];
      alloc_gnt_queue[lane_index*QUEUE_W+:QUEUE_W] = {QUEUE_W{1'b0}};
      alloc_gnt_discard[lane_index] = 1'b0;
      for (hit_index = 0; hit_index < NUM_PORTS; hit_index = hit_index + 1) begin
        if (alloc_lane_hit[lane_index*NUM_PORTS+hit_index]) begin
          alloc_gnt_queue[lane_index*QUEUE_W+:QUEUE_W] =
              alloc_gnt_queue[lane_index*QUEUE_W+:QUEUE_W] |
              alloc_cand_queue[hit_index*QUEUE_W+:QUEUE_W];
          alloc_gnt_discard[lane_index] = alloc_gnt_discard[lane_index] |
              cand_flush[hit_index];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_gnt_valid_s2 <= {NUM_LANES{1'b0}};
      alloc_gnt_queue_s2 <= {NUM_LANES * QUEUE_W{1'b0}};
      alloc_gnt_discard_s2 <= {NUM_LANES{1'b0}};
    end else begin
      alloc_gnt_valid_s2 <= alloc_gnt_valid;
      alloc_gnt_queue_s2 <= alloc_gnt_queue;
      alloc_gnt_discard_s2 <= alloc_gnt_discard;
    end
  end

  assign elig_s1 = alloc_elig_s1;
  assign flush_s1 = alloc_flush_s1;
  assign rpt_valid_s1 = alloc_rpt_valid_s1;
  assign rpt_queue_s1 = alloc_rpt_queue_s1;
  assign rpt_bytes_s1 = alloc_rpt_bytes_s1;
  assign rpt_discard_s1 = alloc_rpt_discard_s1;
  assign issue_discard = cand_flush;
  assign cancel = cand_valid & ~alloc_issuable;
  assign gnt_valid = alloc_gnt_valid_s2;
  assign gnt_queue = alloc_gnt_queue_s2;
  assign gnt_discard = alloc_gnt_discard_s2;
  assign err_rpt_zero = alloc_rpt_zero_s1 != {NUM_LANES{1'b0}};

endmodule
