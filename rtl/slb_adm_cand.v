module slb_adm_cand (
  room,
  room_low,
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
  // a room in range less one take, which is below 2^(ROOM_W - 1)
  localparam CAND_W = ROOM_W + 1;

  input wire [WIDE_W-1:0] room;
  input wire [CAND_W-1:0] room_low;
  input wire [NUM_CANDS*TAKE_W-1:0] takes;
  output wire [NUM_CANDS*CAND_W-1:0] cands;
  output wire room_fits;
  output wire room_high;

  // a - b, with the carries formed by a parallel prefix. Each bit of a
  // drives one gate, because a is the room and fans out to every candidate.
  function [CAND_W-1:0] difference;
    input [CAND_W-1:0] a;
    input [CAND_W-1:0] b;
    reg [CAND_W-1:0] flip;
    reg [CAND_W-1:0] half;
    reg [CAND_W-1:0] carry_out;
    reg [CAND_W-1:0] passes;
    integer span;
    integer index;
    begin
      flip = ~b;
      half = a ^ flip;
      carry_out = flip & ~half;
      passes = flip | half;
      carry_out[0] = passes[0];
      for (span = 1; span < CAND_W; span = span * 2) begin
        for (index = CAND_W - 1; index >= span; index = index - 1) begin
          carry_out[index] = carry_out[index] | (passes[index] & carry_out[index-span]);
          passes[index] = passes[index] & passes[index-span];
        end
      end
      difference = half ^ {carry_out[CAND_W-2:0], 1'b1};
    end
  endfunction

  // A room outside ROOM_W bits keeps its sign through any subset of the
  // terms and any credit, so the resolve stage passes or fails all its
  // candidates on room_high alone. Inside the range the low CAND_W bits of
  // the room are its value, and a candidate needs no saturation. They come
  // as room_low, which may be a sum of their own.
  assign room_high = room[WIDE_W-1];
  assign room_fits = (room[WIDE_W-1:ROOM_W-1] == {(WIDE_W - ROOM_W + 1) {1'b0}}) ||
      (room[WIDE_W-1:ROOM_W-1] == {(WIDE_W - ROOM_W + 1) {1'b1}});

  genvar cand;
  generate
    for (cand = 0; cand < NUM_CANDS; cand = cand + 1) begin : g_cand
      wire [CAND_W-1:0] take = {{(CAND_W - TAKE_W) {1'b0}}, takes[cand*TAKE_W+:TAKE_W]};
      assign cands[cand*CAND_W+:CAND_W] = difference(room_low, take);
    end
  endgenerate

endmodule
