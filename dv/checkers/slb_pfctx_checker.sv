module slb_pfctx_checker (
  clk,
  rst_n,
  rst_sync_n,
  ready,
  adm_cm_valid,
  adm_cm_pg,
  adm_cm_bucket,
  adm_cm_xoff,
  cnt_pg_shared,
  cnt_pg_hdrm,
  cnt_pg_ghdrm,
  cfg_xoff_thr,
  cfg_xon_thr,
  cfg_lossless,
  cfg_port_mode,
  cfg_port_en,
  cfg_pause_time,
  cfg_min_gap,
  pg_xoff,
  pg_owed,
  pfc_req_valid,
  pfc_req_ready,
  pfc_req_cev,
  pfc_req_time
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic rst_sync_n;
  input logic ready;
  input logic [NUM_LANES-1:0] adm_cm_valid;
  input logic [NUM_LANES*PG_W-1:0] adm_cm_pg;
  input logic [NUM_LANES*BUCKET_W-1:0] adm_cm_bucket;
  input logic [NUM_LANES-1:0] adm_cm_xoff;
  input logic [NUM_PGS*CNT_W-1:0] cnt_pg_shared;
  input logic [NUM_PGS*CNT_W-1:0] cnt_pg_hdrm;
  input logic [NUM_PGS*CNT_W-1:0] cnt_pg_ghdrm;
  input logic [NUM_PGS*CNT_W-1:0] cfg_xoff_thr;
  input logic [NUM_PGS*CNT_W-1:0] cfg_xon_thr;
  input logic [NUM_PGS-1:0] cfg_lossless;
  input logic [MODE_W-1:0] cfg_port_mode;
  input logic [NUM_PORTS-1:0] cfg_port_en;
  input logic [TIME_W-1:0] cfg_pause_time;
  input logic [CNT_W-1:0] cfg_min_gap;
  input logic [NUM_PGS-1:0] pg_xoff;
  input logic [NUM_PGS-1:0] pg_owed;
  input logic [NUM_PORTS-1:0] pfc_req_valid;
  input logic [NUM_PORTS-1:0] pfc_req_ready;
  input logic [NUM_PGS-1:0] pfc_req_cev;
  input logic [NUM_PGS*TIME_W-1:0] pfc_req_time;

  localparam int LEVEL_W = CNT_W + 2;

  function automatic logic mode_has_port(logic [MODE_W-1:0] mode, int port);
    case (mode)
      MODE_16X50G: return 1'b1;
      MODE_8X100G: return port % 2 == 0;
      MODE_2X400G: return port == 0 || port == 8;
      default: return 1'b0;
    endcase
  endfunction

  // level, headroom and events of every pg in this clock
  logic [LEVEL_W-1:0] level[NUM_PGS];
  logic [NUM_PGS-1:0] hdrm_empty;
  logic [NUM_PGS-1:0] event_now;
  logic [NUM_PGS-1:0] xon_taken;
  logic [NUM_PGS-1:0] xoff_next;
  logic [NUM_PGS-1:0] owed_next;

  always_comb begin
    event_now = '0;
    for (int k = 0; k < NUM_LANES; k++) begin
      int pg;
      pg = int'(adm_cm_pg[k*PG_W+:PG_W]);
      if (adm_cm_valid[k] && adm_cm_xoff[k] && pg < NUM_PGS) event_now[pg] = 1'b1;
    end

    // the state rules of the specification, clock c to c + 1
    for (int pg = 0; pg < NUM_PGS; pg++) begin
      level[pg] = LEVEL_W'(cnt_pg_shared[pg*CNT_W+:CNT_W]) +
                  LEVEL_W'(cnt_pg_hdrm[pg*CNT_W+:CNT_W]) +
                  LEVEL_W'(cnt_pg_ghdrm[pg*CNT_W+:CNT_W]);
      hdrm_empty[pg] = cnt_pg_hdrm[pg*CNT_W+:CNT_W] == '0 && cnt_pg_ghdrm[pg*CNT_W+:CNT_W] == '0;
      xon_taken[pg] = pfc_req_valid[pg/NUM_PRIOS] && pfc_req_ready[pg/NUM_PRIOS] &&
                      pfc_req_cev[pg] &&
                      pfc_req_time[pg*TIME_W+:TIME_W] == '0;
      if (!cfg_lossless[pg]) xoff_next[pg] = 1'b0;
      else if (event_now[pg] ||
               level[pg] >= LEVEL_W'(cfg_xoff_thr[pg*CNT_W+:CNT_W])) xoff_next[pg] = 1'b1;
      else if (pg_xoff[pg] && level[pg] <= LEVEL_W'(cfg_xon_thr[pg*CNT_W+:CNT_W]) && hdrm_empty[pg])
        xoff_next[pg] = 1'b0;
      else xoff_next[pg] = pg_xoff[pg];
      owed_next[pg] = cfg_lossless[pg] && !xoff_next[pg] && (pg_xoff[pg] || (pg_owed[pg] &&
                                                                             !xon_taken[pg]));
    end
  end

  // first pg whose state or flag moved against the rules, for the messages
  logic [NUM_PGS-1:0] xoff_expect;
  logic [NUM_PGS-1:0] owed_expect;
  int xoff_bad_pg;
  int owed_bad_pg;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      xoff_expect <= '0;
      owed_expect <= '0;
    end else begin
      xoff_expect <= xoff_next;
      owed_expect <= owed_next;
    end
  end

  always_comb begin
    xoff_bad_pg = -1;
    owed_bad_pg = -1;
    for (int pg = NUM_PGS - 1; pg >= 0; pg--) begin
      if (pg_xoff[pg] != xoff_expect[pg]) xoff_bad_pg = pg;
      if (pg_owed[pg] != owed_expect[pg]) owed_bad_pg = pg;
    end
  end

  a_pg_state: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    1'b1 |=> pg_xoff == $past(xoff_next))
    else $error("pg %0d xoff state %0d against the hysteresis rules", xoff_bad_pg,
                pg_xoff[xoff_bad_pg < 0 ? 0 : xoff_bad_pg]);

  a_pg_owed: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    1'b1 |=> pg_owed == $past(owed_next))
    else $error("pg %0d xon-owed flag against the rules", owed_bad_pg);

  // delayed lossless flags, for the commits of requests presented three clocks ago
  logic [NUM_PGS-1:0] lossless_d1;
  logic [NUM_PGS-1:0] lossless_d2;
  logic [NUM_PGS-1:0] lossless_d3;

  always_ff @(posedge clk) begin
    lossless_d1 <= cfg_lossless;
    lossless_d2 <= lossless_d1;
    lossless_d3 <= lossless_d2;
  end

  for (genvar k = 0; k < NUM_LANES; k++) begin : g_lane
    wire [PG_W-1:0] lane_pg = adm_cm_pg[k*PG_W+:PG_W];
    wire [BUCKET_W-1:0] lane_bucket = adm_cm_bucket[k*BUCKET_W+:BUCKET_W];

    a_event_headroom: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
      adm_cm_valid[k] && lane_bucket >= BUCKET_HDRM |-> adm_cm_xoff[k])
      else $error("lane %0d charged pg %0d to headroom without an xoff event", k, lane_pg);

    a_event_charge: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
      adm_cm_xoff[k] |-> adm_cm_valid[k] && lane_bucket != BUCKET_MIN)
      else $error("lane %0d raised an xoff event without a shared or headroom charge", k);

    a_headroom_lossless: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
      adm_cm_valid[k] && lane_bucket >= BUCKET_HDRM |-> lossless_d3[lane_pg])
      else $error("lane %0d charged lossy pg %0d to headroom", k, lane_pg);
  end

  // gap counters kept apart from the design
  logic [CNT_W-1:0] gap[NUM_PORTS];

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      for (int p = 0; p < NUM_PORTS; p++) gap[p] <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (pfc_req_valid[p] && pfc_req_ready[p]) gap[p] <= cfg_min_gap;
        else if (gap[p] != '0) gap[p] <= gap[p] - 1'b1;
      end
    end
  end

  // the first edge samples the block before its reset has acted
  a_ready_low: assert property (@(posedge clk)
    1'b1 ##1 !ready |-> pfc_req_valid == '0)
    else $error("pfc request valid 0x%0h while ready is low", pfc_req_valid);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    wire [NUM_PRIOS-1:0] cev = pfc_req_cev[p*NUM_PRIOS+:NUM_PRIOS];
    wire [NUM_PRIOS*TIME_W-1:0] times = pfc_req_time[p*NUM_PRIOS*TIME_W+:NUM_PRIOS*TIME_W];
    logic [NUM_PRIOS-1:0] xoff_bits;

    always_comb
      for (int i = 0; i < NUM_PRIOS; i++) xoff_bits[i] = cev[i] && times[i*TIME_W+:TIME_W] != '0;

    a_idle_zero: assert property (@(posedge clk)
      1'b1 ##1 !pfc_req_valid[p] |-> cev == '0 && times == '0)
      else $error("port %0d: vector or times set without valid", p);

    a_valid_vector: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
      pfc_req_valid[p] |-> cev != '0)
      else $error("port %0d: request valid with an empty class-enable vector", p);

    a_port_enabled: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
      pfc_req_valid[p] |-> $past(cfg_port_en[p]))
      else $error("port %0d: request on a disabled port", p);

    a_port_mode: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
      cfg_port_en[p] |-> mode_has_port(cfg_port_mode, p))
      else $error("port %0d enabled although port mode %0d does not have it", p, cfg_port_mode);

    // only a pg newly going xoff may be sent inside the minimum gap
    a_gap: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
      pfc_req_valid[p] && xoff_bits == '0 |-> gap[p] == '0)
      else $error("port %0d: xon-only request %0d clocks before the minimum gap ends", p, gap[p]);

    for (genvar i = 0; i < NUM_PRIOS; i++) begin : g_prio
      localparam int PG = p * NUM_PRIOS + i;
      wire [TIME_W-1:0] class_time = times[i*TIME_W+:TIME_W];

      a_lossy_absent: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
        cev[i] |-> $past(cfg_lossless[PG]))
        else $error("port %0d: lossy priority %0d in a request", p, i);

      a_time_unset: assert property (@(posedge clk)
        1'b1 ##1 !cev[i] |-> class_time == '0)
        else $error("port %0d: priority %0d has a time without its enable bit", p, i);

      a_time_pause: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
        cev[i] && class_time != '0 |-> class_time == $past(cfg_pause_time))
        else $error("port %0d: priority %0d time %0d is not the pause time", p, i, class_time);

      a_xoff_state: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
        cev[i] && class_time != '0 |-> $past(pg_xoff[PG]))
        else $error("port %0d: priority %0d sent as xoff while in xon", p, i);

      a_xon_state: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
        cev[i] && class_time == '0 |-> !$past(pg_xoff[PG]) && pg_owed[PG])
        else $error("port %0d: priority %0d sent as xon while in xoff or not owed", p, i);

      // no port advertises xon while a pg sits above its xon level
      a_xon_level: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
        cev[i] && class_time == '0 |-> level[PG] <= LEVEL_W'($past(cfg_xon_thr[PG*CNT_W+:CNT_W])))
        else $error("port %0d: xon for priority %0d at level %0d above the xon threshold", p, i,
                    level[PG]);

      // a pg that goes from xon to xoff is in the request of the clock after, with
      // the pause time of the clock before, unless it has left xoff again
      a_xoff_rise: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
        $past(!pg_xoff[PG], 2) && $past(pg_xoff[PG] && ready && cfg_port_en[p]) && pg_xoff[PG] |->
        pfc_req_valid[p] && cev[i] && class_time == $past(cfg_pause_time))
        else $error("port %0d: priority %0d went xoff without a request in the next clock", p, i);

      // an event on an xon pg reaches the port two clocks later, unless the pg left xoff again;
      // written with $past because Verilator skips a two-clock antecedent before |=> a || b
      a_xoff_latency: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
        $past(event_now[PG] && !pg_xoff[PG] && cfg_lossless[PG] && cfg_port_en[p], 2) &&
        $past(cfg_lossless[PG] &&
              cfg_port_en[p]) && pg_xoff[PG] |-> pfc_req_valid[p] && xoff_bits[i])
        else $error("port %0d: priority %0d xoff not requested 5 clocks after its admission", p, i);
    end
  end
endmodule
