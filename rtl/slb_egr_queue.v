module slb_egr_queue (
  clk,
  rst_n,
  port_en,
  ret_cells,
  con_hit,
  con_lanes,
  rsv_size,
  rsv_thr,
  shr_size,
  repaid,
  uflow,
  spill_rows,
  rsv_ok,
  rsv_used,
  borrow
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"
  `include "slb_egr_sums.vh"

  input wire clk;
  input wire rst_n;
  input wire port_en;

  // returns presented in this clock, lanes on this queue in this clock
  input wire [RET_W-1:0] ret_cells;
  input wire [NUM_LANES-1:0] con_hit;
  input wire [NUM_LANES*CELL_W-1:0] con_lanes;

  // settings
  input wire [CRD_W-1:0] rsv_size;
  input wire [CRD_W-1:0] rsv_thr;
  input wire [CRD_W-1:0] shr_size;

  // returns repaid from the borrow, return underflow
  output wire [RET_W-1:0] repaid;
  output wire uflow;

  // cells borrowed, in the row of the last lane on this queue
  output wire [NUM_LANES*CON_W-1:0] spill_rows;

  // R - U_r >= RsvThreshold after the update
  output wire rsv_ok;

  // credits in this clock
  output wire [CRD_W-1:0] rsv_used;
  output wire [CRD_W-1:0] borrow;

  reg [CRD_W-1:0] rsv_used_g1;
  reg [CRD_W-1:0] borrow_g1;
  reg [RET_W-1:0] ret_g1;

  // returns: repay the borrow, then the reserved use, the rest is an underflow
  wire [SUM_W-1:0] ret_wide_g1;
  wire [SUM_W-1:0] borrow_less_g1;
  wire [2*SUM_W-1:0] held_rows_g1;
  wire [SUM_W-1:0] held_g1;
  wire covered_g1;
  wire [CRD_W-1:0] rsv_left_g1;
  wire [CRD_W-1:0] borrow_left_g1;

  assign ret_wide_g1 = {{(SUM_W - RET_W) {1'b0}}, ret_g1};

  slb_prefix_add #(
    .WIDTH(SUM_W)
  ) u_borrow_less (
    .a(widen(borrow_g1)),
    .b(~ret_wide_g1),
    .carry_in(1'b1),
    .sum(borrow_less_g1)
  );

  assign held_rows_g1 = compress(widen(rsv_used_g1), widen(borrow_g1), ~ret_wide_g1);

  slb_prefix_add #(
    .WIDTH(SUM_W)
  ) u_held (
    .a(held_rows_g1[SUM_W-1:0]),
    .b(held_rows_g1[2*SUM_W-1:SUM_W]),
    .carry_in(1'b1),
    .sum(held_g1)
  );

  assign covered_g1 = !borrow_less_g1[SUM_W-1];
  assign uflow = held_g1[SUM_W-1];
  assign rsv_left_g1 = covered_g1 ? rsv_used_g1 : (uflow ? {CRD_W{1'b0}} : held_g1[CRD_W-1:0]);
  assign borrow_left_g1 = covered_g1 ? borrow_less_g1[CRD_W-1:0] : {CRD_W{1'b0}};

  // a borrow below the return fits the return width
  assign repaid = covered_g1 ? ret_g1 : borrow_g1[RET_W-1:0];

  // reserved credit left after the returns, R - U'
  wire [SUM_W-1:0] rsv_room_g1;
  wire rsv_over_g1;
  wire [CON_W-1:0] avail_g1;

  slb_prefix_add #(
    .WIDTH(SUM_W)
  ) u_rsv_room (
    .a(widen(rsv_size)),
    .b(~widen(rsv_left_g1)),
    .carry_in(1'b1),
    .sum(rsv_room_g1)
  );

  assign rsv_over_g1 = rsv_room_g1[SUM_W-1];
  assign avail_g1 = rsv_over_g1 ? {CON_W{1'b0}} :
      ((|rsv_room_g1[SUM_W-2:CON_W]) ? {CON_W{1'b1}} : rsv_room_g1[CON_W-1:0]);

  // consumptions of this clock, CON kept as two rows
  wire [SUM_W-1:0] lane_0_g1;
  wire [SUM_W-1:0] lane_1_g1;
  wire [SUM_W-1:0] lane_2_g1;
  wire [2*SUM_W-1:0] con_rows_g1;

  assign lane_0_g1 = {{(SUM_W - CELL_W) {1'b0}}, con_lanes[0+:CELL_W]};
  assign lane_1_g1 = {{(SUM_W - CELL_W) {1'b0}}, con_lanes[CELL_W+:CELL_W]};
  assign lane_2_g1 = {{(SUM_W - CELL_W) {1'b0}}, con_lanes[2*CELL_W+:CELL_W]};
  assign con_rows_g1 = compress(lane_0_g1, lane_1_g1, lane_2_g1);

  // CON - avail: below zero it fits the reserved credit, above it is borrowed; at zero
  // both branches give the same credits, so only the sign is tested
  wire [2*SUM_W-1:0] over_rows_g1;
  wire [SUM_W-1:0] over_g1;
  wire con_fits_g1;
  wire [CON_W-1:0] spill_g1;

  assign over_rows_g1 = compress(con_rows_g1[SUM_W-1:0], con_rows_g1[2*SUM_W-1:SUM_W],
      ~{{(SUM_W - CON_W) {1'b0}}, avail_g1});

  slb_prefix_add #(
    .WIDTH(SUM_W)
  ) u_over (
    .a(over_rows_g1[SUM_W-1:0]),
    .b(over_rows_g1[2*SUM_W-1:SUM_W]),
    .carry_in(1'b1),
    .sum(over_g1)
  );

  assign con_fits_g1 = over_g1[SUM_W-1];
  assign spill_g1 = con_fits_g1 ? {CON_W{1'b0}} : over_g1[CON_W-1:0];

  // the port adds one row per lane, so the borrow goes in the row of the last lane here
  wire [NUM_LANES-1:0] last_lane_g1;

  assign last_lane_g1[2] = con_hit[2];
  assign last_lane_g1[1] = con_hit[1] && !con_hit[2];
  assign last_lane_g1[0] = con_hit[0] && !con_hit[1] && !con_hit[2];
  assign spill_rows = {{CON_W{last_lane_g1[2]}} & spill_g1, {CON_W{last_lane_g1[1]}} & spill_g1,
      {CON_W{last_lane_g1[0]}} & spill_g1};

  // U_r: U' + CON when it fits, else max(U', R)
  wire [2*SUM_W-1:0] rsv_rows_g1;
  wire [SUM_W-1:0] rsv_sum_g1;
  wire [CRD_W-1:0] rsv_next_g1;

  assign rsv_rows_g1 = compress(con_rows_g1[SUM_W-1:0], con_rows_g1[2*SUM_W-1:SUM_W],
      widen(rsv_left_g1));

  slb_prefix_add #(
    .WIDTH(SUM_W)
  ) u_rsv_sum (
    .a(rsv_rows_g1[SUM_W-1:0]),
    .b(rsv_rows_g1[2*SUM_W-1:SUM_W]),
    .carry_in(1'b0),
    .sum(rsv_sum_g1)
  );

  assign rsv_next_g1 = con_fits_g1 ? rsv_sum_g1[CRD_W-1:0] :
      (rsv_over_g1 ? rsv_left_g1 : rsv_size);

  // B: min(S, B' + w). When CON does not fit, w is taken as CON - avail from the rows of
  // CON, so that these sums run beside the sign of CON - avail instead of after it.
  wire [SUM_W-1:0] avail_wide_g1;
  wire [2*SUM_W-1:0] borrow_rows_a_g1;
  wire [2*SUM_W-1:0] borrow_rows_b_g1;
  wire [SUM_W-1:0] borrow_sum_g1;
  wire [SUM_W-1:0] slack_g1;
  wire [2*SUM_W-1:0] clamp_rows_a_g1;
  wire [2*SUM_W-1:0] clamp_rows_b_g1;
  wire [2*SUM_W-1:0] clamp_rows_g1;
  wire [SUM_W-1:0] clamp_g1;
  wire borrow_full_g1;
  wire [CRD_W-1:0] borrow_next_g1;

  assign avail_wide_g1 = {{(SUM_W - CON_W) {1'b0}}, avail_g1};
  assign borrow_rows_a_g1 = compress(widen(borrow_left_g1), ~avail_wide_g1,
      con_rows_g1[SUM_W-1:0]);
  assign borrow_rows_b_g1 = compress(borrow_rows_a_g1[SUM_W-1:0],
      borrow_rows_a_g1[2*SUM_W-1:SUM_W] | SUM_ONE, con_rows_g1[2*SUM_W-1:SUM_W]);

  slb_prefix_add #(
    .WIDTH(SUM_W)
  ) u_borrow_sum (
    .a(borrow_rows_b_g1[SUM_W-1:0]),
    .b(borrow_rows_b_g1[2*SUM_W-1:SUM_W]),
    .carry_in(1'b0),
    .sum(borrow_sum_g1)
  );

  slb_prefix_add #(
    .WIDTH(SUM_W)
  ) u_slack (
    .a(widen(shr_size)),
    .b(~widen(borrow_left_g1)),
    .carry_in(1'b1),
    .sum(slack_g1)
  );

  assign clamp_rows_a_g1 = compress(widen(shr_size), ~widen(borrow_left_g1), avail_wide_g1);
  assign clamp_rows_b_g1 = compress(clamp_rows_a_g1[SUM_W-1:0],
      clamp_rows_a_g1[2*SUM_W-1:SUM_W] | SUM_ONE, ~con_rows_g1[SUM_W-1:0]);
  assign clamp_rows_g1 = compress(clamp_rows_b_g1[SUM_W-1:0],
      clamp_rows_b_g1[2*SUM_W-1:SUM_W] | SUM_ONE, ~con_rows_g1[2*SUM_W-1:SUM_W]);

  slb_prefix_add #(
    .WIDTH(SUM_W)
  ) u_clamp (
    .a(clamp_rows_g1[SUM_W-1:0]),
    .b(clamp_rows_g1[2*SUM_W-1:SUM_W]),
    .carry_in(1'b1),
    .sum(clamp_g1)
  );

  assign borrow_full_g1 = con_fits_g1 ? slack_g1[SUM_W-1] : clamp_g1[SUM_W-1];
  assign borrow_next_g1 = borrow_full_g1 ? shr_size :
      (con_fits_g1 ? borrow_left_g1 : borrow_sum_g1[CRD_W-1:0]);

  // R - U_r >= RsvThreshold after the update, from R - RsvThreshold - U' - CON, which is
  // exact when CON fits; past avail R - U_r is min(0, R - U')
  wire [2*SUM_W-1:0] thr_rows_a_g1;
  wire [2*SUM_W-1:0] thr_rows_b_g1;
  wire [2*SUM_W-1:0] thr_rows_g1;
  wire [SUM_W-1:0] thr_room_g1;

  assign thr_rows_a_g1 = compress(widen(rsv_size), ~widen(rsv_thr), ~widen(rsv_left_g1));
  assign thr_rows_b_g1 = compress(thr_rows_a_g1[SUM_W-1:0], thr_rows_a_g1[2*SUM_W-1:SUM_W] | SUM_ONE,
      ~con_rows_g1[SUM_W-1:0]);
  assign thr_rows_g1 = compress(thr_rows_b_g1[SUM_W-1:0], thr_rows_b_g1[2*SUM_W-1:SUM_W] | SUM_ONE,
      ~con_rows_g1[2*SUM_W-1:SUM_W]);

  slb_prefix_add #(
    .WIDTH(SUM_W)
  ) u_thr_room (
    .a(thr_rows_g1[SUM_W-1:0]),
    .b(thr_rows_g1[2*SUM_W-1:SUM_W] | SUM_ONE),
    .carry_in(1'b1),
    .sum(thr_room_g1)
  );

  assign rsv_ok = !thr_room_g1[SUM_W-1] ||
      (rsv_thr == {CRD_W{1'b0}} && !rsv_over_g1);

  // a disabled port holds its credits at zero
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_used_g1 <= {CRD_W{1'b0}};
      borrow_g1 <= {CRD_W{1'b0}};
      ret_g1 <= {RET_W{1'b0}};
    end else begin
      rsv_used_g1 <= port_en ? rsv_next_g1 : {CRD_W{1'b0}};
      borrow_g1 <= port_en ? borrow_next_g1 : {CRD_W{1'b0}};
      ret_g1 <= ret_cells;
    end
  end

  assign rsv_used = rsv_used_g1;
  assign borrow = borrow_g1;

endmodule
