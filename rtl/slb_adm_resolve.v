module slb_adm_resolve (
  valid,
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
  scale_up_all,
  scale_dn_all,
  rel_pg_hit,
  rel_pool_hit,
  rel_valid,
  net_total_old,
  net_ghdrm_old,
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
  total_pass
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  /* verilator lint_off UNUSEDPARAM */
  `include "slb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  parameter CAND_W = 11;
  parameter CAND_SH_W = 18;
  parameter NET_W = 10;
  parameter SHIFT_UP_W = 2;
  parameter SHIFT_DN_W = 3;

  localparam VEC_W = NUM_LANES * CELL_W;
  localparam LEVEL_W = CELL_W + 2;
  localparam LEVEL_VEC_W = NUM_LANES * LEVEL_W;
  localparam SCALE_UP_W = 1 << SHIFT_UP_W;
  localparam SCALE_DN_W = 1 << SHIFT_DN_W;

  // a candidate plus its credit
  localparam CMP_W = CAND_W + 1;
  localparam CMP_SH_W = CAND_SH_W + 1;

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
  input wire [NUM_LANES-1:0] lossless;

  // outcome of group t-1, one-hot per lane
  input wire [NUM_LANES-1:0] last_min;
  input wire [NUM_LANES-1:0] last_shared;
  input wire [NUM_LANES-1:0] last_hdrm;
  input wire [NUM_LANES-1:0] last_ghdrm;

  // candidate rooms and the range of each room
  input wire [NUM_CANDS*CAND_W-1:0] cand_min;
  input wire [NUM_CANDS*CAND_SH_W-1:0] cand_shared;
  input wire [NUM_CANDS*CAND_W-1:0] cand_free;
  input wire [NUM_CANDS*CAND_W-1:0] cand_hdrm;
  input wire [NUM_CANDS*CAND_W-1:0] cand_ghdrm;
  input wire [NUM_CANDS*CAND_W-1:0] cand_total;
  input wire [NUM_CANDS*CAND_W-1:0] cand_xoff;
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

  // release group t-1, and the net change of the buffer total and global
  // headroom by group t-2
  input wire [NUM_LANES*SCALE_UP_W-1:0] scale_up_all;
  input wire [NUM_LANES*SCALE_DN_W-1:0] scale_dn_all;
  input wire [NUM_LANES*NUM_LANES-1:0] rel_pg_hit;
  input wire [NUM_LANES*NUM_LANES-1:0] rel_pool_hit;
  input wire [NUM_LANES-1:0] rel_valid;
  input wire [NET_W-1:0] net_total_old;
  input wire [NET_W-1:0] net_ghdrm_old;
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
  output wire [NUM_LANES-1:0] total_pass;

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

  wire [NUM_LANES-1:0] last_admit = last_min | last_shared | last_hdrm | last_ghdrm;
  wire [NUM_LANES-1:0] last_level = last_shared | last_hdrm | last_ghdrm;
  genvar k;

  // release credits of group t-1, off the loop

  // The credits stay in carry-save form, so the only carry chain behind
  // rel_cm_* is the sign of each compare. The buffer total and global
  // headroom credits also take in group t-2 and are the same for every lane.
  localparam NUM_TOTAL_TERMS = NUM_LANES + 1;
  localparam NUM_GHDRM_TERMS = NUM_LANES + 1;

  function [CMP_W-1:0] widen;
    input [CAND_W-1:0] room;
    begin
      widen = {{(CMP_W - CAND_W) {room[CAND_W-1]}}, room};
    end
  endfunction

  function [CMP_W-1:0] part;
    input [CELL_W-1:0] value;
    input hit;
    begin
      part = {{(CMP_W - CELL_W) {1'b0}}, {CELL_W{hit}} & value};
    end
  endfunction

  function [CMP_W-1:0] level_part;
    input [LEVEL_W-1:0] value;
    input hit;
    begin
      level_part = {{(CMP_W - LEVEL_W) {1'b0}}, {LEVEL_W{hit}} & value};
    end
  endfunction

  // a part scaled by a one-hot shift
  function [CMP_SH_W-1:0] part_scaled;
    input [CELL_W-1:0] value;
    input hit;
    input [SCALE_DN_W-1:0] scale;
    integer shift;
    begin
      part_scaled = {CMP_SH_W{1'b0}};
      for (shift = 0; shift < SCALE_DN_W; shift = shift + 1) begin
        part_scaled = part_scaled | ({CMP_SH_W{scale[shift] & hit}} &
            ({{(CMP_SH_W - CELL_W) {1'b0}}, value} << shift));
      end
    end
  endfunction

  wire [NUM_TOTAL_TERMS*CMP_W-1:0] credit_total_terms;
  wire [NUM_GHDRM_TERMS*CMP_W-1:0] credit_ghdrm_terms;
  wire [CMP_W-1:0] credit_total_sum;
  wire [CMP_W-1:0] credit_total_carry;
  wire [CMP_W-1:0] credit_ghdrm_sum;
  wire [CMP_W-1:0] credit_ghdrm_carry;

  assign credit_total_terms[CMP_W-1:0] = {{(CMP_W - NET_W) {net_total_old[NET_W-1]}},
      net_total_old};
  assign credit_ghdrm_terms[CMP_W-1:0] = {{(CMP_W - NET_W) {net_ghdrm_old[NET_W-1]}},
      net_ghdrm_old};

  // each release lane's drain, added up beside the commit bus
  generate
    for (k = 0; k < NUM_LANES; k = k + 1) begin : g_credit
      assign credit_total_terms[(1+k)*CMP_W+:CMP_W] =
          level_part(rel_total[k*LEVEL_W+:LEVEL_W], rel_valid[k]);
      assign credit_ghdrm_terms[(1+k)*CMP_W+:CMP_W] =
          part(rel_cm_ghdrm[k*CELL_W+:CELL_W], rel_valid[k]);
    end
  endgenerate

  slb_csa #(
    .NUM_TERMS(NUM_TOTAL_TERMS),
    .WIDTH(CMP_W)
  ) u_credit_total (
    .terms(credit_total_terms),
    .sum(credit_total_sum),
    .carry(credit_total_carry)
  );

  slb_csa #(
    .NUM_TERMS(NUM_GHDRM_TERMS),
    .WIDTH(CMP_W)
  ) u_credit_ghdrm (
    .terms(credit_ghdrm_terms),
    .sum(credit_ghdrm_sum),
    .carry(credit_ghdrm_carry)
  );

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
      wire [SCALE_DN_W-1:0] scale_up = {{(SCALE_DN_W - SCALE_UP_W) {1'b0}},
          scale_up_all[k*SCALE_UP_W+:SCALE_UP_W]};
      wire [SCALE_DN_W-1:0] scale_dn = scale_dn_all[k*SCALE_DN_W+:SCALE_DN_W];
      wire [NUM_LANES*CMP_W-1:0] min_terms;
      wire [NUM_LANES*CMP_W-1:0] hdrm_terms;
      wire [NUM_LANES*CMP_W-1:0] free_terms;
      wire [NUM_LANES*CMP_W-1:0] level_terms;
      wire [2*NUM_LANES*CMP_SH_W-1:0] shared_terms;
      genvar lane;
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
        wire [CELL_W-1:0] shared_part = rel_cm_shared[lane*CELL_W+:CELL_W];
        wire [CELL_W-1:0] hdrm_part = rel_cm_hdrm[lane*CELL_W+:CELL_W];
        assign min_terms[lane*CMP_W+:CMP_W] = part(rel_cm_min[lane*CELL_W+:CELL_W], pg_hits[lane]);
        assign hdrm_terms[lane*CMP_W+:CMP_W] = part(hdrm_part, pg_hits[lane]);
        assign free_terms[lane*CMP_W+:CMP_W] = part(shared_part, pool_hits[lane]);
        assign level_terms[lane*CMP_W+:CMP_W] =
            level_part(rel_level[lane*LEVEL_W+:LEVEL_W], pg_hits[lane]);
        assign shared_terms[2*lane*CMP_SH_W+:CMP_SH_W] =
            part_scaled(shared_part, pool_hits[lane], scale_up);
        assign shared_terms[(2*lane+1)*CMP_SH_W+:CMP_SH_W] =
            part_scaled(shared_part, pg_hits[lane], scale_dn);
      end

      wire [CMP_W-1:0] min_credit_sum;
      wire [CMP_W-1:0] min_credit_carry;
      wire [CMP_W-1:0] hdrm_credit_sum;
      wire [CMP_W-1:0] hdrm_credit_carry;
      wire [CMP_W-1:0] free_credit_sum;
      wire [CMP_W-1:0] free_credit_carry;
      wire [CMP_W-1:0] level_credit_sum;
      wire [CMP_W-1:0] level_credit_carry;
      wire [CMP_SH_W-1:0] shared_credit_sum;
      wire [CMP_SH_W-1:0] shared_credit_carry;

      slb_csa #(
        .NUM_TERMS(NUM_LANES),
        .WIDTH(CMP_W)
      ) u_credit_min (
        .terms(min_terms),
        .sum(min_credit_sum),
        .carry(min_credit_carry)
      );

      slb_csa #(
        .NUM_TERMS(NUM_LANES),
        .WIDTH(CMP_W)
      ) u_credit_hdrm (
        .terms(hdrm_terms),
        .sum(hdrm_credit_sum),
        .carry(hdrm_credit_carry)
      );

      slb_csa #(
        .NUM_TERMS(NUM_LANES),
        .WIDTH(CMP_W)
      ) u_credit_free (
        .terms(free_terms),
        .sum(free_credit_sum),
        .carry(free_credit_carry)
      );

      slb_csa #(
        .NUM_TERMS(NUM_LANES),
        .WIDTH(CMP_W)
      ) u_credit_level (
        .terms(level_terms),
        .sum(level_credit_sum),
        .carry(level_credit_carry)
      );

      slb_csa #(
        .NUM_TERMS(2 * NUM_LANES),
        .WIDTH(CMP_SH_W)
      ) u_credit_shared (
        .terms(shared_terms),
        .sum(shared_credit_sum),
        .carry(shared_credit_carry)
      );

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
        wire [CAND_BASE*CAND_W-1:0] min_group = cand_min[GROUP*CAND_W+:CAND_BASE*CAND_W];
        wire [CAND_BASE*CAND_W-1:0] free_group =
            cand_free[GROUP*CAND_W+:CAND_BASE*CAND_W];
        wire [CAND_BASE*CAND_W-1:0] hdrm_group =
            cand_hdrm[GROUP*CAND_W+:CAND_BASE*CAND_W];
        wire [CAND_BASE*CAND_W-1:0] ghdrm_group =
            cand_ghdrm[GROUP*CAND_W+:CAND_BASE*CAND_W];
        wire [CAND_BASE*CAND_W-1:0] total_group =
            cand_total[GROUP*CAND_W+:CAND_BASE*CAND_W];
        wire [CAND_BASE*CAND_W-1:0] xoff_group =
            cand_xoff[GROUP*CAND_W+:CAND_BASE*CAND_W];
        wire [CAND_BASE*CAND_SH_W-1:0] shared_group =
            cand_shared[GROUP*CAND_SH_W+:CAND_BASE*CAND_SH_W];
        wire [CAND_W-1:0] min_room = min_group[last_min*CAND_W+:CAND_W];
        wire [CAND_W-1:0] free_room = free_group[last_shared*CAND_W+:CAND_W];
        wire [CAND_W-1:0] hdrm_room = hdrm_group[last_hdrm*CAND_W+:CAND_W];
        wire [CAND_W-1:0] ghdrm_room = ghdrm_group[last_ghdrm*CAND_W+:CAND_W];
        wire [CAND_W-1:0] total_room = total_group[last_admit*CAND_W+:CAND_W];
        wire [CAND_W-1:0] xoff_room = xoff_group[last_level*CAND_W+:CAND_W];
        wire [CAND_SH_W-1:0] shared_room = shared_group[last_shared*CAND_SH_W+:CAND_SH_W];

        // a candidate passes when it stays at or above zero after the credit
        wire min_short;
        wire free_short;
        wire hdrm_short;
        wire ghdrm_short;
        wire total_short;
        wire xoff_short;
        wire shared_short;

        slb_adm_sign #(
          .NUM_TERMS(3),
          .WIDTH(CMP_W)
        ) u_min (
          .terms({min_credit_carry, min_credit_sum, widen(min_room)}),
          .negative(min_short)
        );

        slb_adm_sign #(
          .NUM_TERMS(3),
          .WIDTH(CMP_W)
        ) u_free (
          .terms({free_credit_carry, free_credit_sum, widen(free_room)}),
          .negative(free_short)
        );

        slb_adm_sign #(
          .NUM_TERMS(3),
          .WIDTH(CMP_W)
        ) u_hdrm (
          .terms({hdrm_credit_carry, hdrm_credit_sum, widen(hdrm_room)}),
          .negative(hdrm_short)
        );

        slb_adm_sign #(
          .NUM_TERMS(3),
          .WIDTH(CMP_W)
        ) u_ghdrm (
          .terms({credit_ghdrm_carry, credit_ghdrm_sum, widen(ghdrm_room)}),
          .negative(ghdrm_short)
        );

        slb_adm_sign #(
          .NUM_TERMS(3),
          .WIDTH(CMP_W)
        ) u_total (
          .terms({credit_total_carry, credit_total_sum, widen(total_room)}),
          .negative(total_short)
        );

        slb_adm_sign #(
          .NUM_TERMS(3),
          .WIDTH(CMP_W)
        ) u_xoff (
          .terms({level_credit_carry, level_credit_sum, widen(xoff_room)}),
          .negative(xoff_short)
        );

        slb_adm_sign #(
          .NUM_TERMS(3),
          .WIDTH(CMP_SH_W)
        ) u_shared (
          .terms({shared_credit_carry, shared_credit_sum,
                  shared_room[CAND_SH_W-1], shared_room}),
          .negative(shared_short)
        );

        // every candidate of a room out of range passes when the room is positive
        wire free_pass = in_range[ROOM_FREE] ? ~free_short : above[ROOM_FREE];
        wire shared_pass = in_range[ROOM_SHARED] ? ~shared_short : above[ROOM_SHARED];
        assign prev_min[earlier] = in_range[ROOM_MIN] ? ~min_short : above[ROOM_MIN];
        assign prev_shared[earlier] = shared_pass & free_pass;
        assign prev_hdrm[earlier] = in_range[ROOM_HDRM] ? ~hdrm_short : above[ROOM_HDRM];
        assign prev_ghdrm[earlier] = in_range[ROOM_GHDRM] ? ~ghdrm_short : above[ROOM_GHDRM];
        assign prev_total[earlier] = in_range[ROOM_TOTAL] ? ~total_short : above[ROOM_TOTAL];
        assign prev_xoff[earlier] = in_range[ROOM_XOFF] ? ~xoff_short : above[ROOM_XOFF];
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

      assign total_pass[k] = |(guess_hit & guess_total);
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
    end
  endgenerate

endmodule
