module slb_adm_read (
  in_port,
  prio,
  eg_port,
  tc,
  length,
  cfg_port_en,
  cfg_min_limit,
  cfg_hdrm_limit,
  cfg_xoff_thr,
  pg_shift_up,
  pg_shift_dn,
  cfg_lossless,
  cnt_pg_min,
  cnt_pg_shared,
  cnt_pg_hdrm,
  cnt_pg_ghdrm,
  cnt_pg_pool,
  pool_free,
  cm_valid,
  cm_pg,
  cm_bucket,
  cm_cells,
  rel_cm_valid,
  rel_cm_pg,
  rel_cm_min,
  rel_cm_shared,
  rel_cm_hdrm,
  rel_level,
  len_ok,
  port_en,
  pg,
  queue,
  pool,
  lossless,
  shift_up,
  shift_dn,
  scale_up,
  scale_dn,
  min_limit,
  hdrm_limit,
  xoff_thr,
  pg_min,
  pg_shared,
  pg_hdrm,
  pg_ghdrm,
  free,
  free_up,
  shared_dn,
  cells_dn,
  delta_min,
  delta_hdrm,
  delta_level,
  delta_shared_dn
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  /* verilator lint_off UNUSEDPARAM */
  `include "slb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  parameter BASE_W = 20;
  parameter DELTA_W = 9;
  parameter TERM_SH_W = 13;
  parameter SHIFT_UP_W = 2;
  parameter SHIFT_DN_W = 3;

  localparam VEC_W = NUM_LANES * CELL_W;
  localparam LEVEL_W = CELL_W + 2;
  localparam LEVEL_VEC_W = NUM_LANES * LEVEL_W;
  localparam MAX_UP = (1 << SHIFT_UP_W) - 1;
  localparam MAX_DN = (1 << SHIFT_DN_W) - 1;
  localparam SCALE_UP_W = 1 << SHIFT_UP_W;
  localparam SCALE_DN_W = 1 << SHIFT_DN_W;
  localparam [31:0] PRIOS_WORD = NUM_PRIOS;
  localparam [PG_W-1:0] PRIOS_PER_PORT = PRIOS_WORD[PG_W-1:0];

  // request lane
  input wire [PORT_W-1:0] in_port;
  input wire [PRIO_W-1:0] prio;
  input wire [PORT_W-1:0] eg_port;
  input wire [PRIO_W-1:0] tc;
  input wire [LEN_W-1:0] length;

  // active thresholds and C(t)
  input wire [NUM_PORTS-1:0] cfg_port_en;
  input wire [NUM_PGS*CNT_W-1:0] cfg_min_limit;
  input wire [NUM_PGS*CNT_W-1:0] cfg_hdrm_limit;
  input wire [NUM_PGS*CNT_W-1:0] cfg_xoff_thr;
  input wire [NUM_PGS*SHIFT_UP_W-1:0] pg_shift_up;
  input wire [NUM_PGS*SHIFT_DN_W-1:0] pg_shift_dn;
  input wire [NUM_PGS-1:0] cfg_lossless;
  input wire [NUM_PGS*CNT_W-1:0] cnt_pg_min;
  input wire [NUM_PGS*CNT_W-1:0] cnt_pg_shared;
  input wire [NUM_PGS*CNT_W-1:0] cnt_pg_hdrm;
  input wire [NUM_PGS*CNT_W-1:0] cnt_pg_ghdrm;
  input wire [NUM_PGS*POOL_W-1:0] cnt_pg_pool;
  input wire [NUM_POOLS*BASE_W-1:0] pool_free;

  // admission and release groups t-3 on the commit buses
  input wire [NUM_LANES-1:0] cm_valid;
  input wire [NUM_LANES*PG_W-1:0] cm_pg;
  input wire [NUM_LANES*BUCKET_W-1:0] cm_bucket;
  input wire [VEC_W-1:0] cm_cells;
  input wire [NUM_LANES-1:0] rel_cm_valid;
  input wire [NUM_LANES*PG_W-1:0] rel_cm_pg;
  input wire [VEC_W-1:0] rel_cm_min;
  input wire [VEC_W-1:0] rel_cm_shared;
  input wire [VEC_W-1:0] rel_cm_hdrm;
  input wire [LEVEL_VEC_W-1:0] rel_level;

  // checks and reads
  output wire len_ok;
  output wire port_en;
  output wire [PG_W-1:0] pg;
  output wire [QUEUE_W-1:0] queue;
  output wire [POOL_W-1:0] pool;
  output wire lossless;
  output wire [SHIFT_UP_W-1:0] shift_up;
  output wire [SHIFT_DN_W-1:0] shift_dn;
  output wire [SCALE_UP_W-1:0] scale_up;
  output wire [SCALE_DN_W-1:0] scale_dn;
  output wire [CNT_W-1:0] min_limit;
  output wire [CNT_W-1:0] hdrm_limit;
  output wire [CNT_W-1:0] xoff_thr;
  output wire [CNT_W-1:0] pg_min;
  output wire [CNT_W-1:0] pg_shared;
  output wire [CNT_W-1:0] pg_hdrm;
  output wire [CNT_W-1:0] pg_ghdrm;

  // operands of the shared room, shifted here
  output wire [BASE_W-1:0] free;
  output wire [BASE_W+MAX_UP-1:0] free_up;
  output wire [CNT_W+MAX_DN-1:0] shared_dn;
  output wire [TERM_SH_W-1:0] cells_dn;

  // changes by group t-3
  output wire [DELTA_W-1:0] delta_min;
  output wire [DELTA_W-1:0] delta_hdrm;
  output wire [DELTA_W-1:0] delta_level;
  output wire [DELTA_W+MAX_DN-1:0] delta_shared_dn;

  // reads by the indices at the port
  assign pg = {{PRIO_W{1'b0}}, in_port} * PRIOS_PER_PORT + {{PORT_W{1'b0}}, prio};
  assign queue = {{PRIO_W{1'b0}}, eg_port} * PRIOS_PER_PORT + {{PORT_W{1'b0}}, tc};
  assign len_ok = length[LEN_W-1:CELL_W] == {(LEN_W - CELL_W) {1'b0}} &&
      length[CELL_W-1:0] != {CELL_W{1'b0}};
  assign port_en = cfg_port_en[in_port];
  assign pool = cnt_pg_pool[pg*POOL_W+:POOL_W];
  assign lossless = cfg_lossless[pg];
  assign min_limit = cfg_min_limit[pg*CNT_W+:CNT_W];
  assign hdrm_limit = cfg_hdrm_limit[pg*CNT_W+:CNT_W];
  assign xoff_thr = cfg_xoff_thr[pg*CNT_W+:CNT_W];
  assign pg_min = cnt_pg_min[pg*CNT_W+:CNT_W];
  assign pg_shared = cnt_pg_shared[pg*CNT_W+:CNT_W];
  assign pg_hdrm = cnt_pg_hdrm[pg*CNT_W+:CNT_W];
  assign pg_ghdrm = cnt_pg_ghdrm[pg*CNT_W+:CNT_W];

  // alpha comes decoded per pg, so only selects stand behind the lane index
  assign shift_up = pg_shift_up[pg*SHIFT_UP_W+:SHIFT_UP_W];
  assign shift_dn = pg_shift_dn[pg*SHIFT_DN_W+:SHIFT_DN_W];
  assign scale_up = {{(SCALE_UP_W - 1) {1'b0}}, 1'b1} << shift_up;
  assign scale_dn = {{(SCALE_DN_W - 1) {1'b0}}, 1'b1} << shift_dn;
  assign free = pool_free[pool*BASE_W+:BASE_W];
  assign free_up = {{MAX_UP{free[BASE_W-1]}}, free} << shift_up;
  assign shared_dn = {{MAX_DN{1'b0}}, pg_shared} << shift_dn;
  assign cells_dn = {{(TERM_SH_W - CELL_W) {1'b0}}, length[CELL_W-1:0]} << shift_dn;

  // group t-3, formed beside the reads
  wire [VEC_W-1:0] add_min;
  wire [VEC_W-1:0] add_shared;
  wire [VEC_W-1:0] add_hdrm;
  wire [VEC_W-1:0] add_level;
  wire [NUM_LANES-1:0] rel_hit;
  wire [VEC_W-1:0] sub_min;
  wire [VEC_W-1:0] sub_shared;
  wire [VEC_W-1:0] sub_hdrm;
  wire [LEVEL_VEC_W-1:0] sub_level;

  slb_adm_fwd #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_fwd (
    .pg(pg),
    .adm_valid(cm_valid),
    .adm_pg(cm_pg),
    .adm_bucket(cm_bucket),
    .adm_cells(cm_cells),
    .rel_valid(rel_cm_valid),
    .rel_pg(rel_cm_pg),
    .add_min(add_min),
    .add_shared(add_shared),
    .add_hdrm(add_hdrm),
    .add_level(add_level),
    .rel_hit(rel_hit)
  );

  genvar part;
  generate
    for (part = 0; part < NUM_LANES; part = part + 1) begin : g_part
      assign sub_min[part*CELL_W+:CELL_W] =
          {CELL_W{rel_hit[part]}} & rel_cm_min[part*CELL_W+:CELL_W];
      assign sub_shared[part*CELL_W+:CELL_W] =
          {CELL_W{rel_hit[part]}} & rel_cm_shared[part*CELL_W+:CELL_W];
      assign sub_hdrm[part*CELL_W+:CELL_W] =
          {CELL_W{rel_hit[part]}} & rel_cm_hdrm[part*CELL_W+:CELL_W];
      assign sub_level[part*LEVEL_W+:LEVEL_W] =
          {LEVEL_W{rel_hit[part]}} & rel_level[part*LEVEL_W+:LEVEL_W];
    end
  endgenerate

  wire [DELTA_W-1:0] add_min_sum;
  wire [DELTA_W-1:0] sub_min_sum;
  wire [DELTA_W-1:0] add_hdrm_sum;
  wire [DELTA_W-1:0] sub_hdrm_sum;
  wire [DELTA_W-1:0] add_level_sum;
  wire [DELTA_W-1:0] sub_level_sum;
  wire [DELTA_W-1:0] add_shared_sum;
  wire [DELTA_W-1:0] sub_shared_sum;

  slb_lane_sum #(
    .SUM_W(DELTA_W)
  ) u_add_min_sum (
    .fields(add_min),
    .sum(add_min_sum)
  );

  slb_lane_sum #(
    .SUM_W(DELTA_W)
  ) u_sub_min_sum (
    .fields(sub_min),
    .sum(sub_min_sum)
  );

  slb_lane_sum #(
    .SUM_W(DELTA_W)
  ) u_add_hdrm_sum (
    .fields(add_hdrm),
    .sum(add_hdrm_sum)
  );

  slb_lane_sum #(
    .SUM_W(DELTA_W)
  ) u_sub_hdrm_sum (
    .fields(sub_hdrm),
    .sum(sub_hdrm_sum)
  );

  slb_lane_sum #(
    .SUM_W(DELTA_W)
  ) u_add_level_sum (
    .fields(add_level),
    .sum(add_level_sum)
  );

  slb_lane_sum #(
    .FIELD_W(LEVEL_W),
    .SUM_W(DELTA_W)
  ) u_sub_level_sum (
    .fields(sub_level),
    .sum(sub_level_sum)
  );

  slb_lane_sum #(
    .SUM_W(DELTA_W)
  ) u_add_shared_sum (
    .fields(add_shared),
    .sum(add_shared_sum)
  );

  slb_lane_sum #(
    .SUM_W(DELTA_W)
  ) u_sub_shared_sum (
    .fields(sub_shared),
    .sum(sub_shared_sum)
  );

  assign delta_min = add_min_sum - sub_min_sum;
  assign delta_hdrm = add_hdrm_sum - sub_hdrm_sum;
  assign delta_level = add_level_sum - sub_level_sum;
  wire [DELTA_W-1:0] delta_shared = add_shared_sum - sub_shared_sum;
  assign delta_shared_dn = {{MAX_DN{delta_shared[DELTA_W-1]}}, delta_shared} << shift_dn;

endmodule
