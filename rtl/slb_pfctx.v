module slb_pfctx (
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
  pfc_req_valid,
  pfc_req_ready,
  pfc_req_cev,
  pfc_req_time,
  pg_xoff,
  pg_owed
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"

  localparam REFRESH_W = TIME_W - 1;
  localparam YIELD_STEPS = 1 << YIELD_W;
  localparam BOUND_STEPS = 2 * YIELD_STEPS - 1;
  localparam [NUM_PGS-1:0] PG_ONE = {{(NUM_PGS - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;
  input wire ready;

  // admission commits
  input wire [NUM_LANES-1:0] adm_cm_valid;
  input wire [NUM_LANES*PG_W-1:0] adm_cm_pg;
  input wire [NUM_LANES*BUCKET_W-1:0] adm_cm_bucket;
  input wire [NUM_LANES-1:0] adm_cm_xoff;

  // committed state
  input wire [NUM_PGS*CNT_W-1:0] cnt_pg_level;
  input wire [NUM_PGS*CNT_W-1:0] cnt_pg_hdrm;
  input wire [NUM_PGS*CNT_W-1:0] cnt_pg_ghdrm;

  // active configuration
  input wire [NUM_PGS*CNT_W-1:0] cfg_xoff_thr;
  input wire [NUM_PGS*CNT_W-1:0] cfg_xon_thr;
  input wire [NUM_PGS-1:0] cfg_lossless;
  input wire [NUM_PORTS-1:0] cfg_port_en;
  input wire [TIME_W-1:0] cfg_pause_time;
  input wire [CNT_W-1:0] cfg_min_gap;

  // quanta yielded per port
  input wire [YIELD_W-1:0] tick_yield;

  // requests to the macs
  output wire [NUM_PORTS-1:0] pfc_req_valid;
  input wire [NUM_PORTS-1:0] pfc_req_ready;
  output wire [NUM_PORTS*NUM_PRIOS-1:0] pfc_req_cev;
  output wire [NUM_PORTS*NUM_PRIOS*TIME_W-1:0] pfc_req_time;

  // pg status
  output wire [NUM_PGS-1:0] pg_xoff;
  output wire [NUM_PGS-1:0] pg_owed;

  // pg state
  reg [NUM_PGS-1:0] pfctx_xoff_p2;
  reg [NUM_PGS-1:0] pfctx_send_xoff_p2;
  reg [NUM_PGS-1:0] pfctx_owed_p2;

  // request registers
  reg [NUM_PORTS-1:0] pfctx_valid_p3;
  reg [NUM_PGS-1:0] pfctx_cev_p3;
  reg [NUM_PGS-1:0] pfctx_cev_xoff_p3;
  reg [TIME_W-1:0] pfctx_pause_p3;

  // commit bus decode
  reg [NUM_PGS-1:0] pfctx_event_p1;
  reg [NUM_PGS-1:0] pfctx_commit_p1;
  reg [NUM_PGS-1:0] pfctx_lane_pg_p1;
  integer lane;

  always @(*) begin
    pfctx_event_p1 = {NUM_PGS{1'b0}};
    pfctx_commit_p1 = {NUM_PGS{1'b0}};
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      pfctx_lane_pg_p1 = PG_ONE << adm_cm_pg[lane*PG_W+:PG_W];
      if (adm_cm_valid[lane]) begin
        if (adm_cm_xoff[lane]) begin
          pfctx_event_p1 = pfctx_event_p1 | pfctx_lane_pg_p1;
        end
        if (adm_cm_bucket[lane*BUCKET_W+:BUCKET_W] != BUCKET_MIN) begin
          pfctx_commit_p1 = pfctx_commit_p1 | pfctx_lane_pg_p1;
        end
      end
    end
  end

  // level compares
  wire [NUM_PGS-1:0] pfctx_above_xoff_p1;
  wire [NUM_PGS-1:0] pfctx_below_xon_p1;
  wire [NUM_PGS-1:0] pfctx_drained_p1;
  genvar pg;

  generate
    for (pg = 0; pg < NUM_PGS; pg = pg + 1) begin : g_pg
      wire [CNT_W-1:0] level;

      assign level = cnt_pg_level[pg*CNT_W+:CNT_W];
      assign pfctx_above_xoff_p1[pg] = level >= cfg_xoff_thr[pg*CNT_W+:CNT_W];
      assign pfctx_below_xon_p1[pg] = level <= cfg_xon_thr[pg*CNT_W+:CNT_W];
      assign pfctx_drained_p1[pg] = (cnt_pg_hdrm[pg*CNT_W+:CNT_W] == {CNT_W{1'b0}}) &&
          (cnt_pg_ghdrm[pg*CNT_W+:CNT_W] == {CNT_W{1'b0}});
    end
  endgenerate

  // port signals spread over their pgs
  wire [NUM_PORTS-1:0] pfctx_take_p2;
  wire [NUM_PGS-1:0] pfctx_take_pg_p2;
  wire [NUM_PGS-1:0] pfctx_port_en_pg_p2;
  genvar port;
  genvar step;

  assign pfctx_take_p2 = pfctx_valid_p3 & pfc_req_ready;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_spread
      assign pfctx_take_pg_p2[port*NUM_PRIOS+:NUM_PRIOS] = {NUM_PRIOS{pfctx_take_p2[port]}};
      assign pfctx_port_en_pg_p2[port*NUM_PRIOS+:NUM_PRIOS] = {NUM_PRIOS{cfg_port_en[port]}};
    end
  endgenerate

  // flags less the frame taken in this clock
  wire [NUM_PGS-1:0] pfctx_sent_xoff_p2;
  wire [NUM_PGS-1:0] pfctx_sent_xon_p2;
  wire [NUM_PGS-1:0] pfctx_send_xoff_left_p2;
  wire [NUM_PGS-1:0] pfctx_owed_left_p2;

  assign pfctx_sent_xoff_p2 = pfctx_take_pg_p2 & pfctx_cev_xoff_p3;
  assign pfctx_sent_xon_p2 = pfctx_take_pg_p2 & pfctx_cev_p3 & ~pfctx_cev_xoff_p3;
  assign pfctx_send_xoff_left_p2 = pfctx_send_xoff_p2 & ~pfctx_sent_xoff_p2;
  assign pfctx_owed_left_p2 = pfctx_owed_p2 & ~pfctx_sent_xon_p2;

  // hysteresis
  wire [NUM_PGS-1:0] pfctx_xoff_p1;
  wire [NUM_PGS-1:0] pfctx_send_xoff_p1;
  wire [NUM_PGS-1:0] pfctx_owed_p1;

  assign pfctx_xoff_p1 = cfg_lossless & (pfctx_event_p1 | pfctx_above_xoff_p1 |
      (pfctx_xoff_p2 & ~(pfctx_below_xon_p1 & pfctx_drained_p1)));
  assign pfctx_send_xoff_p1 = pfctx_xoff_p1 &
      (~pfctx_xoff_p2 | ~pfctx_port_en_pg_p2 | pfctx_send_xoff_left_p2);
  assign pfctx_owed_p1 = cfg_lossless & ~pfctx_xoff_p1 & (pfctx_xoff_p2 | pfctx_owed_left_p2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pfctx_xoff_p2 <= {NUM_PGS{1'b0}};
      pfctx_send_xoff_p2 <= {NUM_PGS{1'b0}};
      pfctx_owed_p2 <= {NUM_PGS{1'b0}};
    end else begin
      pfctx_xoff_p2 <= pfctx_xoff_p1;
      pfctx_send_xoff_p2 <= pfctx_send_xoff_p1;
      pfctx_owed_p2 <= pfctx_owed_p1;
    end
  end

  // offers, read with the flags of the next clock
  wire [NUM_PGS-1:0] pfctx_offer_xoff_p2;
  wire [NUM_PGS-1:0] pfctx_offer_xon_p2;
  wire [NUM_PGS-1:0] pfctx_urgent_p2;

  assign pfctx_offer_xoff_p2 = cfg_lossless & pfctx_xoff_p2;
  assign pfctx_urgent_p2 = pfctx_send_xoff_p1 & pfctx_offer_xoff_p2;

  // a commit to the level in this clock would raise it under a pending xon
  assign pfctx_offer_xon_p2 = cfg_lossless & ~pfctx_xoff_p2 & pfctx_owed_p1 &
      pfctx_below_xon_p1 & ~pfctx_commit_p1;

  // per port gap, refresh and request
  wire [NUM_PORTS-1:0] pfctx_valid_p2;
  wire [NUM_PGS-1:0] pfctx_valid_pg_p2;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      reg [CNT_W-1:0] gap_p2;
      reg [REFRESH_W-1:0] refresh_p2;
      reg [YIELD_W-1:0] yield_p2;
      wire [NUM_PRIOS-1:0] carried_xoff;
      wire refresh_load;
      reg [CNT_W-1:0] gap_next;
      wire [REFRESH_W:0] refresh_diff;
      wire [REFRESH_W-1:0] refresh_now;
      wire [BOUND_STEPS-1:0] refresh_at_most;
      wire [YIELD_STEPS-1:0] refresh_within;
      wire gap_clear;
      wire refresh_clear;
      wire urgent;
      wire due;

      assign carried_xoff = pfctx_cev_xoff_p3[port*NUM_PRIOS+:NUM_PRIOS];
      assign refresh_load = pfctx_take_p2[port] && (carried_xoff != {NUM_PRIOS{1'b0}});

      always @(*) begin
        if (pfctx_take_p2[port]) begin
          gap_next = cfg_min_gap;
        end else if (gap_p2 != {CNT_W{1'b0}}) begin
          gap_next = gap_p2 - 1'b1;
        end else begin
          gap_next = {CNT_W{1'b0}};
        end
      end

      // the refresh count is refresh_p2 less yield_p2, stopping at zero; the
      // yield of this clock is only registered and selects one compare, so the
      // late tick has a small load
      assign refresh_diff = {1'b0, refresh_p2} - {{(REFRESH_W + 1 - YIELD_W) {1'b0}}, yield_p2};
      assign refresh_now =
          refresh_diff[REFRESH_W] ? {REFRESH_W{1'b0}} : refresh_diff[REFRESH_W-1:0];

      for (step = 0; step < BOUND_STEPS; step = step + 1) begin : g_bound
        assign refresh_at_most[step] = refresh_p2 <= step;
      end

      for (step = 0; step < YIELD_STEPS; step = step + 1) begin : g_step
        assign refresh_within[step] = refresh_at_most[yield_p2+step];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gap_p2 <= {CNT_W{1'b0}};
          refresh_p2 <= {REFRESH_W{1'b0}};
          yield_p2 <= {YIELD_W{1'b0}};
        end else begin
          gap_p2 <= gap_next;
          if (refresh_load) begin
            refresh_p2 <= cfg_pause_time[TIME_W-1:1];
            yield_p2 <= {YIELD_W{1'b0}};
          end else begin
            refresh_p2 <= refresh_now;
            yield_p2 <= tick_yield;
          end
        end
      end

      // the request reads the counters after this clock's load or count
      assign gap_clear = pfctx_take_p2[port] ? (cfg_min_gap == {CNT_W{1'b0}}) :
          (gap_p2 <= {{(CNT_W - 1) {1'b0}}, 1'b1});
      assign refresh_clear = refresh_load ? (cfg_pause_time[TIME_W-1:1] == {REFRESH_W{1'b0}}) :
          refresh_within[tick_yield];

      assign urgent = |pfctx_urgent_p2[port*NUM_PRIOS+:NUM_PRIOS];
      assign due = gap_clear &&
          ((|pfctx_offer_xon_p2[port*NUM_PRIOS+:NUM_PRIOS]) ||
          ((|pfctx_offer_xoff_p2[port*NUM_PRIOS+:NUM_PRIOS]) && refresh_clear));
      assign pfctx_valid_p2[port] = ready && cfg_port_en[port] && (urgent || due);
      assign pfctx_valid_pg_p2[port*NUM_PRIOS+:NUM_PRIOS] = {NUM_PRIOS{pfctx_valid_p2[port]}};
    end
  endgenerate

  // request registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pfctx_valid_p3 <= {NUM_PORTS{1'b0}};
      pfctx_cev_p3 <= {NUM_PGS{1'b0}};
      pfctx_cev_xoff_p3 <= {NUM_PGS{1'b0}};
      pfctx_pause_p3 <= {TIME_W{1'b0}};
    end else begin
      pfctx_valid_p3 <= pfctx_valid_p2;
      pfctx_cev_p3 <= pfctx_valid_pg_p2 & (pfctx_offer_xoff_p2 | pfctx_offer_xon_p2);
      pfctx_cev_xoff_p3 <= pfctx_valid_pg_p2 & pfctx_offer_xoff_p2;
      pfctx_pause_p3 <= cfg_pause_time;
    end
  end

  // outputs
  generate
    for (pg = 0; pg < NUM_PGS; pg = pg + 1) begin : g_time
      assign pfc_req_time[pg*TIME_W+:TIME_W] = {TIME_W{pfctx_cev_xoff_p3[pg]}} & pfctx_pause_p3;
    end
  endgenerate

  assign pfc_req_valid = pfctx_valid_p3;
  assign pfc_req_cev = pfctx_cev_p3;
  assign pg_xoff = pfctx_xoff_p2;
  assign pg_owed = pfctx_owed_p2;

endmodule
