module slb_qtick (
  clk,
  rst_n,
  ready,
  cfg_port_mode,
  cfg_qpc_50g,
  cfg_qpc_100g,
  cfg_qpc_400g,
  tick_yield,
  tick_phase
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ready;
  input wire [MODE_W-1:0] cfg_port_mode;
  input wire [QPC_W-1:0] cfg_qpc_50g;
  input wire [QPC_W-1:0] cfg_qpc_100g;
  input wire [QPC_W-1:0] cfg_qpc_400g;
  output wire [YIELD_W-1:0] tick_yield;
  output wire [FRAC_W-1:0] tick_phase;

  localparam SUM_W = QPC_W + 1;
  localparam WHOLE_W = SUM_W - FRAC_W;
  localparam [WHOLE_W-1:0] YIELD_MAX = (1 << YIELD_W) - 1;

  reg [QPC_W-1:0] qtick_qpc_t1;

  // the mode with no port enabled keeps the 50g rate
  always @(*) begin
    case (cfg_port_mode)
      MODE_8X100G: qtick_qpc_t1 = cfg_qpc_100g;
      MODE_2X400G: qtick_qpc_t1 = cfg_qpc_400g;
      default: qtick_qpc_t1 = cfg_qpc_50g;
    endcase
  end

  reg [FRAC_W-1:0] qtick_phase_t1;
  wire [SUM_W-1:0] qtick_sum_t1;
  wire [WHOLE_W-1:0] qtick_whole_t1;

  // one accumulator serves every port, because the port mode sets one speed for all
  assign qtick_sum_t1 = {{(SUM_W - FRAC_W) {1'b0}}, qtick_phase_t1} + {1'b0, qtick_qpc_t1};
  assign qtick_whole_t1 = qtick_sum_t1[SUM_W-1:FRAC_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qtick_phase_t1 <= {FRAC_W{1'b0}};
    end else if (ready) begin
      qtick_phase_t1 <= qtick_sum_t1[FRAC_W-1:0];
    end
  end

  // a rate of 3.0 quanta or more can carry a fourth quantum that the
  // yield field cannot hold, so it is held at the field maximum
  assign tick_yield = (qtick_whole_t1 > YIELD_MAX) ? YIELD_MAX[YIELD_W-1:0] : qtick_whole_t1[YIELD_W-1:0];
  assign tick_phase = qtick_phase_t1;

endmodule
