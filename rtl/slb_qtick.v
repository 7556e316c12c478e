module slb_qtick (
  clk,
  rst_n,
  ready,
  cfg_port_mode_next,
  cfg_qpc_50g_next,
  cfg_qpc_100g_next,
  cfg_qpc_400g_next,
  tick_yield,
  tick_phase
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ready;
  // the settings of the next clock, so its sum is formed a clock ahead
  input wire [MODE_W-1:0] cfg_port_mode_next;
  input wire [QPC_W-1:0] cfg_qpc_50g_next;
  input wire [QPC_W-1:0] cfg_qpc_100g_next;
  input wire [QPC_W-1:0] cfg_qpc_400g_next;
  output wire [YIELD_W-1:0] tick_yield;
  output wire [FRAC_W-1:0] tick_phase;

  localparam NUM_RATES = 3;
  localparam RATE_50G = 0;
  localparam RATE_100G = 1;
  localparam RATE_400G = 2;
  localparam WHOLE_W = QPC_W - FRAC_W;
  localparam [YIELD_W-1:0] YIELD_MAX = {YIELD_W{1'b1}};

  // after reset the phase is zero and the port mode 16 x 50G, so the sum of
  // the first clock is the reset value of QPC_50G, whose whole part is below 3
  localparam [QPC_W-1:0] RESET_SUM = QPC_50G;
  localparam [YIELD_W-1:0] RESET_YIELD = RESET_SUM[QPC_W-1:FRAC_W];
  localparam [FRAC_W-1:0] RESET_FRAC = RESET_SUM[FRAC_W-1:0];

  // phase of this clock, and the yield and fraction of the sum of this clock,
  // all registered from the sum formed in the clock before
  reg [FRAC_W-1:0] qtick_phase_t1;
  reg [YIELD_W-1:0] qtick_yield_t1;
  reg [FRAC_W-1:0] qtick_frac_t1;

  // phase of the next clock, which adds only while ready is high
  wire [FRAC_W-1:0] qtick_phase_t0;
  wire [NUM_RATES*QPC_W-1:0] qtick_qpc_t0;
  wire [NUM_RATES*YIELD_W-1:0] qtick_yield_t0;
  wire [NUM_RATES*FRAC_W-1:0] qtick_frac_t0;

  assign qtick_phase_t0 = ready ? qtick_frac_t1 : qtick_phase_t1;
  assign qtick_qpc_t0 = {cfg_qpc_400g_next, cfg_qpc_100g_next, cfg_qpc_50g_next};

  // next phase plus each rate, so the port mode is only a late select
  genvar rate;
  generate
    for (rate = 0; rate < NUM_RATES; rate = rate + 1) begin : g_rate
      wire [QPC_W-1:0] qpc = qtick_qpc_t0[rate*QPC_W+:QPC_W];
      wire [WHOLE_W-1:0] whole = qpc[QPC_W-1:FRAC_W];
      wire [FRAC_W:0] frac_sum;
      wire carry = frac_sum[FRAC_W];

      // one bit wider, so the top bit is the carry into the whole part
      slb_prefix_add #(
        .WIDTH(FRAC_W + 1)
      ) u_frac (
        .a({1'b0, qtick_phase_t0}),
        .b({1'b0, qpc[FRAC_W-1:0]}),
        .carry_in(1'b0),
        .sum(frac_sum)
      );

      // a rate of 3.0 quanta or more can carry a fourth quantum that the
      // yield field cannot hold, so it is held at the field maximum
      assign qtick_yield_t0[rate*YIELD_W+:YIELD_W] =
          (whole == YIELD_MAX) ? YIELD_MAX : whole[YIELD_W-1:0] + {{(YIELD_W - 1) {1'b0}}, carry};
      assign qtick_frac_t0[rate*FRAC_W+:FRAC_W] = frac_sum[FRAC_W-1:0];
    end
  endgenerate

  // the mode with no port enabled keeps the 50g rate
  reg [YIELD_W-1:0] qtick_yield_sel_t0;
  reg [FRAC_W-1:0] qtick_frac_sel_t0;

  always @(*) begin
    case (cfg_port_mode_next)
      MODE_8X100G: begin
        qtick_yield_sel_t0 = qtick_yield_t0[RATE_100G*YIELD_W+:YIELD_W];
        qtick_frac_sel_t0 = qtick_frac_t0[RATE_100G*FRAC_W+:FRAC_W];
      end
      MODE_2X400G: begin
        qtick_yield_sel_t0 = qtick_yield_t0[RATE_400G*YIELD_W+:YIELD_W];
        qtick_frac_sel_t0 = qtick_frac_t0[RATE_400G*FRAC_W+:FRAC_W];
      end
      default: begin
        qtick_yield_sel_t0 = qtick_yield_t0[RATE_50G*YIELD_W+:YIELD_W];
        qtick_frac_sel_t0 = qtick_frac_t0[RATE_50G*FRAC_W+:FRAC_W];
      end
    endcase
  end

  // one accumulator serves every port, because the port mode sets one speed
  // for all; the sum of a clock is formed in the clock before from the phase,
  // port mode and quanta per clock that the clock will have, so the yield
  // leaves a register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qtick_phase_t1 <= {FRAC_W{1'b0}};
      qtick_yield_t1 <= RESET_YIELD;
      qtick_frac_t1 <= RESET_FRAC;
    end else begin
      qtick_phase_t1 <= qtick_phase_t0;
      qtick_yield_t1 <= qtick_yield_sel_t0;
      qtick_frac_t1 <= qtick_frac_sel_t0;
    end
  end

  assign tick_yield = qtick_yield_t1;
  assign tick_phase = qtick_phase_t1;

endmodule
