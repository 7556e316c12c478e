module slb_pfctx_harness (
  clk,
  rst_n,
  ready,
  adm_cm_valid,
  adm_cm_pg,
  adm_cm_bucket,
  adm_cm_xoff,
  cnt_pg_level,
  cnt_pg_hdrm,
  cnt_pg_ghdrm,
  cfg_xoff_thr,
  cfg_xon_thr,
  cfg_lossless,
  cfg_port_en,
  cfg_pause_time,
  cfg_min_gap,
  tick_yield,
  pfc_req_ready
);
  parameter NUM_PORTS = 2;
  parameter NUM_PRIOS = 2;
  `include "slb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic ready;
  input logic [NUM_LANES-1:0] adm_cm_valid;
  input logic [NUM_LANES*PG_W-1:0] adm_cm_pg;
  input logic [NUM_LANES*BUCKET_W-1:0] adm_cm_bucket;
  input logic [NUM_LANES-1:0] adm_cm_xoff;
  input logic [NUM_PGS*CNT_W-1:0] cnt_pg_level;
  input logic [NUM_PGS*CNT_W-1:0] cnt_pg_hdrm;
  input logic [NUM_PGS*CNT_W-1:0] cnt_pg_ghdrm;
  input logic [NUM_PGS*CNT_W-1:0] cfg_xoff_thr;
  input logic [NUM_PGS*CNT_W-1:0] cfg_xon_thr;
  input logic [NUM_PGS-1:0] cfg_lossless;
  input logic [NUM_PORTS-1:0] cfg_port_en;
  input logic [TIME_W-1:0] cfg_pause_time;
  input logic [CNT_W-1:0] cfg_min_gap;
  input logic [YIELD_W-1:0] tick_yield;
  input logic [NUM_PORTS-1:0] pfc_req_ready;

  localparam int LEVEL_W = CNT_W + 2;

  logic [NUM_PORTS-1:0] pfc_req_valid;
  logic [NUM_PGS-1:0] pfc_req_cev;
  logic [NUM_PGS*TIME_W-1:0] pfc_req_time;
  logic [NUM_PGS-1:0] pg_xoff;
  logic [NUM_PGS-1:0] pg_owed;

  slb_pfctx #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_pfctx (
    .clk(clk),
    .rst_n(rst_n),
    .ready(ready),
    .adm_cm_valid(adm_cm_valid),
    .adm_cm_pg(adm_cm_pg),
    .adm_cm_bucket(adm_cm_bucket),
    .adm_cm_xoff(adm_cm_xoff),
    .cnt_pg_level(cnt_pg_level),
    .cnt_pg_hdrm(cnt_pg_hdrm),
    .cnt_pg_ghdrm(cnt_pg_ghdrm),
    .cfg_xoff_thr(cfg_xoff_thr),
    .cfg_xon_thr(cfg_xon_thr),
    .cfg_lossless(cfg_lossless),
    .cfg_port_en(cfg_port_en),
    .cfg_pause_time(cfg_pause_time),
    .cfg_min_gap(cfg_min_gap),
    .tick_yield(tick_yield),
    .pfc_req_valid(pfc_req_valid),
    .pfc_req_ready(pfc_req_ready),
    .pfc_req_cev(pfc_req_cev),
    .pfc_req_time(pfc_req_time),
    .pg_xoff(pg_xoff),
    .pg_owed(pg_owed)
  );

  // reset in the first clock only
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  a_reset_first: assume property (@(posedge clk) started != !rst_n);

  // the reset synchronizer raises ready once and holds it until the next reset
  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= ready;
  end

  a_ready_holds: assume property (@(posedge clk) !ready_q || ready);

  // the counter file keeps the level at S + H + G, and a level rises only by
  // an admission commit of the clock before to shared or headroom
  logic [NUM_PGS-1:0] commit_now;
  logic [NUM_PGS-1:0] commit_q;
  logic [NUM_PGS*CNT_W-1:0] level_q;
  logic [NUM_PGS-1:0] level_ok;

  always_comb begin
    commit_now = '0;
    for (int k = 0; k < NUM_LANES; k++)
      if (adm_cm_valid[k] && adm_cm_bucket[k*BUCKET_W+:BUCKET_W] != BUCKET_MIN)
        commit_now[adm_cm_pg[k*PG_W+:PG_W]] = 1'b1;
  end

  always_ff @(posedge clk) begin
    commit_q <= commit_now;
    level_q <= cnt_pg_level;
  end

  always_comb begin
    for (int pg = 0; pg < NUM_PGS; pg++) begin
      logic [LEVEL_W-1:0] held;
      held = LEVEL_W'(cnt_pg_hdrm[pg*CNT_W+:CNT_W]) + LEVEL_W'(cnt_pg_ghdrm[pg*CNT_W+:CNT_W]);
      level_ok[pg] = held <= LEVEL_W'(cnt_pg_level[pg*CNT_W+:CNT_W]) &&
                     (!started || !rst_n || commit_q[pg] ||
                      cnt_pg_level[pg*CNT_W+:CNT_W] <= level_q[pg*CNT_W+:CNT_W]);
    end
  end

  a_level_source: assume property (@(posedge clk) level_ok == '1);

  // the specification requires firmware to program a PauseTime of 2 or more
  a_pause_time: assume property (@(posedge clk) cfg_pause_time >= TIME_W'(2));

  // shared count as the level less headroom, for the checker's S + H + G
  logic [NUM_PGS*CNT_W-1:0] pg_shared;

  always_comb
    for (int pg = 0; pg < NUM_PGS; pg++)
      pg_shared[pg*CNT_W+:CNT_W] = cnt_pg_level[pg*CNT_W+:CNT_W] -
          cnt_pg_hdrm[pg*CNT_W+:CNT_W] - cnt_pg_ghdrm[pg*CNT_W+:CNT_W];

  slb_xon_level_checker #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_xon_level (
    .clk(clk),
    .rst_n(rst_n),
    .pfc_req_valid(pfc_req_valid),
    .pfc_req_cev(pfc_req_cev),
    .pfc_req_time(pfc_req_time),
    .xon_thr(cfg_xon_thr),
    .pg_shared(pg_shared),
    .pg_hdrm(cnt_pg_hdrm),
    .pg_ghdrm(cnt_pg_ghdrm)
  );

  // hysteresis state by the rules of the specification
  logic [NUM_PGS-1:0] event_now;
  logic [NUM_PGS-1:0] xoff_next;
  logic [NUM_PGS-1:0] xoff_ref;

  always_comb begin
    event_now = '0;
    for (int k = 0; k < NUM_LANES; k++)
      if (adm_cm_valid[k] && adm_cm_xoff[k]) event_now[adm_cm_pg[k*PG_W+:PG_W]] = 1'b1;

    for (int pg = 0; pg < NUM_PGS; pg++) begin
      logic [CNT_W-1:0] level;
      logic drained;
      level = cnt_pg_level[pg*CNT_W+:CNT_W];
      drained = cnt_pg_hdrm[pg*CNT_W+:CNT_W] == '0 && cnt_pg_ghdrm[pg*CNT_W+:CNT_W] == '0;
      if (!cfg_lossless[pg]) xoff_next[pg] = 1'b0;
      else if (event_now[pg] || level >= cfg_xoff_thr[pg*CNT_W+:CNT_W]) xoff_next[pg] = 1'b1;
      else if (level <= cfg_xon_thr[pg*CNT_W+:CNT_W] && drained) xoff_next[pg] = 1'b0;
      else xoff_next[pg] = xoff_ref[pg];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) xoff_ref <= '0;
    else xoff_ref <= xoff_next;
  end

  a_pg_state: assert property (@(posedge clk) !rst_n || pg_xoff == xoff_ref);

  // A PG that goes from XON to XOFF at c + 1 on an enabled port is in the
  // request at c + 2 with the pause time of c + 1, unless it is back in XON.
  // An admission presented at t raises its event at t + 3, so c + 2 is t + 5.
  logic [NUM_PGS-1:0] rise_q;
  logic [NUM_PGS-1:0] armed_q;
  logic [TIME_W-1:0] pause_q;
  logic [NUM_PGS-1:0] request_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rise_q <= '0;
      armed_q <= '0;
      pause_q <= '0;
    end else begin
      rise_q <= xoff_next & ~xoff_ref;
      for (int pg = 0; pg < NUM_PGS; pg++)
        armed_q[pg] <= rise_q[pg] && ready && cfg_port_en[pg/NUM_PRIOS];
      pause_q <= cfg_pause_time;
    end
  end

  always_comb
    for (int pg = 0; pg < NUM_PGS; pg++)
      request_ok[pg] = !armed_q[pg] || !xoff_ref[pg] ||
                       (pfc_req_valid[pg/NUM_PRIOS] && pfc_req_cev[pg] &&
                        pfc_req_time[pg*TIME_W+:TIME_W] == pause_q);

  a_xoff_request: assert property (@(posedge clk) !rst_n || request_ok == '1);

`ifdef COVER
  // XOFF and then XON advertised for PG 0
  logic xoff_sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) xoff_sent <= 1'b0;
    else if (pfc_req_valid[0] && pfc_req_ready[0] && pfc_req_cev[0] && pfc_req_time[0+:TIME_W] != '0)
      xoff_sent <= 1'b1;
  end

  c_xoff_xon: cover property (@(posedge clk)
    xoff_sent && pfc_req_valid[0] && pfc_req_ready[0] && pfc_req_cev[0] &&
    pfc_req_time[0+:TIME_W] == '0);
`endif
endmodule
