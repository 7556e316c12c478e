module slb_csr_stat_cnt (
  clk,
  rst_n,
  inc,
  wr_select,
  wr_data,
  wr_mask,
  count
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  parameter INC_W = 2;
  `include "slb_defs.vh"

  input wire clk;
  input wire rst_n;

  // events of the previous clock
  input wire [INC_W-1:0] inc;

  // write or clear of the first access clock, with its data and byte mask
  input wire wr_select;
  input wire [STAT_W-1:0] wr_data;
  input wire [STAT_W-1:0] wr_mask;

  output wire [STAT_W-1:0] count;

  reg [STAT_W-1:0] count_q;

  // The low bits take the increment, and the carry into the rest goes through a prefix AND
  // tree, because synthesis builds a plain add as a ripple chain. The tree is written here
  // rather than taken from slb_prefix_add, because with that adder synthesis left the
  // counters of slb_csr over 100 ps slower.
  localparam LOW_W = INC_W + 1;
  localparam HIGH_W = STAT_W - LOW_W;
  localparam LEVELS = $clog2(HIGH_W);

  wire [LOW_W:0] low_sum = {1'b0, count_q[LOW_W-1:0]} + {{(LOW_W + 1 - INC_W) {1'b0}}, inc};
  wire [HIGH_W-1:0] high = count_q[STAT_W-1:LOW_W];
  wire [(LEVELS+1)*HIGH_W-1:0] ones;

  genvar level;
  genvar bit_index;

  // ones[level][i] is set when high[i:i-2^level+1] are all ones
  assign ones[HIGH_W-1:0] = high;

  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      for (bit_index = 0; bit_index < HIGH_W; bit_index = bit_index + 1) begin : g_bit
        localparam SPAN = 1 << (level - 1);

        if (bit_index >= SPAN) begin : g_pair
          assign ones[level*HIGH_W+bit_index] = ones[(level-1)*HIGH_W+bit_index]
            & ones[(level-1)*HIGH_W+bit_index-SPAN];
        end else begin : g_pass
          assign ones[level*HIGH_W+bit_index] = ones[(level-1)*HIGH_W+bit_index];
        end
      end
    end
  endgenerate

  // The tree depends on the count alone. It is kept whole, because synthesis
  // otherwise folds the carry from the low bits into its head and leaves a
  // chain of one gate per bit behind the events.
  (* keep *)
  wire [HIGH_W-1:0] ones_below = {ones[LEVELS*HIGH_W+:HIGH_W-1], 1'b1};
  wire [HIGH_W-1:0] high_next = high ^ (ones_below & {HIGH_W{low_sum[LOW_W]}});

  wire [STAT_W-1:0] count_next = {high_next, low_sum[LOW_W-1:0]};

  // A write takes its bytes at the end of the first access clock, one clock
  // ahead of the completing clock, which then adds its events to them. The
  // count ends the completing clock as if the bytes had replaced its own in
  // front of the adder, so the events of the clock before still count, and
  // the select stays off the carry chain. No read samples the count in the
  // completing clock, because the APB holds one transfer at a time.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {STAT_W{1'b0}};
    end else if (wr_select) begin
      count_q <= (count_next & ~wr_mask) | wr_data;
    end else begin
      count_q <= count_next;
    end
  end

  assign count = count_q;

endmodule
