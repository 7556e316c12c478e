module slb_sch_grant_checker (
  clk,
  rst_n,
  ready,
  egr_eligible,
  egr_flush,
  gnt_valid,
  gnt_queue,
  gnt_discard,
  psel,
  penable,
  pready
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_sch_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic ready;
  input logic [NUM_QUEUES-1:0] egr_eligible;
  input logic [NUM_QUEUES-1:0] egr_flush;
  input logic [NUM_LANES-1:0] gnt_valid;
  input logic [NUM_LANES*QUEUE_W-1:0] gnt_queue;
  input logic [NUM_LANES-1:0] gnt_discard;
  input logic psel;
  input logic penable;
  input logic pready;

  // eligibility and flush as presented two clocks back
  logic [NUM_QUEUES-1:0] eligible_1;
  logic [NUM_QUEUES-1:0] eligible_2;
  logic [NUM_QUEUES-1:0] flush_1;
  logic [NUM_QUEUES-1:0] flush_2;

  always_ff @(posedge clk) begin
    eligible_1 <= egr_eligible;
    eligible_2 <= eligible_1;
    flush_1 <= egr_flush;
    flush_2 <= flush_1;
  end

  // lanes by queue and port
  int lane_queue[NUM_LANES];
  int lane_port[NUM_LANES];
  logic [NUM_LANES-1:0] lane_allowed;
  logic [NUM_LANES-1:0] lane_clear;
  logic port_three;

  always_comb begin
    for (int k = 0; k < NUM_LANES; k++) begin
      lane_queue[k] = int'(gnt_queue[k*QUEUE_W+:QUEUE_W]);
      lane_port[k] = lane_queue[k] / NUM_PRIOS;
      if (lane_queue[k] >= NUM_QUEUES) lane_allowed[k] = 1'b0;
      else if (gnt_discard[k]) lane_allowed[k] = flush_2[lane_queue[k]];
      else lane_allowed[k] = eligible_2[lane_queue[k]] && !flush_2[lane_queue[k]];
      lane_clear[k] = gnt_queue[k*QUEUE_W+:QUEUE_W] == '0 && !gnt_discard[k];
    end
    port_three = &gnt_valid && lane_port[0] == lane_port[1] && lane_port[1] == lane_port[2];
  end

  // grant lanes
  a_lanes_from_zero: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> gnt_valid == 3'b000 || gnt_valid == 3'b001 || gnt_valid == 3'b011 || gnt_valid == 3'b111)
    else $error("grant lanes %b not filled from lane 0", $sampled(gnt_valid));

  a_two_per_port: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> !port_three)
    else $error("three grants of port %0d in one clock", $sampled(lane_port[0]));

  for (genvar k = 0; k < NUM_LANES; k++) begin : g_lane
    a_idle_lane_zero: assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 ##1 !gnt_valid[k] |-> lane_clear[k])
      else $error("grant lane %0d invalid with queue %0d discard %b", k, $sampled(lane_queue[k]),
                  $sampled(gnt_discard[k]));

    // the bits of g - 2 allowed the grant at g
    a_grant_allowed: assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 ##1 gnt_valid[k] |-> lane_allowed[k])
      else $error("grant lane %0d queue %0d discard %b with eligible %b and flush %b two clocks before",
                  k, $sampled(lane_queue[k]), $sampled(gnt_discard[k]), $sampled(eligible_2[lane_queue[k]]),
                  $sampled(flush_2[lane_queue[k]]));
  end

  // ready low, from the first clock in which the reset has acted
  a_ready_in_reset: assert property (@(posedge clk)
    1'b1 ##1 !rst_n |-> !ready)
    else $error("ready high while rst_n is asserted");

  a_no_grant_unready: assert property (@(posedge clk)
    1'b1 ##1 !ready |-> gnt_valid == '0)
    else $error("grant lanes %b while ready is low", $sampled(gnt_valid));

  a_no_pready_unready: assert property (@(posedge clk)
    1'b1 ##1 !ready |-> !pready)
    else $error("pready high while ready is low");

  // apb, one wait state
  a_pready_second_access: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 pready |-> psel && penable && $past(psel && penable && !pready && ready))
    else $error("pready outside the second access clock");

  a_second_access_ends: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 psel && penable && !pready && ready ##1 psel && penable && ready |-> pready)
    else $error("transfer took more than one wait state");
endmodule
