module slb_adm_take (
  terms,
  take_sums,
  take_carries
);
  parameter NUM_TERMS = 3;
  parameter NUM_PARTS = 1;
  parameter TERM_W = 6;
  parameter WIDTH = 11;

  localparam NUM_CANDS = 1 << NUM_TERMS;

  input wire [NUM_TERMS*NUM_PARTS*TERM_W-1:0] terms;
  output wire [NUM_CANDS*WIDTH-1:0] take_sums;
  output wire [NUM_CANDS*WIDTH-1:0] take_carries;

  function integer ones;
    input integer value;
    integer bit_index;
    begin
      ones = 0;
      for (bit_index = 0; bit_index < 31; bit_index = bit_index + 1) begin
        ones = ones + ((value >> bit_index) & 1);
      end
    end
  endfunction

  // the terms that each candidate index picks, in carry-save form
  genvar cand;
  genvar term;
  genvar part;
  generate
    for (cand = 0; cand < NUM_CANDS; cand = cand + 1) begin : g_cand
      localparam NUM_PICKED = NUM_PARTS * ones(cand);

      if (NUM_PICKED == 0) begin : g_none
        assign take_sums[cand*WIDTH+:WIDTH] = {WIDTH{1'b0}};
        assign take_carries[cand*WIDTH+:WIDTH] = {WIDTH{1'b0}};
      end else begin : g_some
        wire [NUM_PICKED*WIDTH-1:0] words;

        for (term = 0; term < NUM_TERMS; term = term + 1) begin : g_term
          if (((cand >> term) & 1) == 1) begin : g_picked
            localparam SLOT = NUM_PARTS * ones(cand & ((1 << term) - 1));
            for (part = 0; part < NUM_PARTS; part = part + 1) begin : g_part
              assign words[(SLOT+part)*WIDTH+:WIDTH] = {
                {(WIDTH - TERM_W) {1'b0}}, terms[(term*NUM_PARTS+part)*TERM_W+:TERM_W]
              };
            end
          end
        end

        slb_csa #(
          .NUM_TERMS(NUM_PICKED),
          .WIDTH(WIDTH)
        ) u_take (
          .terms(words),
          .sum(take_sums[cand*WIDTH+:WIDTH]),
          .carry(take_carries[cand*WIDTH+:WIDTH])
        );
      end
    end
  endgenerate

endmodule
