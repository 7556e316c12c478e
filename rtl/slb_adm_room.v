module slb_adm_room (
  cells,
  scale_up,
  scale_dn,
  min_limit,
  hdrm_limit,
  xoff_thr,
  pg_min,
  pg_shared,
  pg_hdrm,
  pg_ghdrm,
  shared_dn,
  cells_dn,
  free,
  free_up,
  delta_min,
  delta_hdrm,
  delta_level,
  delta_shared_dn,
  ghdrm_free_base,
  total_free_base,
  adm_pg_hit,
  adm_pool_hit,
  rel_pg_hit,
  rel_pool_hit,
  cm_take_min,
  cm_take_shared,
  cm_take_hdrm,
  cm_take_ghdrm,
  cm_cells,
  cm_term_pool,
  cm_term_pg,
  rel_cm_min,
  rel_cm_shared,
  rel_cm_hdrm,
  rel_cm_ghdrm,
  term_pg,
  term_pool,
  term_shared_pool,
  term_shared_pg,
  term_cells,
  cand_min,
  cand_shared,
  cand_free,
  cand_hdrm,
  cand_ghdrm,
  cand_total,
  cand_xoff,
  min_fits,
  min_high,
  shared_fits,
  shared_high,
  free_fits,
  free_high,
  hdrm_fits,
  hdrm_high,
  ghdrm_fits,
  ghdrm_high,
  total_fits,
  total_high,
  xoff_fits,
  xoff_high
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  /* verilator lint_off UNUSEDPARAM */
  `include "slb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  parameter NUM_TERMS = 3;
  parameter BASE_W = 20;
  parameter DELTA_W = 9;
  parameter WIDE_W = 26;
  parameter ROOM_W = 10;
  parameter ROOM_SH_W = 17;
  parameter TERM_SH_W = 13;
  parameter SHIFT_UP_W = 2;
  parameter SHIFT_DN_W = 3;

  localparam NUM_CANDS = 1 << NUM_TERMS;
  localparam VEC_W = NUM_LANES * CELL_W;
  localparam MAX_DN = (1 << SHIFT_DN_W) - 1;
  localparam MAX_UP = (1 << SHIFT_UP_W) - 1;
  localparam SCALE_UP_W = 1 << SHIFT_UP_W;
  localparam CAND_W = ROOM_W + 1;
  localparam CAND_SH_W = ROOM_SH_W + 1;
  localparam SCALE_DN_W = 1 << SHIFT_DN_W;

  input wire [CELL_W-1:0] cells;
  input wire [SCALE_UP_W-1:0] scale_up;
  input wire [SCALE_DN_W-1:0] scale_dn;
  input wire [CNT_W-1:0] min_limit;
  input wire [CNT_W-1:0] hdrm_limit;
  input wire [CNT_W-1:0] xoff_thr;
  input wire [CNT_W-1:0] pg_min;
  input wire [CNT_W-1:0] pg_shared;
  input wire [CNT_W-1:0] pg_hdrm;
  input wire [CNT_W-1:0] pg_ghdrm;
  input wire [CNT_W+MAX_DN-1:0] shared_dn;
  input wire [TERM_SH_W-1:0] cells_dn;
  input wire [BASE_W-1:0] free;
  input wire [BASE_W+MAX_UP-1:0] free_up;
  input wire [DELTA_W-1:0] delta_min;
  input wire [DELTA_W-1:0] delta_hdrm;
  input wire [DELTA_W-1:0] delta_level;
  input wire [DELTA_W+MAX_DN-1:0] delta_shared_dn;
  input wire [BASE_W-1:0] ghdrm_free_base;
  input wire [BASE_W-1:0] total_free_base;
  input wire [NUM_LANES-1:0] adm_pg_hit;
  input wire [NUM_LANES-1:0] adm_pool_hit;
  input wire [NUM_LANES-1:0] rel_pg_hit;
  input wire [NUM_LANES-1:0] rel_pool_hit;
  input wire [NUM_LANES-1:0] cm_take_min;
  input wire [NUM_LANES-1:0] cm_take_shared;
  input wire [NUM_LANES-1:0] cm_take_hdrm;
  input wire [NUM_LANES-1:0] cm_take_ghdrm;
  input wire [VEC_W-1:0] cm_cells;
  input wire [NUM_LANES*TERM_SH_W-1:0] cm_term_pool;
  input wire [NUM_LANES*TERM_SH_W-1:0] cm_term_pg;
  input wire [VEC_W-1:0] rel_cm_min;
  input wire [VEC_W-1:0] rel_cm_shared;
  input wire [VEC_W-1:0] rel_cm_hdrm;
  input wire [VEC_W-1:0] rel_cm_ghdrm;
  input wire [NUM_TERMS*CELL_W-1:0] term_pg;
  input wire [NUM_TERMS*CELL_W-1:0] term_pool;
  input wire [NUM_TERMS*TERM_SH_W-1:0] term_shared_pool;
  input wire [NUM_TERMS*TERM_SH_W-1:0] term_shared_pg;
  input wire [NUM_TERMS*CELL_W-1:0] term_cells;
  output wire [NUM_CANDS*CAND_W-1:0] cand_min;
  output wire [NUM_CANDS*CAND_SH_W-1:0] cand_shared;
  output wire [NUM_CANDS*CAND_W-1:0] cand_free;
  output wire [NUM_CANDS*CAND_W-1:0] cand_hdrm;
  output wire [NUM_CANDS*CAND_W-1:0] cand_ghdrm;
  output wire [NUM_CANDS*CAND_W-1:0] cand_total;
  output wire [NUM_CANDS*CAND_W-1:0] cand_xoff;
  output wire min_fits;
  output wire min_high;
  output wire shared_fits;
  output wire shared_high;
  output wire free_fits;
  output wire free_high;
  output wire hdrm_fits;
  output wire hdrm_high;
  output wire ghdrm_fits;
  output wire ghdrm_high;
  output wire total_fits;
  output wire total_high;
  output wire xoff_fits;
  output wire xoff_high;

  localparam [WIDE_W-1:0] WIDE_ONE = 1;

  // a sum of the three lanes' cells
  localparam SUM_W = CELL_W + 2;

  function [WIDE_W-1:0] from_cnt;
    input [CNT_W-1:0] value;
    begin
      from_cnt = {{(WIDE_W - CNT_W) {1'b0}}, value};
    end
  endfunction

  function [WIDE_W-1:0] from_base;
    input [BASE_W-1:0] value;
    begin
      from_base = {{(WIDE_W - BASE_W) {value[BASE_W-1]}}, value};
    end
  endfunction

  function [WIDE_W-1:0] from_delta;
    input [DELTA_W-1:0] value;
    begin
      from_delta = {{(WIDE_W - DELTA_W) {value[DELTA_W-1]}}, value};
    end
  endfunction

  function [WIDE_W-1:0] from_sum;
    input [SUM_W-1:0] value;
    begin
      from_sum = {{(WIDE_W - SUM_W) {1'b0}}, value};
    end
  endfunction

  function [WIDE_W-1:0] from_term;
    input [TERM_SH_W-1:0] value;
    begin
      from_term = {{(WIDE_W - TERM_SH_W) {1'b0}}, value};
    end
  endfunction

  function [WIDE_W-1:0] term_sum;
    input [NUM_LANES*TERM_SH_W-1:0] value;
    integer lane;
    begin
      term_sum = {WIDE_W{1'b0}};
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
        term_sum = term_sum + from_term(value[lane*TERM_SH_W+:TERM_SH_W]);
      end
    end
  endfunction

  // a release part scaled by a one-hot shift
  function [WIDE_W-1:0] scaled;
    input [CELL_W-1:0] value;
    input [SCALE_DN_W-1:0] scale;
    integer shift;
    begin
      scaled = {WIDE_W{1'b0}};
      for (shift = 0; shift < SCALE_DN_W; shift = shift + 1) begin
        scaled = scaled | ({WIDE_W{scale[shift]}} &
            ({{(WIDE_W - CELL_W) {1'b0}}, value} << shift));
      end
    end
  endfunction

  function [WIDE_W-1:0] scaled_sum;
    input [VEC_W-1:0] value;
    input [SCALE_DN_W-1:0] scale;
    integer lane;
    begin
      scaled_sum = {WIDE_W{1'b0}};
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
        scaled_sum = scaled_sum + scaled(value[lane*CELL_W+:CELL_W], scale);
      end
    end
  endfunction

  wire [SCALE_DN_W-1:0] scale_up_wide = {{(SCALE_DN_W - SCALE_UP_W) {1'b0}}, scale_up};
  wire [WIDE_W-1:0] adm_cells_a2 = {{(WIDE_W - CELL_W) {1'b0}}, cells};

  // group t-2 on the commit buses, matched in A1, and release group t-2
  wire [VEC_W-1:0] adm_add_min_a2;
  wire [VEC_W-1:0] adm_add_hdrm_a2;
  wire [VEC_W-1:0] adm_add_level_a2;
  wire [VEC_W-1:0] adm_add_pool_a2;
  wire [NUM_LANES*TERM_SH_W-1:0] adm_add_pool_up_a2;
  wire [NUM_LANES*TERM_SH_W-1:0] adm_add_pg_dn_a2;
  wire [VEC_W-1:0] adm_sub_min_a2;
  wire [VEC_W-1:0] adm_sub_shared_a2;
  wire [VEC_W-1:0] adm_sub_hdrm_a2;
  wire [VEC_W-1:0] adm_sub_pool_a2;
  wire [VEC_W-1:0] adm_sub_ghdrm_a2;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      wire [CELL_W-1:0] cm_n = cm_cells[lane*CELL_W+:CELL_W];
      wire pg_hit = adm_pg_hit[lane];
      wire rel_hit = rel_pg_hit[lane];

      assign adm_add_min_a2[lane*CELL_W+:CELL_W] = {CELL_W{pg_hit & cm_take_min[lane]}} & cm_n;
      assign adm_add_hdrm_a2[lane*CELL_W+:CELL_W] = {CELL_W{pg_hit & cm_take_hdrm[lane]}} & cm_n;
      assign adm_add_level_a2[lane*CELL_W+:CELL_W] = {CELL_W{pg_hit &
          (cm_take_shared[lane] | cm_take_hdrm[lane] | cm_take_ghdrm[lane])}} & cm_n;
      assign adm_add_pool_a2[lane*CELL_W+:CELL_W] =
          {CELL_W{adm_pool_hit[lane] & cm_take_shared[lane]}} & cm_n;
      assign adm_add_pool_up_a2[lane*TERM_SH_W+:TERM_SH_W] =
          {TERM_SH_W{cm_take_shared[lane]}} & cm_term_pool[lane*TERM_SH_W+:TERM_SH_W];
      assign adm_add_pg_dn_a2[lane*TERM_SH_W+:TERM_SH_W] =
          {TERM_SH_W{cm_take_shared[lane]}} & cm_term_pg[lane*TERM_SH_W+:TERM_SH_W];
      assign adm_sub_min_a2[lane*CELL_W+:CELL_W] = {CELL_W{rel_hit}} & rel_cm_min[lane*CELL_W+:CELL_W];
      assign adm_sub_shared_a2[lane*CELL_W+:CELL_W] =
          {CELL_W{rel_hit}} & rel_cm_shared[lane*CELL_W+:CELL_W];
      assign adm_sub_hdrm_a2[lane*CELL_W+:CELL_W] =
          {CELL_W{rel_hit}} & rel_cm_hdrm[lane*CELL_W+:CELL_W];
      assign adm_sub_ghdrm_a2[lane*CELL_W+:CELL_W] =
          {CELL_W{rel_hit}} & rel_cm_ghdrm[lane*CELL_W+:CELL_W];
      assign adm_sub_pool_a2[lane*CELL_W+:CELL_W] =
          {CELL_W{rel_pool_hit[lane]}} & rel_cm_shared[lane*CELL_W+:CELL_W];
    end
  endgenerate

  // three-lane sums of the forwarded groups
  wire [SUM_W-1:0] adm_add_min_sum_a2;
  wire [SUM_W-1:0] adm_sub_min_sum_a2;
  wire [SUM_W-1:0] adm_add_hdrm_sum_a2;
  wire [SUM_W-1:0] adm_sub_hdrm_sum_a2;
  wire [SUM_W-1:0] adm_add_level_sum_a2;
  wire [SUM_W-1:0] adm_sub_shared_sum_a2;
  wire [SUM_W-1:0] adm_sub_ghdrm_sum_a2;
  wire [SUM_W-1:0] adm_add_pool_sum_a2;
  wire [SUM_W-1:0] adm_sub_pool_sum_a2;

  slb_lane_sum #(
    .SUM_W(SUM_W)
  ) u_add_min_sum (
    .fields(adm_add_min_a2),
    .sum(adm_add_min_sum_a2)
  );

  slb_lane_sum #(
    .SUM_W(SUM_W)
  ) u_sub_min_sum (
    .fields(adm_sub_min_a2),
    .sum(adm_sub_min_sum_a2)
  );

  slb_lane_sum #(
    .SUM_W(SUM_W)
  ) u_add_hdrm_sum (
    .fields(adm_add_hdrm_a2),
    .sum(adm_add_hdrm_sum_a2)
  );

  slb_lane_sum #(
    .SUM_W(SUM_W)
  ) u_sub_hdrm_sum (
    .fields(adm_sub_hdrm_a2),
    .sum(adm_sub_hdrm_sum_a2)
  );

  slb_lane_sum #(
    .SUM_W(SUM_W)
  ) u_add_level_sum (
    .fields(adm_add_level_a2),
    .sum(adm_add_level_sum_a2)
  );

  slb_lane_sum #(
    .SUM_W(SUM_W)
  ) u_sub_shared_sum (
    .fields(adm_sub_shared_a2),
    .sum(adm_sub_shared_sum_a2)
  );

  slb_lane_sum #(
    .SUM_W(SUM_W)
  ) u_sub_ghdrm_sum (
    .fields(adm_sub_ghdrm_a2),
    .sum(adm_sub_ghdrm_sum_a2)
  );

  slb_lane_sum #(
    .SUM_W(SUM_W)
  ) u_add_pool_sum (
    .fields(adm_add_pool_a2),
    .sum(adm_add_pool_sum_a2)
  );

  slb_lane_sum #(
    .SUM_W(SUM_W)
  ) u_sub_pool_sum (
    .fields(adm_sub_pool_a2),
    .sum(adm_sub_pool_sum_a2)
  );

  // Rooms of the reads, the length and group t-3. Group t-2 moves a room by
  // at most 189 cells either way, which its range allows for, so it becomes
  // an offset of the candidates and stays off the range bits.
  wire [WIDE_W-1:0] adm_room_min_a2 = from_cnt(min_limit) - from_cnt(pg_min) - adm_cells_a2 -
      from_delta(delta_min);
  wire [WIDE_W-1:0] adm_room_hdrm_a2 = from_cnt(hdrm_limit) - from_cnt(pg_hdrm) -
      adm_cells_a2 - from_delta(delta_hdrm);
  wire [WIDE_W-1:0] adm_room_xoff_a2 = from_cnt(xoff_thr) - WIDE_ONE - from_cnt(pg_shared) -
      from_cnt(pg_hdrm) - from_cnt(pg_ghdrm) - adm_cells_a2 - from_delta(delta_level);
  wire [WIDE_W-1:0] adm_room_ghdrm_a2 = from_base(ghdrm_free_base) - adm_cells_a2;
  wire [WIDE_W-1:0] adm_room_total_a2 = from_base(total_free_base) - adm_cells_a2;
  wire [WIDE_W-1:0] adm_room_free_a2 = from_base(free) - adm_cells_a2;

  // One of the two shifts is always zero, so (F << up) - ((S + n) << dn) is
  // the shared room for every alpha. A1 shifts the reads, the length, the
  // changes of group t-3 and the lengths of group t-2, and only the release
  // parts are scaled here, by one-hot shifts.
  wire [WIDE_W-1:0] adm_free_up_a2 = {{(WIDE_W - BASE_W - MAX_UP) {free_up[BASE_W+MAX_UP-1]}},
      free_up};
  wire [WIDE_W-1:0] adm_shared_dn_a2 = {{(WIDE_W - CNT_W - MAX_DN) {1'b0}}, shared_dn};
  wire [WIDE_W-1:0] adm_cells_dn_a2 = {{(WIDE_W - TERM_SH_W) {1'b0}}, cells_dn};
  wire [WIDE_W-1:0] adm_delta_dn_a2 = {{(WIDE_W - DELTA_W - MAX_DN)
      {delta_shared_dn[DELTA_W+MAX_DN-1]}}, delta_shared_dn};
  wire [WIDE_W-1:0] adm_room_shared_a2 = adm_free_up_a2 - adm_shared_dn_a2 - adm_cells_dn_a2 -
      adm_delta_dn_a2;

  // offsets of group t-2: cells drained less cells charged
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WIDE_W-1:0] adm_offset_min_a2 = from_sum(adm_sub_min_sum_a2) -
      from_sum(adm_add_min_sum_a2);
  wire [WIDE_W-1:0] adm_offset_hdrm_a2 = from_sum(adm_sub_hdrm_sum_a2) -
      from_sum(adm_add_hdrm_sum_a2);
  wire [WIDE_W-1:0] adm_offset_xoff_a2 = from_sum(adm_sub_shared_sum_a2) +
      from_sum(adm_sub_hdrm_sum_a2) + from_sum(adm_sub_ghdrm_sum_a2) -
      from_sum(adm_add_level_sum_a2);
  wire [WIDE_W-1:0] adm_offset_free_a2 = from_sum(adm_sub_pool_sum_a2) -
      from_sum(adm_add_pool_sum_a2);
  wire [WIDE_W-1:0] adm_offset_shared_a2 = scaled_sum(adm_sub_pool_a2, scale_up_wide) +
      scaled_sum(adm_sub_shared_a2, scale_dn) - term_sum(adm_add_pool_up_a2) -
      term_sum(adm_add_pg_dn_a2);
  /* verilator lint_on UNUSEDSIGNAL */

  // A1 forms what each earlier lane takes off each room if it lands in that
  // room's bucket: its length on the same pg or pool, shifted for shared.
  // A shared term has a pool part and a pg part.
  wire [2*NUM_TERMS*TERM_SH_W-1:0] adm_term_shared_a2;

  genvar term;
  generate
    for (term = 0; term < NUM_TERMS; term = term + 1) begin : g_term
      assign adm_term_shared_a2[2*term*TERM_SH_W+:2*TERM_SH_W] = {
        term_shared_pg[term*TERM_SH_W+:TERM_SH_W], term_shared_pool[term*TERM_SH_W+:TERM_SH_W]
      };
    end
  endgenerate

  // The take of every subset of the earlier lanes, in carry-save form, is
  // formed once for each set of terms, so the minimum, headroom and XOFF
  // level rooms share theirs, as do the buffer total and global headroom.
  wire [NUM_CANDS*CAND_W-1:0] adm_take_pg_sum_a2;
  wire [NUM_CANDS*CAND_W-1:0] adm_take_pg_carry_a2;
  wire [NUM_CANDS*CAND_W-1:0] adm_take_pool_sum_a2;
  wire [NUM_CANDS*CAND_W-1:0] adm_take_pool_carry_a2;
  wire [NUM_CANDS*CAND_W-1:0] adm_take_cells_sum_a2;
  wire [NUM_CANDS*CAND_W-1:0] adm_take_cells_carry_a2;
  wire [NUM_CANDS*CAND_SH_W-1:0] adm_take_shared_sum_a2;
  wire [NUM_CANDS*CAND_SH_W-1:0] adm_take_shared_carry_a2;

  slb_adm_take #(
    .NUM_TERMS(NUM_TERMS),
    .TERM_W(CELL_W),
    .WIDTH(CAND_W)
  ) u_take_pg (
    .terms(term_pg),
    .take_sums(adm_take_pg_sum_a2),
    .take_carries(adm_take_pg_carry_a2)
  );

  slb_adm_take #(
    .NUM_TERMS(NUM_TERMS),
    .TERM_W(CELL_W),
    .WIDTH(CAND_W)
  ) u_take_pool (
    .terms(term_pool),
    .take_sums(adm_take_pool_sum_a2),
    .take_carries(adm_take_pool_carry_a2)
  );

  slb_adm_take #(
    .NUM_TERMS(NUM_TERMS),
    .TERM_W(CELL_W),
    .WIDTH(CAND_W)
  ) u_take_cells (
    .terms(term_cells),
    .take_sums(adm_take_cells_sum_a2),
    .take_carries(adm_take_cells_carry_a2)
  );

  slb_adm_take #(
    .NUM_TERMS(NUM_TERMS),
    .NUM_PARTS(2),
    .TERM_W(TERM_SH_W),
    .WIDTH(CAND_SH_W)
  ) u_take_shared (
    .terms(adm_term_shared_a2),
    .take_sums(adm_take_shared_sum_a2),
    .take_carries(adm_take_shared_carry_a2)
  );

  // candidate rooms, one for every outcome of the earlier lanes
  slb_adm_cand #(
    .NUM_TERMS(NUM_TERMS),
    .WIDE_W(WIDE_W),
    .ROOM_W(ROOM_W)
  ) u_cand_min (
    .room(adm_room_min_a2),
    .room_low(adm_room_min_a2[CAND_W-1:0]),
    .offset(adm_offset_min_a2[CAND_W-1:0]),
    .take_sums(adm_take_pg_sum_a2),
    .take_carries(adm_take_pg_carry_a2),
    .cands(cand_min),
    .room_fits(min_fits),
    .room_high(min_high)
  );

  slb_adm_cand #(
    .NUM_TERMS(NUM_TERMS),
    .WIDE_W(WIDE_W),
    .ROOM_W(ROOM_SH_W)
  ) u_cand_shared (
    .room(adm_room_shared_a2),
    .room_low(adm_room_shared_a2[CAND_SH_W-1:0]),
    .offset(adm_offset_shared_a2[CAND_SH_W-1:0]),
    .take_sums(adm_take_shared_sum_a2),
    .take_carries(adm_take_shared_carry_a2),
    .cands(cand_shared),
    .room_fits(shared_fits),
    .room_high(shared_high)
  );

  slb_adm_cand #(
    .NUM_TERMS(NUM_TERMS),
    .WIDE_W(WIDE_W),
    .ROOM_W(ROOM_W)
  ) u_cand_free (
    .room(adm_room_free_a2),
    .room_low(adm_room_free_a2[CAND_W-1:0]),
    .offset(adm_offset_free_a2[CAND_W-1:0]),
    .take_sums(adm_take_pool_sum_a2),
    .take_carries(adm_take_pool_carry_a2),
    .cands(cand_free),
    .room_fits(free_fits),
    .room_high(free_high)
  );

  slb_adm_cand #(
    .NUM_TERMS(NUM_TERMS),
    .WIDE_W(WIDE_W),
    .ROOM_W(ROOM_W)
  ) u_cand_hdrm (
    .room(adm_room_hdrm_a2),
    .room_low(adm_room_hdrm_a2[CAND_W-1:0]),
    .offset(adm_offset_hdrm_a2[CAND_W-1:0]),
    .take_sums(adm_take_pg_sum_a2),
    .take_carries(adm_take_pg_carry_a2),
    .cands(cand_hdrm),
    .room_fits(hdrm_fits),
    .room_high(hdrm_high)
  );

  slb_adm_cand #(
    .NUM_TERMS(NUM_TERMS),
    .WIDE_W(WIDE_W),
    .ROOM_W(ROOM_W)
  ) u_cand_ghdrm (
    .room(adm_room_ghdrm_a2),
    .room_low(adm_room_ghdrm_a2[CAND_W-1:0]),
    .offset({CAND_W{1'b0}}),
    .take_sums(adm_take_cells_sum_a2),
    .take_carries(adm_take_cells_carry_a2),
    .cands(cand_ghdrm),
    .room_fits(ghdrm_fits),
    .room_high(ghdrm_high)
  );

  slb_adm_cand #(
    .NUM_TERMS(NUM_TERMS),
    .WIDE_W(WIDE_W),
    .ROOM_W(ROOM_W)
  ) u_cand_total (
    .room(adm_room_total_a2),
    .room_low(adm_room_total_a2[CAND_W-1:0]),
    .offset({CAND_W{1'b0}}),
    .take_sums(adm_take_cells_sum_a2),
    .take_carries(adm_take_cells_carry_a2),
    .cands(cand_total),
    .room_fits(total_fits),
    .room_high(total_high)
  );

  slb_adm_cand #(
    .NUM_TERMS(NUM_TERMS),
    .WIDE_W(WIDE_W),
    .ROOM_W(ROOM_W)
  ) u_cand_xoff (
    .room(adm_room_xoff_a2),
    .room_low(adm_room_xoff_a2[CAND_W-1:0]),
    .offset(adm_offset_xoff_a2[CAND_W-1:0]),
    .take_sums(adm_take_pg_sum_a2),
    .take_carries(adm_take_pg_carry_a2),
    .cands(cand_xoff),
    .room_fits(xoff_fits),
    .room_high(xoff_high)
  );

endmodule
