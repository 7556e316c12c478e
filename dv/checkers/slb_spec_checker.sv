module slb_spec_checker (
  clk,
  rst_n,
  adm_req_valid,
  adm_req_in_port,
  adm_req_prio,
  adm_req_eg_port,
  adm_req_tc,
  adm_req_cells,
  adm_rsp_valid,
  adm_rsp_admit,
  adm_rsp_bucket,
  adm_rsp_reason,
  rel_req_valid,
  rel_req_in_port,
  rel_req_prio,
  rel_req_eg_port,
  rel_req_tc,
  rel_req_cells,
  rel_rsp_valid,
  pfc_req_valid,
  pfc_req_cev,
  pfc_req_time,
  paddr,
  psel,
  penable,
  pwrite,
  pwdata,
  pstrb,
  pready,
  prdata,
  pslverr,
  ready
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  parameter CHECKS = 5'b11111;
  `include "slb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [NUM_LANES-1:0] adm_req_valid;
  input logic [NUM_LANES*PORT_W-1:0] adm_req_in_port;
  input logic [NUM_LANES*PRIO_W-1:0] adm_req_prio;
  input logic [NUM_LANES*PORT_W-1:0] adm_req_eg_port;
  input logic [NUM_LANES*PRIO_W-1:0] adm_req_tc;
  input logic [NUM_LANES*LEN_W-1:0] adm_req_cells;
  input logic [NUM_LANES-1:0] adm_rsp_valid;
  input logic [NUM_LANES-1:0] adm_rsp_admit;
  input logic [NUM_LANES*BUCKET_W-1:0] adm_rsp_bucket;
  input logic [NUM_LANES*REASON_W-1:0] adm_rsp_reason;
  input logic [NUM_LANES-1:0] rel_req_valid;
  input logic [NUM_LANES*PORT_W-1:0] rel_req_in_port;
  input logic [NUM_LANES*PRIO_W-1:0] rel_req_prio;
  input logic [NUM_LANES*PORT_W-1:0] rel_req_eg_port;
  input logic [NUM_LANES*PRIO_W-1:0] rel_req_tc;
  input logic [NUM_LANES*LEN_W-1:0] rel_req_cells;
  input logic [NUM_LANES-1:0] rel_rsp_valid;
  input logic [NUM_PORTS-1:0] pfc_req_valid;
  input logic [NUM_PGS-1:0] pfc_req_cev;
  input logic [NUM_PGS*TIME_W-1:0] pfc_req_time;
  input logic [APB_ADDR_W-1:0] paddr;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [APB_DATA_W-1:0] pwdata;
  input logic [APB_STRB_W-1:0] pstrb;
  input logic pready;
  input logic [APB_DATA_W-1:0] prdata;
  input logic pslverr;
  input logic ready;

  // CHECKS selects the properties: bit 0 response slots, bit 1 counter reads,
  // bit 2 admission view, bit 3 XON level, bit 4 XOFF request
  localparam int CHECK_LATENCY = 0;
  localparam int CHECK_COUNTERS = 1;
  localparam int CHECK_VIEW = 2;
  localparam int CHECK_XON = 3;
  localparam int CHECK_XOFF = 4;

  // active settings from the register writes
  logic [NUM_PORTS-1:0] port_enabled;
  logic [TIME_W-1:0] pause_time;
  logic [NUM_PGS*CNT_W-1:0] min_limit;
  logic [NUM_PGS*CNT_W-1:0] xoff_thr;
  logic [NUM_PGS*CNT_W-1:0] xon_thr;
  logic [NUM_PGS*POOL_W-1:0] active_pool;
  logic [NUM_PGS-1:0] lossless;

  slb_cfg_track #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_cfg (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .pslverr(pslverr),
    .port_enabled(port_enabled),
    .pause_time(pause_time),
    .min_limit(min_limit),
    .xoff_thr(xoff_thr),
    .xon_thr(xon_thr),
    .active_pool(active_pool),
    .lossless(lossless)
  );

  // committed state from the admitted and released cells
  logic [NUM_PGS*CNT_W-1:0] pg_min_prev;
  logic [NUM_PGS*CNT_W-1:0] pg_shared_prev;
  logic [NUM_PGS*CNT_W-1:0] pg_hdrm_prev;
  logic [NUM_PGS*CNT_W-1:0] pg_ghdrm_prev;
  logic [CNT_W-1:0] total_prev;
  logic [NUM_PGS*CNT_W-1:0] pg_min;
  logic [NUM_PGS*CNT_W-1:0] pg_shared;
  logic [NUM_PGS*CNT_W-1:0] pg_hdrm;
  logic [NUM_PGS*CNT_W-1:0] pg_ghdrm;
  logic [NUM_PGS*POOL_W-1:0] pg_pool;
  logic [NUM_QUEUES*CNT_W-1:0] q_depth;
  logic [NUM_POOLS*CNT_W-1:0] pool_used;
  logic [CNT_W-1:0] ghdrm_used;
  logic [CNT_W-1:0] total;

  slb_commit_track #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_commit (
    .clk(clk),
    .rst_n(rst_n),
    .ready(ready),
    .adm_req_valid(adm_req_valid),
    .adm_req_in_port(adm_req_in_port),
    .adm_req_prio(adm_req_prio),
    .adm_req_eg_port(adm_req_eg_port),
    .adm_req_tc(adm_req_tc),
    .adm_req_cells(adm_req_cells),
    .adm_rsp_valid(adm_rsp_valid),
    .adm_rsp_admit(adm_rsp_admit),
    .adm_rsp_bucket(adm_rsp_bucket),
    .rel_req_valid(rel_req_valid),
    .rel_req_in_port(rel_req_in_port),
    .rel_req_prio(rel_req_prio),
    .rel_req_eg_port(rel_req_eg_port),
    .rel_req_tc(rel_req_tc),
    .rel_req_cells(rel_req_cells),
    .active_pool(active_pool),
    .pg_min_prev(pg_min_prev),
    .pg_shared_prev(pg_shared_prev),
    .pg_hdrm_prev(pg_hdrm_prev),
    .pg_ghdrm_prev(pg_ghdrm_prev),
    .total_prev(total_prev),
    .pg_min(pg_min),
    .pg_shared(pg_shared),
    .pg_hdrm(pg_hdrm),
    .pg_ghdrm(pg_ghdrm),
    .pg_pool(pg_pool),
    .q_depth(q_depth),
    .pool_used(pool_used),
    .ghdrm_used(ghdrm_used),
    .total(total)
  );

  if (CHECKS[CHECK_LATENCY]) begin : g_latency
    slb_latency_checker #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS)
    ) u_latency (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .adm_req_valid(adm_req_valid),
      .adm_rsp_valid(adm_rsp_valid),
      .rel_req_valid(rel_req_valid),
      .rel_rsp_valid(rel_rsp_valid)
    );
  end

  if (CHECKS[CHECK_COUNTERS]) begin : g_counters
    slb_counter_read_checker #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS)
    ) u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .pg_min(pg_min),
      .pg_shared(pg_shared),
      .pg_hdrm(pg_hdrm),
      .pg_ghdrm(pg_ghdrm),
      .pg_pool(pg_pool),
      .q_depth(q_depth),
      .pool_used(pool_used),
      .ghdrm_used(ghdrm_used),
      .total(total)
    );
  end

  if (CHECKS[CHECK_VIEW]) begin : g_view
    slb_adm_view_checker #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS)
    ) u_view (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .adm_req_valid(adm_req_valid),
      .adm_req_in_port(adm_req_in_port),
      .adm_req_prio(adm_req_prio),
      .adm_req_cells(adm_req_cells),
      .adm_rsp_valid(adm_rsp_valid),
      .adm_rsp_admit(adm_rsp_admit),
      .adm_rsp_bucket(adm_rsp_bucket),
      .adm_rsp_reason(adm_rsp_reason),
      .port_enabled(port_enabled),
      .min_limit(min_limit),
      .pg_min_prev(pg_min_prev),
      .total_prev(total_prev)
    );
  end

  if (CHECKS[CHECK_XON]) begin : g_xon
    slb_xon_level_checker #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS)
    ) u_xon (
      .clk(clk),
      .rst_n(rst_n),
      .pfc_req_valid(pfc_req_valid),
      .pfc_req_cev(pfc_req_cev),
      .pfc_req_time(pfc_req_time),
      .xon_thr(xon_thr),
      .pg_shared(pg_shared),
      .pg_hdrm(pg_hdrm),
      .pg_ghdrm(pg_ghdrm)
    );
  end

  if (CHECKS[CHECK_XOFF]) begin : g_xoff
    slb_xoff_request_checker #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PRIOS(NUM_PRIOS)
    ) u_xoff (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .adm_req_valid(adm_req_valid),
      .adm_req_in_port(adm_req_in_port),
      .adm_req_prio(adm_req_prio),
      .adm_req_cells(adm_req_cells),
      .adm_rsp_valid(adm_rsp_valid),
      .adm_rsp_admit(adm_rsp_admit),
      .adm_rsp_bucket(adm_rsp_bucket),
      .pfc_req_valid(pfc_req_valid),
      .pfc_req_cev(pfc_req_cev),
      .pfc_req_time(pfc_req_time),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .port_enabled(port_enabled),
      .pause_time(pause_time),
      .lossless(lossless),
      .xoff_thr(xoff_thr),
      .xon_thr(xon_thr),
      .pg_shared_prev(pg_shared_prev),
      .pg_hdrm_prev(pg_hdrm_prev),
      .pg_ghdrm_prev(pg_ghdrm_prev)
    );
  end
endmodule
