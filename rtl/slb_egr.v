module slb_egr (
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
  cfg_wd_restore,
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

  input wire clk;
  input wire rst_n;
  input wire ready;

  // release lanes, as presented at the ports
  input wire [NUM_LANES-1:0] rel_req_valid;
  input wire [NUM_LANES*PORT_W-1:0] rel_req_eg_port;
  input wire [NUM_LANES*PRIO_W-1:0] rel_req_tc;
  input wire [NUM_LANES*LEN_W-1:0] rel_req_cells;
  input wire [NUM_LANES-1:0] rel_req_discard;

  // credit returns, as presented at the ports
  input wire [NUM_LANES-1:0] crd_ret_valid;
  input wire [NUM_LANES*PORT_W-1:0] crd_ret_port;
  input wire [NUM_LANES*PRIO_W-1:0] crd_ret_tc;
  input wire [NUM_LANES*LEN_W-1:0] crd_ret_cells;

  // pause and queue state
  input wire [NUM_QUEUES-1:0] rx_paused;
  input wire [NUM_QUEUES*CNT_W-1:0] cnt_q_depth;

  // settings
  input wire [NUM_PORTS-1:0] cfg_port_en;
  input wire [CRD_W-1:0] cfg_crd_rsv_size;
  input wire [NUM_PORTS*CRD_W-1:0] cfg_crd_shr_size;
  input wire [CRD_W-1:0] cfg_elig_rsv_thr;
  input wire [CRD_W-1:0] cfg_elig_shr_thr;
  input wire cfg_wd_en;
  input wire cfg_wd_drop;
  input wire [WD_W-1:0] cfg_wd_tick;
  input wire [WD_W-1:0] cfg_wd_limit;
  input wire [WD_W-1:0] cfg_wd_restore;

  // egress scheduler
  output wire [NUM_QUEUES-1:0] eligible;
  output wire [NUM_QUEUES-1:0] flush;

  // events and status
  output wire evt_crd_err;
  output wire [NUM_QUEUES-1:0] evt_storm;
  output wire [NUM_QUEUES*CRD_W-1:0] rsv_used;
  output wire [NUM_QUEUES*CRD_W-1:0] borrow;
  output wire [NUM_PORTS*CRD_W-1:0] shr_used;
  output wire [NUM_QUEUES-1:0] recover;

  // body not written yet
  assign eligible = {NUM_QUEUES{1'b0}};
  assign flush = {NUM_QUEUES{1'b0}};
  assign evt_crd_err = 1'b0;
  assign evt_storm = {NUM_QUEUES{1'b0}};
  assign rsv_used = {NUM_QUEUES*CRD_W{1'b0}};
  assign borrow = {NUM_QUEUES*CRD_W{1'b0}};
  assign shr_used = {NUM_PORTS*CRD_W{1'b0}};
  assign recover = {NUM_QUEUES{1'b0}};

endmodule
