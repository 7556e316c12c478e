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

  localparam LANE_W = CON_W + 2;

  localparam [31:0] PRIOS_WORD = NUM_PRIOS;
  localparam [QUEUE_W-1:0] PRIOS_QUEUE = PRIOS_WORD[QUEUE_W-1:0];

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

  // a - w0 - w1 - w2 as two rows on the narrow sums of one clock of lanes
  function [2*LANE_W-1:0] minus_spill;
    input [LANE_W-1:0] a;
    input [NUM_LANES*CON_W-1:0] spill;
    reg [2*LANE_W-1:0] first;
    reg [2*LANE_W-1:0] second;
    begin
      first = {((a & ~lane_row(spill, 0)) | (a & ~lane_row(spill, 1)) |
          (~lane_row(spill, 0) & ~lane_row(spill, 1))) << 1,
          a ^ ~lane_row(spill, 0) ^ ~lane_row(spill, 1)};
      first[LANE_W] = 1'b1;

      // the inverted rows take +1 each, two in free carry bits and one as the carry in of
      // the add that follows
      second = {((first[0+:LANE_W] & first[LANE_W+:LANE_W]) |
          (first[0+:LANE_W] & ~lane_row(spill, 2)) |
          (first[LANE_W+:LANE_W] & ~lane_row(spill, 2))) << 1,
          first[0+:LANE_W] ^ first[LANE_W+:LANE_W] ^ ~lane_row(spill, 2)};
      second[LANE_W] = 1'b1;
      minus_spill = second;
    end
  endfunction

  // a - w0 - w1 - w2 as two rows, with a as two wide rows
  function [2*SUM_W-1:0] minus_spill_rows;
    input [2*SUM_W-1:0] a;
    input [NUM_LANES*CON_W-1:0] spill;
    reg [2*SUM_W-1:0] lanes;
    reg [2*SUM_W-1:0] first;
    begin
      lanes = compress(~{{(SUM_W - CON_W) {1'b0}}, spill[0+:CON_W]},
          ~{{(SUM_W - CON_W) {1'b0}}, spill[CON_W+:CON_W]},
          ~{{(SUM_W - CON_W) {1'b0}}, spill[2*CON_W+:CON_W]});
      first = compress(a[0+:SUM_W], a[SUM_W+:SUM_W] | SUM_ONE, lanes[0+:SUM_W]);
      minus_spill_rows = compress(first[0+:SUM_W], first[SUM_W+:SUM_W] | SUM_ONE,
          lanes[SUM_W+:SUM_W] | SUM_ONE);
    end
  endfunction

  function [LANE_W-1:0] lane_row;
    input [NUM_LANES*CON_W-1:0] spill;
    input integer index;
    begin
      lane_row = {{(LANE_W - CON_W) {1'b0}}, spill[index*CON_W+:CON_W]};
    end
  endfunction

  // a signed room clipped to -1..255, which decides every compare with one clock of lanes
  function [LANE_W-1:0] clip;
    input [SUM_W-1:0] value;
    begin
      if (value[SUM_W-1]) begin
        clip = {LANE_W{1'b1}};
      end else if (|value[SUM_W-2:CON_W]) begin
        clip = {{(LANE_W - CON_W) {1'b0}}, {CON_W{1'b1}}};
      end else begin
        clip = {{(LANE_W - CON_W) {1'b0}}, value[CON_W-1:0]};
      end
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

  // G1: consumption lanes, with the port and traffic class decoded once per lane, so that
  // a queue only ands two of the decoded bits
  wire [NUM_LANES*NUM_PORTS-1:0] egr_con_port_g1;
  wire [NUM_LANES*NUM_PRIOS-1:0] egr_con_prio_g1;
  wire [NUM_LANES*CELL_W-1:0] egr_con_cells_g1;

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_con_lane
      wire [LEN_W-1:0] len = rel_req_cells[lane*LEN_W+:LEN_W];
      wire good = ready && rel_req_valid[lane] && !rel_req_discard[lane] &&
          len != {LEN_W{1'b0}} && len <= MAX_CELLS;

      for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
        localparam [31:0] PORT_INDEX = port;

        assign egr_con_port_g1[lane*NUM_PORTS+port] = good &&
            rel_req_eg_port[lane*PORT_W+:PORT_W] == PORT_INDEX[PORT_W-1:0];
      end

      for (queue = 0; queue < NUM_PRIOS; queue = queue + 1) begin : g_prio
        localparam [31:0] PRIO_INDEX = queue;

        assign egr_con_prio_g1[lane*NUM_PRIOS+queue] =
            rel_req_tc[lane*PRIO_W+:PRIO_W] == PRIO_INDEX[PRIO_W-1:0];
      end

      assign egr_con_cells_g1[lane*CELL_W+:CELL_W] = len[CELL_W-1:0];
    end
  endgenerate

  // per-queue credits, each queue adding up its own lanes
  wire [NUM_QUEUES*RET_W-1:0] egr_repaid_g1;
  wire [NUM_QUEUES-1:0] egr_uflow_g1;
  wire [NUM_QUEUES*NUM_LANES*CON_W-1:0] egr_spill_g1;
  wire [NUM_QUEUES-1:0] egr_rsv_ok_g1;

  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      localparam [31:0] QUEUE_INDEX = queue;
      localparam [31:0] QUEUE_PORT = queue / NUM_PRIOS;
      localparam [31:0] QUEUE_PRIO = queue % NUM_PRIOS;
      reg [NUM_LANES*SUM_W-1:0] ret_lanes;
      reg [NUM_LANES-1:0] con_hit;
      reg [NUM_LANES*CELL_W-1:0] con_lanes;
      wire [2*SUM_W-1:0] ret_rows;
      wire [SUM_W-1:0] ret_sum;
      integer j;

      always @(*) begin
        for (j = 0; j < NUM_LANES; j = j + 1) begin
          ret_lanes[j*SUM_W+:SUM_W] = {SUM_W{egr_ret_take_g0[j] &&
              egr_ret_queue_g0[j*QUEUE_W+:QUEUE_W] == QUEUE_INDEX[QUEUE_W-1:0]}} &
              {{(SUM_W - LEN_W) {1'b0}}, crd_ret_cells[j*LEN_W+:LEN_W]};
          con_hit[j] = egr_con_port_g1[j*NUM_PORTS+QUEUE_PORT] &&
              egr_con_prio_g1[j*NUM_PRIOS+QUEUE_PRIO];
          con_lanes[j*CELL_W+:CELL_W] = {CELL_W{con_hit[j]}} & egr_con_cells_g1[j*CELL_W+:CELL_W];
        end
      end

      assign ret_rows = compress(ret_lanes[0+:SUM_W], ret_lanes[SUM_W+:SUM_W],
          ret_lanes[2*SUM_W+:SUM_W]);

      slb_prefix_add #(
        .WIDTH(SUM_W)
      ) u_ret_sum (
        .a(ret_rows[0+:SUM_W]),
        .b(ret_rows[SUM_W+:SUM_W]),
        .carry_in(1'b0),
        .sum(ret_sum)
      );

      slb_egr_queue #(
        .NUM_PORTS(NUM_PORTS),
        .NUM_PRIOS(NUM_PRIOS)
      ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .port_en(cfg_port_en[queue/NUM_PRIOS]),
        .ret_cells(ret_sum[RET_W-1:0]),
        .con_hit(con_hit),
        .con_lanes(con_lanes),
        .rsv_size(cfg_crd_rsv_size),
        .rsv_thr(cfg_elig_rsv_thr),
        .shr_size(cfg_crd_shr_size[(queue/NUM_PRIOS)*CRD_W+:CRD_W]),
        .repaid(egr_repaid_g1[queue*RET_W+:RET_W]),
        .uflow(egr_uflow_g1[queue]),
        .spill_rows(egr_spill_g1[queue*NUM_LANES*CON_W+:NUM_LANES*CON_W]),
        .rsv_ok(egr_rsv_ok_g1[queue]),
        .rsv_used(rsv_used[queue*CRD_W+:CRD_W]),
        .borrow(borrow[queue*CRD_W+:CRD_W])
      );
    end
  endgenerate

  // per-port shared credit: U_s = min(S, max(0, U_s - X) + W). U_s is kept as its base,
  // the three lane rows of W, the overrun flag and S, and is formed at the start of the
  // next clock, so that the lanes meet no full-width carry chain and drive no register
  // select in the clock they arrive.
  reg [NUM_PORTS*CRD_W-1:0] egr_shr_base_g1;
  reg [NUM_PORTS*NUM_LANES*CON_W-1:0] egr_shr_spill_g1;
  reg [NUM_PORTS-1:0] egr_shr_over_g1;
  reg [NUM_PORTS*CRD_W-1:0] egr_shr_size_g1;
  wire [NUM_PORTS*CRD_W-1:0] egr_shr_used_g1;
  wire [NUM_PORTS-1:0] egr_shr_ok_g1;
  wire [NUM_PORTS-1:0] egr_error_g1;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire [SUM_W-1:0] shr_size = widen(cfg_crd_shr_size[port*CRD_W+:CRD_W]);
      wire [NUM_LANES*CON_W-1:0] kept_lanes;
      wire [2*SUM_W-1:0] used_rows_a;
      wire [2*SUM_W-1:0] used_rows_b;
      wire [SUM_W-1:0] used_sum;
      wire [SUM_W-1:0] shr_thr = widen(cfg_elig_shr_thr);
      reg [8*SUM_W-1:0] repaid_rows;
      reg [NUM_LANES*CON_W-1:0] spill_lanes;
      wire [2*SUM_W-1:0] repaid_sum;
      integer i;

      // U_s of this clock
      assign kept_lanes = egr_shr_spill_g1[port*NUM_LANES*CON_W+:NUM_LANES*CON_W];
      assign used_rows_a = compress(widen(egr_shr_base_g1[port*CRD_W+:CRD_W]),
          {{(SUM_W - CON_W) {1'b0}}, kept_lanes[0+:CON_W]},
          {{(SUM_W - CON_W) {1'b0}}, kept_lanes[CON_W+:CON_W]});
      assign used_rows_b = compress(used_rows_a[0+:SUM_W], used_rows_a[SUM_W+:SUM_W],
          {{(SUM_W - CON_W) {1'b0}}, kept_lanes[2*CON_W+:CON_W]});

      slb_prefix_add #(
        .WIDTH(SUM_W)
      ) u_used_sum (
        .a(used_rows_b[0+:SUM_W]),
        .b(used_rows_b[SUM_W+:SUM_W]),
        .carry_in(1'b0),
        .sum(used_sum)
      );

      assign egr_shr_used_g1[port*CRD_W+:CRD_W] = egr_shr_over_g1[port] ?
          egr_shr_size_g1[port*CRD_W+:CRD_W] : used_sum[CRD_W-1:0];

      // eight rows of X, the queues of the port and zeros
      always @(*) begin
        repaid_rows = {8*SUM_W{1'b0}};
        for (i = 0; i < NUM_PRIOS; i = i + 1) begin
          repaid_rows[i*SUM_W+:SUM_W] =
              {{(SUM_W - RET_W) {1'b0}}, egr_repaid_g1[(port*NUM_PRIOS+i)*RET_W+:RET_W]};
        end
      end

      assign repaid_sum = compress_eight(repaid_rows);

      // three rows of W, one per lane, since a lane borrows on one queue at most
      always @(*) begin
        spill_lanes = {NUM_LANES*CON_W{1'b0}};
        for (i = 0; i < NUM_PRIOS; i = i + 1) begin
          spill_lanes = spill_lanes |
              egr_spill_g1[(port*NUM_PRIOS+i)*NUM_LANES*CON_W+:NUM_LANES*CON_W];
        end
      end

      // base = max(0, U_s - X)
      wire [2*SUM_W-1:0] left_rows;
      wire [SUM_W-1:0] left_sum;
      wire [CRD_W-1:0] base;

      assign left_rows = compress(widen(egr_shr_used_g1[port*CRD_W+:CRD_W]),
          ~repaid_sum[0+:SUM_W], ~repaid_sum[SUM_W+:SUM_W]);

      slb_prefix_add #(
        .WIDTH(SUM_W)
      ) u_left_sum (
        .a(left_rows[0+:SUM_W]),
        .b(left_rows[SUM_W+:SUM_W] | SUM_ONE),
        .carry_in(1'b1),
        .sum(left_sum)
      );

      assign base = left_sum[SUM_W-1] ? {CRD_W{1'b0}} : left_sum[CRD_W-1:0];

      // S - base - W < 0 is tested as S - W < 0 or S - U_s + X - W < 0, and the same less
      // ShrThreshold, so that neither waits for the carry chain of U_s - X. S - U_s and
      // S - ShrThreshold - U_s are formed early, X stays in two rows.
      wire [SUM_W-1:0] size_less_thr;
      wire [SUM_W-1:0] free;
      wire [2*SUM_W-1:0] free_thr_rows;
      wire [SUM_W-1:0] free_thr;
      wire [2*SUM_W-1:0] free_x_rows;
      wire [2*SUM_W-1:0] free_thr_x_rows;

      slb_prefix_add #(
        .WIDTH(SUM_W)
      ) u_size_less_thr (
        .a(shr_size),
        .b(~shr_thr),
        .carry_in(1'b1),
        .sum(size_less_thr)
      );

      slb_prefix_add #(
        .WIDTH(SUM_W)
      ) u_free (
        .a(shr_size),
        .b(~widen(egr_shr_used_g1[port*CRD_W+:CRD_W])),
        .carry_in(1'b1),
        .sum(free)
      );

      assign free_thr_rows = compress(shr_size, ~shr_thr,
          ~widen(egr_shr_used_g1[port*CRD_W+:CRD_W]));

      slb_prefix_add #(
        .WIDTH(SUM_W)
      ) u_free_thr (
        .a(free_thr_rows[0+:SUM_W]),
        .b(free_thr_rows[SUM_W+:SUM_W] | SUM_ONE),
        .carry_in(1'b1),
        .sum(free_thr)
      );

      assign free_x_rows = compress(free, repaid_sum[0+:SUM_W], repaid_sum[SUM_W+:SUM_W]);
      assign free_thr_x_rows = compress(free_thr, repaid_sum[0+:SUM_W], repaid_sum[SUM_W+:SUM_W]);

      // each test is the sign of a - w0 - w1 - w2, on a clipped room and on the full rows
      wire [2*LANE_W-1:0] over_narrow_rows = minus_spill(clip(shr_size), spill_lanes);
      wire [2*SUM_W-1:0] over_wide_rows = minus_spill_rows(free_x_rows, spill_lanes);
      wire [2*LANE_W-1:0] short_narrow_rows = minus_spill(clip(size_less_thr), spill_lanes);
      wire [2*SUM_W-1:0] short_wide_rows = minus_spill_rows(free_thr_x_rows, spill_lanes);
      wire [LANE_W-1:0] over_narrow_sum;
      wire [SUM_W-1:0] over_wide_sum;
      wire [LANE_W-1:0] short_narrow_sum;
      wire [SUM_W-1:0] short_wide_sum;
      wire over;
      wire short;

      slb_prefix_add #(
        .WIDTH(LANE_W)
      ) u_over_narrow_sum (
        .a(over_narrow_rows[0+:LANE_W]),
        .b(over_narrow_rows[LANE_W+:LANE_W]),
        .carry_in(1'b1),
        .sum(over_narrow_sum)
      );

      slb_prefix_add #(
        .WIDTH(SUM_W)
      ) u_over_wide_sum (
        .a(over_wide_rows[0+:SUM_W]),
        .b(over_wide_rows[SUM_W+:SUM_W]),
        .carry_in(1'b0),
        .sum(over_wide_sum)
      );

      slb_prefix_add #(
        .WIDTH(LANE_W)
      ) u_short_narrow_sum (
        .a(short_narrow_rows[0+:LANE_W]),
        .b(short_narrow_rows[LANE_W+:LANE_W]),
        .carry_in(1'b1),
        .sum(short_narrow_sum)
      );

      slb_prefix_add #(
        .WIDTH(SUM_W)
      ) u_short_wide_sum (
        .a(short_wide_rows[0+:SUM_W]),
        .b(short_wide_rows[SUM_W+:SUM_W]),
        .carry_in(1'b0),
        .sum(short_wide_sum)
      );

      assign over = over_narrow_sum[LANE_W-1] || over_wide_sum[SUM_W-1];
      assign short = short_narrow_sum[LANE_W-1] || short_wide_sum[SUM_W-1];

      assign egr_shr_ok_g1[port] = cfg_elig_shr_thr == {CRD_W{1'b0}} || !short;
      assign egr_error_g1[port] = cfg_port_en[port] &&
          (over || (|egr_uflow_g1[port*NUM_PRIOS+:NUM_PRIOS]));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          egr_shr_base_g1[port*CRD_W+:CRD_W] <= {CRD_W{1'b0}};
          egr_shr_spill_g1[port*NUM_LANES*CON_W+:NUM_LANES*CON_W] <= {NUM_LANES*CON_W{1'b0}};
          egr_shr_over_g1[port] <= 1'b0;
          egr_shr_size_g1[port*CRD_W+:CRD_W] <= {CRD_W{1'b0}};
        end else if (!cfg_port_en[port]) begin
          egr_shr_base_g1[port*CRD_W+:CRD_W] <= {CRD_W{1'b0}};
          egr_shr_spill_g1[port*NUM_LANES*CON_W+:NUM_LANES*CON_W] <= {NUM_LANES*CON_W{1'b0}};
          egr_shr_over_g1[port] <= 1'b0;
          egr_shr_size_g1[port*CRD_W+:CRD_W] <= {CRD_W{1'b0}};
        end else begin
          egr_shr_base_g1[port*CRD_W+:CRD_W] <= base;
          egr_shr_spill_g1[port*NUM_LANES*CON_W+:NUM_LANES*CON_W] <= spill_lanes;
          egr_shr_over_g1[port] <= over;
          egr_shr_size_g1[port*CRD_W+:CRD_W] <= cfg_crd_shr_size[port*CRD_W+:CRD_W];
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

  // G2: eligibility, flush and credit error. The credit terms and the per-port errors are
  // registered apart and combined behind the registers, so that the lanes end in a
  // register as soon as their compares are done.
  reg [NUM_QUEUES-1:0] egr_open_g2;
  reg [NUM_QUEUES-1:0] egr_rsv_ok_g2;
  reg [NUM_PORTS-1:0] egr_shr_ok_g2;
  reg [NUM_QUEUES-1:0] egr_flush_g2;
  reg [NUM_PORTS-1:0] egr_crd_err_g2;
  wire [NUM_QUEUES-1:0] egr_open_g1;
  wire [NUM_QUEUES-1:0] egr_flush_g1;
  wire [NUM_QUEUES-1:0] egr_eligible_g2;

  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_out
      wire port_en = cfg_port_en[queue/NUM_PRIOS];
      wire released = !rx_paused[queue] || egr_recover_g1[queue];

      assign egr_open_g1[queue] = ready && port_en && released;
      assign egr_flush_g1[queue] = ready && egr_queued_g1[queue] &&
          (!port_en || (egr_recover_g1[queue] && cfg_wd_drop));
      assign egr_eligible_g2[queue] = egr_open_g2[queue] &&
          (egr_rsv_ok_g2[queue] || egr_shr_ok_g2[queue/NUM_PRIOS]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_open_g2 <= {NUM_QUEUES{1'b0}};
      egr_rsv_ok_g2 <= {NUM_QUEUES{1'b0}};
      egr_shr_ok_g2 <= {NUM_PORTS{1'b0}};
      egr_flush_g2 <= {NUM_QUEUES{1'b0}};
      egr_crd_err_g2 <= {NUM_PORTS{1'b0}};
    end else begin
      egr_open_g2 <= egr_open_g1;
      egr_rsv_ok_g2 <= egr_rsv_ok_g1;
      egr_shr_ok_g2 <= egr_shr_ok_g1;
      egr_flush_g2 <= egr_flush_g1;
      egr_crd_err_g2 <= egr_error_g1;
    end
  end

  assign eligible = egr_eligible_g2;
  assign flush = egr_flush_g2;
  assign evt_crd_err = |egr_crd_err_g2;
  assign shr_used = egr_shr_used_g1;
  assign recover = egr_recover_g1;

endmodule
