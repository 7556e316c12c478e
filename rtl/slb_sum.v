module slb_sum (
  terms,
  total
);
  parameter NUM_TERMS = 3;
  parameter WIDTH = 10;

  localparam MAX_LEVELS = 16;
  localparam ALL_W = NUM_TERMS * WIDTH;

  input wire [ALL_W-1:0] terms;
  output wire [WIDTH-1:0] total;

  // terms left after some levels of 3:2 compressors
  function integer count_after;
    input integer count;
    input integer levels;
    integer level;
    begin
      count_after = count;
      for (level = 0; level < levels; level = level + 1) begin
        if (count_after > 2) begin
          count_after = count_after - count_after / 3;
        end
      end
    end
  endfunction

  function integer depth;
    input integer count;
    integer level;
    begin
      depth = 0;
      for (level = 0; level < MAX_LEVELS; level = level + 1) begin
        if (count_after(count, level) > 2) begin
          depth = level + 1;
        end
      end
    end
  endfunction

  localparam NUM_LEVELS = depth(NUM_TERMS);

  // carry-save tree, level l keeps its terms in the low slots
  /* verilator lint_off UNUSEDSIGNAL */
  wire [(NUM_LEVELS+1)*ALL_W-1:0] row  /* verilator split_var */;
  /* verilator lint_on UNUSEDSIGNAL */

  assign row[ALL_W-1:0] = terms;

  genvar level;
  genvar group;
  generate
    for (level = 0; level < NUM_LEVELS; level = level + 1) begin : g_level
      localparam COUNT = count_after(NUM_TERMS, level);
      localparam GROUPS = COUNT / 3;
      localparam REST = COUNT - 3 * GROUPS;
      localparam NEXT = 2 * GROUPS + REST;
      localparam IN = level * ALL_W;
      localparam OUT = (level + 1) * ALL_W;

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire [WIDTH-1:0] a = row[IN+(3*group)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] b = row[IN+(3*group+1)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] c = row[IN+(3*group+2)*WIDTH+:WIDTH];
        wire [WIDTH-2:0] majority = (a[WIDTH-2:0] & b[WIDTH-2:0]) |
            (a[WIDTH-2:0] & c[WIDTH-2:0]) | (b[WIDTH-2:0] & c[WIDTH-2:0]);

        assign row[OUT+(2*group)*WIDTH+:WIDTH] = a ^ b ^ c;
        assign row[OUT+(2*group+1)*WIDTH+:WIDTH] = {majority, 1'b0};
      end

      if (REST > 0) begin : g_rest
        assign row[OUT+2*GROUPS*WIDTH+:REST*WIDTH] = row[IN+3*GROUPS*WIDTH+:REST*WIDTH];
      end

      if (NEXT < NUM_TERMS) begin : g_zero
        assign row[OUT+NEXT*WIDTH+:(NUM_TERMS-NEXT)*WIDTH] = {((NUM_TERMS - NEXT) * WIDTH) {1'b0}};
      end
    end
  endgenerate

  // last two rows
  wire [WIDTH-1:0] left_row = row[NUM_LEVELS*ALL_W+:WIDTH];
  wire [WIDTH-1:0] right_row;

  generate
    if (NUM_TERMS > 1) begin : g_two
      assign right_row = row[NUM_LEVELS*ALL_W+WIDTH+:WIDTH];
    end else begin : g_one
      assign right_row = {WIDTH{1'b0}};
    end
  endgenerate

  slb_prefix_add #(
    .WIDTH(WIDTH)
  ) u_add (
    .a(left_row),
    .b(right_row),
    .carry_in(1'b0),
    .sum(total)
  );

endmodule
