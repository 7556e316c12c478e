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

  localparam RET_W = LEN_W + 2;
  localparam CON_W = LEN_W;
  localparam SUM_W = CRD_W + 3;
  localparam [SUM_W-1:0] SUM_ONE = {{(SUM_W - 1) {1'b0}}, 1'b1};

  localparam [31:0] PRIOS_WORD = NUM_PRIOS;
  localparam [QUEUE_W-1:0] PRIOS_QUEUE = PRIOS_WORD[QUEUE_W-1:0];

  // a + b + carry_in with the carries from a parallel prefix, because synthesis builds a
  // plain add as a ripple chain
  function [SUM_W-1:0] add;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    input carry_in;
    reg [SUM_W-1:0] half;
    reg [SUM_W-1:0] carry_out;
    reg [SUM_W-1:0] passes;
    integer span;
    integer index;
    begin
      half = a ^ b;
      carry_out = a & b;
      passes = half;
      carry_out[0] = carry_out[0] | (half[0] & carry_in);
      for (span = 1; span < SUM_W; span = span * 2) begin
        for (index = SUM_W - 1; index >= span; index = index - 1) begin
          carry_out[index] = carry_out[index] | (passes[index] & carry_out[index-span]);
          passes[index] = passes[index] & passes[index-span];
        end
      end
      add = half ^ {carry_out[SUM_W-2:0], carry_in};
    end
  endfunction

  // three rows to two; the carry row leaves bit 0 free for the +1 of an inverted row
  function [2*SUM_W-1:0] compress;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    input [SUM_W-1:0] c;
    begin
      compress = {((a & b) | (a & c) | (b & c)) << 1, a ^ b ^ c};
    end
  endfunction

  // eight rows to two in four levels
  function [2*SUM_W-1:0] compress_eight;
    input [8*SUM_W-1:0] rows;
    reg [2*SUM_W-1:0] first;
    reg [2*SUM_W-1:0] second;
    reg [2*SUM_W-1:0] third;
    reg [2*SUM_W-1:0] fourth;
    reg [2*SUM_W-1:0] fifth;
    begin
      first = compress(rows[0+:SUM_W], rows[SUM_W+:SUM_W], rows[2*SUM_W+:SUM_W]);
      second = compress(rows[3*SUM_W+:SUM_W], rows[4*SUM_W+:SUM_W], rows[5*SUM_W+:SUM_W]);
      third = compress(first[0+:SUM_W], first[SUM_W+:SUM_W], second[0+:SUM_W]);
      fourth = compress(second[SUM_W+:SUM_W], rows[6*SUM_W+:SUM_W], rows[7*SUM_W+:SUM_W]);
      fifth = compress(third[0+:SUM_W], third[SUM_W+:SUM_W], fourth[0+:SUM_W]);
      compress_eight = compress(fifth[0+:SUM_W], fifth[SUM_W+:SUM_W], fourth[SUM_W+:SUM_W]);
    end
  endfunction

  function [SUM_W-1:0] widen;
    input [CRD_W-1:0] value;
    begin
      widen = {{(SUM_W - CRD_W) {1'b0}}, value};
    end
  endfunction

  genvar lane;
  genvar queue;
  genvar port;

  // G0: credit returns, summed per queue and applied in the next clock
  wire [NUM_LANES-1:0] egr_ret_take_g0;
  wire [NUM_LANES*QUEUE_W-1:0] egr_ret_queue_g0;

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_ret_lane
      assign egr_ret_take_g0[lane] = ready && crd_ret_valid[lane];
      assign egr_ret_queue_g0[lane*QUEUE_W+:QUEUE_W] =
          {{PRIO_W{1'b0}}, crd_ret_port[lane*PORT_W+:PORT_W]} * PRIOS_QUEUE +
          {{PORT_W{1'b0}}, crd_ret_tc[lane*PRIO_W+:PRIO_W]};
    end
  endgenerate

  // G1: consumption lanes
  wire [NUM_LANES-1:0] egr_con_good_g1;
  wire [NUM_LANES*QUEUE_W-1:0] egr_con_queue_g1;

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_con_lane
      wire [LEN_W-1:0] len = rel_req_cells[lane*LEN_W+:LEN_W];

      assign egr_con_good_g1[lane] = ready && rel_req_valid[lane] && !rel_req_discard[lane] &&
          len != {LEN_W{1'b0}} && len <= MAX_CELLS;
      assign egr_con_queue_g1[lane*QUEUE_W+:QUEUE_W] =
          {{PRIO_W{1'b0}}, rel_req_eg_port[lane*PORT_W+:PORT_W]} * PRIOS_QUEUE +
          {{PORT_W{1'b0}}, rel_req_tc[lane*PRIO_W+:PRIO_W]};
    end
  endgenerate

  // per-queue credits, each queue adding up its own lanes
  wire [NUM_QUEUES*RET_W-1:0] egr_repaid_g1;
  wire [NUM_QUEUES-1:0] egr_uflow_g1;
  wire [NUM_QUEUES*CON_W-1:0] egr_spill_g1;
  wire [NUM_QUEUES-1:0] egr_rsv_ok_g1;

  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      localparam [31:0] QUEUE_INDEX = queue;
      reg [NUM_LANES*SUM_W-1:0] ret_lanes;
      reg [NUM_LANES*CELL_W-1:0] con_lanes;
      wire [2*SUM_W-1:0] ret_rows;
      wire [SUM_W-1:0] ret_sum;
      integer j;

      always @(*) begin
        for (j = 0; j < NUM_LANES; j = j + 1) begin
          ret_lanes[j*SUM_W+:SUM_W] = {SUM_W{egr_ret_take_g0[j] &&
              egr_ret_queue_g0[j*QUEUE_W+:QUEUE_W] == QUEUE_INDEX[QUEUE_W-1:0]}} &
              {{(SUM_W - LEN_W) {1'b0}}, crd_ret_cells[j*LEN_W+:LEN_W]};
          con_lanes[j*CELL_W+:CELL_W] = {CELL_W{egr_con_good_g1[j] &&
              egr_con_queue_g1[j*QUEUE_W+:QUEUE_W] == QUEUE_INDEX[QUEUE_W-1:0]}} &
              rel_req_cells[j*LEN_W+:CELL_W];
        end
      end

      assign ret_rows = compress(ret_lanes[0+:SUM_W], ret_lanes[SUM_W+:SUM_W],
          ret_lanes[2*SUM_W+:SUM_W]);
      assign ret_sum = add(ret_rows[0+:SUM_W], ret_rows[SUM_W+:SUM_W], 1'b0);

      slb_egr_queue #(
        .NUM_PORTS(NUM_PORTS),
        .NUM_PRIOS(NUM_PRIOS)
      ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .port_en(cfg_port_en[queue/NUM_PRIOS]),
        .ret_cells(ret_sum[RET_W-1:0]),
        .con_lanes(con_lanes),
        .rsv_size(cfg_crd_rsv_size),
        .rsv_thr(cfg_elig_rsv_thr),
        .shr_size(cfg_crd_shr_size[(queue/NUM_PRIOS)*CRD_W+:CRD_W]),
        .repaid(egr_repaid_g1[queue*RET_W+:RET_W]),
        .uflow(egr_uflow_g1[queue]),
        .spill(egr_spill_g1[queue*CON_W+:CON_W]),
        .rsv_ok(egr_rsv_ok_g1[queue]),
        .rsv_used(rsv_used[queue*CRD_W+:CRD_W]),
        .borrow(borrow[queue*CRD_W+:CRD_W])
      );
    end
  endgenerate

  // per-port shared credit: U_s = min(S, max(0, U_s - X) + W)
  reg [NUM_PORTS*CRD_W-1:0] egr_shr_used_g1;
  wire [NUM_PORTS-1:0] egr_shr_ok_g1;
  wire [NUM_PORTS-1:0] egr_error_g1;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire [SUM_W-1:0] shr_size = widen(cfg_crd_shr_size[port*CRD_W+:CRD_W]);
      reg [8*SUM_W-1:0] repaid_rows;
      reg [8*SUM_W-1:0] spill_rows;
      wire [2*SUM_W-1:0] repaid_sum;
      wire [2*SUM_W-1:0] spill_sum;
      wire [2*SUM_W-1:0] left_rows;
      wire [SUM_W-1:0] left;
      wire [SUM_W-1:0] base;
      wire [SUM_W-1:0] room;
      wire [SUM_W-1:0] thr_room;
      wire [2*SUM_W-1:0] over_rows;
      wire [SUM_W-1:0] over;
      wire [2*SUM_W-1:0] thr_rows_a;
      wire [2*SUM_W-1:0] thr_rows;
      wire [SUM_W-1:0] thr_over;
      wire [2*SUM_W-1:0] shr_rows;
      wire [SUM_W-1:0] shr_sum;
      integer i;

      // eight rows, the queues of the port and zeros
      always @(*) begin
        repaid_rows = {8*SUM_W{1'b0}};
        spill_rows = {8*SUM_W{1'b0}};
        for (i = 0; i < NUM_PRIOS; i = i + 1) begin
          repaid_rows[i*SUM_W+:SUM_W] =
              {{(SUM_W - RET_W) {1'b0}}, egr_repaid_g1[(port*NUM_PRIOS+i)*RET_W+:RET_W]};
          spill_rows[i*SUM_W+:SUM_W] =
              {{(SUM_W - CON_W) {1'b0}}, egr_spill_g1[(port*NUM_PRIOS+i)*CON_W+:CON_W]};
        end
      end

      assign repaid_sum = compress_eight(repaid_rows);
      assign spill_sum = compress_eight(spill_rows);

      // returns first, clamped at zero
      assign left_rows = compress(widen(egr_shr_used_g1[port*CRD_W+:CRD_W]),
          ~repaid_sum[0+:SUM_W], ~repaid_sum[SUM_W+:SUM_W]);
      assign left = add(left_rows[0+:SUM_W], left_rows[SUM_W+:SUM_W] | SUM_ONE, 1'b1);
      assign base = left[SUM_W-1] ? {SUM_W{1'b0}} : left;

      // S - base and S - ShrThreshold - base as single rows, so that the borrows, which
      // arrive last, meet one compression before the carries
      assign room = add(shr_size, ~base, 1'b1);
      assign thr_rows_a = compress(shr_size, ~widen(cfg_elig_shr_thr), ~base);
      assign thr_room = add(thr_rows_a[0+:SUM_W], thr_rows_a[SUM_W+:SUM_W] | SUM_ONE, 1'b1);

      assign over_rows = compress(room, ~spill_sum[0+:SUM_W], ~spill_sum[SUM_W+:SUM_W]);
      assign over = add(over_rows[0+:SUM_W], over_rows[SUM_W+:SUM_W] | SUM_ONE, 1'b1);
      assign thr_rows = compress(thr_room, ~spill_sum[0+:SUM_W], ~spill_sum[SUM_W+:SUM_W]);
      assign thr_over = add(thr_rows[0+:SUM_W], thr_rows[SUM_W+:SUM_W] | SUM_ONE, 1'b1);

      assign shr_rows = compress(base, spill_sum[0+:SUM_W], spill_sum[SUM_W+:SUM_W]);
      assign shr_sum = add(shr_rows[0+:SUM_W], shr_rows[SUM_W+:SUM_W], 1'b0);

      assign egr_shr_ok_g1[port] = cfg_elig_shr_thr == {CRD_W{1'b0}} || !thr_over[SUM_W-1];
      assign egr_error_g1[port] = cfg_port_en[port] &&
          (over[SUM_W-1] || (|egr_uflow_g1[port*NUM_PRIOS+:NUM_PRIOS]));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          egr_shr_used_g1[port*CRD_W+:CRD_W] <= {CRD_W{1'b0}};
        end else if (!cfg_port_en[port]) begin
          egr_shr_used_g1[port*CRD_W+:CRD_W] <= {CRD_W{1'b0}};
        end else begin
          egr_shr_used_g1[port*CRD_W+:CRD_W] <= over[SUM_W-1] ?
              cfg_crd_shr_size[port*CRD_W+:CRD_W] : shr_sum[CRD_W-1:0];
        end
      end
    end
  endgenerate

  // watchdog
  wire [NUM_QUEUES-1:0] egr_queued_g1;
  wire [NUM_QUEUES-1:0] egr_recover_g1;

  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queued
      assign egr_queued_g1[queue] = cnt_q_depth[queue*CNT_W+:CNT_W] != {CNT_W{1'b0}};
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
    .queued(egr_queued_g1),
    .cfg_port_en(cfg_port_en),
    .cfg_wd_en(cfg_wd_en),
    .cfg_wd_tick(cfg_wd_tick),
    .cfg_wd_limit(cfg_wd_limit),
    .cfg_wd_restore(cfg_wd_restore),
    .recover(egr_recover_g1),
    .evt_storm(evt_storm)
  );

  // G2: eligibility, flush and credit error
  reg [NUM_QUEUES-1:0] egr_eligible_g2;
  reg [NUM_QUEUES-1:0] egr_flush_g2;
  reg egr_crd_err_g2;
  wire [NUM_QUEUES-1:0] egr_eligible_g1;
  wire [NUM_QUEUES-1:0] egr_flush_g1;

  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_out
      wire port_en = cfg_port_en[queue/NUM_PRIOS];
      wire released = !rx_paused[queue] || egr_recover_g1[queue];

      assign egr_eligible_g1[queue] = ready && port_en && released &&
          (egr_rsv_ok_g1[queue] || egr_shr_ok_g1[queue/NUM_PRIOS]);
      assign egr_flush_g1[queue] = ready && egr_queued_g1[queue] &&
          (!port_en || (egr_recover_g1[queue] && cfg_wd_drop));
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_eligible_g2 <= {NUM_QUEUES{1'b0}};
      egr_flush_g2 <= {NUM_QUEUES{1'b0}};
      egr_crd_err_g2 <= 1'b0;
    end else begin
      egr_eligible_g2 <= egr_eligible_g1;
      egr_flush_g2 <= egr_flush_g1;
      egr_crd_err_g2 <= |egr_error_g1;
    end
  end

  assign eligible = egr_eligible_g2;
  assign flush = egr_flush_g2;
  assign evt_crd_err = egr_crd_err_g2;
  assign shr_used = egr_shr_used_g1;
  assign recover = egr_recover_g1;

endmodule
