module slb_xoff_request_checker (
  clk,
  rst_n,
  ready,
  adm_req_valid,
  adm_req_in_port,
  adm_req_prio,
  adm_req_cells,
  adm_rsp_valid,
  adm_rsp_admit,
  adm_rsp_bucket,
  pfc_req_valid,
  pfc_req_cev,
  pfc_req_time,
  paddr,
  psel,
  penable,
  pwrite,
  pready,
  prdata,
  pslverr,
  port_enabled,
  pause_time,
  lossless,
  xoff_thr,
  xon_thr,
  pg_shared_prev,
  pg_hdrm_prev,
  pg_ghdrm_prev
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic ready;
  input logic [NUM_LANES-1:0] adm_req_valid;
  input logic [NUM_LANES*PORT_W-1:0] adm_req_in_port;
  input logic [NUM_LANES*PRIO_W-1:0] adm_req_prio;
  input logic [NUM_LANES*LEN_W-1:0] adm_req_cells;
  input logic [NUM_LANES-1:0] adm_rsp_valid;
  input logic [NUM_LANES-1:0] adm_rsp_admit;
  input logic [NUM_LANES*BUCKET_W-1:0] adm_rsp_bucket;
  input logic [NUM_PORTS-1:0] pfc_req_valid;
  input logic [NUM_PGS-1:0] pfc_req_cev;
  input logic [NUM_PGS*TIME_W-1:0] pfc_req_time;
  input logic [APB_ADDR_W-1:0] paddr;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic pready;
  input logic [APB_DATA_W-1:0] prdata;
  input logic pslverr;
  input logic [NUM_PORTS-1:0] port_enabled;
  input logic [TIME_W-1:0] pause_time;
  input logic [NUM_PGS-1:0] lossless;
  input logic [NUM_PGS*CNT_W-1:0] xoff_thr;
  input logic [NUM_PGS*CNT_W-1:0] xon_thr;
  input logic [NUM_PGS*CNT_W-1:0] pg_shared_prev;
  input logic [NUM_PGS*CNT_W-1:0] pg_hdrm_prev;
  input logic [NUM_PGS*CNT_W-1:0] pg_ghdrm_prev;

  localparam int LEVEL_W = CNT_W + 2;
  localparam logic [APB_ADDR_W-1:0] ADDR_PFC_STATE = 16'h0080;

  // lane, lossless flag and threshold at the clock each request was presented
  logic [NUM_LANES-1:0] valid_now;
  logic [NUM_LANES-1:0] valid_h[1:ADM_LATENCY];
  logic [NUM_LANES*PG_W-1:0] pg_now;
  logic [NUM_LANES*PG_W-1:0] pg_h[1:ADM_LATENCY];
  logic [NUM_LANES*LEN_W-1:0] cells_now;
  logic [NUM_LANES*LEN_W-1:0] cells_h[1:ADM_LATENCY];
  logic [NUM_LANES-1:0] lossless_now;
  logic [NUM_LANES-1:0] lossless_h[1:ADM_LATENCY];
  logic [NUM_LANES*CNT_W-1:0] xoff_thr_now;
  logic [NUM_LANES*CNT_W-1:0] xoff_thr_h[1:ADM_LATENCY];

  always_comb begin
    valid_now = ready ? adm_req_valid : '0;
    cells_now = adm_req_cells;
    for (int k = 0; k < NUM_LANES; k++) begin
      int pg;
      pg = int'(adm_req_in_port[k*PORT_W+:PORT_W]) * NUM_PRIOS + int'(adm_req_prio[k*PRIO_W+:PRIO_W]);
      pg_now[k*PG_W+:PG_W] = PG_W'(pg);
      lossless_now[k] = pg < NUM_PGS ? lossless[pg] : 1'b0;
      xoff_thr_now[k*CNT_W+:CNT_W] = pg < NUM_PGS ? xoff_thr[pg*CNT_W+:CNT_W] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 1; d <= ADM_LATENCY; d++) begin
        valid_h[d] <= '0;
        pg_h[d] <= '0;
        cells_h[d] <= '0;
        lossless_h[d] <= '0;
        xoff_thr_h[d] <= '0;
      end
    end else begin
      valid_h[1] <= valid_now;
      pg_h[1] <= pg_now;
      cells_h[1] <= cells_now;
      lossless_h[1] <= lossless_now;
      xoff_thr_h[1] <= xoff_thr_now;
      for (int d = 2; d <= ADM_LATENCY; d++) begin
        valid_h[d] <= valid_h[d-1];
        pg_h[d] <= pg_h[d-1];
        cells_h[d] <= cells_h[d-1];
        lossless_h[d] <= lossless_h[d-1];
        xoff_thr_h[d] <= xoff_thr_h[d-1];
      end
    end
  end

  // settings of the clock before
  logic [NUM_PORTS-1:0] port_enabled_q;
  logic [TIME_W-1:0] pause_time_q;
  logic [NUM_PGS-1:0] lossless_q;
  logic [NUM_PGS*CNT_W-1:0] xoff_thr_q;
  logic [NUM_PGS*CNT_W-1:0] xon_thr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_enabled_q <= '0;
      pause_time_q <= '0;
      lossless_q <= '0;
      xoff_thr_q <= '0;
      xon_thr_q <= '0;
    end else begin
      port_enabled_q <= port_enabled;
      pause_time_q <= pause_time;
      lossless_q <= lossless;
      xoff_thr_q <= xoff_thr;
      xon_thr_q <= xon_thr;
    end
  end

  // Events of the clock before are known only now, from the responses, so the
  // state registers lag one clock and the state of this clock is formed here.
  logic [NUM_PGS-1:0] event_seen;
  logic [NUM_PGS-1:0] xoff_now;
  logic [NUM_PGS-1:0] xoff_q;
  logic [NUM_PGS-1:0] xoff_q2;

  always_comb begin
    event_seen = '0;
    for (int k = 0; k < NUM_LANES; k++) begin
      int pg;
      logic [LEVEL_W-1:0] level_view;
      logic [LEVEL_W-1:0] n;
      logic [BUCKET_W-1:0] bucket;
      pg = int'(pg_h[ADM_LATENCY][k*PG_W+:PG_W]);
      n = LEVEL_W'(cells_h[ADM_LATENCY][k*LEN_W+:LEN_W]);
      bucket = adm_rsp_bucket[k*BUCKET_W+:BUCKET_W];
      level_view = '0;
      if (pg < NUM_PGS)
        level_view = LEVEL_W'(pg_shared_prev[pg*CNT_W+:CNT_W]) +
                     LEVEL_W'(pg_hdrm_prev[pg*CNT_W+:CNT_W]) +
                     LEVEL_W'(pg_ghdrm_prev[pg*CNT_W+:CNT_W]);
      for (int j = 0; j < k; j++)
        if (valid_h[ADM_LATENCY][j] && adm_rsp_valid[j] && adm_rsp_admit[j] &&
            adm_rsp_bucket[j*BUCKET_W+:BUCKET_W] != BUCKET_MIN &&
            pg_h[ADM_LATENCY][j*PG_W+:PG_W] == PG_W'(pg))
          level_view += LEVEL_W'(cells_h[ADM_LATENCY][j*LEN_W+:LEN_W]);
      if (valid_h[ADM_LATENCY][k] && adm_rsp_valid[k] && adm_rsp_admit[k] &&
          lossless_h[ADM_LATENCY][k] && pg < NUM_PGS &&
          (bucket == BUCKET_HDRM || bucket == BUCKET_GHDRM ||
           (bucket == BUCKET_SHARED &&
            level_view + n >= LEVEL_W'(xoff_thr_h[ADM_LATENCY][k*CNT_W+:CNT_W]))))
        event_seen[pg] = 1'b1;
    end

    for (int pg = 0; pg < NUM_PGS; pg++) begin
      logic [LEVEL_W-1:0] level;
      logic hdrm_empty;
      level = LEVEL_W'(pg_shared_prev[pg*CNT_W+:CNT_W]) + LEVEL_W'(pg_hdrm_prev[pg*CNT_W+:CNT_W]) +
              LEVEL_W'(pg_ghdrm_prev[pg*CNT_W+:CNT_W]);
      hdrm_empty = pg_hdrm_prev[pg*CNT_W+:CNT_W] == '0 && pg_ghdrm_prev[pg*CNT_W+:CNT_W] == '0;
      if (!lossless_q[pg]) xoff_now[pg] = 1'b0;
      else if (event_seen[pg] || level >= LEVEL_W'(xoff_thr_q[pg*CNT_W+:CNT_W])) xoff_now[pg] = 1'b1;
      else if (xoff_q[pg] && level <= LEVEL_W'(xon_thr_q[pg*CNT_W+:CNT_W]) && hdrm_empty)
        xoff_now[pg] = 1'b0;
      else xoff_now[pg] = xoff_q[pg];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xoff_q <= '0;
      xoff_q2 <= '0;
    end else begin
      xoff_q <= xoff_now;
      xoff_q2 <= xoff_q;
    end
  end

  // a pg that went XOFF in the clock before and stays XOFF is in this clock's request
  logic [NUM_PGS-1:0] pg_ok;

  always_comb begin
    for (int pg = 0; pg < NUM_PGS; pg++) begin
      int port;
      port = pg / NUM_PRIOS;
      pg_ok[pg] = !(xoff_q[pg] && !xoff_q2[pg] && xoff_now[pg] && lossless_q[pg] && port_enabled_q[port]) ||
                  (pfc_req_valid[port] && pfc_req_cev[pg] &&
                   pfc_req_time[pg*TIME_W+:TIME_W] == pause_time_q);
    end
  end

  a_xoff_request: assert property (@(posedge clk)
    !rst_n || pg_ok == '1)
    else $error("pg newly xoff not requested in the next clock, pgs 0b%b", ~$sampled(pg_ok));

`ifndef FORMAL
  // The PFC_STATE registers read the same states. The formal task leaves the
  // read data out, because it brings in the whole register file.
  logic [APB_ADDR_W-1:0] address;
  logic state_hit;
  logic [NUM_PRIOS-1:0] state_value;
  logic read_hit_q;
  logic [NUM_PRIOS-1:0] expected_q;

  always_comb begin
    address = {paddr[APB_ADDR_W-1:2], 2'b00} - ADDR_PFC_STATE;
    state_hit = {paddr[APB_ADDR_W-1:2], 2'b00} >= ADDR_PFC_STATE && int'(address) < NUM_PORTS * 4;
    state_value = state_hit ? xoff_now[int'(address) / 4*NUM_PRIOS+:NUM_PRIOS] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_hit_q <= 1'b0;
      expected_q <= '0;
    end else begin
      read_hit_q <= psel && penable && !pwrite && !pready && state_hit;
      expected_q <= state_value;
    end
  end

  a_pfc_state_read: assert property (@(posedge clk)
    !rst_n || !(read_hit_q && pready) || (prdata[NUM_PRIOS-1:0] == expected_q && !pslverr))
    else $error("PFC_STATE read 0x%0h, xoff states by the hysteresis rules 0x%0h",
                $sampled(prdata[NUM_PRIOS-1:0]), $sampled(expected_q));

  for (genvar pg = 0; pg < NUM_PGS; pg++) begin : g_pg
    a_xoff_request_sva: assert property (@(posedge clk) disable iff (!rst_n)
      $rose(xoff_now[pg]) && lossless[pg] && port_enabled[pg/NUM_PRIOS] |=>
      !xoff_now[pg] || (pfc_req_valid[pg/NUM_PRIOS] && pfc_req_cev[pg] &&
      pfc_req_time[pg*TIME_W+:TIME_W] == $past(pause_time)))
      else $error("pg %0d newly xoff not requested in the next clock", pg);
  end
`endif
endmodule
