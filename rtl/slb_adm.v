module slb_adm (
  clk,
  rst_n,
  ready,
  req_valid,
  req_in_port,
  req_prio,
  req_eg_port,
  req_tc,
  req_cells,
  rsp_valid,
  rsp_admit,
  rsp_bucket,
  rsp_reason,
  evt_lossless_drop,
  cfg_port_en,
  cfg_min_limit,
  cfg_hdrm_limit,
  cfg_xoff_thr,
  cfg_alpha,
  cfg_lossless,
  cfg_pool_size,
  cfg_ghdrm_size,
  cnt_pg_min,
  cnt_pg_shared,
  cnt_pg_hdrm,
  cnt_pg_ghdrm,
  cnt_pg_pool,
  cnt_pool_used,
  cnt_ghdrm_used,
  cnt_total,
  cm_valid,
  cm_pg,
  cm_pool,
  cm_queue,
  cm_bucket,
  cm_cells,
  cm_xoff,
  rv_valid,
  rv_pg,
  rv_queue,
  pg_busy,
  rel_cm_valid,
  rel_cm_pg,
  rel_cm_pool,
  rel_cm_min,
  rel_cm_shared,
  rel_cm_hdrm,
  rel_cm_ghdrm,
  rel_rv_valid,
  rel_rv_pg,
  rel_rv_pool
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  /* verilator lint_off UNUSEDPARAM */
  `include "slb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ready;

  // request and response lanes
  input wire [NUM_LANES-1:0] req_valid;
  input wire [NUM_LANES*PORT_W-1:0] req_in_port;
  input wire [NUM_LANES*PRIO_W-1:0] req_prio;
  input wire [NUM_LANES*PORT_W-1:0] req_eg_port;
  input wire [NUM_LANES*PRIO_W-1:0] req_tc;
  input wire [NUM_LANES*LEN_W-1:0] req_cells;
  output reg [NUM_LANES-1:0] rsp_valid;
  output reg [NUM_LANES-1:0] rsp_admit;
  output reg [NUM_LANES*BUCKET_W-1:0] rsp_bucket;
  output reg [NUM_LANES*REASON_W-1:0] rsp_reason;
  output reg [NUM_LANES-1:0] evt_lossless_drop;

  // active thresholds
  input wire [NUM_PORTS-1:0] cfg_port_en;
  input wire [NUM_PGS*CNT_W-1:0] cfg_min_limit;
  input wire [NUM_PGS*CNT_W-1:0] cfg_hdrm_limit;
  input wire [NUM_PGS*CNT_W-1:0] cfg_xoff_thr;
  input wire [NUM_PGS*ALPHA_W-1:0] cfg_alpha;
  input wire [NUM_PGS-1:0] cfg_lossless;
  input wire [NUM_POOLS*CNT_W-1:0] cfg_pool_size;
  input wire [CNT_W-1:0] cfg_ghdrm_size;

  // committed state
  input wire [NUM_PGS*CNT_W-1:0] cnt_pg_min;
  input wire [NUM_PGS*CNT_W-1:0] cnt_pg_shared;
  input wire [NUM_PGS*CNT_W-1:0] cnt_pg_hdrm;
  input wire [NUM_PGS*CNT_W-1:0] cnt_pg_ghdrm;
  input wire [NUM_PGS*POOL_W-1:0] cnt_pg_pool;
  input wire [NUM_POOLS*CNT_W-1:0] cnt_pool_used;
  input wire [CNT_W-1:0] cnt_ghdrm_used;
  input wire [CNT_W-1:0] cnt_total;

  // commit bus and resolving group
  output wire [NUM_LANES-1:0] cm_valid;
  output wire [NUM_LANES*PG_W-1:0] cm_pg;
  output wire [NUM_LANES*POOL_W-1:0] cm_pool;
  output wire [NUM_LANES*QUEUE_W-1:0] cm_queue;
  output wire [NUM_LANES*BUCKET_W-1:0] cm_bucket;
  output wire [NUM_LANES*CELL_W-1:0] cm_cells;
  output wire [NUM_LANES-1:0] cm_xoff;
  output wire [NUM_LANES-1:0] rv_valid;
  output wire [NUM_LANES*PG_W-1:0] rv_pg;
  output wire [NUM_LANES*QUEUE_W-1:0] rv_queue;
  output reg [NUM_PGS-1:0] pg_busy;

  // release commit bus and resolving group
  input wire [NUM_LANES-1:0] rel_cm_valid;
  input wire [NUM_LANES*PG_W-1:0] rel_cm_pg;
  input wire [NUM_LANES*POOL_W-1:0] rel_cm_pool;
  input wire [NUM_LANES*CELL_W-1:0] rel_cm_min;
  input wire [NUM_LANES*CELL_W-1:0] rel_cm_shared;
  input wire [NUM_LANES*CELL_W-1:0] rel_cm_hdrm;
  input wire [NUM_LANES*CELL_W-1:0] rel_cm_ghdrm;
  input wire [NUM_LANES-1:0] rel_rv_valid;
  input wire [NUM_LANES*PG_W-1:0] rel_rv_pg;
  input wire [NUM_LANES*POOL_W-1:0] rel_rv_pool;

  // Rooms are computed at full width in A1 and A2, then saturated to widths
  // that stay exact over five earlier admissions and three releases of 63
  // cells in either direction (17 bits for the shared room at alpha 1/128).
  localparam BASE_W = 20;
  localparam DELTA_W = 9;
  localparam WIDE_W = 26;
  localparam ROOM_W = 10;
  localparam ROOM_SH_W = 17;
  localparam CAND_W = ROOM_W + 1;
  localparam CAND_SH_W = ROOM_SH_W + 1;
  localparam TERM_SH_W = 13;
  localparam CREDIT_W = 9;
  localparam NET_W = CREDIT_W + 1;
  localparam SHIFT_UP_W = 2;
  localparam SHIFT_DN_W = 3;
  localparam VEC_W = NUM_LANES * CELL_W;
  localparam LEVEL_W = CELL_W + 2;
  localparam LEVEL_VEC_W = NUM_LANES * LEVEL_W;
  localparam MAX_UP = (1 << SHIFT_UP_W) - 1;
  localparam MAX_DN = (1 << SHIFT_DN_W) - 1;
  localparam SCALE_UP_W = 1 << SHIFT_UP_W;
  localparam SCALE_DN_W = 1 << SHIFT_DN_W;

  // candidate rooms of lane k start at CAND_BASE * (2^k - 1), 2^(NUM_LANES + k) of them
  localparam CAND_BASE = 1 << NUM_LANES;

  localparam NUM_TERMS_MAX = 2 * NUM_LANES - 1;
  // lane k has NUM_LANES + k candidate terms, the first at TERM_BASE(k)
  localparam NUM_MATCHES = NUM_LANES * NUM_LANES + ((NUM_LANES * (NUM_LANES - 1)) >> 1);
  localparam NUM_CANDS = CAND_BASE * (CAND_BASE - 1);

  localparam [BASE_W-1:0] BASE_BUFFER = BUFFER_CELLS;

  function [BASE_W-1:0] base_cnt;
    input [CNT_W-1:0] value;
    begin
      base_cnt = {{(BASE_W - CNT_W) {1'b0}}, value};
    end
  endfunction

  integer busy_lane;
  integer check_lane;
  integer drop_lane;
  genvar k;

  // stage registers that an earlier stage reads, declared ahead of it
  reg [NUM_LANES-1:0] adm_req_a2;
  reg [NUM_LANES-1:0] adm_len_ok_a2;
  reg [NUM_LANES-1:0] adm_port_en_a2;
  reg [NUM_LANES*PG_W-1:0] adm_pg_a2;
  reg [NUM_LANES*QUEUE_W-1:0] adm_queue_a2;
  reg [VEC_W-1:0] adm_cells_a2;
  reg [NUM_LANES*POOL_W-1:0] adm_pool_a2;
  reg [NUM_LANES-1:0] adm_lossless_a2;
  reg [NUM_LANES*SCALE_UP_W-1:0] adm_scale_up_a2;
  reg [NUM_LANES*SCALE_DN_W-1:0] adm_scale_dn_a2;
  reg [NUM_LANES*CNT_W-1:0] adm_min_limit_a2;
  reg [NUM_LANES*CNT_W-1:0] adm_hdrm_limit_a2;
  reg [NUM_LANES*CNT_W-1:0] adm_xoff_thr_a2;
  reg [NUM_LANES*CNT_W-1:0] adm_pg_min_a2;
  reg [NUM_LANES*CNT_W-1:0] adm_pg_shared_a2;
  reg [NUM_LANES*CNT_W-1:0] adm_pg_hdrm_a2;
  reg [NUM_LANES*CNT_W-1:0] adm_pg_ghdrm_a2;
  reg [NUM_LANES*NUM_LANES-1:0] adm_cm_pg_hit_a2;
  reg [NUM_LANES*NUM_LANES-1:0] adm_cm_pool_hit_a2;
  reg [NUM_LANES*NUM_LANES-1:0] adm_rel_pg_hit_a2;
  reg [NUM_LANES*NUM_LANES-1:0] adm_rel_pool_hit_a2;
  reg [NUM_MATCHES*CELL_W-1:0] adm_term_pg_a2;
  reg [NUM_MATCHES*CELL_W-1:0] adm_term_pool_a2;
  reg [NUM_MATCHES*TERM_SH_W-1:0] adm_term_shared_pool_a2;
  reg [NUM_MATCHES*TERM_SH_W-1:0] adm_term_shared_pg_a2;
  reg [NUM_LANES*DELTA_W-1:0] adm_delta_min_a2;
  reg [NUM_LANES*DELTA_W-1:0] adm_delta_hdrm_a2;
  reg [NUM_LANES*DELTA_W-1:0] adm_delta_level_a2;
  reg [NUM_LANES*(DELTA_W+MAX_DN)-1:0] adm_delta_shared_dn_a2;
  reg [NUM_LANES*NUM_LANES*TERM_SH_W-1:0] adm_cm_term_pool_a2;
  reg [NUM_LANES*NUM_LANES*TERM_SH_W-1:0] adm_cm_term_pg_a2;
  reg [NUM_LANES*BASE_W-1:0] adm_free_a2;
  reg [NUM_LANES*(BASE_W+MAX_UP)-1:0] adm_free_up_a2;
  reg [NUM_LANES*(CNT_W+MAX_DN)-1:0] adm_shared_dn_a2;
  reg [NUM_LANES*TERM_SH_W-1:0] adm_cells_dn_a2;
  reg [NUM_LANES-1:0] adm_rel_valid_a2;
  reg [BASE_W-1:0] adm_ghdrm_free_a2;
  reg [BASE_W-1:0] adm_total_free_a2;

  reg [NUM_LANES-1:0] adm_req_a3;
  reg [NUM_LANES-1:0] adm_valid_a3;
  reg [NUM_LANES-1:0] adm_len_ok_a3;
  reg [NUM_LANES-1:0] adm_port_en_a3;
  reg [NUM_LANES*PG_W-1:0] adm_pg_a3;
  reg [NUM_LANES*QUEUE_W-1:0] adm_queue_a3;
  reg [VEC_W-1:0] adm_cells_a3;
  reg [NUM_LANES*POOL_W-1:0] adm_pool_a3;
  reg [NUM_LANES-1:0] adm_lossless_a3;
  reg [NUM_LANES-1:0] adm_req_a4;
  reg [NUM_LANES-1:0] adm_take_min_a4;
  reg [NUM_LANES-1:0] adm_take_shared_a4;
  reg [NUM_LANES-1:0] adm_take_hdrm_a4;
  reg [NUM_LANES-1:0] adm_take_ghdrm_a4;
  reg [NUM_LANES-1:0] adm_checked_a4;
  reg [NUM_LANES*REASON_W-1:0] adm_check_reason_a4;
  reg [NUM_LANES-1:0] adm_total_ok_a4;
  reg [NUM_LANES-1:0] adm_xoff_a4;
  reg [NUM_LANES*PG_W-1:0] adm_pg_a4;
  reg [NUM_LANES*QUEUE_W-1:0] adm_queue_a4;
  reg [VEC_W-1:0] adm_cells_a4;
  reg [NUM_LANES*POOL_W-1:0] adm_pool_a4;
  reg [NUM_LANES-1:0] adm_lossless_a4;

  wire [NUM_LANES-1:0] adm_admit_a4 = adm_take_min_a4 | adm_take_shared_a4 |
      adm_take_hdrm_a4 | adm_take_ghdrm_a4;
  wire [NUM_LANES*BUCKET_W-1:0] adm_bucket_a4;

  // The commit buses carry group t-3 while group t is in A1 and group t-2
  // while it is in A2, so both stages forward from the same buses. A1 forms
  // the changes of group t-3 beside the reads and A2 adds both groups.
  wire [VEC_W-1:0] adm_admit_cells_cm;
  wire [VEC_W-1:0] adm_ghdrm_cells_cm;
  wire [VEC_W-1:0] rel_all_min_cm;
  wire [VEC_W-1:0] rel_all_shared_cm;
  wire [VEC_W-1:0] rel_all_hdrm_cm;
  wire [VEC_W-1:0] rel_all_ghdrm_cm;
  wire [LEVEL_VEC_W-1:0] rel_level_cm;
  wire [LEVEL_VEC_W-1:0] rel_total_cm;

  generate
    for (k = 0; k < NUM_LANES; k = k + 1) begin : g_cm
      assign adm_bucket_a4[k*BUCKET_W+:BUCKET_W] = adm_take_ghdrm_a4[k] ? BUCKET_GHDRM :
          adm_take_hdrm_a4[k] ? BUCKET_HDRM :
          adm_take_shared_a4[k] ? BUCKET_SHARED : BUCKET_MIN;
      assign adm_admit_cells_cm[k*CELL_W+:CELL_W] =
          {CELL_W{adm_admit_a4[k]}} & adm_cells_a4[k*CELL_W+:CELL_W];
      assign adm_ghdrm_cells_cm[k*CELL_W+:CELL_W] =
          {CELL_W{adm_take_ghdrm_a4[k]}} & adm_cells_a4[k*CELL_W+:CELL_W];
      assign rel_all_min_cm[k*CELL_W+:CELL_W] =
          {CELL_W{rel_cm_valid[k]}} & rel_cm_min[k*CELL_W+:CELL_W];
      assign rel_all_shared_cm[k*CELL_W+:CELL_W] =
          {CELL_W{rel_cm_valid[k]}} & rel_cm_shared[k*CELL_W+:CELL_W];
      assign rel_all_hdrm_cm[k*CELL_W+:CELL_W] =
          {CELL_W{rel_cm_valid[k]}} & rel_cm_hdrm[k*CELL_W+:CELL_W];
      assign rel_all_ghdrm_cm[k*CELL_W+:CELL_W] =
          {CELL_W{rel_cm_valid[k]}} & rel_cm_ghdrm[k*CELL_W+:CELL_W];

      // the parts of one release add up to at most its length
      assign rel_level_cm[k*LEVEL_W+:LEVEL_W] = {2'b00, rel_cm_shared[k*CELL_W+:CELL_W]} +
          {2'b00, rel_cm_hdrm[k*CELL_W+:CELL_W]} + {2'b00, rel_cm_ghdrm[k*CELL_W+:CELL_W]};
      assign rel_total_cm[k*LEVEL_W+:LEVEL_W] = {2'b00, rel_cm_min[k*CELL_W+:CELL_W]} +
          rel_level_cm[k*LEVEL_W+:LEVEL_W];
    end
  endgenerate

  // pool, global headroom and buffer space left before the group
  // A subtracted word enters inverted, and the ones that complete its
  // negation are folded into the constant word.
  localparam [BASE_W-1:0] NEG_ONES = 1 + NUM_LANES;
  localparam [BASE_W-1:0] BUFFER_ONES = BASE_BUFFER + NEG_ONES;

  function [NUM_LANES*BASE_W-1:0] base_lanes;
    input [VEC_W-1:0] value;
    input invert;
    integer lane;
    begin
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
        base_lanes[lane*BASE_W+:BASE_W] = {BASE_W{invert}} ^
            {{(BASE_W - CELL_W) {1'b0}}, value[lane*CELL_W+:CELL_W]};
      end
    end
  endfunction

  wire [CREDIT_W-1:0] adm_ghdrm_sum_cm;
  wire [CREDIT_W-1:0] adm_admit_sum_cm;

  slb_lane_sum #(
    .SUM_W(CREDIT_W)
  ) u_adm_ghdrm_sum (
    .fields(adm_ghdrm_cells_cm),
    .sum(adm_ghdrm_sum_cm)
  );

  slb_lane_sum #(
    .SUM_W(CREDIT_W)
  ) u_adm_admit_sum (
    .fields(adm_admit_cells_cm),
    .sum(adm_admit_sum_cm)
  );

  wire [NUM_POOLS*BASE_W-1:0] adm_pool_free_a1;
  wire [BASE_W-1:0] adm_ghdrm_free_a1;
  wire [BASE_W-1:0] adm_total_free_a1;

  slb_sum #(
    .NUM_TERMS(3 + 2 * NUM_LANES),
    .WIDTH(BASE_W)
  ) u_ghdrm_free (
    .terms({
      base_lanes(rel_all_ghdrm_cm, 1'b0),
      base_lanes(adm_ghdrm_cells_cm, 1'b1),
      ~base_cnt(cnt_ghdrm_used),
      base_cnt(cfg_ghdrm_size),
      NEG_ONES
    }),
    .total(adm_ghdrm_free_a1)
  );

  slb_sum #(
    .NUM_TERMS(2 + 5 * NUM_LANES),
    .WIDTH(BASE_W)
  ) u_total_free (
    .terms({
      base_lanes(rel_all_ghdrm_cm, 1'b0),
      base_lanes(rel_all_hdrm_cm, 1'b0),
      base_lanes(rel_all_shared_cm, 1'b0),
      base_lanes(rel_all_min_cm, 1'b0),
      base_lanes(adm_admit_cells_cm, 1'b1),
      ~base_cnt(cnt_total),
      BUFFER_ONES
    }),
    .total(adm_total_free_a1)
  );

  generate
    for (k = 0; k < NUM_POOLS; k = k + 1) begin : g_pool
      wire [VEC_W-1:0] add_cells;
      wire [VEC_W-1:0] sub_cells;
      genvar lane;
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
        assign add_cells[lane*CELL_W+:CELL_W] = {CELL_W{adm_take_shared_a4[lane] &&
            adm_pool_a4[lane*POOL_W+:POOL_W] == k}} & adm_cells_a4[lane*CELL_W+:CELL_W];
        assign sub_cells[lane*CELL_W+:CELL_W] = {CELL_W{rel_cm_valid[lane] &&
            rel_cm_pool[lane*POOL_W+:POOL_W] == k}} & rel_cm_shared[lane*CELL_W+:CELL_W];
      end

      slb_sum #(
        .NUM_TERMS(3 + 2 * NUM_LANES),
        .WIDTH(BASE_W)
      ) u_free (
        .terms({
          base_lanes(sub_cells, 1'b0),
          base_lanes(add_cells, 1'b1),
          ~base_cnt(cnt_pool_used[k*CNT_W+:CNT_W]),
          base_cnt(cfg_pool_size[k*CNT_W+:CNT_W]),
          NEG_ONES
        }),
        .total(adm_pool_free_a1[k*BASE_W+:BASE_W])
      );
    end
  endgenerate

  // alpha of every pg, decoded ahead of the reads
  wire [NUM_PGS*SHIFT_UP_W-1:0] adm_pg_shift_up;
  wire [NUM_PGS*SHIFT_DN_W-1:0] adm_pg_shift_dn;

  slb_adm_alpha #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS),
    .SHIFT_UP_W(SHIFT_UP_W),
    .SHIFT_DN_W(SHIFT_DN_W)
  ) u_alpha (
    .cfg_alpha(cfg_alpha),
    .shift_up(adm_pg_shift_up),
    .shift_dn(adm_pg_shift_dn)
  );

  // A1: checks, reads by the indices at the port, group t-3

  wire [NUM_LANES-1:0] adm_req_a1 = req_valid & {NUM_LANES{ready}};
  wire [NUM_LANES-1:0] adm_len_ok_a1;
  wire [NUM_LANES-1:0] adm_port_en_a1;
  wire [NUM_LANES*PG_W-1:0] adm_pg_a1;
  wire [NUM_LANES*QUEUE_W-1:0] adm_queue_a1;
  wire [VEC_W-1:0] adm_cells_a1;
  wire [NUM_LANES*POOL_W-1:0] adm_pool_a1;
  wire [NUM_LANES-1:0] adm_lossless_a1;
  wire [NUM_LANES*SCALE_UP_W-1:0] adm_scale_up_a1;
  wire [NUM_LANES*SCALE_DN_W-1:0] adm_scale_dn_a1;
  wire [NUM_LANES*CNT_W-1:0] adm_min_limit_a1;
  wire [NUM_LANES*CNT_W-1:0] adm_hdrm_limit_a1;
  wire [NUM_LANES*CNT_W-1:0] adm_xoff_thr_a1;
  wire [NUM_LANES*CNT_W-1:0] adm_pg_min_a1;
  wire [NUM_LANES*CNT_W-1:0] adm_pg_shared_a1;
  wire [NUM_LANES*CNT_W-1:0] adm_pg_hdrm_a1;
  wire [NUM_LANES*CNT_W-1:0] adm_pg_ghdrm_a1;
  wire [NUM_LANES*BASE_W-1:0] adm_free_a1;
  wire [NUM_LANES*(BASE_W+MAX_UP)-1:0] adm_free_up_a1;
  wire [NUM_LANES*(CNT_W+MAX_DN)-1:0] adm_shared_dn_a1;
  wire [NUM_LANES*TERM_SH_W-1:0] adm_cells_dn_a1;
  wire [NUM_LANES*NUM_LANES-1:0] adm_cm_pg_hit_a1;
  wire [NUM_LANES*NUM_LANES-1:0] adm_cm_pool_hit_a1;
  wire [NUM_LANES*NUM_LANES-1:0] adm_rel_pg_hit_a1;
  wire [NUM_LANES*NUM_LANES-1:0] adm_rel_pool_hit_a1;
  wire [NUM_MATCHES*CELL_W-1:0] adm_term_pg_a1;
  wire [NUM_MATCHES*CELL_W-1:0] adm_term_pool_a1;
  wire [NUM_MATCHES*TERM_SH_W-1:0] adm_term_shared_pool_a1;
  wire [NUM_MATCHES*TERM_SH_W-1:0] adm_term_shared_pg_a1;
  wire [NUM_LANES*DELTA_W-1:0] adm_delta_min_a1;
  wire [NUM_LANES*DELTA_W-1:0] adm_delta_hdrm_a1;
  wire [NUM_LANES*DELTA_W-1:0] adm_delta_level_a1;
  wire [NUM_LANES*(DELTA_W+MAX_DN)-1:0] adm_delta_shared_dn_a1;
  wire [NUM_LANES*NUM_LANES*TERM_SH_W-1:0] adm_cm_term_pool_a1;
  wire [NUM_LANES*NUM_LANES*TERM_SH_W-1:0] adm_cm_term_pg_a1;

  generate
    for (k = 0; k < NUM_LANES; k = k + 1) begin : g_a1
      wire [PG_W-1:0] pg;
      wire [POOL_W-1:0] pool;
      wire [SHIFT_UP_W-1:0] shift_up;
      wire [SHIFT_DN_W-1:0] shift_dn;

      slb_adm_read #(
        .NUM_PORTS(NUM_PORTS),
        .NUM_PRIOS(NUM_PRIOS),
        .BASE_W(BASE_W),
        .DELTA_W(DELTA_W),
        .TERM_SH_W(TERM_SH_W),
        .SHIFT_UP_W(SHIFT_UP_W),
        .SHIFT_DN_W(SHIFT_DN_W)
      ) u_read (
        .in_port(req_in_port[k*PORT_W+:PORT_W]),
        .prio(req_prio[k*PRIO_W+:PRIO_W]),
        .eg_port(req_eg_port[k*PORT_W+:PORT_W]),
        .tc(req_tc[k*PRIO_W+:PRIO_W]),
        .length(req_cells[k*LEN_W+:LEN_W]),
        .cfg_port_en(cfg_port_en),
        .cfg_min_limit(cfg_min_limit),
        .cfg_hdrm_limit(cfg_hdrm_limit),
        .cfg_xoff_thr(cfg_xoff_thr),
        .pg_shift_up(adm_pg_shift_up),
        .pg_shift_dn(adm_pg_shift_dn),
        .cfg_lossless(cfg_lossless),
        .cnt_pg_min(cnt_pg_min),
        .cnt_pg_shared(cnt_pg_shared),
        .cnt_pg_hdrm(cnt_pg_hdrm),
        .cnt_pg_ghdrm(cnt_pg_ghdrm),
        .cnt_pg_pool(cnt_pg_pool),
        .pool_free(adm_pool_free_a1),
        .cm_valid(adm_admit_a4),
        .cm_pg(adm_pg_a4),
        .cm_bucket(adm_bucket_a4),
        .cm_cells(adm_cells_a4),
        .rel_cm_valid(rel_cm_valid),
        .rel_cm_pg(rel_cm_pg),
        .rel_cm_min(rel_cm_min),
        .rel_cm_shared(rel_cm_shared),
        .rel_cm_hdrm(rel_cm_hdrm),
        .rel_level(rel_level_cm),
        .len_ok(adm_len_ok_a1[k]),
        .port_en(adm_port_en_a1[k]),
        .pg(pg),
        .queue(adm_queue_a1[k*QUEUE_W+:QUEUE_W]),
        .pool(pool),
        .lossless(adm_lossless_a1[k]),
        .shift_up(shift_up),
        .shift_dn(shift_dn),
        .scale_up(adm_scale_up_a1[k*SCALE_UP_W+:SCALE_UP_W]),
        .scale_dn(adm_scale_dn_a1[k*SCALE_DN_W+:SCALE_DN_W]),
        .min_limit(adm_min_limit_a1[k*CNT_W+:CNT_W]),
        .hdrm_limit(adm_hdrm_limit_a1[k*CNT_W+:CNT_W]),
        .xoff_thr(adm_xoff_thr_a1[k*CNT_W+:CNT_W]),
        .pg_min(adm_pg_min_a1[k*CNT_W+:CNT_W]),
        .pg_shared(adm_pg_shared_a1[k*CNT_W+:CNT_W]),
        .pg_hdrm(adm_pg_hdrm_a1[k*CNT_W+:CNT_W]),
        .pg_ghdrm(adm_pg_ghdrm_a1[k*CNT_W+:CNT_W]),
        .free(adm_free_a1[k*BASE_W+:BASE_W]),
        .free_up(adm_free_up_a1[k*(BASE_W+MAX_UP)+:BASE_W+MAX_UP]),
        .shared_dn(adm_shared_dn_a1[k*(CNT_W+MAX_DN)+:CNT_W+MAX_DN]),
        .cells_dn(adm_cells_dn_a1[k*TERM_SH_W+:TERM_SH_W]),
        .delta_min(adm_delta_min_a1[k*DELTA_W+:DELTA_W]),
        .delta_hdrm(adm_delta_hdrm_a1[k*DELTA_W+:DELTA_W]),
        .delta_level(adm_delta_level_a1[k*DELTA_W+:DELTA_W]),
        .delta_shared_dn(adm_delta_shared_dn_a1[k*(DELTA_W+MAX_DN)+:DELTA_W+MAX_DN])
      );

      assign adm_pg_a1[k*PG_W+:PG_W] = pg;
      assign adm_pool_a1[k*POOL_W+:POOL_W] = pool;
      assign adm_cells_a1[k*CELL_W+:CELL_W] = req_cells[k*LEN_W+:CELL_W];

      // group t-2 is in A3 and on rel_rv_*, and commits in the next clock
      genvar lane;
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_hit
        localparam HIT = k * NUM_LANES + lane;
        wire cm_pg_hit = adm_pg_a3[lane*PG_W+:PG_W] == pg;
        wire cm_pool_hit = adm_pool_a3[lane*POOL_W+:POOL_W] == pool;
        wire [TERM_SH_W-1:0] cm_length = {{(TERM_SH_W - CELL_W) {1'b0}},
            adm_cells_a3[lane*CELL_W+:CELL_W]};
        assign adm_cm_pg_hit_a1[HIT] = cm_pg_hit;
        assign adm_cm_pool_hit_a1[HIT] = cm_pool_hit;
        assign adm_cm_term_pool_a1[HIT*TERM_SH_W+:TERM_SH_W] =
            {TERM_SH_W{cm_pool_hit}} & (cm_length << shift_up);
        assign adm_cm_term_pg_a1[HIT*TERM_SH_W+:TERM_SH_W] =
            {TERM_SH_W{cm_pg_hit}} & (cm_length << shift_dn);
        assign adm_rel_pg_hit_a1[k*NUM_LANES+lane] = rel_rv_valid[lane] &&
            rel_rv_pg[lane*PG_W+:PG_W] == pg;
        assign adm_rel_pool_hit_a1[k*NUM_LANES+lane] = rel_rv_valid[lane] &&
            rel_rv_pool[lane*POOL_W+:POOL_W] == pool;
      end

      // earlier lanes of the candidate terms: group t-1, then this group
      localparam TERM_BASE = NUM_LANES * k + ((k * (k - 1)) >> 1);
      genvar term;
      for (term = 0; term < NUM_LANES + k; term = term + 1) begin : g_term
        wire same_pg;
        wire same_pool;
        wire [CELL_W-1:0] term_n;
        if (term < NUM_LANES) begin : g_prev
          assign same_pg = adm_pg_a2[term*PG_W+:PG_W] == pg;
          assign same_pool = adm_pool_a2[term*POOL_W+:POOL_W] == pool;
          assign term_n = adm_cells_a2[term*CELL_W+:CELL_W];
        end else begin : g_this
          assign same_pg = adm_pg_a1[(term-NUM_LANES)*PG_W+:PG_W] == pg;
          assign same_pool = adm_pool_a1[(term-NUM_LANES)*POOL_W+:POOL_W] == pool;
          assign term_n = adm_cells_a1[(term-NUM_LANES)*CELL_W+:CELL_W];
        end
        wire [TERM_SH_W-1:0] term_wide = {{(TERM_SH_W - CELL_W) {1'b0}}, term_n};
        assign adm_term_pg_a1[(TERM_BASE+term)*CELL_W+:CELL_W] = {CELL_W{same_pg}} & term_n;
        assign adm_term_pool_a1[(TERM_BASE+term)*CELL_W+:CELL_W] = {CELL_W{same_pool}} & term_n;
        assign adm_term_shared_pool_a1[(TERM_BASE+term)*TERM_SH_W+:TERM_SH_W] =
            {TERM_SH_W{same_pool}} & (term_wide << shift_up);
        assign adm_term_shared_pg_a1[(TERM_BASE+term)*TERM_SH_W+:TERM_SH_W] =
            {TERM_SH_W{same_pg}} & (term_wide << shift_dn);
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_req_a2 <= {NUM_LANES{1'b0}};
      adm_len_ok_a2 <= {NUM_LANES{1'b0}};
      adm_port_en_a2 <= {NUM_LANES{1'b0}};
      adm_pg_a2 <= {(NUM_LANES * PG_W) {1'b0}};
      adm_queue_a2 <= {(NUM_LANES * QUEUE_W) {1'b0}};
      adm_cells_a2 <= {VEC_W{1'b0}};
      adm_pool_a2 <= {(NUM_LANES * POOL_W) {1'b0}};
      adm_lossless_a2 <= {NUM_LANES{1'b0}};
      adm_rel_valid_a2 <= {NUM_LANES{1'b0}};
    end else begin
      adm_req_a2 <= adm_req_a1;
      adm_len_ok_a2 <= adm_len_ok_a1;
      adm_port_en_a2 <= adm_port_en_a1;
      adm_pg_a2 <= adm_pg_a1;
      adm_queue_a2 <= adm_queue_a1;
      adm_cells_a2 <= adm_cells_a1;
      adm_pool_a2 <= adm_pool_a1;
      adm_lossless_a2 <= adm_lossless_a1;
      adm_rel_valid_a2 <= rel_rv_valid;
    end
  end

  always @(posedge clk) begin
    adm_scale_up_a2 <= adm_scale_up_a1;
    adm_scale_dn_a2 <= adm_scale_dn_a1;
    adm_min_limit_a2 <= adm_min_limit_a1;
    adm_hdrm_limit_a2 <= adm_hdrm_limit_a1;
    adm_xoff_thr_a2 <= adm_xoff_thr_a1;
    adm_pg_min_a2 <= adm_pg_min_a1;
    adm_pg_shared_a2 <= adm_pg_shared_a1;
    adm_pg_hdrm_a2 <= adm_pg_hdrm_a1;
    adm_pg_ghdrm_a2 <= adm_pg_ghdrm_a1;
    adm_cm_pg_hit_a2 <= adm_cm_pg_hit_a1;
    adm_cm_pool_hit_a2 <= adm_cm_pool_hit_a1;
    adm_rel_pg_hit_a2 <= adm_rel_pg_hit_a1;
    adm_rel_pool_hit_a2 <= adm_rel_pool_hit_a1;
    adm_term_pg_a2 <= adm_term_pg_a1;
    adm_term_pool_a2 <= adm_term_pool_a1;
    adm_term_shared_pool_a2 <= adm_term_shared_pool_a1;
    adm_term_shared_pg_a2 <= adm_term_shared_pg_a1;
    adm_delta_min_a2 <= adm_delta_min_a1;
    adm_delta_hdrm_a2 <= adm_delta_hdrm_a1;
    adm_delta_level_a2 <= adm_delta_level_a1;
    adm_delta_shared_dn_a2 <= adm_delta_shared_dn_a1;
    adm_cm_term_pool_a2 <= adm_cm_term_pool_a1;
    adm_cm_term_pg_a2 <= adm_cm_term_pg_a1;
    adm_free_a2 <= adm_free_a1;
    adm_free_up_a2 <= adm_free_up_a1;
    adm_shared_dn_a2 <= adm_shared_dn_a1;
    adm_cells_dn_a2 <= adm_cells_dn_a1;
    adm_ghdrm_free_a2 <= adm_ghdrm_free_a1;
    adm_total_free_a2 <= adm_total_free_a1;
  end

  // A2: group t-2 and the candidate rooms

  // earlier lanes: group t-1 in A3 in the low slots, this group above them
  wire [NUM_TERMS_MAX*CELL_W-1:0] adm_term_cells_a2 = {
    adm_cells_a2[(NUM_LANES-1)*CELL_W-1:0], adm_cells_a3
  };

  wire [NUM_LANES-1:0] adm_valid_a2 = adm_req_a2 & adm_len_ok_a2 & adm_port_en_a2;
  wire [NUM_CANDS*CAND_W-1:0] adm_cand_min_a2;
  wire [NUM_CANDS*CAND_SH_W-1:0] adm_cand_shared_a2;
  wire [NUM_CANDS*CAND_W-1:0] adm_cand_free_a2;
  wire [NUM_CANDS*CAND_W-1:0] adm_cand_hdrm_a2;
  wire [NUM_CANDS*CAND_W-1:0] adm_cand_ghdrm_a2;
  wire [NUM_CANDS*CAND_W-1:0] adm_cand_total_a2;
  wire [NUM_CANDS*CAND_W-1:0] adm_cand_xoff_a2;
  wire [NUM_LANES-1:0] adm_fits_min_a2;
  wire [NUM_LANES-1:0] adm_high_min_a2;
  wire [NUM_LANES-1:0] adm_fits_shared_a2;
  wire [NUM_LANES-1:0] adm_high_shared_a2;
  wire [NUM_LANES-1:0] adm_fits_free_a2;
  wire [NUM_LANES-1:0] adm_high_free_a2;
  wire [NUM_LANES-1:0] adm_fits_hdrm_a2;
  wire [NUM_LANES-1:0] adm_high_hdrm_a2;
  wire [NUM_LANES-1:0] adm_fits_ghdrm_a2;
  wire [NUM_LANES-1:0] adm_high_ghdrm_a2;
  wire [NUM_LANES-1:0] adm_fits_total_a2;
  wire [NUM_LANES-1:0] adm_high_total_a2;
  wire [NUM_LANES-1:0] adm_fits_xoff_a2;
  wire [NUM_LANES-1:0] adm_high_xoff_a2;
  wire [NUM_LANES*NUM_LANES-1:0] adm_credit_pg_hit_a2;
  wire [NUM_LANES*NUM_LANES-1:0] adm_credit_pool_hit_a2;

  generate
    for (k = 0; k < NUM_LANES; k = k + 1) begin : g_a2
      localparam NUM_TERMS = NUM_LANES + k;
      localparam FIRST = CAND_BASE * ((1 << k) - 1);
      localparam COUNT = 1 << NUM_TERMS;
      localparam TERM_BASE = NUM_LANES * k + ((k * (k - 1)) >> 1);

      wire [PG_W-1:0] pg = adm_pg_a2[k*PG_W+:PG_W];
      wire [POOL_W-1:0] pool = adm_pool_a2[k*POOL_W+:POOL_W];

      slb_adm_room #(
        .NUM_PORTS(NUM_PORTS),
        .NUM_PRIOS(NUM_PRIOS),
        .NUM_TERMS(NUM_TERMS),
        .BASE_W(BASE_W),
        .DELTA_W(DELTA_W),
        .WIDE_W(WIDE_W),
        .ROOM_W(ROOM_W),
        .ROOM_SH_W(ROOM_SH_W),
        .TERM_SH_W(TERM_SH_W),
        .SHIFT_UP_W(SHIFT_UP_W),
        .SHIFT_DN_W(SHIFT_DN_W)
      ) u_room (
        .cells(adm_cells_a2[k*CELL_W+:CELL_W]),
        .scale_up(adm_scale_up_a2[k*SCALE_UP_W+:SCALE_UP_W]),
        .scale_dn(adm_scale_dn_a2[k*SCALE_DN_W+:SCALE_DN_W]),
        .min_limit(adm_min_limit_a2[k*CNT_W+:CNT_W]),
        .hdrm_limit(adm_hdrm_limit_a2[k*CNT_W+:CNT_W]),
        .xoff_thr(adm_xoff_thr_a2[k*CNT_W+:CNT_W]),
        .pg_min(adm_pg_min_a2[k*CNT_W+:CNT_W]),
        .pg_shared(adm_pg_shared_a2[k*CNT_W+:CNT_W]),
        .pg_hdrm(adm_pg_hdrm_a2[k*CNT_W+:CNT_W]),
        .pg_ghdrm(adm_pg_ghdrm_a2[k*CNT_W+:CNT_W]),
        .shared_dn(adm_shared_dn_a2[k*(CNT_W+MAX_DN)+:CNT_W+MAX_DN]),
        .cells_dn(adm_cells_dn_a2[k*TERM_SH_W+:TERM_SH_W]),
        .free(adm_free_a2[k*BASE_W+:BASE_W]),
        .free_up(adm_free_up_a2[k*(BASE_W+MAX_UP)+:BASE_W+MAX_UP]),
        .delta_min(adm_delta_min_a2[k*DELTA_W+:DELTA_W]),
        .delta_hdrm(adm_delta_hdrm_a2[k*DELTA_W+:DELTA_W]),
        .delta_level(adm_delta_level_a2[k*DELTA_W+:DELTA_W]),
        .delta_shared_dn(adm_delta_shared_dn_a2[k*(DELTA_W+MAX_DN)+:DELTA_W+MAX_DN]),
        .ghdrm_free_base(adm_ghdrm_free_a2),
        .total_free_base(adm_total_free_a2),
        .adm_pg_hit(adm_cm_pg_hit_a2[k*NUM_LANES+:NUM_LANES]),
        .adm_pool_hit(adm_cm_pool_hit_a2[k*NUM_LANES+:NUM_LANES]),
        .rel_pg_hit(adm_rel_pg_hit_a2[k*NUM_LANES+:NUM_LANES]),
        .rel_pool_hit(adm_rel_pool_hit_a2[k*NUM_LANES+:NUM_LANES]),
        .cm_take_min(adm_take_min_a4),
        .cm_take_shared(adm_take_shared_a4),
        .cm_take_hdrm(adm_take_hdrm_a4),
        .cm_take_ghdrm(adm_take_ghdrm_a4),
        .cm_cells(adm_cells_a4),
        .cm_term_pool(adm_cm_term_pool_a2[k*NUM_LANES*TERM_SH_W+:NUM_LANES*TERM_SH_W]),
        .cm_term_pg(adm_cm_term_pg_a2[k*NUM_LANES*TERM_SH_W+:NUM_LANES*TERM_SH_W]),
        .rel_cm_min(rel_cm_min),
        .rel_cm_shared(rel_cm_shared),
        .rel_cm_hdrm(rel_cm_hdrm),
        .rel_cm_ghdrm(rel_cm_ghdrm),
        .term_pg(adm_term_pg_a2[TERM_BASE*CELL_W+:NUM_TERMS*CELL_W]),
        .term_pool(adm_term_pool_a2[TERM_BASE*CELL_W+:NUM_TERMS*CELL_W]),
        .term_shared_pool(adm_term_shared_pool_a2[TERM_BASE*TERM_SH_W+:NUM_TERMS*TERM_SH_W]),
        .term_shared_pg(adm_term_shared_pg_a2[TERM_BASE*TERM_SH_W+:NUM_TERMS*TERM_SH_W]),
        .term_cells(adm_term_cells_a2[NUM_TERMS*CELL_W-1:0]),
        .cand_min(adm_cand_min_a2[FIRST*CAND_W+:COUNT*CAND_W]),
        .cand_shared(adm_cand_shared_a2[FIRST*CAND_SH_W+:COUNT*CAND_SH_W]),
        .cand_free(adm_cand_free_a2[FIRST*CAND_W+:COUNT*CAND_W]),
        .cand_hdrm(adm_cand_hdrm_a2[FIRST*CAND_W+:COUNT*CAND_W]),
        .cand_ghdrm(adm_cand_ghdrm_a2[FIRST*CAND_W+:COUNT*CAND_W]),
        .cand_total(adm_cand_total_a2[FIRST*CAND_W+:COUNT*CAND_W]),
        .cand_xoff(adm_cand_xoff_a2[FIRST*CAND_W+:COUNT*CAND_W]),
        .min_fits(adm_fits_min_a2[k]),
        .min_high(adm_high_min_a2[k]),
        .shared_fits(adm_fits_shared_a2[k]),
        .shared_high(adm_high_shared_a2[k]),
        .free_fits(adm_fits_free_a2[k]),
        .free_high(adm_high_free_a2[k]),
        .hdrm_fits(adm_fits_hdrm_a2[k]),
        .hdrm_high(adm_high_hdrm_a2[k]),
        .ghdrm_fits(adm_fits_ghdrm_a2[k]),
        .ghdrm_high(adm_high_ghdrm_a2[k]),
        .total_fits(adm_fits_total_a2[k]),
        .total_high(adm_high_total_a2[k]),
        .xoff_fits(adm_fits_xoff_a2[k]),
        .xoff_high(adm_high_xoff_a2[k])
      );

      // release group t-1 resolves now, and A3 credits what it drains
      genvar lane;
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_credit_hit
        assign adm_credit_pg_hit_a2[k*NUM_LANES+lane] = rel_rv_valid[lane] &&
            rel_rv_pg[lane*PG_W+:PG_W] == pg;
        assign adm_credit_pool_hit_a2[k*NUM_LANES+lane] = rel_rv_valid[lane] &&
            rel_rv_pool[lane*POOL_W+:POOL_W] == pool;
      end
    end
  endgenerate

  // Group t-2 reaches the buffer total and global headroom rooms in A3, as
  // the registered net of its releases and admissions beside the credits of
  // release group t-1. These two rooms do not depend on the pg, so the
  // admission outcome bits stay off the candidates.
  wire [LEVEL_VEC_W-1:0] rel_total_a2;
  wire [VEC_W-1:0] rel_ghdrm_a2;

  generate
    for (k = 0; k < NUM_LANES; k = k + 1) begin : g_rel_a2
      assign rel_total_a2[k*LEVEL_W+:LEVEL_W] =
          {LEVEL_W{adm_rel_valid_a2[k]}} & rel_total_cm[k*LEVEL_W+:LEVEL_W];
      assign rel_ghdrm_a2[k*CELL_W+:CELL_W] =
          {CELL_W{adm_rel_valid_a2[k]}} & rel_cm_ghdrm[k*CELL_W+:CELL_W];
    end
  endgenerate

  wire [CREDIT_W-1:0] rel_total_sum_a2;
  wire [CREDIT_W-1:0] rel_ghdrm_sum_a2;

  slb_lane_sum #(
    .FIELD_W(LEVEL_W),
    .SUM_W(CREDIT_W)
  ) u_rel_total_a2 (
    .fields(rel_total_a2),
    .sum(rel_total_sum_a2)
  );

  slb_lane_sum #(
    .SUM_W(CREDIT_W)
  ) u_rel_ghdrm_a2 (
    .fields(rel_ghdrm_a2),
    .sum(rel_ghdrm_sum_a2)
  );

  reg [NET_W-1:0] adm_net_total_a3;
  reg [NET_W-1:0] adm_net_ghdrm_a3;
  reg [NUM_LANES*SCALE_UP_W-1:0] adm_scale_up_a3;
  reg [NUM_LANES*SCALE_DN_W-1:0] adm_scale_dn_a3;
  reg [NUM_CANDS*CAND_W-1:0] adm_cand_min_a3;
  reg [NUM_CANDS*CAND_SH_W-1:0] adm_cand_shared_a3;
  reg [NUM_CANDS*CAND_W-1:0] adm_cand_free_a3;
  reg [NUM_CANDS*CAND_W-1:0] adm_cand_hdrm_a3;
  reg [NUM_CANDS*CAND_W-1:0] adm_cand_ghdrm_a3;
  reg [NUM_CANDS*CAND_W-1:0] adm_cand_total_a3;
  reg [NUM_CANDS*CAND_W-1:0] adm_cand_xoff_a3;
  reg [NUM_LANES-1:0] adm_fits_min_a3;
  reg [NUM_LANES-1:0] adm_high_min_a3;
  reg [NUM_LANES-1:0] adm_fits_shared_a3;
  reg [NUM_LANES-1:0] adm_high_shared_a3;
  reg [NUM_LANES-1:0] adm_fits_free_a3;
  reg [NUM_LANES-1:0] adm_high_free_a3;
  reg [NUM_LANES-1:0] adm_fits_hdrm_a3;
  reg [NUM_LANES-1:0] adm_high_hdrm_a3;
  reg [NUM_LANES-1:0] adm_fits_ghdrm_a3;
  reg [NUM_LANES-1:0] adm_high_ghdrm_a3;
  reg [NUM_LANES-1:0] adm_fits_total_a3;
  reg [NUM_LANES-1:0] adm_high_total_a3;
  reg [NUM_LANES-1:0] adm_fits_xoff_a3;
  reg [NUM_LANES-1:0] adm_high_xoff_a3;
  reg [NUM_LANES*NUM_LANES-1:0] adm_rel_pg_hit_a3;
  reg [NUM_LANES*NUM_LANES-1:0] adm_rel_pool_hit_a3;
  reg [NUM_LANES-1:0] adm_rel_valid_a3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_req_a3 <= {NUM_LANES{1'b0}};
      adm_valid_a3 <= {NUM_LANES{1'b0}};
      adm_len_ok_a3 <= {NUM_LANES{1'b0}};
      adm_port_en_a3 <= {NUM_LANES{1'b0}};
      adm_pg_a3 <= {(NUM_LANES * PG_W) {1'b0}};
      adm_queue_a3 <= {(NUM_LANES * QUEUE_W) {1'b0}};
      adm_cells_a3 <= {VEC_W{1'b0}};
      adm_pool_a3 <= {(NUM_LANES * POOL_W) {1'b0}};
      adm_lossless_a3 <= {NUM_LANES{1'b0}};
      adm_rel_pg_hit_a3 <= {(NUM_LANES * NUM_LANES) {1'b0}};
      adm_rel_pool_hit_a3 <= {(NUM_LANES * NUM_LANES) {1'b0}};
      adm_rel_valid_a3 <= {NUM_LANES{1'b0}};
    end else begin
      adm_req_a3 <= adm_req_a2;
      adm_valid_a3 <= adm_valid_a2;
      adm_len_ok_a3 <= adm_len_ok_a2;
      adm_port_en_a3 <= adm_port_en_a2;
      adm_pg_a3 <= adm_pg_a2;
      adm_queue_a3 <= adm_queue_a2;
      adm_cells_a3 <= adm_cells_a2;
      adm_pool_a3 <= adm_pool_a2;
      adm_lossless_a3 <= adm_lossless_a2;
      adm_rel_pg_hit_a3 <= adm_credit_pg_hit_a2;
      adm_rel_pool_hit_a3 <= adm_credit_pool_hit_a2;
      adm_rel_valid_a3 <= rel_rv_valid;
    end
  end

  always @(posedge clk) begin
    adm_scale_up_a3 <= adm_scale_up_a2;
    adm_scale_dn_a3 <= adm_scale_dn_a2;
    adm_net_total_a3 <= {1'b0, rel_total_sum_a2} - {1'b0, adm_admit_sum_cm[CREDIT_W-1:0]};
    adm_fits_min_a3 <= adm_fits_min_a2;
    adm_high_min_a3 <= adm_high_min_a2;
    adm_fits_shared_a3 <= adm_fits_shared_a2;
    adm_high_shared_a3 <= adm_high_shared_a2;
    adm_fits_free_a3 <= adm_fits_free_a2;
    adm_high_free_a3 <= adm_high_free_a2;
    adm_fits_hdrm_a3 <= adm_fits_hdrm_a2;
    adm_high_hdrm_a3 <= adm_high_hdrm_a2;
    adm_fits_ghdrm_a3 <= adm_fits_ghdrm_a2;
    adm_high_ghdrm_a3 <= adm_high_ghdrm_a2;
    adm_fits_total_a3 <= adm_fits_total_a2;
    adm_high_total_a3 <= adm_high_total_a2;
    adm_fits_xoff_a3 <= adm_fits_xoff_a2;
    adm_high_xoff_a3 <= adm_high_xoff_a2;
    adm_net_ghdrm_a3 <= {1'b0, rel_ghdrm_sum_a2} - {1'b0, adm_ghdrm_sum_cm[CREDIT_W-1:0]};
    adm_cand_min_a3 <= adm_cand_min_a2;
    adm_cand_shared_a3 <= adm_cand_shared_a2;
    adm_cand_free_a3 <= adm_cand_free_a2;
    adm_cand_hdrm_a3 <= adm_cand_hdrm_a2;
    adm_cand_ghdrm_a3 <= adm_cand_ghdrm_a2;
    adm_cand_total_a3 <= adm_cand_total_a2;
    adm_cand_xoff_a3 <= adm_cand_xoff_a2;
  end

  assign rv_valid = adm_valid_a3;
  assign rv_pg = adm_pg_a3;
  assign rv_queue = adm_queue_a3;

  // A3: release credits and the resolve loop

  wire [NUM_LANES-1:0] adm_take_min_a3;
  wire [NUM_LANES-1:0] adm_take_shared_a3;
  wire [NUM_LANES-1:0] adm_take_hdrm_a3;
  wire [NUM_LANES-1:0] adm_take_ghdrm_a3;
  wire [NUM_LANES-1:0] adm_xoff_a3;
  wire [NUM_LANES-1:0] adm_total_ok_a3;

  slb_adm_resolve #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS),
    .CAND_W(CAND_W),
    .CAND_SH_W(CAND_SH_W),
    .NET_W(NET_W),
    .SHIFT_UP_W(SHIFT_UP_W),
    .SHIFT_DN_W(SHIFT_DN_W)
  ) u_resolve (
    .valid(adm_valid_a3),
    .lossless(adm_lossless_a3),
    .last_min(adm_take_min_a4),
    .last_shared(adm_take_shared_a4),
    .last_hdrm(adm_take_hdrm_a4),
    .last_ghdrm(adm_take_ghdrm_a4),
    .cand_min(adm_cand_min_a3),
    .cand_shared(adm_cand_shared_a3),
    .cand_free(adm_cand_free_a3),
    .cand_hdrm(adm_cand_hdrm_a3),
    .cand_ghdrm(adm_cand_ghdrm_a3),
    .cand_total(adm_cand_total_a3),
    .cand_xoff(adm_cand_xoff_a3),
    .fits_min(adm_fits_min_a3),
    .fits_shared(adm_fits_shared_a3),
    .fits_free(adm_fits_free_a3),
    .fits_hdrm(adm_fits_hdrm_a3),
    .fits_ghdrm(adm_fits_ghdrm_a3),
    .fits_total(adm_fits_total_a3),
    .fits_xoff(adm_fits_xoff_a3),
    .high_min(adm_high_min_a3),
    .high_shared(adm_high_shared_a3),
    .high_free(adm_high_free_a3),
    .high_hdrm(adm_high_hdrm_a3),
    .high_ghdrm(adm_high_ghdrm_a3),
    .high_total(adm_high_total_a3),
    .high_xoff(adm_high_xoff_a3),
    .scale_up_all(adm_scale_up_a3),
    .scale_dn_all(adm_scale_dn_a3),
    .rel_pg_hit(adm_rel_pg_hit_a3),
    .rel_pool_hit(adm_rel_pool_hit_a3),
    .rel_valid(adm_rel_valid_a3),
    .net_total_old(adm_net_total_a3),
    .net_ghdrm_old(adm_net_ghdrm_a3),
    .rel_cm_min(rel_cm_min),
    .rel_cm_shared(rel_cm_shared),
    .rel_cm_hdrm(rel_cm_hdrm),
    .rel_cm_ghdrm(rel_cm_ghdrm),
    .rel_level(rel_level_cm),
    .rel_total(rel_total_cm),
    .take_min(adm_take_min_a3),
    .take_shared(adm_take_shared_a3),
    .take_hdrm(adm_take_hdrm_a3),
    .take_ghdrm(adm_take_ghdrm_a3),
    .xoff(adm_xoff_a3),
    .total_pass(adm_total_ok_a3)
  );

  // the length and port checks decide the reason ahead of the loop
  reg [NUM_LANES*REASON_W-1:0] adm_check_reason_a3;
  always @* begin
    for (check_lane = 0; check_lane < NUM_LANES; check_lane = check_lane + 1) begin
      adm_check_reason_a3[check_lane*REASON_W+:REASON_W] =
          !adm_len_ok_a3[check_lane] ? REASON_BAD_LEN :
          !adm_port_en_a3[check_lane] ? REASON_PORT_OFF : REASON_NONE;
    end
  end

  // commit bus
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_req_a4 <= {NUM_LANES{1'b0}};
      adm_take_min_a4 <= {NUM_LANES{1'b0}};
      adm_take_shared_a4 <= {NUM_LANES{1'b0}};
      adm_take_hdrm_a4 <= {NUM_LANES{1'b0}};
      adm_take_ghdrm_a4 <= {NUM_LANES{1'b0}};
      adm_checked_a4 <= {NUM_LANES{1'b0}};
      adm_check_reason_a4 <= {(NUM_LANES * REASON_W) {1'b0}};
      adm_total_ok_a4 <= {NUM_LANES{1'b0}};
      adm_xoff_a4 <= {NUM_LANES{1'b0}};
      adm_pg_a4 <= {(NUM_LANES * PG_W) {1'b0}};
      adm_queue_a4 <= {(NUM_LANES * QUEUE_W) {1'b0}};
      adm_cells_a4 <= {(NUM_LANES * CELL_W) {1'b0}};
      adm_pool_a4 <= {(NUM_LANES * POOL_W) {1'b0}};
      adm_lossless_a4 <= {NUM_LANES{1'b0}};
    end else begin
      adm_req_a4 <= adm_req_a3;
      adm_take_min_a4 <= adm_take_min_a3;
      adm_take_shared_a4 <= adm_take_shared_a3;
      adm_take_hdrm_a4 <= adm_take_hdrm_a3;
      adm_take_ghdrm_a4 <= adm_take_ghdrm_a3;
      adm_checked_a4 <= adm_len_ok_a3 & adm_port_en_a3;
      adm_check_reason_a4 <= adm_check_reason_a3;
      adm_total_ok_a4 <= adm_total_ok_a3;
      adm_xoff_a4 <= adm_xoff_a3;
      adm_pg_a4 <= adm_pg_a3;
      adm_queue_a4 <= adm_queue_a3;
      adm_cells_a4 <= adm_cells_a3;
      adm_pool_a4 <= adm_pool_a3;
      adm_lossless_a4 <= adm_lossless_a3;
    end
  end

  assign cm_valid = adm_admit_a4;
  assign cm_pg = adm_pg_a4;
  assign cm_pool = adm_pool_a4;
  assign cm_queue = adm_queue_a4;
  assign cm_bucket = adm_bucket_a4;
  assign cm_cells = adm_cells_a4;
  assign cm_xoff = adm_xoff_a4;

  // A4: response
  reg [NUM_LANES*REASON_W-1:0] adm_reason_a4;
  reg [NUM_LANES-1:0] adm_lossless_drop_a4;
  always @* begin
    for (drop_lane = 0; drop_lane < NUM_LANES; drop_lane = drop_lane + 1) begin
      adm_reason_a4[drop_lane*REASON_W+:REASON_W] =
          !adm_checked_a4[drop_lane] ? adm_check_reason_a4[drop_lane*REASON_W+:REASON_W] :
          !adm_total_ok_a4[drop_lane] ? REASON_BUF_FULL :
          adm_admit_a4[drop_lane] ? REASON_NONE :
          adm_lossless_a4[drop_lane] ? REASON_LOSSLESS : REASON_LOSSY;
      adm_lossless_drop_a4[drop_lane] = adm_req_a4[drop_lane] && adm_lossless_a4[drop_lane] &&
          (adm_reason_a4[drop_lane*REASON_W+:REASON_W] == REASON_BUF_FULL ||
           adm_reason_a4[drop_lane*REASON_W+:REASON_W] == REASON_LOSSLESS);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= {NUM_LANES{1'b0}};
      rsp_admit <= {NUM_LANES{1'b0}};
      rsp_bucket <= {(NUM_LANES * BUCKET_W) {1'b0}};
      rsp_reason <= {(NUM_LANES * REASON_W) {1'b0}};
      evt_lossless_drop <= {NUM_LANES{1'b0}};
    end else begin
      rsp_valid <= adm_req_a4;
      rsp_admit <= adm_admit_a4;
      rsp_bucket <= adm_bucket_a4;
      rsp_reason <= adm_reason_a4;
      evt_lossless_drop <= adm_lossless_drop_a4;
    end
  end

  // pgs with a request presented in this clock or the three before
  always @* begin
    pg_busy = {NUM_PGS{1'b0}};
    for (busy_lane = 0; busy_lane < NUM_LANES; busy_lane = busy_lane + 1) begin
      if (adm_req_a1[busy_lane]) begin
        pg_busy[adm_pg_a1[busy_lane*PG_W+:PG_W]] = 1'b1;
      end
      if (adm_req_a2[busy_lane]) begin
        pg_busy[adm_pg_a2[busy_lane*PG_W+:PG_W]] = 1'b1;
      end
      if (adm_req_a3[busy_lane]) begin
        pg_busy[adm_pg_a3[busy_lane*PG_W+:PG_W]] = 1'b1;
      end
      if (adm_req_a4[busy_lane]) begin
        pg_busy[adm_pg_a4[busy_lane*PG_W+:PG_W]] = 1'b1;
      end
    end
  end

endmodule

