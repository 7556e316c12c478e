module slb_xon_level_checker (
  clk,
  rst_n,
  pfc_req_valid,
  pfc_req_cev,
  pfc_req_time,
  xon_thr,
  pg_shared,
  pg_hdrm,
  pg_ghdrm
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [NUM_PORTS-1:0] pfc_req_valid;
  input logic [NUM_PGS-1:0] pfc_req_cev;
  input logic [NUM_PGS*TIME_W-1:0] pfc_req_time;
  input logic [NUM_PGS*CNT_W-1:0] xon_thr;
  input logic [NUM_PGS*CNT_W-1:0] pg_shared;
  input logic [NUM_PGS*CNT_W-1:0] pg_hdrm;
  input logic [NUM_PGS*CNT_W-1:0] pg_ghdrm;

  localparam int LEVEL_W = CNT_W + 2;

  // thresholds of the clock before
  logic [NUM_PGS*CNT_W-1:0] xon_thr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) xon_thr_q <= '0;
    else xon_thr_q <= xon_thr;
  end

  // an XON bit needs the level of the committed state at or below the threshold
  logic [NUM_PGS-1:0] pg_ok;

  always_comb begin
    for (int pg = 0; pg < NUM_PGS; pg++) begin
      logic [LEVEL_W-1:0] level;
      logic xon_bit;
      level = LEVEL_W'(pg_shared[pg*CNT_W+:CNT_W]) + LEVEL_W'(pg_hdrm[pg*CNT_W+:CNT_W]) +
              LEVEL_W'(pg_ghdrm[pg*CNT_W+:CNT_W]);
      xon_bit = pfc_req_valid[pg/NUM_PRIOS] && pfc_req_cev[pg] &&
                pfc_req_time[pg*TIME_W+:TIME_W] == '0;
      pg_ok[pg] = !xon_bit || level <= LEVEL_W'(xon_thr_q[pg*CNT_W+:CNT_W]);
    end
  end

  a_xon_level: assert property (@(posedge clk)
    !rst_n || pg_ok == '1)
    else $error("xon advertised above the xon level, pgs 0b%b", ~$sampled(pg_ok));

`ifndef FORMAL
  for (genvar pg = 0; pg < NUM_PGS; pg++) begin : g_pg
    a_xon_level_sva: assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 ##1 pfc_req_valid[pg/NUM_PRIOS] && pfc_req_cev[pg] &&
      pfc_req_time[pg*TIME_W+:TIME_W] == '0 |->
      LEVEL_W'(pg_shared[pg*CNT_W+:CNT_W]) + LEVEL_W'(pg_hdrm[pg*CNT_W+:CNT_W]) +
      LEVEL_W'(pg_ghdrm[pg*CNT_W+:CNT_W]) <= LEVEL_W'($past(xon_thr[pg*CNT_W+:CNT_W])))
      else $error("pg %0d advertised xon above its xon level", pg);
  end
`endif
endmodule
