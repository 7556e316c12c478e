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
  cm_level,
  cm_total,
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
  output wire [NUM_LANES*CELL_W-1:0] cm_level;
  output wire [NUM_LANES*CELL_W-1:0] cm_total;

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

  // parts of the pg between neighbouring spans, indexed by the inner span
  localparam NUM_PARTS = 3;
  localparam NUM_PG_SPANS = NUM_PARTS + 1;
  localparam PART_HDRM = SPAN_G;
  localparam PART_SHARED = SPAN_GH;
  localparam PART_MIN = SPAN_GHS;

  // a lane drains min(n, max(left, 0)) of a span, where left is what the span
  // holds less the lengths of the earlier lanes on it, so the lanes of a
  // group need no chain between them
  localparam READ_W = 10;
  localparam [READ_W-1:0] READ_MAX = {READ_W{1'b1}};
  localparam SUM_W = READ_W + 4;
  localparam LEFT_W = 12;
  localparam DELTA_W = 11;

  // constants that complete the negation of the inverted terms of each sum
  localparam [DELTA_W-1:0] DELTA_ONES = 3 * NUM_LANES;
  localparam [LEFT_W-1:0] LEFT_ONES = NUM_LANES;
  localparam [LEFT_W-1:0] LEFT_ONE = 1;
  localparam [CELL_W-1:0] CELL_ONE = 1;

  // R2 saturates the sum of the reads, before the groups in flight and the
  // earlier lanes move it by at most 504 cells down and 378 up, and R3 by 189
  // more each way, so a saturated left still drains the whole packet and stays
  // inside LEFT_W bits; a read that saturates takes the sum to the cap
  localparam [SUM_W-1:0] LEFT_CAP_SUM = 1023;
  localparam [LEFT_W-1:0] LEFT_CAP = 1023;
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

  // cells of each admission on adm_cm that fall in each span, formed once for
  // R1, R2 and R3, which read the bus in the same clock for different groups
  wire [NUM_LANES*NUM_SPANS*CELL_W-1:0] rel_adm_cells;

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_adm
      for (span = 0; span < NUM_SPANS; span = span + 1) begin : g_span
        assign rel_adm_cells[(lane*NUM_SPANS+span)*CELL_W+:CELL_W] =
            {CELL_W{adm_cm_valid[lane] && (span == SPAN_Q ||
                    in_span(span, adm_cm_bucket[lane*BUCKET_W+:BUCKET_W]))}} &
            adm_cm_cells[lane*CELL_W+:CELL_W];
      end
    end
  endgenerate

  // R2 and R3 registers, which hold release groups t-2 and t-3 in R1
  reg [NUM_LANES-1:0] rel_good_r2;
  reg [NUM_LANES*PG_W-1:0] rel_pg_r2;
  reg [NUM_LANES*QUEUE_W-1:0] rel_queue_r2;
  reg [NUM_LANES-1:0] rel_good_r3;
  reg [NUM_LANES*PG_W-1:0] rel_pg_r3;
  reg [NUM_LANES*QUEUE_W-1:0] rel_queue_r3;
  reg [NUM_LANES*NUM_SPANS*CELL_W-1:0] rel_drain_r3;

  // R1 matches each lane against the groups that R2 forwards: group t-3,
  // whose cells R2 takes from copies of adm_cm and of the R3 drains, group t-2
  // on adm_rv and in the R2 registers, and the earlier lanes of its own group
  wire [NUM_LANES*NUM_LANES-1:0] rel_old_adm_pg_hit_c1;
  wire [NUM_LANES*NUM_LANES-1:0] rel_old_adm_q_hit_c1;
  wire [NUM_LANES*NUM_LANES-1:0] rel_old_own_pg_hit_c1;
  wire [NUM_LANES*NUM_LANES-1:0] rel_old_own_q_hit_c1;
  wire [NUM_LANES*NUM_LANES-1:0] rel_fwd_adm_pg_hit_c1;
  wire [NUM_LANES*NUM_LANES-1:0] rel_fwd_adm_q_hit_c1;
  wire [NUM_LANES*NUM_LANES-1:0] rel_fwd_own_pg_hit_c1;
  wire [NUM_LANES*NUM_LANES-1:0] rel_fwd_own_q_hit_c1;
  wire [NUM_LANES*NUM_LANES-1:0] rel_ahead_pg_hit_c1;
  wire [NUM_LANES*NUM_LANES-1:0] rel_ahead_q_hit_c1;

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_match
      wire [PG_W-1:0] pg = rel_pg_c1[lane*PG_W+:PG_W];
      wire [QUEUE_W-1:0] queue = rel_queue_c1[lane*QUEUE_W+:QUEUE_W];

      genvar other;

      for (other = 0; other < NUM_LANES; other = other + 1) begin : g_hit
        localparam HIT = lane * NUM_LANES + other;

        // group t-3
        assign rel_old_adm_pg_hit_c1[HIT] = adm_cm_pg[other*PG_W+:PG_W] == pg;
        assign rel_old_adm_q_hit_c1[HIT] = adm_cm_queue[other*QUEUE_W+:QUEUE_W] == queue;
        assign rel_old_own_pg_hit_c1[HIT] = rel_good_r3[other] &&
            rel_pg_r3[other*PG_W+:PG_W] == pg;
        assign rel_old_own_q_hit_c1[HIT] = rel_good_r3[other] &&
            rel_queue_r3[other*QUEUE_W+:QUEUE_W] == queue;

        // group t-2
        assign rel_fwd_adm_pg_hit_c1[HIT] = adm_rv_valid[other] &&
            adm_rv_pg[other*PG_W+:PG_W] == pg;
        assign rel_fwd_adm_q_hit_c1[HIT] = adm_rv_valid[other] &&
            adm_rv_queue[other*QUEUE_W+:QUEUE_W] == queue;
        assign rel_fwd_own_pg_hit_c1[HIT] = rel_good_r2[other] &&
            rel_pg_r2[other*PG_W+:PG_W] == pg;
        assign rel_fwd_own_q_hit_c1[HIT] = rel_good_r2[other] &&
            rel_queue_r2[other*QUEUE_W+:QUEUE_W] == queue;

        // earlier lanes
        assign rel_ahead_pg_hit_c1[HIT] = other < lane && rel_pg_c1[other*PG_W+:PG_W] == pg;
        assign rel_ahead_q_hit_c1[HIT] = other < lane &&
            rel_queue_c1[other*QUEUE_W+:QUEUE_W] == queue;
      end
    end
  endgenerate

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
  reg [NUM_LANES*NUM_LANES-1:0] rel_old_adm_pg_hit_r1;
  reg [NUM_LANES*NUM_LANES-1:0] rel_old_adm_q_hit_r1;
  reg [NUM_LANES*NUM_LANES-1:0] rel_old_own_pg_hit_r1;
  reg [NUM_LANES*NUM_LANES-1:0] rel_old_own_q_hit_r1;
  reg [NUM_LANES*NUM_LANES-1:0] rel_ahead_pg_hit_r1;
  reg [NUM_LANES*NUM_LANES-1:0] rel_ahead_q_hit_r1;
  reg [NUM_LANES*NUM_SPANS*CELL_W-1:0] rel_adm_old_cells_r1;
  reg [NUM_LANES*NUM_SPANS*CELL_W-1:0] rel_drain_old_r1;
  reg [NUM_LANES*NUM_LANES-1:0] rel_fwd_adm_pg_hit_r1;
  reg [NUM_LANES*NUM_LANES-1:0] rel_fwd_adm_q_hit_r1;
  reg [NUM_LANES*NUM_LANES-1:0] rel_fwd_own_pg_hit_r1;
  reg [NUM_LANES*NUM_LANES-1:0] rel_fwd_own_q_hit_r1;
  reg [NUM_LANES*AHEAD_W-1:0] rel_ahead_r1;
  reg [NUM_LANES*QUEUE_W-1:0] rel_deq_queue_r1;
  reg [NUM_LANES-1:0] rel_ect_r1;
  reg [NUM_LANES-1:0] rel_discard_r1;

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
      rel_old_adm_pg_hit_r1 <= {(NUM_LANES * NUM_LANES) {1'b0}};
      rel_old_adm_q_hit_r1 <= {(NUM_LANES * NUM_LANES) {1'b0}};
      rel_old_own_pg_hit_r1 <= {(NUM_LANES * NUM_LANES) {1'b0}};
      rel_old_own_q_hit_r1 <= {(NUM_LANES * NUM_LANES) {1'b0}};
      rel_ahead_pg_hit_r1 <= {(NUM_LANES * NUM_LANES) {1'b0}};
      rel_ahead_q_hit_r1 <= {(NUM_LANES * NUM_LANES) {1'b0}};
      rel_adm_old_cells_r1 <= {(NUM_LANES * NUM_SPANS * CELL_W) {1'b0}};
      rel_drain_old_r1 <= {(NUM_LANES * NUM_SPANS * CELL_W) {1'b0}};
      rel_fwd_adm_pg_hit_r1 <= {(NUM_LANES * NUM_LANES) {1'b0}};
      rel_fwd_adm_q_hit_r1 <= {(NUM_LANES * NUM_LANES) {1'b0}};
      rel_fwd_own_pg_hit_r1 <= {(NUM_LANES * NUM_LANES) {1'b0}};
      rel_fwd_own_q_hit_r1 <= {(NUM_LANES * NUM_LANES) {1'b0}};
      rel_ahead_r1 <= {(NUM_LANES * AHEAD_W) {1'b0}};
      rel_deq_queue_r1 <= {(NUM_LANES * QUEUE_W) {1'b1}};
      rel_ect_r1 <= {NUM_LANES{1'b0}};
      rel_discard_r1 <= {NUM_LANES{1'b0}};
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
      rel_old_adm_pg_hit_r1 <= rel_old_adm_pg_hit_c1;
      rel_old_adm_q_hit_r1 <= rel_old_adm_q_hit_c1;
      rel_old_own_pg_hit_r1 <= rel_old_own_pg_hit_c1;
      rel_old_own_q_hit_r1 <= rel_old_own_q_hit_c1;
      rel_ahead_pg_hit_r1 <= rel_ahead_pg_hit_c1;
      rel_ahead_q_hit_r1 <= rel_ahead_q_hit_c1;
      rel_adm_old_cells_r1 <= rel_adm_cells;
      rel_drain_old_r1 <= rel_drain_r3;
      rel_fwd_adm_pg_hit_r1 <= rel_fwd_adm_pg_hit_c1;
      rel_fwd_adm_q_hit_r1 <= rel_fwd_adm_q_hit_c1;
      rel_fwd_own_pg_hit_r1 <= rel_fwd_own_pg_hit_c1;
      rel_fwd_own_q_hit_r1 <= rel_fwd_own_q_hit_c1;
      rel_ahead_r1 <= rel_ahead_c1;
      rel_deq_queue_r1 <= rel_queue_c1;
      rel_ect_r1 <= req_ect;
      rel_discard_r1 <= req_discard;
    end
  end

  // R2: saturated sums of the reads, and the change by the groups in flight
  wire [NUM_LANES*NUM_SPANS*LEFT_W-1:0] rel_left_c2;
  wire [NUM_LANES*NUM_SPANS*LEFT_W-1:0] rel_left_n_c2;
  wire [NUM_LANES*NUM_SPANS*DELTA_W-1:0] rel_delta_c2;
  wire [NUM_LANES*NUM_LANES-1:0] rel_adm_pg_hit_c2;
  wire [NUM_LANES*NUM_LANES-1:0] rel_adm_q_hit_c2;
  wire [NUM_LANES*NUM_LANES-1:0] rel_own_pg_hit_c2;
  wire [NUM_LANES*NUM_LANES-1:0] rel_own_q_hit_c2;

  reg [NUM_LANES-1:0] rel_take_r2;
  reg [NUM_LANES*CELL_W-1:0] rel_cells_r2;
  reg [NUM_LANES*POOL_W-1:0] rel_pool_r2;

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_r2
      wire [PG_W-1:0] pg = rel_pg_r1[lane*PG_W+:PG_W];
      wire [QUEUE_W-1:0] queue = rel_queue_r1[lane*QUEUE_W+:QUEUE_W];
      wire [READ_W-1:0] rd_g = rel_rd_ghdrm_r1[lane*READ_W+:READ_W];
      wire [READ_W-1:0] rd_h = rel_rd_hdrm_r1[lane*READ_W+:READ_W];
      wire [READ_W-1:0] rd_s = rel_rd_shared_r1[lane*READ_W+:READ_W];
      wire [READ_W-1:0] rd_m = rel_rd_min_r1[lane*READ_W+:READ_W];
      wire [READ_W-1:0] rd_q = rel_rd_q_r1[lane*READ_W+:READ_W];
      wire [CELL_W-1:0] cells = rel_cells_r1[lane*CELL_W+:CELL_W];
      wire [4*SUM_W-1:0] pg_reads = {
        {(SUM_W - READ_W) {1'b0}}, rd_m, {(SUM_W - READ_W) {1'b0}}, rd_s,
        {(SUM_W - READ_W) {1'b0}}, rd_h, {(SUM_W - READ_W) {1'b0}}, rd_g
      };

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
        localparam NUM_READS = (span == SPAN_Q) ? 1 : span + 1;
        wire [NUM_READS*SUM_W-1:0] reads;
        wire [NUM_READS*LEFT_W-1:0] reads_n;
        wire [5*NUM_LANES*DELTA_W-1:0] group;
        wire [SUM_W-1:0] sum;
        wire [LEFT_W-1:0] sum_n;
        wire saturated;
        genvar read;

        if (span == SPAN_Q) begin : g_queue
          assign reads = {{(SUM_W - READ_W) {1'b0}}, rd_q};
        end else begin : g_pg
          assign reads = pg_reads[NUM_READS*SUM_W-1:0];
        end

        // the reads saturate as one sum; left_n also takes the lane's own
        // length, and only its low bits are kept, so its sum is narrower
        for (read = 0; read < NUM_READS; read = read + 1) begin : g_read
          assign reads_n[read*LEFT_W+:LEFT_W] = reads[read*SUM_W+:LEFT_W];
        end

        slb_sum #(
          .NUM_TERMS(NUM_READS),
          .WIDTH(SUM_W)
        ) u_sum (
          .terms(reads),
          .total(sum)
        );

        slb_sum #(
          .NUM_TERMS(NUM_READS + 2),
          .WIDTH(LEFT_W)
        ) u_sum_n (
          .terms({LEFT_ONE, ~{{(LEFT_W - CELL_W) {1'b0}}, cells}, reads_n}),
          .total(sum_n)
        );

        assign saturated = sum >= LEFT_CAP_SUM;
        assign rel_left_c2[(lane*NUM_SPANS+span)*LEFT_W+:LEFT_W] =
            saturated ? LEFT_CAP : sum[LEFT_W-1:0];
        assign rel_left_n_c2[(lane*NUM_SPANS+span)*LEFT_W+:LEFT_W] =
            saturated ? LEFT_N_CAP : sum_n;

        // groups t-3 and t-2 and the earlier lanes, kept apart from the
        // saturating sum; a subtracted term enters inverted and the constant
        // term adds the ones that complete its negation
        for (other = 0; other < NUM_LANES; other = other + 1) begin : g_src
          localparam HIT = lane * NUM_LANES + other;
          localparam TERM = 5 * other;
          wire old_add_hit;
          wire old_sub_hit;
          wire ahead_hit;
          wire add_hit;
          wire sub_hit;

          if (span == SPAN_Q) begin : g_queue
            assign old_add_hit = rel_old_adm_q_hit_r1[HIT];
            assign old_sub_hit = rel_old_own_q_hit_r1[HIT];
            assign ahead_hit = rel_ahead_q_hit_r1[HIT];
            assign add_hit = rel_fwd_adm_q_hit_r1[HIT];
            assign sub_hit = rel_fwd_own_q_hit_r1[HIT];
          end else begin : g_pg
            assign old_add_hit = rel_old_adm_pg_hit_r1[HIT];
            assign old_sub_hit = rel_old_own_pg_hit_r1[HIT];
            assign ahead_hit = rel_ahead_pg_hit_r1[HIT];
            assign add_hit = rel_fwd_adm_pg_hit_r1[HIT];
            assign sub_hit = rel_fwd_own_pg_hit_r1[HIT];
          end

          assign group[TERM*DELTA_W+:DELTA_W] = {{(DELTA_W - CELL_W) {1'b0}},
              {CELL_W{old_add_hit}} & rel_adm_old_cells_r1[(other*NUM_SPANS+span)*CELL_W+:CELL_W]};
          assign group[(TERM+1)*DELTA_W+:DELTA_W] = ~{{(DELTA_W - CELL_W) {1'b0}},
              {CELL_W{old_sub_hit}} & rel_drain_old_r1[(other*NUM_SPANS+span)*CELL_W+:CELL_W]};
          assign group[(TERM+2)*DELTA_W+:DELTA_W] = ~{{(DELTA_W - CELL_W) {1'b0}},
              {CELL_W{ahead_hit}} & rel_cells_r1[other*CELL_W+:CELL_W]};
          assign group[(TERM+3)*DELTA_W+:DELTA_W] = {{(DELTA_W - CELL_W) {1'b0}},
              {CELL_W{add_hit}} & rel_adm_cells[(other*NUM_SPANS+span)*CELL_W+:CELL_W]};
          assign group[(TERM+4)*DELTA_W+:DELTA_W] = ~{{(DELTA_W - CELL_W) {1'b0}},
              {CELL_W{sub_hit}} & rel_drain_r3[(other*NUM_SPANS+span)*CELL_W+:CELL_W]};
        end

        slb_sum #(
          .NUM_TERMS(5 * NUM_LANES + 1),
          .WIDTH(DELTA_W)
        ) u_delta (
          .terms({DELTA_ONES, group}),
          .total(rel_delta_c2[(lane*NUM_SPANS+span)*DELTA_W+:DELTA_W])
        );
      end
    end
  endgenerate

  reg [NUM_LANES*NUM_SPANS*LEFT_W-1:0] rel_left_r2;
  reg [NUM_LANES*NUM_SPANS*LEFT_W-1:0] rel_left_n_r2;
  reg [NUM_LANES*NUM_SPANS*DELTA_W-1:0] rel_delta_r2;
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
      rel_delta_r2 <= {(NUM_LANES * NUM_SPANS * DELTA_W) {1'b0}};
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
      rel_delta_r2 <= rel_delta_c2;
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

  // R3: add the change by groups t-3 and t-2 and admission group t-1, take out
  // release group t-1, clamp each span to the lane's length
  wire [NUM_LANES*NUM_SPANS*CELL_W-1:0] rel_drain_c3;
  wire [NUM_LANES*NUM_SPANS-1:0] rel_empty_c3;
  wire [NUM_LANES*NUM_SPANS-1:0] rel_short_c3;
  wire [NUM_LANES*NUM_PG_SPANS*CELL_W-1:0] rel_low_c3;

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_r3
      wire [CELL_W-1:0] cells = rel_cells_r2[lane*CELL_W+:CELL_W];

      genvar other;

      for (span = 0; span < NUM_SPANS; span = span + 1) begin : g_span
        wire [DELTA_W-1:0] delta_r2 = rel_delta_r2[(lane*NUM_SPANS+span)*DELTA_W+:DELTA_W];
        wire [LEFT_W-1:0] delta = {{(LEFT_W - DELTA_W) {delta_r2[DELTA_W-1]}}, delta_r2};
        wire [2*NUM_LANES*LEFT_W-1:0] group;
        wire [LEFT_W-1:0] left;
        wire [LEFT_W-1:0] left_n;

        for (other = 0; other < NUM_LANES; other = other + 1) begin : g_src
          wire add_hit;
          wire sub_hit;

          if (span == SPAN_Q) begin : g_queue
            assign add_hit = rel_adm_q_hit_r2[lane*NUM_LANES+other];
            assign sub_hit = rel_own_q_hit_r2[lane*NUM_LANES+other];
          end else begin : g_pg
            assign add_hit = rel_adm_pg_hit_r2[lane*NUM_LANES+other];
            assign sub_hit = rel_own_pg_hit_r2[lane*NUM_LANES+other];
          end

          assign group[(2*other)*LEFT_W+:LEFT_W] = {{(LEFT_W - CELL_W) {1'b0}},
              {CELL_W{add_hit}} & rel_adm_cells[(other*NUM_SPANS+span)*CELL_W+:CELL_W]};
          assign group[(2*other+1)*LEFT_W+:LEFT_W] = ~{{(LEFT_W - CELL_W) {1'b0}},
              {CELL_W{sub_hit}} & rel_drain_r3[(other*NUM_SPANS+span)*CELL_W+:CELL_W]};
        end

        slb_sum #(
          .NUM_TERMS(2 * NUM_LANES + 3),
          .WIDTH(LEFT_W)
        ) u_left (
          .terms({LEFT_ONES, delta, rel_left_r2[(lane*NUM_SPANS+span)*LEFT_W+:LEFT_W], group}),
          .total(left)
        );

        slb_sum #(
          .NUM_TERMS(2 * NUM_LANES + 3),
          .WIDTH(LEFT_W)
        ) u_left_n (
          .terms({LEFT_ONES, delta, rel_left_n_r2[(lane*NUM_SPANS+span)*LEFT_W+:LEFT_W], group}),
          .total(left_n)
        );

        // clamp to the length
        assign rel_empty_c3[lane*NUM_SPANS+span] = left[LEFT_W-1];
        assign rel_short_c3[lane*NUM_SPANS+span] = left_n[LEFT_W-1];
        if (span != SPAN_Q) begin : g_low
          assign rel_low_c3[(lane*NUM_PG_SPANS+span)*CELL_W+:CELL_W] = left[CELL_W-1:0];
        end
        assign rel_drain_c3[(lane*NUM_SPANS+span)*CELL_W+:CELL_W] =
            left[LEFT_W-1] ? {CELL_W{1'b0}} : left_n[LEFT_W-1] ? left[CELL_W-1:0] : cells;
      end
    end
  endgenerate

  // part of a counter between an outer and an inner span, the outer drain
  // less the inner one; the differences are taken from the low bits of left,
  // which come before its sign, by adders of their own, and the clamp cases
  // only select
  wire [NUM_LANES*NUM_PARTS*CELL_W-1:0] rel_part_c3;
  reg [NUM_LANES-1:0] rel_uflow_c3;

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_part
      wire [CELL_W-1:0] cells = rel_cells_r2[lane*CELL_W+:CELL_W];

      for (span = 0; span < NUM_PARTS; span = span + 1) begin : g_span
        localparam INNER = lane * NUM_SPANS + span;
        localparam OUTER = INNER + 1;
        localparam INNER_LOW = lane * NUM_PG_SPANS + span;
        wire [CELL_W-1:0] inner_low = rel_low_c3[INNER_LOW*CELL_W+:CELL_W];
        wire [CELL_W-1:0] outer_low = rel_low_c3[(INNER_LOW+1)*CELL_W+:CELL_W];
        wire [CELL_W-1:0] between;
        wire [CELL_W-1:0] rest;
        reg [CELL_W-1:0] part;

        slb_sum #(
          .NUM_TERMS(3),
          .WIDTH(CELL_W)
        ) u_between (
          .terms({CELL_ONE, ~inner_low, outer_low}),
          .total(between)
        );

        slb_sum #(
          .NUM_TERMS(3),
          .WIDTH(CELL_W)
        ) u_rest (
          .terms({CELL_ONE, ~inner_low, cells}),
          .total(rest)
        );

        always @* begin
          if (rel_empty_c3[OUTER]) begin
            part = {CELL_W{1'b0}};
          end else if (rel_short_c3[OUTER]) begin
            part = rel_empty_c3[INNER] ? outer_low : between;
          end else if (rel_empty_c3[INNER]) begin
            part = cells;
          end else if (rel_short_c3[INNER]) begin
            part = rest;
          end else begin
            part = {CELL_W{1'b0}};
          end
        end

        assign rel_part_c3[(span*NUM_LANES+lane)*CELL_W+:CELL_W] = part;
      end
    end
  endgenerate

  always @* begin
    for (i = 0; i < NUM_LANES; i = i + 1) begin
      rel_uflow_c3[i] = rel_take_r2[i] && (!rel_good_r2[i] || rel_short_c3[i*NUM_SPANS+SPAN_PG] ||
          rel_short_c3[i*NUM_SPANS+SPAN_Q]);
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
      rel_drain_hdrm_r3 <= rel_part_c3[PART_HDRM*NUM_LANES*CELL_W+:NUM_LANES*CELL_W];
      rel_drain_shared_r3 <= rel_part_c3[PART_SHARED*NUM_LANES*CELL_W+:NUM_LANES*CELL_W];
      rel_drain_min_r3 <= rel_part_c3[PART_MIN*NUM_LANES*CELL_W+:NUM_LANES*CELL_W];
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
      assign cm_level[lane*CELL_W+:CELL_W] =
          rel_drain_r3[(lane*NUM_SPANS+SPAN_GHS)*CELL_W+:CELL_W];
      assign cm_total[lane*CELL_W+:CELL_W] =
          rel_drain_r3[(lane*NUM_SPANS+SPAN_PG)*CELL_W+:CELL_W];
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

  reg [NUM_LANES-1:0] rel_good_r4;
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

  // response delay to t+6
  reg [NUM_LANES-1:0] rel_take_r4;
  reg [NUM_LANES-1:0] rel_uflow_r4;
  reg [NUM_LANES-1:0] rel_take_r5;
  reg [NUM_LANES-1:0] rel_uflow_r5;
  reg [NUM_LANES-1:0] rel_take_r6;
  reg [NUM_LANES-1:0] rel_uflow_r6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_good_r4 <= {NUM_LANES{1'b0}};
      rel_take_r4 <= {NUM_LANES{1'b0}};
      rel_uflow_r4 <= {NUM_LANES{1'b0}};
      rel_take_r5 <= {NUM_LANES{1'b0}};
      rel_uflow_r5 <= {NUM_LANES{1'b0}};
      rel_take_r6 <= {NUM_LANES{1'b0}};
      rel_uflow_r6 <= {NUM_LANES{1'b0}};
    end else begin
      rel_good_r4 <= rel_good_r3;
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
