module slb_rel (
  clk,
  rst_n,
  ready,
  req_valid,
  req_in_port,
  req_prio,
  req_eg_port,
  req_tc,
  req_cells,
  req_ect,
  req_discard,
  rsp_valid,
  rsp_uflow,
  pre_queue,
  deq_valid,
  deq_depth,
  deq_ect,
  deq_discard,
  cnt_pg_min,
  cnt_pg_shared,
  cnt_pg_hdrm,
  cnt_pg_ghdrm,
  cnt_pg_pool,
  cnt_q_depth,
  cm_valid,
  cm_pg,
  cm_pool,
  cm_queue,
  cm_min,
  cm_shared,
  cm_hdrm,
  cm_ghdrm,
  cm_qcells,
  rv_valid,
  rv_pg,
  rv_pool,
  adm_cm_valid,
  adm_cm_pg,
  adm_cm_queue,
  adm_cm_bucket,
  adm_cm_cells,
  adm_rv_valid,
  adm_rv_pg,
  adm_rv_queue
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ready;

  // release lanes
  input wire [NUM_LANES-1:0] req_valid;
  input wire [NUM_LANES*PORT_W-1:0] req_in_port;
  input wire [NUM_LANES*PRIO_W-1:0] req_prio;
  input wire [NUM_LANES*PORT_W-1:0] req_eg_port;
  input wire [NUM_LANES*PRIO_W-1:0] req_tc;
  input wire [NUM_LANES*LEN_W-1:0] req_cells;
  input wire [NUM_LANES-1:0] req_ect;
  input wire [NUM_LANES-1:0] req_discard;
  output wire [NUM_LANES-1:0] rsp_valid;
  output wire [NUM_LANES-1:0] rsp_uflow;

  // ecn marking: queue at presentation t, then the dequeue at t+4
  output wire [NUM_LANES*QUEUE_W-1:0] pre_queue;
  output wire [NUM_LANES-1:0] deq_valid;
  output wire [NUM_LANES*CNT_W-1:0] deq_depth;
  output wire [NUM_LANES-1:0] deq_ect;
  output wire [NUM_LANES-1:0] deq_discard;

  // committed state
  input wire [NUM_PGS*CNT_W-1:0] cnt_pg_min;
  input wire [NUM_PGS*CNT_W-1:0] cnt_pg_shared;
  input wire [NUM_PGS*CNT_W-1:0] cnt_pg_hdrm;
  input wire [NUM_PGS*CNT_W-1:0] cnt_pg_ghdrm;
  input wire [NUM_PGS*POOL_W-1:0] cnt_pg_pool;
  input wire [NUM_QUEUES*CNT_W-1:0] cnt_q_depth;

  // release commits
  output wire [NUM_LANES-1:0] cm_valid;
  output wire [NUM_LANES*PG_W-1:0] cm_pg;
  output wire [NUM_LANES*POOL_W-1:0] cm_pool;
  output wire [NUM_LANES*QUEUE_W-1:0] cm_queue;
  output wire [NUM_LANES*CELL_W-1:0] cm_min;
  output wire [NUM_LANES*CELL_W-1:0] cm_shared;
  output wire [NUM_LANES*CELL_W-1:0] cm_hdrm;
  output wire [NUM_LANES*CELL_W-1:0] cm_ghdrm;
  output wire [NUM_LANES*CELL_W-1:0] cm_qcells;

  // release group resolving in R3
  output wire [NUM_LANES-1:0] rv_valid;
  output wire [NUM_LANES*PG_W-1:0] rv_pg;
  output wire [NUM_LANES*POOL_W-1:0] rv_pool;

  // admission commits and resolving group
  input wire [NUM_LANES-1:0] adm_cm_valid;
  input wire [NUM_LANES*PG_W-1:0] adm_cm_pg;
  input wire [NUM_LANES*QUEUE_W-1:0] adm_cm_queue;
  input wire [NUM_LANES*BUCKET_W-1:0] adm_cm_bucket;
  input wire [NUM_LANES*CELL_W-1:0] adm_cm_cells;
  input wire [NUM_LANES-1:0] adm_rv_valid;
  input wire [NUM_LANES*PG_W-1:0] adm_rv_pg;
  input wire [NUM_LANES*QUEUE_W-1:0] adm_rv_queue;

  // drain spans: the counters of a PG stacked in drain order, and the queue
  localparam NUM_SPANS = 5;
  localparam SPAN_G = 0;
  localparam SPAN_GH = 1;
  localparam SPAN_GHS = 2;
  localparam SPAN_PG = 3;
  localparam SPAN_Q = 4;

  // a lane drains min(n, max(left, 0)) of a span, where left is what the span
  // holds less the lengths of the earlier lanes on it, so the lanes of a
  // group need no chain between them
  localparam READ_W = 10;
  localparam [READ_W-1:0] READ_MAX = {READ_W{1'b1}};
  localparam SUM_W = READ_W + 4;
  localparam LEFT_W = 10;

  // reads and lefts saturate early, because the groups in flight move a span
  // by at most 2 x 189 cells in R2 and 189 in R3, and a saturated left still
  // drains the whole packet
  localparam [SUM_W-1:0] LEFT_CAP_SUM = 255;
  localparam [LEFT_W-1:0] LEFT_CAP = 255;
  localparam [LEFT_W-1:0] LEFT_N_CAP = LEFT_CAP - MAX_CELLS;

  // cells of the earlier lanes of a group on the same queue
  localparam AHEAD_W = CELL_W + 1;

  localparam [31:0] PRIOS_WORD = NUM_PRIOS;
  localparam [PG_W-1:0] PRIOS_PG = PRIOS_WORD[PG_W-1:0];
  localparam [QUEUE_W-1:0] PRIOS_QUEUE = PRIOS_WORD[QUEUE_W-1:0];

  // read of one counter field
  function [READ_W-1:0] read_sat;
    input [CNT_W-1:0] value;
    begin
      read_sat = (|value[CNT_W-1:READ_W]) ? READ_MAX : value[READ_W-1:0];
    end
  endfunction

  // admission bucket inside a span
  function in_span;
    input integer span;
    input [BUCKET_W-1:0] bucket;
    begin
      case (span)
        SPAN_G:   in_span = bucket == BUCKET_GHDRM;
        SPAN_GH:  in_span = bucket == BUCKET_GHDRM || bucket == BUCKET_HDRM;
        SPAN_GHS: in_span = bucket != BUCKET_MIN;
        default:  in_span = 1'b1;
      endcase
    end
  endfunction

  genvar lane;
  genvar span;
  integer i;

  // R1: capture, length check, counter reads
  wire [NUM_LANES-1:0] rel_take_c1 = req_valid & {NUM_LANES{ready}};
  wire [NUM_LANES-1:0] rel_good_c1;
  wire [NUM_LANES*CELL_W-1:0] rel_cells_c1;
  wire [NUM_LANES*PG_W-1:0] rel_pg_c1;
  wire [NUM_LANES*QUEUE_W-1:0] rel_queue_c1;
  wire [NUM_LANES*POOL_W-1:0] rel_pool_c1;
  wire [NUM_LANES*READ_W-1:0] rel_rd_min_c1;
  wire [NUM_LANES*READ_W-1:0] rel_rd_shared_c1;
  wire [NUM_LANES*READ_W-1:0] rel_rd_hdrm_c1;
  wire [NUM_LANES*READ_W-1:0] rel_rd_ghdrm_c1;
  wire [NUM_LANES*READ_W-1:0] rel_rd_q_c1;
  reg [NUM_LANES*AHEAD_W-1:0] rel_ahead_c1;

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_r1
      wire [LEN_W-1:0] len = req_cells[lane*LEN_W+:LEN_W];
      wire [PG_W-1:0] pg;
      wire [QUEUE_W-1:0] queue;

      assign pg = {{PRIO_W{1'b0}}, req_in_port[lane*PORT_W+:PORT_W]} * PRIOS_PG +
          {{PORT_W{1'b0}}, req_prio[lane*PRIO_W+:PRIO_W]};
      assign queue = {{PRIO_W{1'b0}}, req_eg_port[lane*PORT_W+:PORT_W]} * PRIOS_QUEUE +
          {{PORT_W{1'b0}}, req_tc[lane*PRIO_W+:PRIO_W]};

      assign rel_good_c1[lane] = rel_take_c1[lane] && len != 0 && len <= MAX_CELLS;
      assign rel_cells_c1[lane*CELL_W+:CELL_W] = {CELL_W{rel_good_c1[lane]}} & len[CELL_W-1:0];
      assign rel_pg_c1[lane*PG_W+:PG_W] = pg;
      assign rel_queue_c1[lane*QUEUE_W+:QUEUE_W] = queue;
      assign rel_pool_c1[lane*POOL_W+:POOL_W] = cnt_pg_pool[pg*POOL_W+:POOL_W];
      assign rel_rd_min_c1[lane*READ_W+:READ_W] = read_sat(cnt_pg_min[pg*CNT_W+:CNT_W]);
      assign rel_rd_shared_c1[lane*READ_W+:READ_W] = read_sat(cnt_pg_shared[pg*CNT_W+:CNT_W]);
      assign rel_rd_hdrm_c1[lane*READ_W+:READ_W] = read_sat(cnt_pg_hdrm[pg*CNT_W+:CNT_W]);
      assign rel_rd_ghdrm_c1[lane*READ_W+:READ_W] = read_sat(cnt_pg_ghdrm[pg*CNT_W+:CNT_W]);
      assign rel_rd_q_c1[lane*READ_W+:READ_W] = read_sat(cnt_q_depth[queue*CNT_W+:CNT_W]);

    end
  endgenerate

  // cells of the earlier lanes on the same queue, which the lane's ecn depth
  // excludes; summed from the port side so that no R2 sum gains a load
  integer dst_lane;
  integer src_lane;

  always @* begin
    rel_ahead_c1 = {(NUM_LANES * AHEAD_W) {1'b0}};
    for (dst_lane = 0; dst_lane < NUM_LANES; dst_lane = dst_lane + 1) begin
      for (src_lane = 0; src_lane < dst_lane; src_lane = src_lane + 1) begin
        if (rel_queue_c1[src_lane*QUEUE_W+:QUEUE_W] == rel_queue_c1[dst_lane*QUEUE_W+:QUEUE_W]) begin
          rel_ahead_c1[dst_lane*AHEAD_W+:AHEAD_W] = rel_ahead_c1[dst_lane*AHEAD_W+:AHEAD_W] +
            {{(AHEAD_W - CELL_W) {1'b0}}, rel_cells_c1[src_lane*CELL_W+:CELL_W]};
        end
      end
    end
  end

  reg [NUM_LANES-1:0] rel_take_r1;
  reg [NUM_LANES-1:0] rel_good_r1;
  reg [NUM_LANES*CELL_W-1:0] rel_cells_r1;
  reg [NUM_LANES*PG_W-1:0] rel_pg_r1;
  reg [NUM_LANES*QUEUE_W-1:0] rel_queue_r1;
  reg [NUM_LANES*POOL_W-1:0] rel_pool_r1;
  reg [NUM_LANES*READ_W-1:0] rel_rd_min_r1;
  reg [NUM_LANES*READ_W-1:0] rel_rd_shared_r1;
  reg [NUM_LANES*READ_W-1:0] rel_rd_hdrm_r1;
  reg [NUM_LANES*READ_W-1:0] rel_rd_ghdrm_r1;
  reg [NUM_LANES*READ_W-1:0] rel_rd_q_r1;
  reg [NUM_LANES*AHEAD_W-1:0] rel_ahead_r1;
  reg [NUM_LANES*QUEUE_W-1:0] rel_deq_queue_r1;
  reg [NUM_LANES-1:0] rel_ect_r1;
  reg [NUM_LANES-1:0] rel_discard_r1;

  // admission commits one clock older than adm_cm
  reg [NUM_LANES-1:0] rel_adm_old_valid_r1;
  reg [NUM_LANES*PG_W-1:0] rel_adm_old_pg_r1;
  reg [NUM_LANES*QUEUE_W-1:0] rel_adm_old_queue_r1;
  reg [NUM_LANES*BUCKET_W-1:0] rel_adm_old_bucket_r1;
  reg [NUM_LANES*CELL_W-1:0] rel_adm_old_cells_r1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_take_r1 <= {NUM_LANES{1'b0}};
      rel_good_r1 <= {NUM_LANES{1'b0}};
      rel_cells_r1 <= {(NUM_LANES * CELL_W) {1'b0}};
      rel_pg_r1 <= {(NUM_LANES * PG_W) {1'b0}};
      rel_queue_r1 <= {(NUM_LANES * QUEUE_W) {1'b0}};
      rel_pool_r1 <= {(NUM_LANES * POOL_W) {1'b0}};
      rel_rd_min_r1 <= {(NUM_LANES * READ_W) {1'b0}};
      rel_rd_shared_r1 <= {(NUM_LANES * READ_W) {1'b0}};
      rel_rd_hdrm_r1 <= {(NUM_LANES * READ_W) {1'b0}};
      rel_rd_ghdrm_r1 <= {(NUM_LANES * READ_W) {1'b0}};
      rel_rd_q_r1 <= {(NUM_LANES * READ_W) {1'b0}};
      rel_ahead_r1 <= {(NUM_LANES * AHEAD_W) {1'b0}};
      rel_deq_queue_r1 <= {(NUM_LANES * QUEUE_W) {1'b1}};
      rel_ect_r1 <= {NUM_LANES{1'b0}};
      rel_discard_r1 <= {NUM_LANES{1'b0}};
      rel_adm_old_valid_r1 <= {NUM_LANES{1'b0}};
      rel_adm_old_pg_r1 <= {(NUM_LANES * PG_W) {1'b0}};
      rel_adm_old_queue_r1 <= {(NUM_LANES * QUEUE_W) {1'b0}};
      rel_adm_old_bucket_r1 <= {(NUM_LANES * BUCKET_W) {1'b0}};
      rel_adm_old_cells_r1 <= {(NUM_LANES * CELL_W) {1'b0}};
    end else begin
      rel_take_r1 <= rel_take_c1;
      rel_good_r1 <= rel_good_c1;
      rel_cells_r1 <= rel_cells_c1;
      rel_pg_r1 <= rel_pg_c1;
      rel_queue_r1 <= rel_queue_c1;
      rel_pool_r1 <= rel_pool_c1;
      rel_rd_min_r1 <= rel_rd_min_c1;
      rel_rd_shared_r1 <= rel_rd_shared_c1;
      rel_rd_hdrm_r1 <= rel_rd_hdrm_c1;
      rel_rd_ghdrm_r1 <= rel_rd_ghdrm_c1;
      rel_rd_q_r1 <= rel_rd_q_c1;
      rel_ahead_r1 <= rel_ahead_c1;
      rel_deq_queue_r1 <= rel_queue_c1;
      rel_ect_r1 <= req_ect;
      rel_discard_r1 <= req_discard;
      rel_adm_old_valid_r1 <= adm_cm_valid;
      rel_adm_old_pg_r1 <= adm_cm_pg;
      rel_adm_old_queue_r1 <= adm_cm_queue;
      rel_adm_old_bucket_r1 <= adm_cm_bucket;
      rel_adm_old_cells_r1 <= adm_cm_cells;
    end
  end

  // R3 and R4 registers, forwarded back into R2 and R3
  reg [NUM_LANES-1:0] rel_good_r3;
  reg [NUM_LANES*PG_W-1:0] rel_pg_r3;
  reg [NUM_LANES*QUEUE_W-1:0] rel_queue_r3;
  reg [NUM_LANES*NUM_SPANS*CELL_W-1:0] rel_drain_r3;
  reg [NUM_LANES-1:0] rel_good_r4;
  reg [NUM_LANES*PG_W-1:0] rel_pg_r4;
  reg [NUM_LANES*QUEUE_W-1:0] rel_queue_r4;
  reg [NUM_LANES*NUM_SPANS*CELL_W-1:0] rel_drain_r4;

  // R2: forward the groups presented three and two clocks back
  wire [NUM_LANES*NUM_SPANS*LEFT_W-1:0] rel_left_c2;
  wire [NUM_LANES*NUM_SPANS*LEFT_W-1:0] rel_left_n_c2;
  wire [NUM_LANES*NUM_LANES-1:0] rel_adm_pg_hit_c2;
  wire [NUM_LANES*NUM_LANES-1:0] rel_adm_q_hit_c2;
  wire [NUM_LANES*NUM_LANES-1:0] rel_own_pg_hit_c2;
  wire [NUM_LANES*NUM_LANES-1:0] rel_own_q_hit_c2;

  reg [NUM_LANES-1:0] rel_take_r2;
  reg [NUM_LANES-1:0] rel_good_r2;
  reg [NUM_LANES*CELL_W-1:0] rel_cells_r2;
  reg [NUM_LANES*PG_W-1:0] rel_pg_r2;
  reg [NUM_LANES*QUEUE_W-1:0] rel_queue_r2;
  reg [NUM_LANES*POOL_W-1:0] rel_pool_r2;

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_r2
      wire [PG_W-1:0] pg = rel_pg_r1[lane*PG_W+:PG_W];
      wire [QUEUE_W-1:0] queue = rel_queue_r1[lane*QUEUE_W+:QUEUE_W];
      wire [CELL_W-1:0] cells = rel_cells_r1[lane*CELL_W+:CELL_W];
      wire [READ_W-1:0] rd_g = rel_rd_ghdrm_r1[lane*READ_W+:READ_W];
      wire [READ_W-1:0] rd_h = rel_rd_hdrm_r1[lane*READ_W+:READ_W];
      wire [READ_W-1:0] rd_s = rel_rd_shared_r1[lane*READ_W+:READ_W];
      wire [READ_W-1:0] rd_m = rel_rd_min_r1[lane*READ_W+:READ_W];
      wire [READ_W-1:0] rd_q = rel_rd_q_r1[lane*READ_W+:READ_W];

      genvar other;

      // matches against the groups resolving in A3 and R3 now
      for (other = 0; other < NUM_LANES; other = other + 1) begin : g_hit
        assign rel_adm_pg_hit_c2[lane*NUM_LANES+other] =
            adm_rv_valid[other] && adm_rv_pg[other*PG_W+:PG_W] == pg;
        assign rel_adm_q_hit_c2[lane*NUM_LANES+other] =
            adm_rv_valid[other] && adm_rv_queue[other*QUEUE_W+:QUEUE_W] == queue;
        assign rel_own_pg_hit_c2[lane*NUM_LANES+other] =
            rel_good_r2[other] && rel_pg_r2[other*PG_W+:PG_W] == pg;
        assign rel_own_q_hit_c2[lane*NUM_LANES+other] =
            rel_good_r2[other] && rel_queue_r2[other*QUEUE_W+:QUEUE_W] == queue;
      end

      for (span = 0; span < NUM_SPANS; span = span + 1) begin : g_span
        reg [SUM_W-1:0] base;
        reg [SUM_W-1:0] sum;
        reg [LEFT_W-1:0] sum_n;
        reg hit;
        reg saturated;
        reg [LEFT_W-1:0] left;
        reg [LEFT_W-1:0] left_n;
        integer src;

        always @* begin
          case (span)
            SPAN_G: base = {{(SUM_W - READ_W) {1'b0}}, rd_g};
            SPAN_GH: base = {{(SUM_W - READ_W) {1'b0}}, rd_g} + {{(SUM_W - READ_W) {1'b0}}, rd_h};
            SPAN_GHS:
            base = {{(SUM_W - READ_W) {1'b0}}, rd_g} + {{(SUM_W - READ_W) {1'b0}}, rd_h} +
                {{(SUM_W - READ_W) {1'b0}}, rd_s};
            SPAN_PG:
            base = {{(SUM_W - READ_W) {1'b0}}, rd_g} + {{(SUM_W - READ_W) {1'b0}}, rd_h} +
                {{(SUM_W - READ_W) {1'b0}}, rd_s} + {{(SUM_W - READ_W) {1'b0}}, rd_m};
            default: base = {{(SUM_W - READ_W) {1'b0}}, rd_q};
          endcase

          sum = base;
          for (src = 0; src < NUM_LANES; src = src + 1) begin
            // admission groups t-2 and t-3
            if (span == SPAN_Q) begin
              hit = adm_cm_valid[src] && adm_cm_queue[src*QUEUE_W+:QUEUE_W] == queue;
            end else begin
              hit = adm_cm_valid[src] && adm_cm_pg[src*PG_W+:PG_W] == pg &&
                in_span(span, adm_cm_bucket[src*BUCKET_W+:BUCKET_W]);
            end
            if (hit) begin
              sum = sum + {{(SUM_W - CELL_W) {1'b0}}, adm_cm_cells[src*CELL_W+:CELL_W]};
            end

            if (span == SPAN_Q) begin
              hit = rel_adm_old_valid_r1[src] &&
                  rel_adm_old_queue_r1[src*QUEUE_W+:QUEUE_W] == queue;
            end else begin
              hit = rel_adm_old_valid_r1[src] && rel_adm_old_pg_r1[src*PG_W+:PG_W] == pg &&
                in_span(span, rel_adm_old_bucket_r1[src*BUCKET_W+:BUCKET_W]);
            end
            if (hit) begin
              sum = sum + {{(SUM_W - CELL_W) {1'b0}}, rel_adm_old_cells_r1[src*CELL_W+:CELL_W]};
            end

            // release groups t-2 and t-3
            if (span == SPAN_Q) begin
              hit = rel_good_r3[src] && rel_queue_r3[src*QUEUE_W+:QUEUE_W] == queue;
            end else begin
              hit = rel_good_r3[src] && rel_pg_r3[src*PG_W+:PG_W] == pg;
            end
            if (hit) begin
              sum = sum - {{(SUM_W - CELL_W) {1'b0}},
                           rel_drain_r3[(src*NUM_SPANS+span)*CELL_W+:CELL_W]};
            end

            if (span == SPAN_Q) begin
              hit = rel_good_r4[src] && rel_queue_r4[src*QUEUE_W+:QUEUE_W] == queue;
            end else begin
              hit = rel_good_r4[src] && rel_pg_r4[src*PG_W+:PG_W] == pg;
            end
            if (hit) begin
              sum = sum - {{(SUM_W - CELL_W) {1'b0}},
                           rel_drain_r4[(src*NUM_SPANS+span)*CELL_W+:CELL_W]};
            end

            // earlier lanes of this group
            if (span == SPAN_Q) begin
              hit = src < lane && rel_queue_r1[src*QUEUE_W+:QUEUE_W] == queue;
            end else begin
              hit = src < lane && rel_pg_r1[src*PG_W+:PG_W] == pg;
            end
            if (hit) begin
              sum = sum - {{(SUM_W - CELL_W) {1'b0}}, rel_cells_r1[src*CELL_W+:CELL_W]};
            end
          end
          sum_n = sum[LEFT_W-1:0] - {{(LEFT_W - CELL_W) {1'b0}}, cells};

          saturated = !sum[SUM_W-1] && sum >= LEFT_CAP_SUM;
          left = saturated ? LEFT_CAP : sum[LEFT_W-1:0];
          left_n = saturated ? LEFT_N_CAP : sum_n;
        end

        assign rel_left_c2[(lane*NUM_SPANS+span)*LEFT_W+:LEFT_W]   = left;
        assign rel_left_n_c2[(lane*NUM_SPANS+span)*LEFT_W+:LEFT_W] = left_n;
      end
    end
  endgenerate

  reg [NUM_LANES*NUM_SPANS*LEFT_W-1:0] rel_left_r2;
  reg [NUM_LANES*NUM_SPANS*LEFT_W-1:0] rel_left_n_r2;
  reg [NUM_LANES*NUM_LANES-1:0] rel_adm_pg_hit_r2;
  reg [NUM_LANES*NUM_LANES-1:0] rel_adm_q_hit_r2;
  reg [NUM_LANES*NUM_LANES-1:0] rel_own_pg_hit_r2;
  reg [NUM_LANES*NUM_LANES-1:0] rel_own_q_hit_r2;
  reg [NUM_LANES*AHEAD_W-1:0] rel_ahead_r2;
  reg [NUM_LANES*QUEUE_W-1:0] rel_deq_queue_r2;
  reg [NUM_LANES-1:0] rel_ect_r2;
  reg [NUM_LANES-1:0] rel_discard_r2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_take_r2 <= {NUM_LANES{1'b0}};
      rel_good_r2 <= {NUM_LANES{1'b0}};
      rel_cells_r2 <= {(NUM_LANES * CELL_W) {1'b0}};
      rel_pg_r2 <= {(NUM_LANES * PG_W) {1'b0}};
      rel_queue_r2 <= {(NUM_LANES * QUEUE_W) {1'b0}};
      rel_pool_r2 <= {(NUM_LANES * POOL_W) {1'b0}};
      rel_left_r2 <= {(NUM_LANES * NUM_SPANS * LEFT_W) {1'b0}};
      rel_left_n_r2 <= {(NUM_LANES * NUM_SPANS * LEFT_W) {1'b0}};
      rel_adm_pg_hit_r2 <= {(NUM_LANES * NUM_LANES) {1'b0}};
      rel_adm_q_hit_r2 <= {(NUM_LANES * NUM_LANES) {1'b0}};
      rel_own_pg_hit_r2 <= {(NUM_LANES * NUM_LANES) {1'b0}};
      rel_own_q_hit_r2 <= {(NUM_LANES * NUM_LANES) {1'b0}};
      rel_ahead_r2 <= {(NUM_LANES * AHEAD_W) {1'b0}};
      rel_deq_queue_r2 <= {(NUM_LANES * QUEUE_W) {1'b1}};
      rel_ect_r2 <= {NUM_LANES{1'b0}};
      rel_discard_r2 <= {NUM_LANES{1'b0}};
    end else begin
      rel_take_r2 <= rel_take_r1;
      rel_good_r2 <= rel_good_r1;
      rel_cells_r2 <= rel_cells_r1;
      rel_pg_r2 <= rel_pg_r1;
      rel_queue_r2 <= rel_queue_r1;
      rel_pool_r2 <= rel_pool_r1;
      rel_left_r2 <= rel_left_c2;
      rel_left_n_r2 <= rel_left_n_c2;
      rel_adm_pg_hit_r2 <= rel_adm_pg_hit_c2;
      rel_adm_q_hit_r2 <= rel_adm_q_hit_c2;
      rel_own_pg_hit_r2 <= rel_own_pg_hit_c2;
      rel_own_q_hit_r2 <= rel_own_q_hit_c2;
      rel_ahead_r2 <= rel_ahead_r1;
      rel_deq_queue_r2 <= rel_deq_queue_r1;
      rel_ect_r2 <= rel_ect_r1;
      rel_discard_r2 <= rel_discard_r1;
    end
  end

  assign rv_valid = rel_good_r2;
  assign rv_pg = rel_pg_r2;
  assign rv_pool = rel_pool_r2;

  // R3: add admission group t-1, take out release group t-1, clamp each span
  // to the lane's length
  wire [NUM_LANES*NUM_SPANS*CELL_W-1:0] rel_drain_c3;
  wire [NUM_LANES-1:0] rel_short_c3;

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_r3
      wire [CELL_W-1:0] cells = rel_cells_r2[lane*CELL_W+:CELL_W];
      wire [NUM_SPANS-1:0] short;

      for (span = 0; span < NUM_SPANS; span = span + 1) begin : g_span
        reg [LEFT_W-1:0] left;
        reg [LEFT_W-1:0] left_n;
        reg [CELL_W-1:0] add;
        reg [CELL_W-1:0] sub;
        reg [CELL_W-1:0] drain;
        integer src;

        always @* begin
          left   = rel_left_r2[(lane*NUM_SPANS+span)*LEFT_W+:LEFT_W];
          left_n = rel_left_n_r2[(lane*NUM_SPANS+span)*LEFT_W+:LEFT_W];
          for (src = 0; src < NUM_LANES; src = src + 1) begin
            if (span == SPAN_Q) begin
              add = {CELL_W{rel_adm_q_hit_r2[lane*NUM_LANES+src] && adm_cm_valid[src]}} &
                  adm_cm_cells[src*CELL_W+:CELL_W];
              sub = {CELL_W{rel_own_q_hit_r2[lane*NUM_LANES+src]}} &
                  rel_drain_r3[(src*NUM_SPANS+span)*CELL_W+:CELL_W];
            end else begin
              add = {CELL_W{rel_adm_pg_hit_r2[lane*NUM_LANES+src] && adm_cm_valid[src] &&
                            in_span(span, adm_cm_bucket[src*BUCKET_W+:BUCKET_W])}} &
                adm_cm_cells[src*CELL_W+:CELL_W];
              sub = {CELL_W{rel_own_pg_hit_r2[lane*NUM_LANES+src]}} &
                  rel_drain_r3[(src*NUM_SPANS+span)*CELL_W+:CELL_W];
            end
            left = left + {{(LEFT_W - CELL_W) {1'b0}}, add} - {{(LEFT_W - CELL_W) {1'b0}}, sub};
            left_n = left_n + {{(LEFT_W - CELL_W) {1'b0}}, add} - {{(LEFT_W - CELL_W) {1'b0}}, sub};
          end

          // clamp to the length
          if (left[LEFT_W-1]) begin
            drain = {CELL_W{1'b0}};
          end else if (left_n[LEFT_W-1]) begin
            drain = left[CELL_W-1:0];
          end else begin
            drain = cells;
          end
        end

        assign short[span] = left_n[LEFT_W-1];
        assign rel_drain_c3[(lane*NUM_SPANS+span)*CELL_W+:CELL_W] = drain;
      end

      assign rel_short_c3[lane] = short[SPAN_PG] || short[SPAN_Q];
    end
  endgenerate

  // parts of each lane's drain
  reg [NUM_LANES*CELL_W-1:0] rel_drain_hdrm_c3;
  reg [NUM_LANES*CELL_W-1:0] rel_drain_shared_c3;
  reg [NUM_LANES*CELL_W-1:0] rel_drain_min_c3;
  reg [NUM_LANES-1:0] rel_uflow_c3;

  always @* begin
    for (i = 0; i < NUM_LANES; i = i + 1) begin
      rel_drain_hdrm_c3[i*CELL_W+:CELL_W] = rel_drain_c3[(i*NUM_SPANS+SPAN_GH)*CELL_W+:CELL_W] -
          rel_drain_c3[(i*NUM_SPANS+SPAN_G)*CELL_W+:CELL_W];
      rel_drain_shared_c3[i*CELL_W+:CELL_W] =
          rel_drain_c3[(i*NUM_SPANS+SPAN_GHS)*CELL_W+:CELL_W] -
          rel_drain_c3[(i*NUM_SPANS+SPAN_GH)*CELL_W+:CELL_W];
      rel_drain_min_c3[i*CELL_W+:CELL_W] = rel_drain_c3[(i*NUM_SPANS+SPAN_PG)*CELL_W+:CELL_W] -
          rel_drain_c3[(i*NUM_SPANS+SPAN_GHS)*CELL_W+:CELL_W];
      rel_uflow_c3[i] = rel_take_r2[i] && (!rel_good_r2[i] || rel_short_c3[i]);
    end
  end

  reg [NUM_LANES-1:0] rel_take_r3;
  reg [NUM_LANES-1:0] rel_uflow_r3;
  reg [NUM_LANES*POOL_W-1:0] rel_pool_r3;
  reg [NUM_LANES*CELL_W-1:0] rel_drain_hdrm_r3;
  reg [NUM_LANES*CELL_W-1:0] rel_drain_shared_r3;
  reg [NUM_LANES*CELL_W-1:0] rel_drain_min_r3;
  reg [NUM_LANES*AHEAD_W-1:0] rel_ahead_r3;
  reg [NUM_LANES*QUEUE_W-1:0] rel_deq_queue_r3;
  reg [NUM_LANES-1:0] rel_ect_r3;
  reg [NUM_LANES-1:0] rel_discard_r3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_take_r3 <= {NUM_LANES{1'b0}};
      rel_uflow_r3 <= {NUM_LANES{1'b0}};
      rel_good_r3 <= {NUM_LANES{1'b0}};
      rel_pg_r3 <= {(NUM_LANES * PG_W) {1'b0}};
      rel_pool_r3 <= {(NUM_LANES * POOL_W) {1'b0}};
      rel_queue_r3 <= {(NUM_LANES * QUEUE_W) {1'b0}};
      rel_drain_r3 <= {(NUM_LANES * NUM_SPANS * CELL_W) {1'b0}};
      rel_drain_hdrm_r3 <= {(NUM_LANES * CELL_W) {1'b0}};
      rel_drain_shared_r3 <= {(NUM_LANES * CELL_W) {1'b0}};
      rel_drain_min_r3 <= {(NUM_LANES * CELL_W) {1'b0}};
      rel_ahead_r3 <= {(NUM_LANES * AHEAD_W) {1'b0}};
      rel_deq_queue_r3 <= {(NUM_LANES * QUEUE_W) {1'b1}};
      rel_ect_r3 <= {NUM_LANES{1'b0}};
      rel_discard_r3 <= {NUM_LANES{1'b0}};
    end else begin
      rel_take_r3 <= rel_take_r2;
      rel_uflow_r3 <= rel_uflow_c3;
      rel_good_r3 <= rel_good_r2;
      rel_pg_r3 <= rel_pg_r2;
      rel_pool_r3 <= rel_pool_r2;
      rel_queue_r3 <= rel_queue_r2;
      rel_drain_r3 <= rel_drain_c3;
      rel_drain_hdrm_r3 <= rel_drain_hdrm_c3;
      rel_drain_shared_r3 <= rel_drain_shared_c3;
      rel_drain_min_r3 <= rel_drain_min_c3;
      rel_ahead_r3 <= rel_ahead_r2;
      rel_deq_queue_r3 <= rel_deq_queue_r2;
      rel_ect_r3 <= rel_ect_r2;
      rel_discard_r3 <= rel_discard_r2;
    end
  end

  // commit bus
  assign cm_valid = rel_good_r3;
  assign cm_pg = rel_pg_r3;
  assign cm_pool = rel_pool_r3;
  assign cm_queue = rel_queue_r3;
  assign cm_min = rel_drain_min_r3;
  assign cm_shared = rel_drain_shared_r3;
  assign cm_hdrm = rel_drain_hdrm_r3;

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_cm
      assign cm_ghdrm[lane*CELL_W+:CELL_W]  = rel_drain_r3[(lane*NUM_SPANS+SPAN_G)*CELL_W+:CELL_W];
      assign cm_qcells[lane*CELL_W+:CELL_W] = rel_drain_r3[(lane*NUM_SPANS+SPAN_Q)*CELL_W+:CELL_W];
    end
  endgenerate

  // R4: the depth for ecn, read from C(t+3), which holds every group presented
  // before t, less the earlier lanes and clamped at zero as they drain; the read
  // has its own copy of the queue, reset to ones so that synthesis does not merge
  // it with rel_queue_r3 and the read selects stay off cm_queue
  wire [NUM_LANES*CNT_W-1:0] rel_depth_c4;

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_r4
      wire [QUEUE_W-1:0] queue = rel_deq_queue_r3[lane*QUEUE_W+:QUEUE_W];
      wire [CNT_W-1:0] depth = cnt_q_depth[queue*CNT_W+:CNT_W];
      wire [CNT_W-AHEAD_W-1:0] depth_high = depth[CNT_W-1:AHEAD_W];

      // the earlier lanes take at most 126 cells, so they come off the low bits
      // and the borrow selects the high part
      wire [AHEAD_W:0] depth_low = {1'b0, depth[AHEAD_W-1:0]} -
        {1'b0, rel_ahead_r3[lane*AHEAD_W+:AHEAD_W]};
      wire depth_borrow = depth_low[AHEAD_W];
      wire depth_empty = depth_borrow && depth_high == {(CNT_W - AHEAD_W) {1'b0}};
      wire [CNT_W-AHEAD_W-1:0] depth_high_new = depth_borrow ? depth_high - 1'b1 : depth_high;

      assign rel_depth_c4[lane*CNT_W+:CNT_W] = depth_empty
        ? {CNT_W{1'b0}}
        : {depth_high_new, depth_low[AHEAD_W-1:0]};
    end
  endgenerate

  reg [NUM_LANES*CNT_W-1:0] rel_depth_r4;
  reg [NUM_LANES-1:0] rel_ect_r4;
  reg [NUM_LANES-1:0] rel_discard_r4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_depth_r4 <= {(NUM_LANES * CNT_W) {1'b0}};
      rel_ect_r4 <= {NUM_LANES{1'b0}};
      rel_discard_r4 <= {NUM_LANES{1'b0}};
    end else begin
      rel_depth_r4 <= rel_depth_c4;
      rel_ect_r4 <= rel_ect_r3;
      rel_discard_r4 <= rel_discard_r3;
    end
  end

  assign pre_queue = rel_queue_c1;
  assign deq_valid = rel_good_r4;
  assign deq_depth = rel_depth_r4;
  assign deq_ect = rel_ect_r4;
  assign deq_discard = rel_discard_r4;

  // R4 copy for forwarding, response delay to t+6
  reg [NUM_LANES-1:0] rel_take_r4;
  reg [NUM_LANES-1:0] rel_uflow_r4;
  reg [NUM_LANES-1:0] rel_take_r5;
  reg [NUM_LANES-1:0] rel_uflow_r5;
  reg [NUM_LANES-1:0] rel_take_r6;
  reg [NUM_LANES-1:0] rel_uflow_r6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_good_r4 <= {NUM_LANES{1'b0}};
      rel_pg_r4 <= {(NUM_LANES * PG_W) {1'b0}};
      rel_queue_r4 <= {(NUM_LANES * QUEUE_W) {1'b0}};
      rel_drain_r4 <= {(NUM_LANES * NUM_SPANS * CELL_W) {1'b0}};
      rel_take_r4 <= {NUM_LANES{1'b0}};
      rel_uflow_r4 <= {NUM_LANES{1'b0}};
      rel_take_r5 <= {NUM_LANES{1'b0}};
      rel_uflow_r5 <= {NUM_LANES{1'b0}};
      rel_take_r6 <= {NUM_LANES{1'b0}};
      rel_uflow_r6 <= {NUM_LANES{1'b0}};
    end else begin
      rel_good_r4 <= rel_good_r3;
      rel_pg_r4 <= rel_pg_r3;
      rel_queue_r4 <= rel_queue_r3;
      rel_drain_r4 <= rel_drain_r3;
      rel_take_r4 <= rel_take_r3;
      rel_uflow_r4 <= rel_uflow_r3;
      rel_take_r5 <= rel_take_r4;
      rel_uflow_r5 <= rel_uflow_r4;
      rel_take_r6 <= rel_take_r5;
      rel_uflow_r6 <= rel_uflow_r5;
    end
  end

  assign rsp_valid = rel_take_r6;
  assign rsp_uflow = rel_uflow_r6;

endmodule
