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
  `include "slb_egr_sums.vh"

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

  genvar lane;
  genvar port;
  genvar prio;
  genvar queue;

  // G0: return lanes registered
  reg [NUM_LANES-1:0] egr_ret_valid_g1;
  reg [NUM_LANES*PORT_W-1:0] egr_ret_port_g1;
  reg [NUM_LANES*PRIO_W-1:0] egr_ret_tc_g1;
  reg [NUM_LANES*LEN_W-1:0] egr_ret_cells_g1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_ret_valid_g1 <= {NUM_LANES{1'b0}};
      egr_ret_port_g1 <= {NUM_LANES * PORT_W{1'b0}};
      egr_ret_tc_g1 <= {NUM_LANES * PRIO_W{1'b0}};
      egr_ret_cells_g1 <= {NUM_LANES * LEN_W{1'b0}};
    end else begin
      egr_ret_valid_g1 <= {NUM_LANES{ready}} & crd_ret_valid;
      egr_ret_port_g1 <= crd_ret_port;
      egr_ret_tc_g1 <= crd_ret_tc;
      egr_ret_cells_g1 <= crd_ret_cells;
    end
  end

  // G1: the registered returns and the consumptions at the ports, with port and traffic
  // class decoded once per lane, so that a queue only ands two of the decoded bits
  wire [NUM_LANES*NUM_PORTS-1:0] egr_ret_port_hit_g1;
  wire [NUM_LANES*NUM_PRIOS-1:0] egr_ret_prio_hit_g1;
  wire [NUM_LANES*NUM_PORTS-1:0] egr_con_port_hit_g1;
  wire [NUM_LANES*NUM_PRIOS-1:0] egr_con_prio_hit_g1;

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      wire [LEN_W-1:0] len = rel_req_cells[lane*LEN_W+:LEN_W];
      wire consumed = ready && rel_req_valid[lane] && !rel_req_discard[lane] &&
          len != {LEN_W{1'b0}} && len <= MAX_CELLS;

      for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
        localparam [31:0] PORT_INDEX = port;

        assign egr_ret_port_hit_g1[lane*NUM_PORTS+port] = egr_ret_valid_g1[lane] &&
            egr_ret_port_g1[lane*PORT_W+:PORT_W] == PORT_INDEX[PORT_W-1:0];
        assign egr_con_port_hit_g1[lane*NUM_PORTS+port] = consumed &&
            rel_req_eg_port[lane*PORT_W+:PORT_W] == PORT_INDEX[PORT_W-1:0];
      end

      for (prio = 0; prio < NUM_PRIOS; prio = prio + 1) begin : g_prio
        localparam [31:0] PRIO_INDEX = prio;

        assign egr_ret_prio_hit_g1[lane*NUM_PRIOS+prio] =
            egr_ret_tc_g1[lane*PRIO_W+:PRIO_W] == PRIO_INDEX[PRIO_W-1:0];
        assign egr_con_prio_hit_g1[lane*NUM_PRIOS+prio] =
            rel_req_tc[lane*PRIO_W+:PRIO_W] == PRIO_INDEX[PRIO_W-1:0];
      end
    end
  endgenerate

  // per-queue lane sums and credits
  wire [NUM_QUEUES*RET_W-1:0] egr_repaid_g2;
  wire [NUM_QUEUES*CON_W-1:0] egr_wanted_g2;
  wire [NUM_QUEUES-1:0] egr_uflow_g2;
  wire [NUM_QUEUES-1:0] egr_rsv_ok_g2;

  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      localparam QUEUE_PORT = queue / NUM_PRIOS;
      localparam QUEUE_PRIO = queue % NUM_PRIOS;
      reg [NUM_LANES*LEN_W-1:0] ret_lanes;
      reg [NUM_LANES*CELL_W-1:0] con_lanes;
      integer j;

      always @(*) begin
        for (j = 0; j < NUM_LANES; j = j + 1) begin
          ret_lanes[j*LEN_W+:LEN_W] = {LEN_W{egr_ret_port_hit_g1[j*NUM_PORTS+QUEUE_PORT] &&
              egr_ret_prio_hit_g1[j*NUM_PRIOS+QUEUE_PRIO]}} & egr_ret_cells_g1[j*LEN_W+:LEN_W];
          con_lanes[j*CELL_W+:CELL_W] = {CELL_W{egr_con_port_hit_g1[j*NUM_PORTS+QUEUE_PORT] &&
              egr_con_prio_hit_g1[j*NUM_PRIOS+QUEUE_PRIO]}} & rel_req_cells[j*LEN_W+:CELL_W];
        end
      end

      slb_egr_queue #(
        .NUM_PORTS(NUM_PORTS),
        .NUM_PRIOS(NUM_PRIOS)
      ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .port_en(cfg_port_en[QUEUE_PORT]),
        .ret_lanes(ret_lanes),
        .con_lanes(con_lanes),
        .rsv_size(cfg_crd_rsv_size),
        .rsv_thr(cfg_elig_rsv_thr),
        .shr_size(cfg_crd_shr_size[QUEUE_PORT*CRD_W+:CRD_W]),
        .repaid(egr_repaid_g2[queue*RET_W+:RET_W]),
        .wanted(egr_wanted_g2[queue*CON_W+:CON_W]),
        .uflow(egr_uflow_g2[queue]),
        .rsv_ok(egr_rsv_ok_g2[queue]),
        .rsv_used(rsv_used[queue*CRD_W+:CRD_W]),
        .borrow(borrow[queue*CRD_W+:CRD_W])
      );
    end
  endgenerate

  // G2: shared credit of each port, U_s = min(S, max(0, U_s - X) + W), where X and W are
  // the cells repaid and borrowed by the queues of the port
  reg [NUM_PORTS*CRD_W-1:0] egr_shr_used_g2;
  wire [NUM_PORTS-1:0] egr_shr_ok_g2;
  wire [NUM_PORTS-1:0] egr_error_g2;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire [SUM_W-1:0] shr_size = widen(cfg_crd_shr_size[port*CRD_W+:CRD_W]);
      wire [SUM_W-1:0] shr_held = widen(egr_shr_used_g2[port*CRD_W+:CRD_W]);
      reg [SUM_W-1:0] repaid_sum;
      wire [SUM_W-1:0] shr_kept;
      wire [SUM_W-1:0] shr_free;
      reg [SUM_W-1:0] shr_sum;
      reg [SUM_W-1:0] shr_over_sum;
      reg [SUM_W-1:0] shr_left_sum;
      wire over;
      wire [CRD_W-1:0] shr_next;
      integer i;

      always @(*) begin
        repaid_sum = {SUM_W{1'b0}};
        for (i = 0; i < NUM_PRIOS; i = i + 1) begin
          repaid_sum = repaid_sum +
              {{(SUM_W - RET_W) {1'b0}}, egr_repaid_g2[(port*NUM_PRIOS+i)*RET_W+:RET_W]};
        end
      end

      assign shr_kept = shr_held > repaid_sum ? shr_held - repaid_sum : {SUM_W{1'b0}};
      assign shr_free = shr_size - shr_kept;

      // U_s + W, S - U_s - W and S - U_s - W - ShrThreshold, each one sum over the queues
      always @(*) begin
        shr_sum = shr_kept;
        shr_over_sum = shr_free;
        shr_left_sum = shr_free - widen(cfg_elig_shr_thr);
        for (i = 0; i < NUM_PRIOS; i = i + 1) begin
          shr_sum = shr_sum +
              {{(SUM_W - CON_W) {1'b0}}, egr_wanted_g2[(port*NUM_PRIOS+i)*CON_W+:CON_W]};
          shr_over_sum = shr_over_sum -
              {{(SUM_W - CON_W) {1'b0}}, egr_wanted_g2[(port*NUM_PRIOS+i)*CON_W+:CON_W]};
          shr_left_sum = shr_left_sum -
              {{(SUM_W - CON_W) {1'b0}}, egr_wanted_g2[(port*NUM_PRIOS+i)*CON_W+:CON_W]};
        end
      end

      assign over = shr_over_sum[SUM_W-1];
      assign shr_next = over ? cfg_crd_shr_size[port*CRD_W+:CRD_W] : shr_sum[CRD_W-1:0];

      // a zero threshold is always met, because U_s never passes S
      assign egr_shr_ok_g2[port] = cfg_elig_shr_thr == {CRD_W{1'b0}} || !shr_left_sum[SUM_W-1];
      assign egr_error_g2[port] = cfg_port_en[port] &&
          (over || (|egr_uflow_g2[port*NUM_PRIOS+:NUM_PRIOS]));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          egr_shr_used_g2[port*CRD_W+:CRD_W] <= {CRD_W{1'b0}};
        end else if (!cfg_port_en[port]) begin
          egr_shr_used_g2[port*CRD_W+:CRD_W] <= {CRD_W{1'b0}};
        end else begin
          egr_shr_used_g2[port*CRD_W+:CRD_W] <= shr_next;
        end
      end
    end
  endgenerate

  // watchdog
  wire [NUM_QUEUES-1:0] egr_queued_g2;
  wire [NUM_QUEUES-1:0] egr_recover_g2;

  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queued
      assign egr_queued_g2[queue] = cnt_q_depth[queue*CNT_W+:CNT_W] != {CNT_W{1'b0}};
    end
  endgenerate

  slb_egr_wd #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_wd (
    .clk(clk),
    .rst_n(rst_n),
    .ready(ready),
    .paused(rx_paused),
    .queued(egr_queued_g2),
    .cfg_port_en(cfg_port_en),
    .cfg_wd_en(cfg_wd_en),
    .cfg_wd_tick(cfg_wd_tick),
    .cfg_wd_limit(cfg_wd_limit),
    .cfg_wd_restore(cfg_wd_restore),
    .recover(egr_recover_g2),
    .evt_storm(evt_storm)
  );

  // G3: eligibility terms, flush and credit errors, with the terms and the per-port errors
  // combined behind the registers
  reg [NUM_QUEUES-1:0] egr_open_g3;
  reg [NUM_QUEUES-1:0] egr_rsv_ok_g3;
  reg [NUM_PORTS-1:0] egr_shr_ok_g3;
  reg [NUM_QUEUES-1:0] egr_flush_g3;
  reg [NUM_PORTS-1:0] egr_crd_err_g3;
  wire [NUM_QUEUES-1:0] egr_open_g2;
  wire [NUM_QUEUES-1:0] egr_flush_g2;
  wire [NUM_QUEUES-1:0] egr_eligible_g3;

  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_out
      wire port_en = cfg_port_en[queue/NUM_PRIOS];
      wire released = !rx_paused[queue] || egr_recover_g2[queue];

      assign egr_open_g2[queue] = ready && port_en && released;
      assign egr_flush_g2[queue] = ready && egr_queued_g2[queue] &&
          (!port_en || (egr_recover_g2[queue] && cfg_wd_drop));
      assign egr_eligible_g3[queue] = egr_open_g3[queue] &&
          (egr_rsv_ok_g3[queue] || egr_shr_ok_g3[queue/NUM_PRIOS]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_open_g3 <= {NUM_QUEUES{1'b0}};
      egr_rsv_ok_g3 <= {NUM_QUEUES{1'b0}};
      egr_shr_ok_g3 <= {NUM_PORTS{1'b0}};
      egr_flush_g3 <= {NUM_QUEUES{1'b0}};
      egr_crd_err_g3 <= {NUM_PORTS{1'b0}};
    end else begin
      egr_open_g3 <= egr_open_g2;
      egr_rsv_ok_g3 <= egr_rsv_ok_g2;
      egr_shr_ok_g3 <= egr_shr_ok_g2;
      egr_flush_g3 <= egr_flush_g2;
      egr_crd_err_g3 <= egr_error_g2;
    end
  end

  assign eligible = egr_eligible_g3;
  assign flush = egr_flush_g3;
  assign evt_crd_err = |egr_crd_err_g3;
  assign shr_used = egr_shr_used_g2;
  assign recover = egr_recover_g2;

endmodule
