module slb_ecn_csa (
  rows,
  sum,
  carry
);
  parameter NUM_ROWS = 3;
  parameter WIDTH = 32;

  input wire [NUM_ROWS*WIDTH-1:0] rows;
  output wire [WIDTH-1:0] sum;
  output wire [WIDTH-1:0] carry;

  // rows left after some levels of three-to-two reduction
  function integer rows_at;
    input integer level;
    integer i;
    begin
      rows_at = NUM_ROWS;
      for (i = 0; i < level; i = i + 1) begin
        rows_at = (rows_at / 3) * 2 + rows_at % 3;
      end
    end
  endfunction

  // first row of a level in the flattened tree
  function integer rows_before;
    input integer level;
    integer i;
    begin
      rows_before = 0;
      for (i = 0; i < level; i = i + 1) begin
        rows_before = rows_before + rows_at(i);
      end
    end
  endfunction

  function integer levels_needed;
    input integer count;
    integer i;
    begin
      levels_needed = 0;
      for (i = 0; i < count; i = i + 1) begin
        if (rows_at(levels_needed) > 2) begin
          levels_needed = levels_needed + 1;
        end
      end
    end
  endfunction

  localparam NUM_LEVELS = levels_needed(NUM_ROWS);
  localparam NUM_TREE_ROWS = rows_before(NUM_LEVELS + 1);
  localparam LAST_BASE = rows_before(NUM_LEVELS);

  wire [NUM_TREE_ROWS*WIDTH-1:0] tree;

  assign tree[NUM_ROWS*WIDTH-1:0] = rows;

  genvar level;
  genvar group;
  genvar row;

  generate
    for (level = 0; level < NUM_LEVELS; level = level + 1) begin : g_level
      localparam IN_BASE = rows_before(level);
      localparam OUT_BASE = rows_before(level + 1);
      localparam NUM_GROUPS = rows_at(level) / 3;
      localparam NUM_REST = rows_at(level) % 3;

      for (group = 0; group < NUM_GROUPS; group = group + 1) begin : g_group
        wire [WIDTH-1:0] a = tree[(IN_BASE+3*group)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] b = tree[(IN_BASE+3*group+1)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] c = tree[(IN_BASE+3*group+2)*WIDTH+:WIDTH];
        // the sum is kept modulo 2^WIDTH, so the top carry is dropped
        /* verilator lint_off UNUSEDSIGNAL */
        wire [WIDTH-1:0] majority = (a & b) | (a & c) | (b & c);
        /* verilator lint_on UNUSEDSIGNAL */

        assign tree[(OUT_BASE+2*group)*WIDTH+:WIDTH]   = a ^ b ^ c;
        assign tree[(OUT_BASE+2*group+1)*WIDTH+:WIDTH] = {majority[WIDTH-2:0], 1'b0};
      end

      for (row = 0; row < NUM_REST; row = row + 1) begin : g_rest
        assign tree[(OUT_BASE+2*NUM_GROUPS+row)*WIDTH+:WIDTH] =
          tree[(IN_BASE+3*NUM_GROUPS+row)*WIDTH+:WIDTH];
      end
    end
  endgenerate

  assign sum   = tree[LAST_BASE*WIDTH+:WIDTH];
  assign carry = tree[(LAST_BASE+1)*WIDTH+:WIDTH];

endmodule
