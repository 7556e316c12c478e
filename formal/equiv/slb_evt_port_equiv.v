module slb_evt_port_equiv (
  clk,
  rst_n,
  ready,
  rx_tvalid,
  rx_tready,
  rx_tdata,
  rx_tkeep,
  rx_tlast,
  rx_tuser,
  tick_yield,
  tick_phase,
  paddr,
  psel,
  penable,
  pwrite,
  pwdata,
  pstrb,
  pprot,
  cnt_pg_min,
  cnt_pg_shared,
  cnt_pg_hdrm,
  cnt_pg_ghdrm,
  cnt_pg_pool,
  cnt_q_depth,
  cnt_pool_used,
  cnt_ghdrm_used,
  cnt_total,
  cnt_wm_pg_hdrm,
  cnt_wm_q_depth,
  cnt_wm_pool_used,
  cnt_wm_ghdrm_used,
  cnt_wm_total,
  pfctx_pg_xoff,
  pfctx_pg_owed,
  adm_evt_lossless_drop,
  rel_rsp_valid,
  rel_rsp_uflow,
  adm_req_valid,
  adm_req_in_port,
  adm_req_prio,
  adm_rsp_valid,
  adm_rsp_admit,
  adm_rsp_reason,
  rel_req_valid,
  rel_req_eg_port,
  rel_req_tc,
  rel_rsp_ce,
  pfc_req_valid,
  pfc_req_ready,
  egr_evt_crd_err,
  egr_evt_storm,
  egr_rsv_used,
  egr_borrow,
  egr_shr_used,
  egr_recover,
  pfcrx_paused,
  pfcrx_evt_valid,
  pfcrx_evt_reason,
  pfcrx_evt_pause,
  pready,
  prdata,
  pslverr,
  cfg_port_mode,
  cfg_port_en,
  cfg_min_limit,
  cfg_hdrm_limit,
  cfg_xoff_thr,
  cfg_xon_thr,
  cfg_alpha,
  cfg_pool,
  cfg_lossless,
  cfg_ecn_kmin,
  cfg_ecn_kmax,
  cfg_ecn_pmax,
  cfg_ecn_slope,
  cfg_pool_size,
  cfg_ghdrm_size,
  cfg_pause_time,
  cfg_min_gap,
  cfg_qpc_50g,
  cfg_qpc_100g,
  cfg_qpc_400g,
  cfg_rx_mode,
  cfg_crd_rsv_size,
  cfg_crd_shr_size,
  cfg_elig_rsv_thr,
  cfg_elig_shr_thr,
  cfg_wd_en,
  cfg_wd_drop,
  cfg_wd_tick,
  cfg_wd_limit,
  cfg_wd_restore,
  wm_clr_valid,
  wm_clr_kind,
  wm_clr_index,
  irq
);
  parameter NUM_PORTS = 2;
  parameter NUM_PRIOS = 2;
  `include "slb_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ready;
  input wire rx_tvalid;
  output wire rx_tready;
  input wire [RX_DATA_W-1:0] rx_tdata;
  input wire [RX_KEEP_W-1:0] rx_tkeep;
  input wire rx_tlast;
  input wire [RX_USER_W-1:0] rx_tuser;
  input wire [YIELD_W-1:0] tick_yield;
  input wire [FRAC_W-1:0] tick_phase;
  input wire [APB_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_DATA_W-1:0] pwdata;
  input wire [APB_STRB_W-1:0] pstrb;
  input wire [2:0] pprot;
  input wire [NUM_PGS*CNT_W-1:0] cnt_pg_min;
  input wire [NUM_PGS*CNT_W-1:0] cnt_pg_shared;
  input wire [NUM_PGS*CNT_W-1:0] cnt_pg_hdrm;
  input wire [NUM_PGS*CNT_W-1:0] cnt_pg_ghdrm;
  input wire [NUM_PGS*POOL_W-1:0] cnt_pg_pool;
  input wire [NUM_QUEUES*CNT_W-1:0] cnt_q_depth;
  input wire [NUM_POOLS*CNT_W-1:0] cnt_pool_used;
  input wire [CNT_W-1:0] cnt_ghdrm_used;
  input wire [CNT_W-1:0] cnt_total;
  input wire [NUM_PGS*CNT_W-1:0] cnt_wm_pg_hdrm;
  input wire [NUM_QUEUES*CNT_W-1:0] cnt_wm_q_depth;
  input wire [NUM_POOLS*CNT_W-1:0] cnt_wm_pool_used;
  input wire [CNT_W-1:0] cnt_wm_ghdrm_used;
  input wire [CNT_W-1:0] cnt_wm_total;
  input wire [NUM_PGS-1:0] pfctx_pg_xoff;
  input wire [NUM_PGS-1:0] pfctx_pg_owed;
  input wire [NUM_LANES-1:0] adm_evt_lossless_drop;
  input wire [NUM_LANES-1:0] rel_rsp_valid;
  input wire [NUM_LANES-1:0] rel_rsp_uflow;
  input wire [NUM_LANES-1:0] adm_req_valid;
  input wire [NUM_LANES*PORT_W-1:0] adm_req_in_port;
  input wire [NUM_LANES*PRIO_W-1:0] adm_req_prio;
  input wire [NUM_LANES-1:0] adm_rsp_valid;
  input wire [NUM_LANES-1:0] adm_rsp_admit;
  input wire [NUM_LANES*REASON_W-1:0] adm_rsp_reason;
  input wire [NUM_LANES-1:0] rel_req_valid;
  input wire [NUM_LANES*PORT_W-1:0] rel_req_eg_port;
  input wire [NUM_LANES*PRIO_W-1:0] rel_req_tc;
  input wire [NUM_LANES-1:0] rel_rsp_ce;
  input wire [NUM_PORTS-1:0] pfc_req_valid;
  input wire [NUM_PORTS-1:0] pfc_req_ready;
  input wire egr_evt_crd_err;
  input wire [NUM_QUEUES-1:0] egr_evt_storm;
  input wire [NUM_QUEUES*CRD_W-1:0] egr_rsv_used;
  input wire [NUM_QUEUES*CRD_W-1:0] egr_borrow;
  input wire [NUM_PORTS*CRD_W-1:0] egr_shr_used;
  input wire [NUM_QUEUES-1:0] egr_recover;

  output wire [NUM_QUEUES-1:0] pfcrx_paused;
  output wire pfcrx_evt_valid;
  output wire [RX_REASON_W-1:0] pfcrx_evt_reason;
  output wire pfcrx_evt_pause;
  output wire pready;
  output wire [APB_DATA_W-1:0] prdata;
  output wire pslverr;
  output wire [MODE_W-1:0] cfg_port_mode;
  output wire [NUM_PORTS-1:0] cfg_port_en;
  output wire [NUM_PGS*CNT_W-1:0] cfg_min_limit;
  output wire [NUM_PGS*CNT_W-1:0] cfg_hdrm_limit;
  output wire [NUM_PGS*CNT_W-1:0] cfg_xoff_thr;
  output wire [NUM_PGS*CNT_W-1:0] cfg_xon_thr;
  output wire [NUM_PGS*ALPHA_W-1:0] cfg_alpha;
  output wire [NUM_PGS*POOL_W-1:0] cfg_pool;
  output wire [NUM_PGS-1:0] cfg_lossless;
  output wire [NUM_QUEUES*CNT_W-1:0] cfg_ecn_kmin;
  output wire [NUM_QUEUES*CNT_W-1:0] cfg_ecn_kmax;
  output wire [NUM_QUEUES*ECN_PROB_W-1:0] cfg_ecn_pmax;
  output wire [NUM_QUEUES*CNT_W-1:0] cfg_ecn_slope;
  output wire [NUM_POOLS*CNT_W-1:0] cfg_pool_size;
  output wire [CNT_W-1:0] cfg_ghdrm_size;
  output wire [TIME_W-1:0] cfg_pause_time;
  output wire [CNT_W-1:0] cfg_min_gap;
  output wire [QPC_W-1:0] cfg_qpc_50g;
  output wire [QPC_W-1:0] cfg_qpc_100g;
  output wire [QPC_W-1:0] cfg_qpc_400g;
  output wire [NUM_PORTS*RX_MODE_W-1:0] cfg_rx_mode;
  output wire [CRD_W-1:0] cfg_crd_rsv_size;
  output wire [NUM_PORTS*CRD_W-1:0] cfg_crd_shr_size;
  output wire [CRD_W-1:0] cfg_elig_rsv_thr;
  output wire [CRD_W-1:0] cfg_elig_shr_thr;
  output wire cfg_wd_en;
  output wire cfg_wd_drop;
  output wire [WD_W-1:0] cfg_wd_tick;
  output wire [WD_W-1:0] cfg_wd_limit;
  output wire [WD_W-1:0] cfg_wd_restore;
  output wire wm_clr_valid;
  output wire [WM_KIND_W-1:0] wm_clr_kind;
  output wire [PG_W-1:0] wm_clr_index;
  output wire irq;

  // receive event port to the statistics
  wire [PORT_W-1:0] pfcrx_evt_port;

  slb_pfcrx #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_pfcrx (
    .clk(clk),
    .rst_n(rst_n),
    .ready(ready),
    .rx_tvalid(rx_tvalid),
    .rx_tready(rx_tready),
    .rx_tdata(rx_tdata),
    .rx_tkeep(rx_tkeep),
    .rx_tlast(rx_tlast),
    .rx_tuser(rx_tuser),
    .cfg_port_en(cfg_port_en),
    .cfg_rx_mode(cfg_rx_mode),
    .tick_yield(tick_yield),
    .tick_phase(tick_phase),
    .paused(pfcrx_paused),
    .evt_valid(pfcrx_evt_valid),
    .evt_port(pfcrx_evt_port),
    .evt_reason(pfcrx_evt_reason),
    .evt_pause(pfcrx_evt_pause)
  );

  slb_csr #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_csr (
    .clk(clk),
    .rst_n(rst_n),
    .ready(ready),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pprot(pprot),
    .pready(pready),
    .prdata(prdata),
    .pslverr(pslverr),
    .cfg_port_mode(cfg_port_mode),
    .cfg_port_en(cfg_port_en),
    .cfg_min_limit(cfg_min_limit),
    .cfg_hdrm_limit(cfg_hdrm_limit),
    .cfg_xoff_thr(cfg_xoff_thr),
    .cfg_xon_thr(cfg_xon_thr),
    .cfg_alpha(cfg_alpha),
    .cfg_pool(cfg_pool),
    .cfg_lossless(cfg_lossless),
    .cfg_ecn_kmin(cfg_ecn_kmin),
    .cfg_ecn_kmax(cfg_ecn_kmax),
    .cfg_ecn_pmax(cfg_ecn_pmax),
    .cfg_ecn_slope(cfg_ecn_slope),
    .cfg_pool_size(cfg_pool_size),
    .cfg_ghdrm_size(cfg_ghdrm_size),
    .cfg_pause_time(cfg_pause_time),
    .cfg_min_gap(cfg_min_gap),
    .cfg_qpc_50g(cfg_qpc_50g),
    .cfg_qpc_100g(cfg_qpc_100g),
    .cfg_qpc_400g(cfg_qpc_400g),
    .cfg_rx_mode(cfg_rx_mode),
    .cfg_crd_rsv_size(cfg_crd_rsv_size),
    .cfg_crd_shr_size(cfg_crd_shr_size),
    .cfg_elig_rsv_thr(cfg_elig_rsv_thr),
    .cfg_elig_shr_thr(cfg_elig_shr_thr),
    .cfg_wd_en(cfg_wd_en),
    .cfg_wd_drop(cfg_wd_drop),
    .cfg_wd_tick(cfg_wd_tick),
    .cfg_wd_limit(cfg_wd_limit),
    .cfg_wd_restore(cfg_wd_restore),
    .cnt_pg_min(cnt_pg_min),
    .cnt_pg_shared(cnt_pg_shared),
    .cnt_pg_hdrm(cnt_pg_hdrm),
    .cnt_pg_ghdrm(cnt_pg_ghdrm),
    .cnt_pg_pool(cnt_pg_pool),
    .cnt_q_depth(cnt_q_depth),
    .cnt_pool_used(cnt_pool_used),
    .cnt_ghdrm_used(cnt_ghdrm_used),
    .cnt_total(cnt_total),
    .cnt_wm_pg_hdrm(cnt_wm_pg_hdrm),
    .cnt_wm_q_depth(cnt_wm_q_depth),
    .cnt_wm_pool_used(cnt_wm_pool_used),
    .cnt_wm_ghdrm_used(cnt_wm_ghdrm_used),
    .cnt_wm_total(cnt_wm_total),
    .wm_clr_valid(wm_clr_valid),
    .wm_clr_kind(wm_clr_kind),
    .wm_clr_index(wm_clr_index),
    .pfctx_pg_xoff(pfctx_pg_xoff),
    .pfctx_pg_owed(pfctx_pg_owed),
    .adm_evt_lossless_drop(adm_evt_lossless_drop),
    .rel_rsp_valid(rel_rsp_valid),
    .rel_rsp_uflow(rel_rsp_uflow),
    .adm_req_valid(adm_req_valid),
    .adm_req_in_port(adm_req_in_port),
    .adm_req_prio(adm_req_prio),
    .adm_rsp_valid(adm_rsp_valid),
    .adm_rsp_admit(adm_rsp_admit),
    .adm_rsp_reason(adm_rsp_reason),
    .rel_req_valid(rel_req_valid),
    .rel_req_eg_port(rel_req_eg_port),
    .rel_req_tc(rel_req_tc),
    .rel_rsp_ce(rel_rsp_ce),
    .pfc_req_valid(pfc_req_valid),
    .pfc_req_ready(pfc_req_ready),
    .pfcrx_evt_valid(pfcrx_evt_valid),
    .pfcrx_evt_port(pfcrx_evt_port),
    .pfcrx_evt_reason(pfcrx_evt_reason),
    .pfcrx_evt_pause(pfcrx_evt_pause),
    .pfcrx_paused(pfcrx_paused),
    .egr_evt_crd_err(egr_evt_crd_err),
    .egr_evt_storm(egr_evt_storm),
    .egr_rsv_used(egr_rsv_used),
    .egr_borrow(egr_borrow),
    .egr_shr_used(egr_shr_used),
    .egr_recover(egr_recover),
    .irq(irq)
  );
endmodule
