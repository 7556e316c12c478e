module slb_egr_queue (
  clk,
  rst_n,
  port_en,
  ret_cells,
  con_lanes,
  rsv_size,
  rsv_thr,
  shr_size,
  repaid,
  uflow,
  spill,
  rsv_ok,
  rsv_used,
  borrow
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"

  // three returns of 255 cells, three consumptions of 63 cells
  localparam RET_W = LEN_W + 2;
  localparam CON_W = LEN_W;

  // signed sums of credits, thresholds and one clock of lanes
  localparam SUM_W = CRD_W + 3;
  localparam [SUM_W-1:0] SUM_ONE = {{(SUM_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;
  input wire port_en;

  // returns presented in this clock, lane lengths on this queue in this clock
  input wire [RET_W-1:0] ret_cells;
  input wire [NUM_LANES*CELL_W-1:0] con_lanes;

  // settings
  input wire [CRD_W-1:0] rsv_size;
  input wire [CRD_W-1:0] rsv_thr;
  input wire [CRD_W-1:0] shr_size;

  // returns repaid from the borrow, return underflow, consumption borrowed
  output wire [RET_W-1:0] repaid;
  output wire uflow;
  output wire [CON_W-1:0] spill;

  // R - U_r >= RsvThreshold after the update
  output wire rsv_ok;

  // credits in this clock
  output wire [CRD_W-1:0] rsv_used;
  output wire [CRD_W-1:0] borrow;

  // a + b + carry_in with the carries from a parallel prefix, because synthesis builds a
  // plain add as a ripple chain. A subtraction adds the inverted row, and the carry row of
  // a compression has bit 0 free to take the +1 of another inverted row.
  function [SUM_W-1:0] add;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    input carry_in;
    reg [SUM_W-1:0] half;
    reg [SUM_W-1:0] carry_out;
    reg [SUM_W-1:0] passes;
    integer span;
    integer index;
    begin
      half = a ^ b;
      carry_out = a & b;
      passes = half;
      carry_out[0] = carry_out[0] | (half[0] & carry_in);
      for (span = 1; span < SUM_W; span = span * 2) begin
        for (index = SUM_W - 1; index >= span; index = index - 1) begin
          carry_out[index] = carry_out[index] | (passes[index] & carry_out[index-span]);
          passes[index] = passes[index] & passes[index-span];
        end
      end
      add = half ^ {carry_out[SUM_W-2:0], carry_in};
    end
  endfunction

  // three rows to two
  function [2*SUM_W-1:0] compress;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    input [SUM_W-1:0] c;
    begin
      compress = {((a & b) | (a & c) | (b & c)) << 1, a ^ b ^ c};
    end
  endfunction

  function [SUM_W-1:0] widen;
    input [CRD_W-1:0] value;
    begin
      widen = {{(SUM_W - CRD_W) {1'b0}}, value};
    end
  endfunction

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
  assign borrow_less_g1 = add(widen(borrow_g1), ~ret_wide_g1, 1'b1);
  assign held_rows_g1 = compress(widen(rsv_used_g1), widen(borrow_g1), ~ret_wide_g1);
  assign held_g1 = add(held_rows_g1[SUM_W-1:0], held_rows_g1[2*SUM_W-1:SUM_W], 1'b1);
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

  assign rsv_room_g1 = add(widen(rsv_size), ~widen(rsv_left_g1), 1'b1);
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

  assign over_rows_g1 = compress(con_rows_g1[SUM_W-1:0], con_rows_g1[2*SUM_W-1:SUM_W],
      ~{{(SUM_W - CON_W) {1'b0}}, avail_g1});
  assign over_g1 = add(over_rows_g1[SUM_W-1:0], over_rows_g1[2*SUM_W-1:SUM_W], 1'b1);
  assign con_fits_g1 = over_g1[SUM_W-1];
  assign spill = con_fits_g1 ? {CON_W{1'b0}} : over_g1[CON_W-1:0];

  // U_r: U' + CON when it fits, else max(U', R)
  wire [2*SUM_W-1:0] rsv_rows_g1;
  wire [SUM_W-1:0] rsv_sum_g1;
  wire [CRD_W-1:0] rsv_next_g1;

  assign rsv_rows_g1 = compress(con_rows_g1[SUM_W-1:0], con_rows_g1[2*SUM_W-1:SUM_W],
      widen(rsv_left_g1));
  assign rsv_sum_g1 = add(rsv_rows_g1[SUM_W-1:0], rsv_rows_g1[2*SUM_W-1:SUM_W], 1'b0);
  assign rsv_next_g1 = con_fits_g1 ? rsv_sum_g1[CRD_W-1:0] :
      (rsv_over_g1 ? rsv_left_g1 : rsv_size);

  // B: min(S, B' + w)
  wire [SUM_W-1:0] spill_wide_g1;
  wire [SUM_W-1:0] borrow_sum_g1;
  wire [2*SUM_W-1:0] clamp_rows_g1;
  wire [SUM_W-1:0] clamp_g1;
  wire [CRD_W-1:0] borrow_next_g1;

  assign spill_wide_g1 = {{(SUM_W - CON_W) {1'b0}}, spill};
  assign borrow_sum_g1 = add(widen(borrow_left_g1), spill_wide_g1, 1'b0);
  assign clamp_rows_g1 = compress(widen(shr_size), ~widen(borrow_left_g1), ~spill_wide_g1);
  assign clamp_g1 = add(clamp_rows_g1[SUM_W-1:0], clamp_rows_g1[2*SUM_W-1:SUM_W] | SUM_ONE, 1'b1);
  assign borrow_next_g1 = clamp_g1[SUM_W-1] ? shr_size : borrow_sum_g1[CRD_W-1:0];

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
  assign thr_room_g1 = add(thr_rows_g1[SUM_W-1:0], thr_rows_g1[2*SUM_W-1:SUM_W] | SUM_ONE, 1'b1);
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
