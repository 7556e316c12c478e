module slb_adm_cand (
  room,
  terms,
  more_terms,
  cands,
  room_fits,
  room_high
);
  parameter NUM_TERMS = 3;
  parameter WIDE_W = 26;
  parameter TERM_W = 6;
  parameter ROOM_W = 10;

  localparam NUM_CANDS = 1 << NUM_TERMS;
  // the terms of one candidate add up to less than 2^(TERM_W + TERMS_LOG)
  localparam TERMS_LOG = $clog2(2 * NUM_TERMS);
  localparam SUM_W = (ROOM_W > TERM_W + TERMS_LOG ? ROOM_W : TERM_W + TERMS_LOG) + 2;

  input wire [WIDE_W-1:0] room;
  input wire [NUM_TERMS*TERM_W-1:0] terms;
  input wire [NUM_TERMS*TERM_W-1:0] more_terms;
  output wire [NUM_CANDS*ROOM_W-1:0] cands;
  output wire room_fits;
  output wire room_high;

  // Each index bit takes its term and its more_term off the room. The
  // shared room has two parts per lane, so no sum sits before the subset.

  // A room outside ROOM_W bits keeps its sign through any subset of the
  // terms and any credit, so the resolve stage passes or fails all its
  // candidates on room_high alone. The candidates are taken from the low
  // bits, so the range test fans out in the next stage instead of here.
  assign room_high = room[WIDE_W-1];
  assign room_fits = (room[WIDE_W-1:ROOM_W-1] == {(WIDE_W - ROOM_W + 1) {1'b0}}) ||
      (room[WIDE_W-1:ROOM_W-1] == {(WIDE_W - ROOM_W + 1) {1'b1}});
  wire [SUM_W-1:0] room_low = {{(SUM_W - ROOM_W) {room[ROOM_W-1]}}, room[ROOM_W-1:0]};

  genvar cand;
  generate
    for (cand = 0; cand < NUM_CANDS; cand = cand + 1) begin : g_cand
      integer term;
      reg [SUM_W-1:0] sum;
      always @* begin
        sum = room_low;
        for (term = 0; term < NUM_TERMS; term = term + 1) begin
          sum = sum - ({SUM_W{((cand >> term) & 1) == 1}} &
              {{(SUM_W - TERM_W) {1'b0}}, terms[term*TERM_W+:TERM_W]}) -
              ({SUM_W{((cand >> term) & 1) == 1}} &
              {{(SUM_W - TERM_W) {1'b0}}, more_terms[term*TERM_W+:TERM_W]});
        end
      end

      wire sum_high = sum[SUM_W-1];
      wire sum_fits = (sum[SUM_W-1:ROOM_W-1] == {(SUM_W - ROOM_W + 1) {1'b0}}) ||
          (sum[SUM_W-1:ROOM_W-1] == {(SUM_W - ROOM_W + 1) {1'b1}});
      assign cands[cand*ROOM_W+:ROOM_W] = sum_fits ? sum[ROOM_W-1:0] :
          {sum_high, {(ROOM_W - 1) {~sum_high}}};
    end
  endgenerate

endmodule
