module slb_adm_view_checker (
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
  adm_rsp_reason,
  port_enabled,
  min_limit,
  pg_min_prev,
  total_prev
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
  input logic [NUM_LANES*REASON_W-1:0] adm_rsp_reason;
  input logic [NUM_PORTS-1:0] port_enabled;
  input logic [NUM_PGS*CNT_W-1:0] min_limit;
  input logic [NUM_PGS*CNT_W-1:0] pg_min_prev;
  input logic [CNT_W-1:0] total_prev;

  localparam int VIEW_W = CNT_W + 2;

  // lane, limit and port state at the clock each request was presented
  logic [NUM_LANES-1:0] valid_now;
  logic [NUM_LANES-1:0] valid_h[1:ADM_LATENCY];
  logic [NUM_LANES*PG_W-1:0] pg_now;
  logic [NUM_LANES*PG_W-1:0] pg_h[1:ADM_LATENCY];
  logic [NUM_LANES*LEN_W-1:0] cells_now;
  logic [NUM_LANES*LEN_W-1:0] cells_h[1:ADM_LATENCY];
  logic [NUM_LANES*CNT_W-1:0] limit_now;
  logic [NUM_LANES*CNT_W-1:0] limit_h[1:ADM_LATENCY];
  logic [NUM_LANES-1:0] port_on_now;
  logic [NUM_LANES-1:0] port_on_h[1:ADM_LATENCY];

  always_comb begin
    valid_now = ready ? adm_req_valid : '0;
    cells_now = adm_req_cells;
    for (int k = 0; k < NUM_LANES; k++) begin
      int pg;
      int port;
      port = int'(adm_req_in_port[k*PORT_W+:PORT_W]);
      pg = port * NUM_PRIOS + int'(adm_req_prio[k*PRIO_W+:PRIO_W]);
      pg_now[k*PG_W+:PG_W] = PG_W'(pg);
      limit_now[k*CNT_W+:CNT_W] = pg < NUM_PGS ? min_limit[pg*CNT_W+:CNT_W] : '0;
      port_on_now[k] = port < NUM_PORTS ? port_enabled[port] : 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 1; d <= ADM_LATENCY; d++) begin
        valid_h[d] <= '0;
        pg_h[d] <= '0;
        cells_h[d] <= '0;
        limit_h[d] <= '0;
        port_on_h[d] <= '0;
      end
    end else begin
      valid_h[1] <= valid_now;
      pg_h[1] <= pg_now;
      cells_h[1] <= cells_now;
      limit_h[1] <= limit_now;
      port_on_h[1] <= port_on_now;
      for (int d = 2; d <= ADM_LATENCY; d++) begin
        valid_h[d] <= valid_h[d-1];
        pg_h[d] <= pg_h[d-1];
        cells_h[d] <= cells_h[d-1];
        limit_h[d] <= limit_h[d-1];
        port_on_h[d] <= port_on_h[d-1];
      end
    end
  end

  // Each lane's view is the committed state of the clock before, which holds
  // every request of earlier clocks, plus the earlier admission lanes of its
  // own clock. Releases of its own clock are not in it.
  logic [NUM_LANES-1:0] lane_ok;

  always_comb begin
    logic [VIEW_W-1:0] min_view;
    logic [VIEW_W-1:0] total_view;
    logic [VIEW_W-1:0] total_add;
    total_add = '0;
    for (int k = 0; k < NUM_LANES; k++) begin
      int pg;
      logic [VIEW_W-1:0] n;
      logic admit;
      logic [BUCKET_W-1:0] bucket;
      logic [REASON_W-1:0] reason;
      pg = int'(pg_h[ADM_LATENCY][k*PG_W+:PG_W]);
      n = VIEW_W'(cells_h[ADM_LATENCY][k*LEN_W+:LEN_W]);
      admit = adm_rsp_admit[k];
      bucket = adm_rsp_bucket[k*BUCKET_W+:BUCKET_W];
      reason = adm_rsp_reason[k*REASON_W+:REASON_W];
      min_view = pg < NUM_PGS ? VIEW_W'(pg_min_prev[pg*CNT_W+:CNT_W]) : '0;
      for (int j = 0; j < k; j++)
        if (valid_h[ADM_LATENCY][j] && adm_rsp_valid[j] && adm_rsp_admit[j] &&
            adm_rsp_bucket[j*BUCKET_W+:BUCKET_W] == BUCKET_MIN &&
            pg_h[ADM_LATENCY][j*PG_W+:PG_W] == PG_W'(pg))
          min_view += VIEW_W'(cells_h[ADM_LATENCY][j*LEN_W+:LEN_W]);
      total_view = VIEW_W'(total_prev) + total_add;

      if (n == 0 || n > MAX_CELLS) lane_ok[k] = !admit && reason == REASON_BAD_LEN;
      else if (!port_on_h[ADM_LATENCY][k]) lane_ok[k] = !admit && reason == REASON_PORT_OFF;
      else if (total_view + n > VIEW_W'(BUFFER_CELLS))
        lane_ok[k] = !admit && reason == REASON_BUF_FULL;
      else if (min_view + n <= VIEW_W'(limit_h[ADM_LATENCY][k*CNT_W+:CNT_W]))
        lane_ok[k] = admit && bucket == BUCKET_MIN && reason == REASON_NONE;
      else
        lane_ok[k] = admit ? bucket != BUCKET_MIN && reason == REASON_NONE :
                             reason == REASON_LOSSY || reason == REASON_LOSSLESS;

      if (!valid_h[ADM_LATENCY][k] || !adm_rsp_valid[k]) lane_ok[k] = 1'b1;
      else if (admit) total_add += n;
    end
  end

  a_adm_view: assert property (@(posedge clk)
    !rst_n || lane_ok == '1)
    else $error("admission outcome against its view, lanes 0b%b", ~$sampled(lane_ok));

`ifndef FORMAL
  for (genvar k = 0; k < NUM_LANES; k++) begin : g_lane
    a_adm_view_sva: assert property (@(posedge clk) disable iff (!rst_n)
      adm_req_valid[k] && ready ##ADM_LATENCY adm_rsp_valid[k] |-> lane_ok[k])
      else $error("admission lane %0d decided against its view", k);
  end
`endif
endmodule
