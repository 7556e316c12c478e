module slb_egr_checker (
  clk,
  rst_n,
  rst_sync_n,
  ready,
  rel_req_valid,
  rel_req_eg_port,
  rel_req_tc,
  rel_req_cells,
  rel_req_discard,
  crd_ret_valid,
  crd_ret_port,
  crd_ret_tc,
  crd_ret_cells,
  rx_paused,
  cnt_q_depth,
  cfg_port_en,
  cfg_crd_rsv_size,
  cfg_crd_shr_size,
  cfg_elig_rsv_thr,
  cfg_elig_shr_thr,
  cfg_wd_en,
  cfg_wd_drop,
  eligible,
  flush,
  evt_crd_err,
  evt_storm,
  rsv_used,
  borrow,
  shr_used,
  recover
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic rst_sync_n;
  input logic ready;
  input logic [NUM_LANES-1:0] rel_req_valid;
  input logic [NUM_LANES*PORT_W-1:0] rel_req_eg_port;
  input logic [NUM_LANES*PRIO_W-1:0] rel_req_tc;
  input logic [NUM_LANES*LEN_W-1:0] rel_req_cells;
  input logic [NUM_LANES-1:0] rel_req_discard;
  input logic [NUM_LANES-1:0] crd_ret_valid;
  input logic [NUM_LANES*PORT_W-1:0] crd_ret_port;
  input logic [NUM_LANES*PRIO_W-1:0] crd_ret_tc;
  input logic [NUM_LANES*LEN_W-1:0] crd_ret_cells;
  input logic [NUM_QUEUES-1:0] rx_paused;
  input logic [NUM_QUEUES*CNT_W-1:0] cnt_q_depth;
  input logic [NUM_PORTS-1:0] cfg_port_en;
  input logic [CRD_W-1:0] cfg_crd_rsv_size;
  input logic [NUM_PORTS*CRD_W-1:0] cfg_crd_shr_size;
  input logic [CRD_W-1:0] cfg_elig_rsv_thr;
  input logic [CRD_W-1:0] cfg_elig_shr_thr;
  input logic cfg_wd_en;
  input logic cfg_wd_drop;
  input logic [NUM_QUEUES-1:0] eligible;
  input logic [NUM_QUEUES-1:0] flush;
  input logic evt_crd_err;
  input logic [NUM_QUEUES-1:0] evt_storm;
  input logic [NUM_QUEUES*CRD_W-1:0] rsv_used;
  input logic [NUM_QUEUES*CRD_W-1:0] borrow;
  input logic [NUM_PORTS*CRD_W-1:0] shr_used;
  input logic [NUM_QUEUES-1:0] recover;

  // consumptions and returns of this clock per queue, from the ports
  int consumed[NUM_QUEUES];
  int returned[NUM_QUEUES];

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      consumed[q] = 0;
      returned[q] = 0;
    end
    for (int k = 0; k < NUM_LANES; k++) begin
      int q;
      int n;
      q = int'(rel_req_eg_port[k*PORT_W+:PORT_W]) * NUM_PRIOS + int'(rel_req_tc[k*PRIO_W+:PRIO_W]);
      n = int'(rel_req_cells[k*LEN_W+:LEN_W]);
      if (ready && rel_req_valid[k] && !rel_req_discard[k] && n >= 1 && n <= MAX_CELLS &&
          q < NUM_QUEUES)
        consumed[q] += n;
      q = int'(crd_ret_port[k*PORT_W+:PORT_W]) * NUM_PRIOS + int'(crd_ret_tc[k*PRIO_W+:PRIO_W]);
      if (ready && crd_ret_valid[k] && q < NUM_QUEUES) returned[q] += int'(crd_ret_cells[k*LEN_W+:LEN_W]);
    end
  end

  // cells held per queue, consumed less returned since the port was last disabled; a
  // consumption is applied in the clock after it is presented and a return two clocks after
  int held[NUM_QUEUES];
  int consumed_due[NUM_QUEUES];
  int returned_next[NUM_QUEUES];
  int returned_due[NUM_QUEUES];
  logic [NUM_PORTS-1:0] errored;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        held[q] <= 0;
        consumed_due[q] <= 0;
        returned_next[q] <= 0;
        returned_due[q] <= 0;
      end
      errored <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        held[q] <= cfg_port_en[q/NUM_PRIOS] ? held[q] + consumed_due[q] - returned_due[q] : 0;
        consumed_due[q] <= consumed[q];
        returned_next[q] <= returned[q];
        returned_due[q] <= returned_next[q];
      end
      for (int p = 0; p < NUM_PORTS; p++) errored[p] <= cfg_port_en[p] && (errored[p] || evt_crd_err);
    end
  end

  // a credit error of any port stops the accounting checks until a port is next disabled
  wire [NUM_PORTS-1:0] counted = ~errored & {NUM_PORTS{!evt_crd_err}};

  // $past only takes signals of the module, because Verilator 5.052 takes $past of a net
  // declared in a generate scope from the first instance of that scope
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    wire [CRD_W-1:0] shr_now = shr_used[p*CRD_W+:CRD_W];
    int borrow_sum;

    always_comb begin
      borrow_sum = 0;
      for (int i = 0; i < NUM_PRIOS; i++) borrow_sum += int'(borrow[(p*NUM_PRIOS+i)*CRD_W+:CRD_W]);
    end

    a_shr_bound: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
      1'b1 |=> shr_now <= $past(cfg_crd_shr_size[p*CRD_W+:CRD_W]))
      else $error("port %0d shared use %0d above the shared credit %0d", p, shr_now,
                  $past(cfg_crd_shr_size[p*CRD_W+:CRD_W]));

    a_shr_disabled: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
      !cfg_port_en[p] |=> shr_now == '0)
      else $error("port %0d shared use %0d after a clock disabled", p, shr_now);

    // where no overrun or underflow happened, the port's shared use is the sum of its borrows
    a_borrow_sum: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
      counted[p] |-> int'(shr_now) == borrow_sum)
      else $error("port %0d shared use %0d against a borrow sum of %0d", p, shr_now, borrow_sum);

    for (genvar i = 0; i < NUM_PRIOS; i++) begin : g_prio
      localparam int Q = p * NUM_PRIOS + i;
      wire [CRD_W-1:0] rsv_now = rsv_used[Q*CRD_W+:CRD_W];
      wire [CRD_W-1:0] borrow_now = borrow[Q*CRD_W+:CRD_W];

      // U_r stays within R, or does not grow once R was lowered under it
      a_rsv_bound: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
        1'b1 |=> rsv_now <= $past(cfg_crd_rsv_size) || rsv_now <= $past(rsv_used[Q*CRD_W+:CRD_W]))
        else $error("queue %0d reserved use %0d grew past the reserved credit %0d", Q, rsv_now,
                    $past(cfg_crd_rsv_size));

      a_borrow_bound: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
        1'b1 |=> borrow_now <= $past(cfg_crd_shr_size[p*CRD_W+:CRD_W]))
        else $error("queue %0d borrow %0d above the shared credit %0d", Q, borrow_now,
                    $past(cfg_crd_shr_size[p*CRD_W+:CRD_W]));

      a_credit_disabled: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
        !cfg_port_en[p] |=> rsv_now == '0 && borrow_now == '0)
        else $error("queue %0d holds credit after a clock with its port disabled", Q);

      // without errors, reserved use and borrow add up to the cells consumed and not returned
      a_credit_held: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
        counted[p] |-> int'(rsv_now) + int'(borrow_now) == held[Q])
        else $error("queue %0d reserved %0d and borrow %0d against %0d cells held", Q, rsv_now,
                    borrow_now, held[Q]);

      // eligibility from the state of the clock before and the credits after its update
      a_eligible: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
        1'b1 |=> eligible[Q] == ($past(ready && cfg_port_en[p] && (!rx_paused[Q] || recover[Q])) &&
                                 ($past(int'(cfg_crd_rsv_size)) - int'(rsv_now) >=
                                  $past(int'(cfg_elig_rsv_thr)) ||
                                  $past(int'(cfg_crd_shr_size[p*CRD_W+:CRD_W])) -
                                  int'(shr_used[p*CRD_W+:CRD_W]) >=
                                  $past(int'(cfg_elig_shr_thr)))))
        else $error("queue %0d eligible %0d against the rule", Q, eligible[Q]);

      a_eligible_ready: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
        eligible[Q] |-> ready && $past(ready))
        else $error("queue %0d eligible in a clock without ready before it", Q);

      a_flush: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
        1'b1 |=> flush[Q] == $past(ready && cnt_q_depth[Q*CNT_W+:CNT_W] != '0 &&
                                   (!cfg_port_en[p] || (recover[Q] && cfg_wd_drop))))
        else $error("queue %0d flush %0d against the rule", Q, flush[Q]);

      a_flush_queued: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
        flush[Q] |-> $past(cnt_q_depth[Q*CNT_W+:CNT_W] != '0))
        else $error("queue %0d flushed with an empty queue", Q);

      a_storm_stalled: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
        evt_storm[Q] |-> $past(cfg_port_en[p] && cfg_wd_en && rx_paused[Q] &&
                               cnt_q_depth[Q*CNT_W+:CNT_W] != '0 && !recover[Q]))
        else $error("queue %0d storm without a stalled queue", Q);

      a_recover_start: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
        1'b1 ##1 $rose(recover[Q]) |-> evt_storm[Q])
        else $error("queue %0d recovery started without a storm", Q);

      a_recover_armed: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
        !(cfg_port_en[p] && cfg_wd_en) |=> !recover[Q])
        else $error("queue %0d recovering after the watchdog or port was disabled", Q);
    end
  end

  // the first edge samples the unit before its reset has acted
  a_ready_low: assert property (@(posedge clk)
    1'b1 ##1 (!ready || !$past(ready)) |-> eligible == '0 && flush == '0)
    else $error("eligible or flush set while ready is low or in the first clock with ready");
endmodule
