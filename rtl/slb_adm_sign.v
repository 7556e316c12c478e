module slb_adm_sign (
  terms,
  negative
);
  parameter NUM_TERMS = 3;
  parameter WIDTH = 11;

  input wire [NUM_TERMS*WIDTH-1:0] terms;
  output wire negative;

  wire [WIDTH-1:0] sum;
  wire [WIDTH-1:0] carry;

  slb_csa #(
    .NUM_TERMS(NUM_TERMS),
    .WIDTH(WIDTH)
  ) u_csa (
    .terms(terms),
    .sum(sum),
    .carry(carry)
  );

  // Only the top bit of sum + carry is needed, so its carry-in is formed by
  // a parallel prefix over the bits below instead of a ripple chain.
  reg [WIDTH-2:0] carry_out;
  reg [WIDTH-2:0] passes;
  integer span;
  integer bit_index;
  always @* begin
    carry_out = sum[WIDTH-2:0] & carry[WIDTH-2:0];
    passes = sum[WIDTH-2:0] | carry[WIDTH-2:0];
    for (span = 1; span < WIDTH - 1; span = span * 2) begin
      for (bit_index = WIDTH - 2; bit_index >= span; bit_index = bit_index - 1) begin
        carry_out[bit_index] = carry_out[bit_index] |
            (passes[bit_index] & carry_out[bit_index-span]);
        passes[bit_index] = passes[bit_index] & passes[bit_index-span];
      end
    end
  end

  assign negative = sum[WIDTH-1] ^ carry[WIDTH-1] ^ carry_out[WIDTH-2];

endmodule
