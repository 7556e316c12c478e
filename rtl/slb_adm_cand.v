module slb_adm_cand (
  room,
  room_low,
  offset,
  take_sums,
  take_carries,
  cands,
  room_fits,
  room_high
);
  parameter NUM_TERMS = 3;
  parameter WIDE_W = 26;
  parameter ROOM_W = 10;

  localparam NUM_CANDS = 1 << NUM_TERMS;
  // a room in range, plus its offset, less the terms of one candidate
  localparam CAND_W = ROOM_W + 1;

  input wire [WIDE_W-1:0] room;
  input wire [CAND_W-1:0] room_low;
  input wire [CAND_W-1:0] offset;
  // the take of candidate 0 is zero and not read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NUM_CANDS*CAND_W-1:0] take_sums;
  input wire [NUM_CANDS*CAND_W-1:0] take_carries;
  /* verilator lint_on UNUSEDSIGNAL */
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

  // carry word of a 3:2 compression, its free low bit given
  function [CAND_W-1:0] carry_of;
    /* verilator lint_off UNUSEDSIGNAL */
    input [CAND_W-1:0] a;
    input [CAND_W-1:0] b;
    input [CAND_W-1:0] c;
    /* verilator lint_on UNUSEDSIGNAL */
    input low;
    begin
      carry_of = {
        (a[CAND_W-2:0] & b[CAND_W-2:0]) | (a[CAND_W-2:0] & c[CAND_W-2:0]) |
            (b[CAND_W-2:0] & c[CAND_W-2:0]),
        low
      };
    end
  endfunction

  // A candidate is room + offset - (take_sum + take_carry), which is
  // room + offset + ~take_sum + ~take_carry + 2. The take of the terms is
  // formed from registers and meets the room first, so the offset, which
  // is formed from the commit buses in this clock, passes one 3:2 stage and
  // the carry prefix alone. One of the two ones enters the free low bit of
  // the first carry word, the other is the carry in.
  genvar cand;
  generate
    for (cand = 0; cand < NUM_CANDS; cand = cand + 1) begin : g_cand
      if (cand == 0) begin : g_room
        slb_prefix_add #(
          .WIDTH(CAND_W)
        ) u_add (
          .a(room_low),
          .b(offset),
          .carry_in(1'b0),
          .sum(cands[cand*CAND_W+:CAND_W])
        );
      end else begin : g_take
        wire [CAND_W-1:0] take_sum = take_sums[cand*CAND_W+:CAND_W];
        wire [CAND_W-1:0] take_carry = take_carries[cand*CAND_W+:CAND_W];

        // room and take, then the offset
        wire [CAND_W-1:0] early_sum = room_low ^ take_sum ^ take_carry;
        wire [CAND_W-1:0] early_carry = carry_of(room_low, ~take_sum, ~take_carry, 1'b1);
        wire [CAND_W-1:0] late_sum = early_sum ^ early_carry ^ offset;
        wire [CAND_W-1:0] late_carry = carry_of(early_sum, early_carry, offset, 1'b0);

        slb_prefix_add #(
          .WIDTH(CAND_W)
        ) u_add (
          .a(late_sum),
          .b(late_carry),
          .carry_in(1'b1),
          .sum(cands[cand*CAND_W+:CAND_W])
        );
      end
    end
  endgenerate

endmodule
