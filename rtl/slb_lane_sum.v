module slb_lane_sum (
  fields,
  sum
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  /* verilator lint_off UNUSEDPARAM */
  `include "slb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  parameter FIELD_W = CELL_W;
  parameter SUM_W = CELL_W + 2;

  input wire [NUM_LANES*FIELD_W-1:0] fields;
  output reg [SUM_W-1:0] sum;

  integer lane;

  // unsigned fields, the sum kept modulo 2^SUM_W
  always @* begin
    sum = {SUM_W{1'b0}};
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      sum = sum + {{(SUM_W - FIELD_W) {1'b0}}, fields[lane*FIELD_W+:FIELD_W]};
    end
  end

endmodule
