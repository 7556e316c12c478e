module slb_adm_room (
  cells,
  shift_up,
  shift_dn,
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
  delta_shared,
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
  cm_admit_cells,
  cm_ghdrm_cells,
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

  input wire [CELL_W-1:0] cells;
  input wire [SHIFT_UP_W-1:0] shift_up;
  input wire [SHIFT_DN_W-1:0] shift_dn;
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
  input wire [DELTA_W-1:0] delta_shared;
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
  input wire [VEC_W-1:0] cm_admit_cells;
  input wire [VEC_W-1:0] cm_ghdrm_cells;
  input wire [VEC_W-1:0] rel_cm_min;
  input wire [VEC_W-1:0] rel_cm_shared;
  input wire [VEC_W-1:0] rel_cm_hdrm;
  input wire [VEC_W-1:0] rel_cm_ghdrm;
  input wire [NUM_TERMS*CELL_W-1:0] term_pg;
  input wire [NUM_TERMS*CELL_W-1:0] term_pool;
  input wire [NUM_TERMS*TERM_SH_W-1:0] term_shared_pool;
  input wire [NUM_TERMS*TERM_SH_W-1:0] term_shared_pg;
  input wire [NUM_TERMS*CELL_W-1:0] term_cells;
  output wire [NUM_CANDS*ROOM_W-1:0] cand_min;
  output wire [NUM_CANDS*ROOM_SH_W-1:0] cand_shared;
  output wire [NUM_CANDS*ROOM_W-1:0] cand_free;
  output wire [NUM_CANDS*ROOM_W-1:0] cand_hdrm;
  output wire [NUM_CANDS*ROOM_W-1:0] cand_ghdrm;
  output wire [NUM_CANDS*ROOM_W-1:0] cand_total;
  output wire [NUM_CANDS*ROOM_W-1:0] cand_xoff;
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
  localparam [SHIFT_DN_W-1:0] NO_SHIFT = {SHIFT_DN_W{1'b0}};

  function [WIDE_W-1:0] from_cnt;
    input [CNT_W-1:0] value;
    input [SHIFT_DN_W-1:0] shift;
    begin
      from_cnt = {{(WIDE_W - CNT_W) {1'b0}}, value} << shift;
    end
  endfunction

  function [WIDE_W-1:0] from_base;
    input [BASE_W-1:0] value;
    input [SHIFT_DN_W-1:0] shift;
    begin
      from_base = {{(WIDE_W - BASE_W) {value[BASE_W-1]}}, value} << shift;
    end
  endfunction

  function [WIDE_W-1:0] from_delta;
    input [DELTA_W-1:0] value;
    input [SHIFT_DN_W-1:0] shift;
    begin
      from_delta = {{(WIDE_W - DELTA_W) {value[DELTA_W-1]}}, value} << shift;
    end
  endfunction

  // sum of the lane fields of a vector, each shifted left
  function [WIDE_W-1:0] lane_sum;
    input [VEC_W-1:0] value;
    input [SHIFT_DN_W-1:0] shift;
    integer lane;
    begin
      lane_sum = {WIDE_W{1'b0}};
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
        lane_sum = lane_sum + ({{(WIDE_W - CELL_W) {1'b0}}, value[lane*CELL_W+:CELL_W]} << shift);
      end
    end
  endfunction

  wire [SHIFT_DN_W-1:0] adm_shift_up_a2 = {{(SHIFT_DN_W - SHIFT_UP_W) {1'b0}}, shift_up};
  wire [WIDE_W-1:0] adm_cells_a2 = {{(WIDE_W - CELL_W) {1'b0}}, cells};

  // group t-2 on the commit buses, matched in A1
  wire [VEC_W-1:0] adm_add_min_a2;
  wire [VEC_W-1:0] adm_add_shared_a2;
  wire [VEC_W-1:0] adm_add_hdrm_a2;
  wire [VEC_W-1:0] adm_add_level_a2;
  wire [VEC_W-1:0] adm_add_pool_a2;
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
      assign adm_add_shared_a2[lane*CELL_W+:CELL_W] =
          {CELL_W{pg_hit & cm_take_shared[lane]}} & cm_n;
      assign adm_add_hdrm_a2[lane*CELL_W+:CELL_W] = {CELL_W{pg_hit & cm_take_hdrm[lane]}} & cm_n;
      assign adm_add_level_a2[lane*CELL_W+:CELL_W] = {CELL_W{pg_hit &
          (cm_take_shared[lane] | cm_take_hdrm[lane] | cm_take_ghdrm[lane])}} & cm_n;
      assign adm_add_pool_a2[lane*CELL_W+:CELL_W] =
          {CELL_W{adm_pool_hit[lane] & cm_take_shared[lane]}} & cm_n;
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

  // each room is one sum of the reads, the length and both forwarded groups
  wire [WIDE_W-1:0] adm_room_min_a2 = from_cnt(min_limit, NO_SHIFT) -
      from_cnt(pg_min, NO_SHIFT) - adm_cells_a2 - from_delta(delta_min, NO_SHIFT) -
      lane_sum(adm_add_min_a2, NO_SHIFT) + lane_sum(adm_sub_min_a2, NO_SHIFT);
  wire [WIDE_W-1:0] adm_room_hdrm_a2 = from_cnt(hdrm_limit, NO_SHIFT) -
      from_cnt(pg_hdrm, NO_SHIFT) - adm_cells_a2 - from_delta(delta_hdrm, NO_SHIFT) -
      lane_sum(adm_add_hdrm_a2, NO_SHIFT) + lane_sum(adm_sub_hdrm_a2, NO_SHIFT);
  wire [WIDE_W-1:0] adm_room_xoff_a2 = from_cnt(xoff_thr, NO_SHIFT) - WIDE_ONE -
      from_cnt(pg_shared, NO_SHIFT) - from_cnt(pg_hdrm, NO_SHIFT) -
      from_cnt(pg_ghdrm, NO_SHIFT) - adm_cells_a2 - from_delta(delta_level, NO_SHIFT) -
      lane_sum(adm_add_level_a2, NO_SHIFT) + lane_sum(adm_sub_shared_a2, NO_SHIFT) +
      lane_sum(adm_sub_hdrm_a2, NO_SHIFT) + lane_sum(adm_sub_ghdrm_a2, NO_SHIFT);

  // the releases of group t-2 reach these two rooms as A3 credits
  wire [WIDE_W-1:0] adm_room_ghdrm_a2 = from_base(ghdrm_free_base, NO_SHIFT) - adm_cells_a2 -
      lane_sum(cm_ghdrm_cells, NO_SHIFT);
  wire [WIDE_W-1:0] adm_room_total_a2 = from_base(total_free_base, NO_SHIFT) - adm_cells_a2 -
      lane_sum(cm_admit_cells, NO_SHIFT);

  wire [WIDE_W-1:0] adm_room_free_a2 = from_base(free, NO_SHIFT) - adm_cells_a2 -
      lane_sum(adm_add_pool_a2, NO_SHIFT) + lane_sum(adm_sub_pool_a2, NO_SHIFT);

  // One of the two shifts is always zero, so (F << up) - ((S + n) << dn) is
  // the shared room for every alpha. A1 shifts the reads, A2 the changes.
  wire [WIDE_W-1:0] adm_free_up_a2 = {{(WIDE_W - BASE_W - MAX_UP) {free_up[BASE_W+MAX_UP-1]}},
      free_up};
  wire [WIDE_W-1:0] adm_shared_dn_a2 = {{(WIDE_W - CNT_W - MAX_DN) {1'b0}}, shared_dn};
  wire [WIDE_W-1:0] adm_cells_dn_a2 = {{(WIDE_W - TERM_SH_W) {1'b0}}, cells_dn};
  wire [WIDE_W-1:0] adm_room_shared_a2 = adm_free_up_a2 -
      lane_sum(adm_add_pool_a2, adm_shift_up_a2) + lane_sum(adm_sub_pool_a2, adm_shift_up_a2) -
      adm_shared_dn_a2 - adm_cells_dn_a2 - from_delta(delta_shared, shift_dn) -
      lane_sum(adm_add_shared_a2, shift_dn) + lane_sum(adm_sub_shared_a2, shift_dn);

  // A1 forms what each earlier lane takes off each room if it lands in that
  // room's bucket: its length on the same pg or pool, shifted for shared
  wire [NUM_TERMS*CELL_W-1:0] adm_term_none_a2 = {(NUM_TERMS * CELL_W) {1'b0}};

  // candidate rooms, one for every outcome of the earlier lanes
  slb_adm_cand #(
    .NUM_TERMS(NUM_TERMS),
    .WIDE_W(WIDE_W),
    .TERM_W(CELL_W),
    .ROOM_W(ROOM_W)
  ) u_cand_min (
    .room(adm_room_min_a2),
    .terms(term_pg),
    .more_terms(adm_term_none_a2),
    .cands(cand_min),
    .room_fits(min_fits),
    .room_high(min_high)
  );

  slb_adm_cand #(
    .NUM_TERMS(NUM_TERMS),
    .WIDE_W(WIDE_W),
    .TERM_W(TERM_SH_W),
    .ROOM_W(ROOM_SH_W)
  ) u_cand_shared (
    .room(adm_room_shared_a2),
    .terms(term_shared_pool),
    .more_terms(term_shared_pg),
    .cands(cand_shared),
    .room_fits(shared_fits),
    .room_high(shared_high)
  );

  slb_adm_cand #(
    .NUM_TERMS(NUM_TERMS),
    .WIDE_W(WIDE_W),
    .TERM_W(CELL_W),
    .ROOM_W(ROOM_W)
  ) u_cand_free (
    .room(adm_room_free_a2),
    .terms(term_pool),
    .more_terms(adm_term_none_a2),
    .cands(cand_free),
    .room_fits(free_fits),
    .room_high(free_high)
  );

  slb_adm_cand #(
    .NUM_TERMS(NUM_TERMS),
    .WIDE_W(WIDE_W),
    .TERM_W(CELL_W),
    .ROOM_W(ROOM_W)
  ) u_cand_hdrm (
    .room(adm_room_hdrm_a2),
    .terms(term_pg),
    .more_terms(adm_term_none_a2),
    .cands(cand_hdrm),
    .room_fits(hdrm_fits),
    .room_high(hdrm_high)
  );

  slb_adm_cand #(
    .NUM_TERMS(NUM_TERMS),
    .WIDE_W(WIDE_W),
    .TERM_W(CELL_W),
    .ROOM_W(ROOM_W)
  ) u_cand_ghdrm (
    .room(adm_room_ghdrm_a2),
    .terms(term_cells),
    .more_terms(adm_term_none_a2),
    .cands(cand_ghdrm),
    .room_fits(ghdrm_fits),
    .room_high(ghdrm_high)
  );

  slb_adm_cand #(
    .NUM_TERMS(NUM_TERMS),
    .WIDE_W(WIDE_W),
    .TERM_W(CELL_W),
    .ROOM_W(ROOM_W)
  ) u_cand_total (
    .room(adm_room_total_a2),
    .terms(term_cells),
    .more_terms(adm_term_none_a2),
    .cands(cand_total),
    .room_fits(total_fits),
    .room_high(total_high)
  );

  slb_adm_cand #(
    .NUM_TERMS(NUM_TERMS),
    .WIDE_W(WIDE_W),
    .TERM_W(CELL_W),
    .ROOM_W(ROOM_W)
  ) u_cand_xoff (
    .room(adm_room_xoff_a2),
    .terms(term_pg),
    .more_terms(adm_term_none_a2),
    .cands(cand_xoff),
    .room_fits(xoff_fits),
    .room_high(xoff_high)
  );

endmodule
