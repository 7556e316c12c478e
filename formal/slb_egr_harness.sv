module slb_egr_harness (
  clk,
  rst_n,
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
  cfg_wd_tick,
  cfg_wd_limit,
  cfg_wd_restore
);
  parameter NUM_PORTS = 2;
  parameter NUM_PRIOS = 2;
  `include "slb_defs.vh"

  input logic clk;
  input logic rst_n;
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
  input logic [WD_W-1:0] cfg_wd_tick;
  input logic [WD_W-1:0] cfg_wd_limit;
  input logic [WD_W-1:0] cfg_wd_restore;

  localparam int SUM_W = CRD_W + 4;

  logic [NUM_QUEUES-1:0] eligible;
  logic [NUM_QUEUES-1:0] flush;
  logic evt_crd_err;
  logic [NUM_QUEUES-1:0] evt_storm;
  logic [NUM_QUEUES*CRD_W-1:0] rsv_used;
  logic [NUM_QUEUES*CRD_W-1:0] borrow;
  logic [NUM_PORTS*CRD_W-1:0] shr_used;
  logic [NUM_QUEUES-1:0] recover;

  slb_egr #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_egr (
    .clk(clk),
    .rst_n(rst_n),
    .ready(ready),
    .rel_req_valid(rel_req_valid),
    .rel_req_eg_port(rel_req_eg_port),
    .rel_req_tc(rel_req_tc),
    .rel_req_cells(rel_req_cells),
    .rel_req_discard(rel_req_discard),
    .crd_ret_valid(crd_ret_valid),
    .crd_ret_port(crd_ret_port),
    .crd_ret_tc(crd_ret_tc),
    .crd_ret_cells(crd_ret_cells),
    .rx_paused(rx_paused),
    .cnt_q_depth(cnt_q_depth),
    .cfg_port_en(cfg_port_en),
    .cfg_crd_rsv_size(cfg_crd_rsv_size),
    .cfg_crd_shr_size(cfg_crd_shr_size),
    .cfg_elig_rsv_thr(cfg_elig_rsv_thr),
    .cfg_elig_shr_thr(cfg_elig_shr_thr),
    .cfg_wd_en(cfg_wd_en),
    .cfg_wd_drop(cfg_wd_drop),
    .cfg_wd_tick(cfg_wd_tick),
    .cfg_wd_limit(cfg_wd_limit),
    .cfg_wd_restore(cfg_wd_restore),
    .eligible(eligible),
    .flush(flush),
    .evt_crd_err(evt_crd_err),
    .evt_storm(evt_storm),
    .rsv_used(rsv_used),
    .borrow(borrow),
    .shr_used(shr_used),
    .recover(recover)
  );

  // reset in the first clock only
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  a_reset_first: assume property (@(posedge clk) started != !rst_n);

  // the reset synchronizer raises ready once and holds it until the next reset
  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= ready;
  end

  a_ready_holds: assume property (@(posedge clk) !ready_q || ready);

  // The specification lets firmware change R only while every port is
  // disabled and S only while its port is disabled.
  logic [NUM_PORTS-1:0] port_en_q;
  logic [CRD_W-1:0] rsv_size_q;
  logic [NUM_PORTS*CRD_W-1:0] shr_size_q;
  logic [NUM_PORTS-1:0] size_ok;

  always_ff @(posedge clk) begin
    port_en_q <= cfg_port_en;
    rsv_size_q <= cfg_crd_rsv_size;
    shr_size_q <= cfg_crd_shr_size;
  end

  always_comb
    for (int p = 0; p < NUM_PORTS; p++)
      size_ok[p] = !started || !port_en_q[p] ||
                   (cfg_crd_rsv_size == rsv_size_q &&
                    cfg_crd_shr_size[p*CRD_W+:CRD_W] == shr_size_q[p*CRD_W+:CRD_W]);

  a_size_stable: assume property (@(posedge clk) size_ok == '1);

  // A credit error of any port stops the sum check until the port is next
  // disabled, because an overrun or a return underflow clamps the port's
  // shared use and each borrow on their own.
  logic [NUM_PORTS-1:0] errored;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) errored <= '0;
    else errored <= cfg_port_en & (errored | {NUM_PORTS{evt_crd_err}});
  end

  logic [NUM_PORTS-1:0] sum_ok;
  logic [NUM_PORTS-1:0] shr_ok;
  logic [NUM_QUEUES-1:0] queue_ok;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [SUM_W-1:0] borrow_sum;
      logic [CRD_W-1:0] shr_size;
      borrow_sum = '0;
      for (int i = 0; i < NUM_PRIOS; i++)
        borrow_sum += SUM_W'(borrow[(p*NUM_PRIOS+i)*CRD_W+:CRD_W]);
      shr_size = cfg_crd_shr_size[p*CRD_W+:CRD_W];
      sum_ok[p] = errored[p] || evt_crd_err || borrow_sum == SUM_W'(shr_used[p*CRD_W+:CRD_W]);
      shr_ok[p] = shr_used[p*CRD_W+:CRD_W] <= shr_size;
      for (int i = 0; i < NUM_PRIOS; i++)
        queue_ok[p*NUM_PRIOS+i] = borrow[(p*NUM_PRIOS+i)*CRD_W+:CRD_W] <= shr_size &&
            rsv_used[(p*NUM_PRIOS+i)*CRD_W+:CRD_W] <= cfg_crd_rsv_size;
    end
  end

  a_borrow_sum: assert property (@(posedge clk) !rst_n || sum_ok == '1);

  a_shr_credit: assert property (@(posedge clk) !rst_n || shr_ok == '1);

  a_queue_credit: assert property (@(posedge clk) !rst_n || queue_ok == '1);

`ifdef COVER
  // queue 1 borrows shared credit and repays it to zero with no credit error
  logic borrowed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) borrowed <= 1'b0;
    else if (borrow[CRD_W+:CRD_W] != '0) borrowed <= 1'b1;
  end

  c_repaid: cover property (@(posedge clk)
    borrowed && borrow[CRD_W+:CRD_W] == '0 && cfg_port_en[0] && errored == '0 && !evt_crd_err);
`endif
endmodule
