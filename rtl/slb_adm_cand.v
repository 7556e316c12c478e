module slb_adm_cand (
  room,
  room_low,
  offset,
  takes,
  cands,
  room_fits,
  room_high
);
  parameter NUM_TERMS = 3;
  parameter WIDE_W = 26;
  parameter TAKE_W = 9;
  parameter ROOM_W = 10;

  localparam NUM_CANDS = 1 << NUM_TERMS;
  // a room in range, plus its offset, less one take
  localparam CAND_W = ROOM_W + 1;

  input wire [WIDE_W-1:0] room;
  input wire [CAND_W-1:0] room_low;
  input wire [CAND_W-1:0] offset;
  input wire [NUM_CANDS*TAKE_W-1:0] takes;
  output wire [NUM_CANDS*CAND_W-1:0] cands;
  output wire room_fits;
  output wire room_high;

  // A room outside ROOM_W bits keeps its sign through its offset, any subset
  // of the terms and any credit, so the resolve stage passes or fails all its
  // candidates on room_high alone. Inside the range the low CAND_W bits of
  // the room are its value, and a candidate needs no saturation.
  assign room_high = room[WIDE_W-1];
  assign room_fits = (room[WIDE_W-1:ROOM_W-1] == {(WIDE_W - ROOM_W + 1) {1'b0}}) ||
      (room[WIDE_W-1:ROOM_W-1] == {(WIDE_W - ROOM_W + 1) {1'b1}});

  // room and offset are the same for every candidate, so their half of the
  // 3:2 compression is formed once
  wire [CAND_W-1:0] pair_xor = room_low ^ offset;
  wire [CAND_W-2:0] pair_and = room_low[CAND_W-2:0] & offset[CAND_W-2:0];
  wire [CAND_W-2:0] pair_or = room_low[CAND_W-2:0] | offset[CAND_W-2:0];

  // room + offset - take, the carries formed by a parallel prefix
  function [CAND_W-1:0] take_off;
    input [CAND_W-1:0] both_xor;
    input [CAND_W-2:0] both_and;
    input [CAND_W-2:0] both_or;
    input [CAND_W-1:0] take;
    reg [CAND_W-1:0] flip;
    reg [CAND_W-1:0] half;
    reg [CAND_W-1:0] carry_in;
    reg [CAND_W-1:0] carry_out;
    reg [CAND_W-1:0] passes;
    integer span;
    integer index;
    begin
      flip = ~take;
      half = both_xor ^ flip;
      carry_in = {both_and | (both_or & flip[CAND_W-2:0]), 1'b1};
      carry_out = half & carry_in;
      passes = half | carry_in;
      for (span = 1; span < CAND_W; span = span * 2) begin
        for (index = CAND_W - 1; index >= span; index = index - 1) begin
          carry_out[index] = carry_out[index] | (passes[index] & carry_out[index-span]);
          passes[index] = passes[index] & passes[index-span];
        end
      end
      take_off = half ^ carry_in ^ {carry_out[CAND_W-2:0], 1'b0};
    end
  endfunction

  genvar cand;
  generate
    for (cand = 0; cand < NUM_CANDS; cand = cand + 1) begin : g_cand
      wire [CAND_W-1:0] take = {{(CAND_W - TAKE_W) {1'b0}}, takes[cand*TAKE_W+:TAKE_W]};
      assign cands[cand*CAND_W+:CAND_W] = take_off(pair_xor, pair_and, pair_or, take);
    end
  endgenerate

endmodule
