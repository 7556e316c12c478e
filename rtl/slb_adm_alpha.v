module slb_adm_alpha (
  cfg_alpha,
  shift_up,
  shift_dn
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  /* verilator lint_off UNUSEDPARAM */
  `include "slb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  parameter SHIFT_UP_W = 2;
  parameter SHIFT_DN_W = 3;

  input wire [NUM_PGS*ALPHA_W-1:0] cfg_alpha;
  output wire [NUM_PGS*SHIFT_UP_W-1:0] shift_up;
  output wire [NUM_PGS*SHIFT_DN_W-1:0] shift_dn;

  // alpha = 2^e is applied as F << up against (S + n) << dn, one of them zero
  genvar index;
  generate
    for (index = 0; index < NUM_PGS; index = index + 1) begin : g_pg
      wire [ALPHA_W-1:0] code = cfg_alpha[index*ALPHA_W+:ALPHA_W];

      // codes above ALPHA_MAX act as ALPHA_MAX
      wire [ALPHA_W-1:0] alpha = code > ALPHA_MAX ? ALPHA_MAX : code;
      wire below_one = alpha < ALPHA_ONE;

      // only the low bits of each difference can be set in its own range
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ALPHA_W-1:0] alpha_up = alpha - ALPHA_ONE;
      wire [ALPHA_W-1:0] alpha_dn = ALPHA_ONE - alpha;
      /* verilator lint_on UNUSEDSIGNAL */

      assign shift_up[index*SHIFT_UP_W+:SHIFT_UP_W] =
          below_one ? {SHIFT_UP_W{1'b0}} : alpha_up[SHIFT_UP_W-1:0];
      assign shift_dn[index*SHIFT_DN_W+:SHIFT_DN_W] =
          below_one ? alpha_dn[SHIFT_DN_W-1:0] : {SHIFT_DN_W{1'b0}};
    end
  endgenerate

endmodule
