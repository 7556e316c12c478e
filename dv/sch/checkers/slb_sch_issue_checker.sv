module slb_sch_issue_checker (
  clk,
  rst_n,
  cand_valid,
  cand_tc,
  cand_pkts,
  elig_s1,
  flush_s1,
  issue_pkts,
  issue_discard,
  cancel,
  free,
  gnt_valid,
  gnt_queue,
  gnt_discard
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_sch_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [NUM_PORTS-1:0] cand_valid;
  input logic [NUM_PORTS*PRIO_W-1:0] cand_tc;
  input logic [NUM_PORTS*PKTS_W-1:0] cand_pkts;
  input logic [NUM_QUEUES-1:0] elig_s1;
  input logic [NUM_QUEUES-1:0] flush_s1;
  input logic [NUM_PORTS*PKTS_W-1:0] issue_pkts;
  input logic [NUM_PORTS-1:0] issue_discard;
  input logic [NUM_PORTS-1:0] cancel;
  input logic [NUM_PORTS-1:0] free;
  input logic [NUM_LANES-1:0] gnt_valid;
  input logic [NUM_LANES*QUEUE_W-1:0] gnt_queue;
  input logic [NUM_LANES-1:0] gnt_discard;

  // issue of this clock by port
  int issued;
  int issued_port[NUM_PORTS];
  int cand_queue[NUM_PORTS];
  logic [NUM_PORTS-1:0] issuable;
  logic [NUM_PORTS-1:0] discards;
  logic [NUM_PORTS-1:0] port_bad;
  logic [NUM_PORTS-1:0] left_waiting;
  logic [NUM_PORTS-1:0] free_expected;

  always_comb begin
    issued = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      int tc;
      int pkts;
      tc = int'(cand_tc[p*PRIO_W+:PRIO_W]);
      pkts = int'(cand_pkts[p*PKTS_W+:PKTS_W]);
      cand_queue[p] = p * NUM_PRIOS + tc;
      issued_port[p] = int'(issue_pkts[p*PKTS_W+:PKTS_W]);
      issued += issued_port[p];
      discards[p] = tc < NUM_PRIOS && flush_s1[cand_queue[p]];
      issuable[p] = tc < NUM_PRIOS && (discards[p] || elig_s1[cand_queue[p]]);

      // a port issues only its own candidate's packets, as discards exactly when flushed,
      // and is cancelled exactly when its candidate is neither issuable kind
      port_bad[p] = 1'b0;
      if (!cand_valid[p] && (issued_port[p] != 0 || cancel[p])) port_bad[p] = 1'b1;
      if (cand_valid[p] && (tc >= NUM_PRIOS || pkts < 1 || pkts > 2)) port_bad[p] = 1'b1;
      if (cand_valid[p] && issued_port[p] > pkts) port_bad[p] = 1'b1;
      if (cand_valid[p] && cancel[p] != !issuable[p]) port_bad[p] = 1'b1;
      if (cancel[p] && issued_port[p] != 0) port_bad[p] = 1'b1;
      if (cand_valid[p] && issued_port[p] != 0 && issue_discard[p] != discards[p]) port_bad[p] = 1'b1;
      left_waiting[p] = cand_valid[p] && issuable[p] && issued_port[p] < pkts;
      free_expected[p] = !cand_valid[p] || cancel[p] || issued_port[p] == pkts;
    end
  end

  // grants expected on the lanes in the next clock, by port, queue and kind
  int expected_port[NUM_PORTS];
  int expected_queue[NUM_PORTS];
  logic [NUM_PORTS-1:0] expected_discard;
  int expected_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        expected_port[p] <= 0;
        expected_queue[p] <= 0;
      end
      expected_discard <= '0;
      expected_total <= 0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        expected_port[p] <= issued_port[p];
        expected_queue[p] <= cand_queue[p];
      end
      expected_discard <= issue_discard;
      expected_total <= issued;
    end
  end

  int lanes_total;
  int lanes_port[NUM_PORTS];
  logic [NUM_PORTS-1:0] lanes_bad;

  always_comb begin
    lanes_total = 0;
    for (int p = 0; p < NUM_PORTS; p++) lanes_port[p] = 0;
    lanes_bad = '0;
    for (int k = 0; k < NUM_LANES; k++) begin
      int q;
      int p;
      q = int'(gnt_queue[k*QUEUE_W+:QUEUE_W]);
      p = q / NUM_PRIOS;
      if (gnt_valid[k]) begin
        lanes_total++;
        if (p < NUM_PORTS) begin
          lanes_port[p]++;
          if (q != expected_queue[p] || gnt_discard[k] != expected_discard[p]) lanes_bad[p] = 1'b1;
        end
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) if (lanes_port[p] != expected_port[p]) lanes_bad[p] = 1'b1;
  end

  // issue
  a_three_lanes: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> issued <= NUM_LANES)
    else $error("%0d packets issued in one clock", $sampled(issued));

  a_lanes_used: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 ##1 left_waiting != '0 |-> issued == NUM_LANES)
    else $error("issuable packets of ports %b left with %0d lanes used", $sampled(left_waiting), $sampled(issued));

  a_free: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> free == free_expected)
    else $error("free ports %b, expected %b", $sampled(free), $sampled(free_expected));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_port_issue: assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> !port_bad[p])
      else $error("port %0d candidate valid %b tc %0d pkts %0d: issued %0d discard %b cancel %b",
                  p, $sampled(cand_valid[p]), $sampled(cand_tc[p*PRIO_W+:PRIO_W]),
                  $sampled(cand_pkts[p*PKTS_W+:PKTS_W]), $sampled(issued_port[p]),
                  $sampled(issue_discard[p]), $sampled(cancel[p]));

    a_port_lanes: assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> !lanes_bad[p])
      else $error("port %0d has %0d grants on the lanes against %0d issued of queue %0d", p,
                  $sampled(lanes_port[p]),
                  $sampled(expected_port[p]), $sampled(expected_queue[p]));
  end

  a_lane_count: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> lanes_total == expected_total)
    else $error("%0d grants on the lanes against %0d issued", $sampled(lanes_total), $sampled(expected_total));
endmodule
