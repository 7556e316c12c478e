module slb_csa (
  terms,
  sum,
  carry
);
  parameter NUM_TERMS = 3;
  parameter WIDTH = 10;

  localparam MAX_LEVELS = 16;

  input wire [NUM_TERMS*WIDTH-1:0] terms;
  output wire [WIDTH-1:0] sum;
  output wire [WIDTH-1:0] carry;

  // terms left after some levels of 3:2 compressors
  function integer terms_after;
    input integer count;
    input integer levels;
    integer level;
    begin
      terms_after = count;
      for (level = 0; level < levels; level = level + 1) begin
        if (terms_after > 2) begin
          terms_after = terms_after - terms_after / 3;
        end
      end
    end
  endfunction

  function integer levels_needed;
    input integer count;
    integer level;
    begin
      levels_needed = 0;
      for (level = 0; level < MAX_LEVELS; level = level + 1) begin
        if (terms_after(count, level) > 2) begin
          levels_needed = level + 1;
        end
      end
    end
  endfunction

  localparam NUM_LEVELS = levels_needed(NUM_TERMS);
  localparam LEVEL_W = NUM_TERMS * WIDTH;

  // level l holds its terms in the low slots, zero above them
  /* verilator lint_off UNUSEDSIGNAL */
  wire [(NUM_LEVELS+1)*LEVEL_W-1:0] tree  /* verilator split_var */;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tree[LEVEL_W-1:0] = terms;

  genvar level;
  genvar group;
  generate
    for (level = 0; level < NUM_LEVELS; level = level + 1) begin : g_level
      localparam COUNT = terms_after(NUM_TERMS, level);
      localparam GROUPS = COUNT / 3;
      localparam LEFT = COUNT - 3 * GROUPS;
      localparam NEXT = 2 * GROUPS + LEFT;
      localparam FROM = level * LEVEL_W;
      localparam TO = (level + 1) * LEVEL_W;

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire [WIDTH-1:0] a = tree[FROM+3*group*WIDTH+:WIDTH];
        wire [WIDTH-1:0] b = tree[FROM+(3*group+1)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] c = tree[FROM+(3*group+2)*WIDTH+:WIDTH];
        wire [WIDTH-2:0] majority = (a[WIDTH-2:0] & b[WIDTH-2:0]) |
            (a[WIDTH-2:0] & c[WIDTH-2:0]) | (b[WIDTH-2:0] & c[WIDTH-2:0]);
        assign tree[TO+2*group*WIDTH+:WIDTH] = a ^ b ^ c;
        assign tree[TO+(2*group+1)*WIDTH+:WIDTH] = {majority, 1'b0};
      end

      if (LEFT > 0) begin : g_left
        assign tree[TO+2*GROUPS*WIDTH+:LEFT*WIDTH] = tree[FROM+3*GROUPS*WIDTH+:LEFT*WIDTH];
      end
      if (NEXT < NUM_TERMS) begin : g_empty
        assign tree[TO+NEXT*WIDTH+:(NUM_TERMS-NEXT)*WIDTH] = {((NUM_TERMS - NEXT) * WIDTH) {1'b0}};
      end
    end
  endgenerate

  assign sum = tree[NUM_LEVELS*LEVEL_W+:WIDTH];
  generate
    if (NUM_TERMS > 1) begin : g_pair
      assign carry = tree[NUM_LEVELS*LEVEL_W+WIDTH+:WIDTH];
    end else begin : g_single
      assign carry = {WIDTH{1'b0}};
    end
  endgenerate

endmodule
