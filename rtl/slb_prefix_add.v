module slb_prefix_add (
  a,
  b,
  carry_in,
  sum
);
  parameter WIDTH = 8;

  input wire [WIDTH-1:0] a;
  input wire [WIDTH-1:0] b;
  input wire carry_in;
  output wire [WIDTH-1:0] sum;

  // The carries are formed by a parallel prefix, because synthesis builds a plain add as
  // a ripple chain. A carry out is the top bit of an add one bit wider.
  reg [WIDTH-1:0] generates;
  reg [WIDTH-1:0] passes;
  integer span;
  integer bit_index;

  always @* begin
    generates = a & b;
    passes = a ^ b;
    generates[0] = generates[0] | (passes[0] & carry_in);
    for (span = 1; span < WIDTH; span = span * 2) begin
      for (bit_index = WIDTH - 1; bit_index >= span; bit_index = bit_index - 1) begin
        generates[bit_index] = generates[bit_index] |
            (passes[bit_index] & generates[bit_index-span]);
        passes[bit_index] = passes[bit_index] & passes[bit_index-span];
      end
    end
  end

  assign sum = a ^ b ^ {generates[WIDTH-2:0], carry_in};

endmodule
