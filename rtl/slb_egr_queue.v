module slb_egr_queue (
  clk,
  rst_n,
  port_en,
  ret_lanes,
  con_lanes,
  rsv_size,
  rsv_thr,
  shr_size,
  repaid,
  wanted,
  uflow,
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

  // lanes on this queue in G1, zero where a lane is on another queue
  input wire [NUM_LANES*LEN_W-1:0] ret_lanes;
  input wire [NUM_LANES*CELL_W-1:0] con_lanes;

  // settings
  input wire [CRD_W-1:0] rsv_size;
  input wire [CRD_W-1:0] rsv_thr;
  input wire [CRD_W-1:0] shr_size;

  // share of the port update in G2: cells repaid to the shared credit and cells borrowed
  output wire [RET_W-1:0] repaid;
  output wire [CON_W-1:0] wanted;
  output wire uflow;

  // R - U_r >= RsvThreshold after the update
  output wire rsv_ok;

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

  // G2: returns repay the own borrow first, then the reserved use
  reg [CRD_W-1:0] rsv_used_g2;
  reg [CRD_W-1:0] borrow_g2;
  wire [SUM_W-1:0] ret_wide_g2;
  wire ret_covered_g2;
  wire [SUM_W-1:0] held_left_g2;
  wire [SUM_W-1:0] borrow_kept_g2;
  wire [SUM_W-1:0] rsv_kept_g2;

  assign ret_wide_g2 = {{(SUM_W - RET_W) {1'b0}}, ret_g2};
  assign ret_covered_g2 = ret_wide_g2 <= widen(borrow_g2);
  assign held_left_g2 = widen(rsv_used_g2) + widen(borrow_g2) - ret_wide_g2;
  assign uflow = held_left_g2[SUM_W-1];

  // a borrow below the return fits the return width
  assign repaid = ret_covered_g2 ? ret_g2 : borrow_g2[RET_W-1:0];
  assign borrow_kept_g2 = ret_covered_g2 ? widen(borrow_g2) - ret_wide_g2 : {SUM_W{1'b0}};
  assign rsv_kept_g2 = ret_covered_g2 ? widen(rsv_used_g2) :
      (uflow ? {SUM_W{1'b0}} : held_left_g2);

  // consumptions take the reserved credit first, r = min(CON, max(0, R - U'), and borrow
  // w = CON - r; CON - R + U' is formed beside R - U' so that w needs no second carry chain
  wire [SUM_W-1:0] con_wide_g2;
  wire [SUM_W-1:0] rsv_room_g2;
  wire [SUM_W-1:0] con_over_g2;
  wire [SUM_W-1:0] wanted_sum_g2;

  assign con_wide_g2 = {{(SUM_W - CON_W) {1'b0}}, con_g2};
  assign rsv_room_g2 = widen(rsv_size) - rsv_kept_g2;
  assign con_over_g2 = con_wide_g2 + rsv_kept_g2 - widen(rsv_size);
  assign wanted_sum_g2 = rsv_room_g2[SUM_W-1] ? con_wide_g2 :
      (con_over_g2[SUM_W-1] ? {SUM_W{1'b0}} : con_over_g2);
  assign wanted = wanted_sum_g2[CON_W-1:0];

  // next credits, U' + r and min(S, B' + w)
  wire [SUM_W-1:0] rsv_sum_g2;
  wire [SUM_W-1:0] borrow_sum_g2;
  wire [SUM_W-1:0] borrow_over_sum_g2;
  wire [SUM_W-1:0] rsv_left_sum_g2;
  wire [CRD_W-1:0] rsv_next_g2;
  wire [CRD_W-1:0] borrow_next_g2;

  assign rsv_sum_g2 = rsv_kept_g2 + con_wide_g2 - wanted_sum_g2;
  assign borrow_sum_g2 = borrow_kept_g2 + wanted_sum_g2;
  assign borrow_over_sum_g2 = widen(shr_size) - borrow_kept_g2 - wanted_sum_g2;
  assign rsv_next_g2 = rsv_sum_g2[CRD_W-1:0];
  assign borrow_next_g2 = borrow_over_sum_g2[SUM_W-1] ? shr_size : borrow_sum_g2[CRD_W-1:0];

  // R - U_r - RsvThreshold after the update
  assign rsv_left_sum_g2 = rsv_room_g2 - con_wide_g2 + wanted_sum_g2 - widen(rsv_thr);
  assign rsv_ok = !rsv_left_sum_g2[SUM_W-1];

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
