module slb_egr_queue (
  clk,
  rst_n,
  port_en,
  ret_lanes,
  con_lanes,
  rsv_size,
  shr_size,
  repaid_neg,
  wanted,
  uflow,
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

  // lanes on this queue in G1, zero where a lane is on another queue
  input wire [NUM_LANES*LEN_W-1:0] ret_lanes;
  input wire [NUM_LANES*CELL_W-1:0] con_lanes;

  // settings
  input wire [CRD_W-1:0] rsv_size;
  input wire [CRD_W-1:0] shr_size;

  // share of the port update in G2: cells repaid to the shared credit, negated, and cells
  // borrowed
  output wire [SUM_W-1:0] repaid_neg;
  output wire [CON_W-1:0] wanted;
  output wire uflow;

  // credits in G2
  output wire [CRD_W-1:0] rsv_used;
  output wire [CRD_W-1:0] borrow;

  // G1: lane sums
  wire [RET_W-1:0] ret_sum_g1;
  wire [CON_W-1:0] con_sum_g1;
  reg [RET_W-1:0] ret_g2;
  reg [CON_W-1:0] con_g2;

  slb_lane_sum #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS),
    .FIELD_W(LEN_W),
    .SUM_W(RET_W)
  ) u_ret_sum (
    .fields(ret_lanes),
    .sum(ret_sum_g1)
  );

  slb_lane_sum #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS),
    .FIELD_W(CELL_W),
    .SUM_W(CON_W)
  ) u_con_sum (
    .fields(con_lanes),
    .sum(con_sum_g1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_g2 <= {RET_W{1'b0}};
      con_g2 <= {CON_W{1'b0}};
    end else begin
      ret_g2 <= ret_sum_g1;
      con_g2 <= con_sum_g1;
    end
  end

  // G2: returns repay the own borrow first, then the reserved use, and leave U' at U_r
  // when the borrow covers them, at zero on an underflow and at U_r + B - RET otherwise
  reg [CRD_W-1:0] rsv_used_g2;
  reg [CRD_W-1:0] borrow_g2;
  wire [SUM_W-1:0] ret_wide_g2;
  wire [SUM_W-1:0] borrow_less_g2;
  wire [SUM_W-1:0] left_row_g2;
  wire [SUM_W-1:0] left_carry_g2;
  wire [SUM_W-1:0] held_left_g2;
  wire ret_covered_g2;
  wire [SUM_W-1:0] borrow_kept_g2;
  wire [SUM_W-1:0] rsv_kept_g2;

  assign ret_wide_g2 = {{(SUM_W - RET_W) {1'b0}}, ret_g2};

  slb_prefix_add #(
    .WIDTH(SUM_W)
  ) u_borrow_less (
    .a(widen(borrow_g2)),
    .b(~ret_wide_g2),
    .carry_in(1'b1),
    .sum(borrow_less_g2)
  );

  slb_csa #(
    .NUM_TERMS(3),
    .WIDTH(SUM_W)
  ) u_held_csa (
    .terms({~ret_wide_g2, widen(borrow_g2), widen(rsv_used_g2)}),
    .sum(left_row_g2),
    .carry(left_carry_g2)
  );

  slb_prefix_add #(
    .WIDTH(SUM_W)
  ) u_held_left (
    .a(left_row_g2),
    .b(left_carry_g2),
    .carry_in(1'b1),
    .sum(held_left_g2)
  );

  assign ret_covered_g2 = !borrow_less_g2[SUM_W-1];
  assign uflow = held_left_g2[SUM_W-1];
  assign borrow_kept_g2 = ret_covered_g2 ? borrow_less_g2 : {SUM_W{1'b0}};
  assign rsv_kept_g2 = ret_covered_g2 ? widen(rsv_used_g2) :
      (uflow ? {SUM_W{1'b0}} : held_left_g2);

  // -x, so that the port subtracts X in the same sum as it adds U_s
  wire [SUM_W-1:0] ret_neg_g2;
  wire [SUM_W-1:0] borrow_neg_g2;

  slb_prefix_add #(
    .WIDTH(SUM_W)
  ) u_ret_neg (
    .a({SUM_W{1'b0}}),
    .b(~ret_wide_g2),
    .carry_in(1'b1),
    .sum(ret_neg_g2)
  );

  slb_prefix_add #(
    .WIDTH(SUM_W)
  ) u_borrow_neg (
    .a({SUM_W{1'b0}}),
    .b(~widen(borrow_g2)),
    .carry_in(1'b1),
    .sum(borrow_neg_g2)
  );

  assign repaid_neg = ret_covered_g2 ? ret_neg_g2 : borrow_neg_g2;

  // consumptions take r = min(CON, max(0, R - U')) from the reserved credit and borrow
  // w = CON - r, which is CON + U' - R clamped to 0..CON. Both the sum and the sign of R - U'
  // are formed for each of the three values of U' from the registers, so that w does not
  // wait for U'.
  wire [SUM_W-1:0] con_wide_g2;
  wire [SUM_W-1:0] rsv_room_g2;
  wire [SUM_W-1:0] held_room_g2;
  wire [SUM_W-1:0] over_rsv_g2;
  wire [SUM_W-1:0] over_held_g2;
  wire [SUM_W-1:0] over_none_g2;
  wire [SUM_W-1:0] rsv_row_g2;
  wire [SUM_W-1:0] rsv_carry_g2;
  wire [SUM_W-1:0] held_row_g2;
  wire [SUM_W-1:0] held_carry_g2;
  wire room_short_g2;
  wire [SUM_W-1:0] con_over_g2;
  wire con_fits_g2;
  wire [SUM_W-1:0] wanted_wide_g2;

  assign con_wide_g2 = {{(SUM_W - CON_W) {1'b0}}, con_g2};

  slb_prefix_add #(
    .WIDTH(SUM_W)
  ) u_rsv_room (
    .a(widen(rsv_size)),
    .b(~widen(rsv_used_g2)),
    .carry_in(1'b1),
    .sum(rsv_room_g2)
  );

  slb_prefix_add #(
    .WIDTH(SUM_W)
  ) u_held_room (
    .a(widen(rsv_size)),
    .b(~held_left_g2),
    .carry_in(1'b1),
    .sum(held_room_g2)
  );

  slb_csa #(
    .NUM_TERMS(3),
    .WIDTH(SUM_W)
  ) u_over_rsv_csa (
    .terms({~widen(rsv_size), widen(rsv_used_g2), con_wide_g2}),
    .sum(rsv_row_g2),
    .carry(rsv_carry_g2)
  );

  slb_prefix_add #(
    .WIDTH(SUM_W)
  ) u_over_rsv (
    .a(rsv_row_g2),
    .b(rsv_carry_g2),
    .carry_in(1'b1),
    .sum(over_rsv_g2)
  );

  slb_csa #(
    .NUM_TERMS(3),
    .WIDTH(SUM_W)
  ) u_over_held_csa (
    .terms({~widen(rsv_size), held_left_g2, con_wide_g2}),
    .sum(held_row_g2),
    .carry(held_carry_g2)
  );

  slb_prefix_add #(
    .WIDTH(SUM_W)
  ) u_over_held (
    .a(held_row_g2),
    .b(held_carry_g2),
    .carry_in(1'b1),
    .sum(over_held_g2)
  );

  slb_prefix_add #(
    .WIDTH(SUM_W)
  ) u_over_none (
    .a(con_wide_g2),
    .b(~widen(rsv_size)),
    .carry_in(1'b1),
    .sum(over_none_g2)
  );

  assign room_short_g2 = ret_covered_g2 ? rsv_room_g2[SUM_W-1] :
      (!uflow && held_room_g2[SUM_W-1]);
  assign con_over_g2 = ret_covered_g2 ? over_rsv_g2 : (uflow ? over_none_g2 : over_held_g2);
  assign con_fits_g2 = con_over_g2[SUM_W-1];
  assign wanted_wide_g2 = room_short_g2 ? con_wide_g2 :
      (con_fits_g2 ? {SUM_W{1'b0}} : con_over_g2);
  assign wanted = wanted_wide_g2[CON_W-1:0];

  // U_r = U' + r, with r zero, CON or R - U'
  wire [SUM_W-1:0] rsv_con_sum_g2;
  wire [CRD_W-1:0] rsv_next_g2;

  slb_prefix_add #(
    .WIDTH(SUM_W)
  ) u_rsv_con (
    .a(rsv_kept_g2),
    .b(con_wide_g2),
    .carry_in(1'b0),
    .sum(rsv_con_sum_g2)
  );

  assign rsv_next_g2 = room_short_g2 ? rsv_kept_g2[CRD_W-1:0] :
      (con_fits_g2 ? rsv_con_sum_g2[CRD_W-1:0] : rsv_size);

  // B = min(S, B' + w), with S - B' formed from the registers as S - B + RET or S
  wire [SUM_W-1:0] room_row_g2;
  wire [SUM_W-1:0] room_carry_g2;
  wire [SUM_W-1:0] borrow_left_g2;
  wire [SUM_W-1:0] borrow_room_g2;
  wire [SUM_W-1:0] borrow_sum_g2;
  wire [SUM_W-1:0] borrow_over_g2;
  wire [CRD_W-1:0] borrow_next_g2;

  slb_csa #(
    .NUM_TERMS(3),
    .WIDTH(SUM_W)
  ) u_room_csa (
    .terms({ret_wide_g2, ~widen(borrow_g2), widen(shr_size)}),
    .sum(room_row_g2),
    .carry(room_carry_g2)
  );

  slb_prefix_add #(
    .WIDTH(SUM_W)
  ) u_borrow_left (
    .a(room_row_g2),
    .b(room_carry_g2),
    .carry_in(1'b1),
    .sum(borrow_left_g2)
  );

  assign borrow_room_g2 = ret_covered_g2 ? borrow_left_g2 : widen(shr_size);

  slb_prefix_add #(
    .WIDTH(SUM_W)
  ) u_borrow_sum (
    .a(borrow_kept_g2),
    .b(wanted_wide_g2),
    .carry_in(1'b0),
    .sum(borrow_sum_g2)
  );

  slb_prefix_add #(
    .WIDTH(SUM_W)
  ) u_borrow_over (
    .a(borrow_room_g2),
    .b(~wanted_wide_g2),
    .carry_in(1'b1),
    .sum(borrow_over_g2)
  );

  assign borrow_next_g2 = borrow_over_g2[SUM_W-1] ? shr_size : borrow_sum_g2[CRD_W-1:0];

  // a disabled port holds its credits at zero
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_used_g2 <= {CRD_W{1'b0}};
      borrow_g2 <= {CRD_W{1'b0}};
    end else begin
      rsv_used_g2 <= port_en ? rsv_next_g2 : {CRD_W{1'b0}};
      borrow_g2 <= port_en ? borrow_next_g2 : {CRD_W{1'b0}};
    end
  end

  assign rsv_used = rsv_used_g2;
  assign borrow = borrow_g2;

endmodule
