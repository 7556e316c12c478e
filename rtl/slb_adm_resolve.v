module slb_adm_resolve (
  valid,
  len_ok,
  port_en,
  lossless,
  last_min,
  last_shared,
  last_hdrm,
  last_ghdrm,
  cand_min,
  cand_shared,
  cand_free,
  cand_hdrm,
  cand_ghdrm,
  cand_total,
  cand_xoff,
  fits_min,
  fits_shared,
  fits_free,
  fits_hdrm,
  fits_ghdrm,
  fits_total,
  fits_xoff,
  high_min,
  high_shared,
  high_free,
  high_hdrm,
  high_ghdrm,
  high_total,
  high_xoff,
  shift_up_all,
  shift_dn_all,
  rel_pg_hit,
  rel_pool_hit,
  rel_valid,
  rel_total_old,
  rel_ghdrm_old,
  rel_cm_min,
  rel_cm_shared,
  rel_cm_hdrm,
  rel_cm_ghdrm,
  rel_level,
  rel_total,
  take_min,
  take_shared,
  take_hdrm,
  take_ghdrm,
  xoff,
  reason
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  /* verilator lint_off UNUSEDPARAM */
  `include "slb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  parameter ROOM_W = 10;
  parameter ROOM_SH_W = 17;
  parameter CREDIT_W = 9;
  parameter CREDIT_SH_W = 15;
  parameter SHIFT_UP_W = 2;
  parameter SHIFT_DN_W = 3;

  localparam VEC_W = NUM_LANES * CELL_W;
  localparam LEVEL_W = CELL_W + 2;
  localparam LEVEL_VEC_W = NUM_LANES * LEVEL_W;

  // candidate rooms of lane k start at CAND_BASE * (2^k - 1), 2^(NUM_LANES + k) of them
  localparam CAND_BASE = 1 << NUM_LANES;
  localparam NUM_CANDS = CAND_BASE * (CAND_BASE - 1);

  // rooms
  localparam NUM_ROOMS = 7;
  localparam ROOM_MIN = 0;
  localparam ROOM_SHARED = 1;
  localparam ROOM_FREE = 2;
  localparam ROOM_HDRM = 3;
  localparam ROOM_GHDRM = 4;
  localparam ROOM_TOTAL = 5;
  localparam ROOM_XOFF = 6;

  // a lane's outcome, and the outcomes that land in each room's bucket
  localparam NUM_OUTCOMES = 5;
  localparam OUTCOME_W = 3;
  localparam OUTCOME_DROP = 0;
  localparam OUTCOME_MIN = 1;
  localparam OUTCOME_SHARED = 2;
  localparam OUTCOME_HDRM = 3;
  localparam OUTCOME_GHDRM = 4;
  localparam LANDS_MIN = 1 << OUTCOME_MIN;
  localparam LANDS_SHARED = 1 << OUTCOME_SHARED;
  localparam LANDS_HDRM = 1 << OUTCOME_HDRM;
  localparam LANDS_GHDRM = 1 << OUTCOME_GHDRM;
  localparam LANDS_LEVEL = LANDS_SHARED | LANDS_HDRM | LANDS_GHDRM;
  localparam LANDS_ANY = LANDS_MIN | LANDS_LEVEL;

  // lanes
  input wire [NUM_LANES-1:0] valid;
  input wire [NUM_LANES-1:0] len_ok;
  input wire [NUM_LANES-1:0] port_en;
  input wire [NUM_LANES-1:0] lossless;

  // outcome of group t-1, one-hot per lane
  input wire [NUM_LANES-1:0] last_min;
  input wire [NUM_LANES-1:0] last_shared;
  input wire [NUM_LANES-1:0] last_hdrm;
  input wire [NUM_LANES-1:0] last_ghdrm;

  // candidate rooms and the range of each room
  input wire [NUM_CANDS*ROOM_W-1:0] cand_min;
  input wire [NUM_CANDS*ROOM_SH_W-1:0] cand_shared;
  input wire [NUM_CANDS*ROOM_W-1:0] cand_free;
  input wire [NUM_CANDS*ROOM_W-1:0] cand_hdrm;
  input wire [NUM_CANDS*ROOM_W-1:0] cand_ghdrm;
  input wire [NUM_CANDS*ROOM_W-1:0] cand_total;
  input wire [NUM_CANDS*ROOM_W-1:0] cand_xoff;
  input wire [NUM_LANES-1:0] fits_min;
  input wire [NUM_LANES-1:0] fits_shared;
  input wire [NUM_LANES-1:0] fits_free;
  input wire [NUM_LANES-1:0] fits_hdrm;
  input wire [NUM_LANES-1:0] fits_ghdrm;
  input wire [NUM_LANES-1:0] fits_total;
  input wire [NUM_LANES-1:0] fits_xoff;
  input wire [NUM_LANES-1:0] high_min;
  input wire [NUM_LANES-1:0] high_shared;
  input wire [NUM_LANES-1:0] high_free;
  input wire [NUM_LANES-1:0] high_hdrm;
  input wire [NUM_LANES-1:0] high_ghdrm;
  input wire [NUM_LANES-1:0] high_total;
  input wire [NUM_LANES-1:0] high_xoff;

  // release group t-1 and the parts of group t-2
  input wire [NUM_LANES*SHIFT_UP_W-1:0] shift_up_all;
  input wire [NUM_LANES*SHIFT_DN_W-1:0] shift_dn_all;
  input wire [NUM_LANES*NUM_LANES-1:0] rel_pg_hit;
  input wire [NUM_LANES*NUM_LANES-1:0] rel_pool_hit;
  input wire [NUM_LANES-1:0] rel_valid;
  input wire [CREDIT_W-1:0] rel_total_old;
  input wire [CREDIT_W-1:0] rel_ghdrm_old;
  input wire [VEC_W-1:0] rel_cm_min;
  input wire [VEC_W-1:0] rel_cm_shared;
  input wire [VEC_W-1:0] rel_cm_hdrm;
  input wire [VEC_W-1:0] rel_cm_ghdrm;
  input wire [LEVEL_VEC_W-1:0] rel_level;
  input wire [LEVEL_VEC_W-1:0] rel_total;

  // outcome of this group
  output wire [NUM_LANES-1:0] take_min;
  output wire [NUM_LANES-1:0] take_shared;
  output wire [NUM_LANES-1:0] take_hdrm;
  output wire [NUM_LANES-1:0] take_ghdrm;
  output wire [NUM_LANES-1:0] xoff;
  output wire [NUM_LANES*REASON_W-1:0] reason;

  // a guess holds one OUTCOME_W field per earlier lane
  function integer guess_valid;
    input integer guess;
    input integer lanes;
    integer lane;
    begin
      guess_valid = 1;
      for (lane = 0; lane < lanes; lane = lane + 1) begin
        if (((guess >> (OUTCOME_W * lane)) & ((1 << OUTCOME_W) - 1)) >= NUM_OUTCOMES) begin
          guess_valid = 0;
        end
      end
    end
  endfunction

  // candidate index bit j is set when lane j of the guess lands in the room
  function integer guess_index;
    input integer guess;
    input integer lanes;
    input integer lands;
    integer lane;
    begin
      guess_index = 0;
      for (lane = 0; lane < lanes; lane = lane + 1) begin
        if (((lands >> ((guess >> (OUTCOME_W * lane)) & ((1 << OUTCOME_W) - 1))) & 1) == 1) begin
          guess_index = guess_index | (1 << lane);
        end
      end
    end
  endfunction

  function [CREDIT_W-1:0] level_sum;
    input [LEVEL_VEC_W-1:0] value;
    integer lane;
    begin
      level_sum = {CREDIT_W{1'b0}};
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
        level_sum = level_sum + {{(CREDIT_W - LEVEL_W) {1'b0}}, value[lane*LEVEL_W+:LEVEL_W]};
      end
    end
  endfunction

  function [CREDIT_W-1:0] narrow_sum;
    input [VEC_W-1:0] value;
    integer lane;
    begin
      narrow_sum = {CREDIT_W{1'b0}};
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
        narrow_sum = narrow_sum + {{(CREDIT_W - CELL_W) {1'b0}}, value[lane*CELL_W+:CELL_W]};
      end
    end
  endfunction

  wire [NUM_LANES-1:0] last_admit = last_min | last_shared | last_hdrm | last_ghdrm;
  wire [NUM_LANES-1:0] last_level = last_shared | last_hdrm | last_ghdrm;
  genvar k;

  // release credits of group t-1, off the loop

  // Every subset of the three release lanes is summed once for all
  // admission lanes, which then pick theirs with registered match bits. The
  // buffer total and global headroom sums also take in group t-2.
  localparam NUM_SUBSETS = 1 << NUM_LANES;
  wire [NUM_SUBSETS*CREDIT_W-1:0] rel_min_sum_a3;
  wire [NUM_SUBSETS*CREDIT_W-1:0] rel_shared_sum_a3;
  wire [NUM_SUBSETS*CREDIT_W-1:0] rel_hdrm_sum_a3;
  wire [NUM_SUBSETS*CREDIT_W-1:0] rel_level_sum_a3;
  wire [NUM_SUBSETS*CREDIT_W-1:0] rel_ghdrm_sum_a3;
  wire [NUM_SUBSETS*CREDIT_W-1:0] rel_total_sum_a3;

  generate
    for (k = 0; k < NUM_SUBSETS; k = k + 1) begin : g_subset
      wire [VEC_W-1:0] min_parts;
      wire [VEC_W-1:0] shared_parts;
      wire [VEC_W-1:0] hdrm_parts;
      wire [VEC_W-1:0] ghdrm_parts;
      wire [LEVEL_VEC_W-1:0] level_parts;
      wire [LEVEL_VEC_W-1:0] total_parts;
      genvar lane;
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
        localparam TAKEN = ((k >> lane) & 1) == 1;
        assign min_parts[lane*CELL_W+:CELL_W] = {CELL_W{TAKEN}} & rel_cm_min[lane*CELL_W+:CELL_W];
        assign shared_parts[lane*CELL_W+:CELL_W] =
            {CELL_W{TAKEN}} & rel_cm_shared[lane*CELL_W+:CELL_W];
        assign hdrm_parts[lane*CELL_W+:CELL_W] =
            {CELL_W{TAKEN}} & rel_cm_hdrm[lane*CELL_W+:CELL_W];
        assign ghdrm_parts[lane*CELL_W+:CELL_W] =
            {CELL_W{TAKEN}} & rel_cm_ghdrm[lane*CELL_W+:CELL_W];
        assign level_parts[lane*LEVEL_W+:LEVEL_W] =
            {LEVEL_W{TAKEN}} & rel_level[lane*LEVEL_W+:LEVEL_W];
        assign total_parts[lane*LEVEL_W+:LEVEL_W] =
            {LEVEL_W{TAKEN}} & rel_total[lane*LEVEL_W+:LEVEL_W];
      end
      assign rel_min_sum_a3[k*CREDIT_W+:CREDIT_W] = narrow_sum(min_parts);
      assign rel_shared_sum_a3[k*CREDIT_W+:CREDIT_W] = narrow_sum(shared_parts);
      assign rel_hdrm_sum_a3[k*CREDIT_W+:CREDIT_W] = narrow_sum(hdrm_parts);
      assign rel_level_sum_a3[k*CREDIT_W+:CREDIT_W] = level_sum(level_parts);
      assign rel_ghdrm_sum_a3[k*CREDIT_W+:CREDIT_W] = rel_ghdrm_old +
          narrow_sum(ghdrm_parts);
      assign rel_total_sum_a3[k*CREDIT_W+:CREDIT_W] = rel_total_old + level_sum(total_parts);
    end
  endgenerate

  wire [CREDIT_W-1:0] adm_credit_ghdrm_a3 = rel_ghdrm_sum_a3[rel_valid*CREDIT_W+:CREDIT_W];
  wire [CREDIT_W-1:0] adm_credit_total_a3 = rel_total_sum_a3[rel_valid*CREDIT_W+:CREDIT_W];

  // the resolve loop, lanes 0 to 2 in order

  // each lane reads the outcomes of the lanes below it
  wire [NUM_LANES-1:0] adm_admit_a3;
  wire [NUM_LANES*NUM_OUTCOMES-1:0] adm_outcome_a3  /* verilator split_var */;

  generate
    for (k = 0; k < NUM_LANES; k = k + 1) begin : g_a3
      localparam FIRST = CAND_BASE * ((1 << k) - 1);
      localparam NUM_EARLIER = 1 << k;

      // credits from the release lanes that hit this lane's pg or pool
      wire [NUM_LANES-1:0] pg_hits = rel_pg_hit[k*NUM_LANES+:NUM_LANES];
      wire [NUM_LANES-1:0] pool_hits = rel_pool_hit[k*NUM_LANES+:NUM_LANES];
      wire [SHIFT_UP_W-1:0] shift_up = shift_up_all[k*SHIFT_UP_W+:SHIFT_UP_W];
      wire [SHIFT_DN_W-1:0] shift_dn = shift_dn_all[k*SHIFT_DN_W+:SHIFT_DN_W];
      wire [CREDIT_W-1:0] credit_min = rel_min_sum_a3[pg_hits*CREDIT_W+:CREDIT_W];
      wire [CREDIT_W-1:0] credit_hdrm = rel_hdrm_sum_a3[pg_hits*CREDIT_W+:CREDIT_W];
      wire [CREDIT_W-1:0] credit_level = rel_level_sum_a3[pg_hits*CREDIT_W+:CREDIT_W];
      wire [CREDIT_W-1:0] credit_free = rel_shared_sum_a3[pool_hits*CREDIT_W+:CREDIT_W];
      wire [CREDIT_W-1:0] credit_pg_shared = rel_shared_sum_a3[pg_hits*CREDIT_W+:CREDIT_W];
      wire [CREDIT_SH_W-1:0] credit_pool_up =
          {{(CREDIT_SH_W - CREDIT_W) {1'b0}}, credit_free} << shift_up;
      wire [CREDIT_SH_W-1:0] credit_pg_dn =
          {{(CREDIT_SH_W - CREDIT_W) {1'b0}}, credit_pg_shared} << shift_dn;

      wire [NUM_ROOMS-1:0] in_range;
      wire [NUM_ROOMS-1:0] above;
      assign in_range[ROOM_MIN] = fits_min[k];
      assign in_range[ROOM_SHARED] = fits_shared[k];
      assign in_range[ROOM_FREE] = fits_free[k];
      assign in_range[ROOM_HDRM] = fits_hdrm[k];
      assign in_range[ROOM_GHDRM] = fits_ghdrm[k];
      assign in_range[ROOM_TOTAL] = fits_total[k];
      assign in_range[ROOM_XOFF] = fits_xoff[k];
      assign above[ROOM_MIN] = ~high_min[k];
      assign above[ROOM_SHARED] = ~high_shared[k];
      assign above[ROOM_FREE] = ~high_free[k];
      assign above[ROOM_HDRM] = ~high_hdrm[k];
      assign above[ROOM_GHDRM] = ~high_ghdrm[k];
      assign above[ROOM_TOTAL] = ~high_total[k];
      assign above[ROOM_XOFF] = ~high_xoff[k];
      // The registered outcome of group t-1 picks a candidate of each room for
      // every outcome of the earlier lanes, while the credits are summed, and
      // only the picked candidates are compared.
      wire [NUM_EARLIER-1:0] prev_min;
      wire [NUM_EARLIER-1:0] prev_shared;
      wire [NUM_EARLIER-1:0] prev_hdrm;
      wire [NUM_EARLIER-1:0] prev_ghdrm;
      wire [NUM_EARLIER-1:0] prev_total;
      wire [NUM_EARLIER-1:0] prev_xoff;
      genvar earlier;
      for (earlier = 0; earlier < NUM_EARLIER; earlier = earlier + 1) begin : g_prev
        localparam GROUP = FIRST + earlier * CAND_BASE;
        wire [CAND_BASE*ROOM_W-1:0] min_group = cand_min[GROUP*ROOM_W+:CAND_BASE*ROOM_W];
        wire [CAND_BASE*ROOM_W-1:0] free_group =
            cand_free[GROUP*ROOM_W+:CAND_BASE*ROOM_W];
        wire [CAND_BASE*ROOM_W-1:0] hdrm_group =
            cand_hdrm[GROUP*ROOM_W+:CAND_BASE*ROOM_W];
        wire [CAND_BASE*ROOM_W-1:0] ghdrm_group =
            cand_ghdrm[GROUP*ROOM_W+:CAND_BASE*ROOM_W];
        wire [CAND_BASE*ROOM_W-1:0] total_group =
            cand_total[GROUP*ROOM_W+:CAND_BASE*ROOM_W];
        wire [CAND_BASE*ROOM_W-1:0] xoff_group =
            cand_xoff[GROUP*ROOM_W+:CAND_BASE*ROOM_W];
        wire [CAND_BASE*ROOM_SH_W-1:0] shared_group =
            cand_shared[GROUP*ROOM_SH_W+:CAND_BASE*ROOM_SH_W];
        wire [ROOM_W-1:0] min_room = min_group[last_min*ROOM_W+:ROOM_W];
        wire [ROOM_W-1:0] free_room = free_group[last_shared*ROOM_W+:ROOM_W];
        wire [ROOM_W-1:0] hdrm_room = hdrm_group[last_hdrm*ROOM_W+:ROOM_W];
        wire [ROOM_W-1:0] ghdrm_room = ghdrm_group[last_ghdrm*ROOM_W+:ROOM_W];
        wire [ROOM_W-1:0] total_room = total_group[last_admit*ROOM_W+:ROOM_W];
        wire [ROOM_W-1:0] xoff_room = xoff_group[last_level*ROOM_W+:ROOM_W];
        wire [ROOM_SH_W-1:0] shared_room = shared_group[last_shared*ROOM_SH_W+:ROOM_SH_W];

        // a candidate passes when it stays at or above zero after the credit
        wire [ROOM_W:0] min_sum = {min_room[ROOM_W-1], min_room} +
            {{(ROOM_W + 1 - CREDIT_W) {1'b0}}, credit_min};
        wire [ROOM_W:0] free_sum = {free_room[ROOM_W-1], free_room} +
            {{(ROOM_W + 1 - CREDIT_W) {1'b0}}, credit_free};
        wire [ROOM_W:0] hdrm_sum = {hdrm_room[ROOM_W-1], hdrm_room} +
            {{(ROOM_W + 1 - CREDIT_W) {1'b0}}, credit_hdrm};
        wire [ROOM_W:0] ghdrm_sum = {ghdrm_room[ROOM_W-1], ghdrm_room} +
            {{(ROOM_W + 1 - CREDIT_W) {1'b0}}, adm_credit_ghdrm_a3};
        wire [ROOM_W:0] total_sum = {total_room[ROOM_W-1], total_room} +
            {{(ROOM_W + 1 - CREDIT_W) {1'b0}}, adm_credit_total_a3};
        wire [ROOM_W:0] xoff_sum = {xoff_room[ROOM_W-1], xoff_room} +
            {{(ROOM_W + 1 - CREDIT_W) {1'b0}}, credit_level};
        wire [ROOM_SH_W:0] shared_sum = {shared_room[ROOM_SH_W-1], shared_room} +
            {{(ROOM_SH_W + 1 - CREDIT_SH_W) {1'b0}}, credit_pool_up} +
            {{(ROOM_SH_W + 1 - CREDIT_SH_W) {1'b0}}, credit_pg_dn};

        // every candidate of a room out of range passes when the room is positive
        wire free_pass = in_range[ROOM_FREE] ? ~free_sum[ROOM_W] : above[ROOM_FREE];
        wire shared_pass = in_range[ROOM_SHARED] ? ~shared_sum[ROOM_SH_W] : above[ROOM_SHARED];
        assign prev_min[earlier] = in_range[ROOM_MIN] ? ~min_sum[ROOM_W] : above[ROOM_MIN];
        assign prev_shared[earlier] = shared_pass & free_pass;
        assign prev_hdrm[earlier] = in_range[ROOM_HDRM] ? ~hdrm_sum[ROOM_W] : above[ROOM_HDRM];
        assign prev_ghdrm[earlier] =
            in_range[ROOM_GHDRM] ? ~ghdrm_sum[ROOM_W] : above[ROOM_GHDRM];
        assign prev_total[earlier] =
            in_range[ROOM_TOTAL] ? ~total_sum[ROOM_W] : above[ROOM_TOTAL];
        assign prev_xoff[earlier] = in_range[ROOM_XOFF] ? ~xoff_sum[ROOM_W] : above[ROOM_XOFF];
      end

      // Decide the lane once for every outcome of the earlier lanes, with the
      // candidate index of each guess fixed, and let the real outcomes pick
      // one guess. A lane then waits for the one-hot outcomes alone.
      localparam NUM_GUESSES = 1 << (OUTCOME_W * k);
      wire lane_valid = valid[k];
      wire lane_lossless = lossless[k];
      wire [NUM_GUESSES-1:0] guess_hit;
      wire [NUM_GUESSES-1:0] guess_min;
      wire [NUM_GUESSES-1:0] guess_shared;
      wire [NUM_GUESSES-1:0] guess_hdrm;
      wire [NUM_GUESSES-1:0] guess_ghdrm;
      wire [NUM_GUESSES-1:0] guess_total;
      wire [NUM_GUESSES-1:0] guess_xoff;
      genvar guess;
      for (guess = 0; guess < NUM_GUESSES; guess = guess + 1) begin : g_guess
        if (guess_valid(guess, k) == 1) begin : g_valid
          wire min_ok = prev_min[guess_index(guess, k, LANDS_MIN)];
          wire shared_ok = prev_shared[guess_index(guess, k, LANDS_SHARED)];
          wire hdrm_ok = prev_hdrm[guess_index(guess, k, LANDS_HDRM)];
          wire ghdrm_ok = prev_ghdrm[guess_index(guess, k, LANDS_GHDRM)];
          wire total_ok = prev_total[guess_index(guess, k, LANDS_ANY)];
          wire xoff_ok = prev_xoff[guess_index(guess, k, LANDS_LEVEL)];

          // bucket order, lossy pgs stop before headroom
          wire fits = lane_valid & total_ok;
          assign guess_min[guess] = fits & min_ok;
          assign guess_shared[guess] = fits & ~min_ok & shared_ok;
          assign guess_hdrm[guess] = fits & ~min_ok & ~shared_ok & lane_lossless & hdrm_ok;
          assign guess_ghdrm[guess] = fits & ~min_ok & ~shared_ok & lane_lossless & ~hdrm_ok &
              ghdrm_ok;
          assign guess_total[guess] = total_ok;
          assign guess_xoff[guess] = xoff_ok;

          // the guess holds when every earlier lane had the outcome it assumes
          wire [k:0] agree;
          assign agree[k] = 1'b1;
          genvar earlier_lane;
          for (earlier_lane = 0; earlier_lane < k; earlier_lane = earlier_lane + 1) begin : g_agree
            assign agree[earlier_lane] = adm_outcome_a3[earlier_lane*NUM_OUTCOMES+
                ((guess >> (OUTCOME_W * earlier_lane)) & ((1 << OUTCOME_W) - 1))];
          end
          assign guess_hit[guess] = &agree;
        end else begin : g_none
          assign guess_hit[guess] = 1'b0;
          assign guess_min[guess] = 1'b0;
          assign guess_shared[guess] = 1'b0;
          assign guess_hdrm[guess] = 1'b0;
          assign guess_ghdrm[guess] = 1'b0;
          assign guess_total[guess] = 1'b0;
          assign guess_xoff[guess] = 1'b0;
        end
      end

      wire total_ok = |(guess_hit & guess_total);
      wire xoff_ok = |(guess_hit & guess_xoff);
      assign take_min[k] = |(guess_hit & guess_min);
      assign take_shared[k] = |(guess_hit & guess_shared);
      assign take_hdrm[k] = |(guess_hit & guess_hdrm);
      assign take_ghdrm[k] = |(guess_hit & guess_ghdrm);
      assign adm_admit_a3[k] = take_min[k] | take_shared[k] |
          take_hdrm[k] | take_ghdrm[k];
      assign adm_outcome_a3[k*NUM_OUTCOMES+OUTCOME_DROP] = ~adm_admit_a3[k];
      assign adm_outcome_a3[k*NUM_OUTCOMES+OUTCOME_MIN] = take_min[k];
      assign adm_outcome_a3[k*NUM_OUTCOMES+OUTCOME_SHARED] = take_shared[k];
      assign adm_outcome_a3[k*NUM_OUTCOMES+OUTCOME_HDRM] = take_hdrm[k];
      assign adm_outcome_a3[k*NUM_OUTCOMES+OUTCOME_GHDRM] = take_ghdrm[k];
      assign xoff[k] = lane_lossless & (take_hdrm[k] | take_ghdrm[k] |
          (take_shared[k] & ~xoff_ok));
      assign reason[k*REASON_W+:REASON_W] = !len_ok[k] ? REASON_BAD_LEN :
          !port_en[k] ? REASON_PORT_OFF :
          !total_ok ? REASON_BUF_FULL :
          adm_admit_a3[k] ? REASON_NONE :
          lane_lossless ? REASON_LOSSLESS : REASON_LOSSY;
    end
  endgenerate

endmodule
