module slb_top (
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
  rel_req_ect,
  rel_req_discard,
  rel_rsp_valid,
  rel_rsp_ce,
  rel_rsp_uflow,
  crd_ret_valid,
  crd_ret_port,
  crd_ret_tc,
  crd_ret_cells,
  rx_tvalid,
  rx_tready,
  rx_tdata,
  rx_tkeep,
  rx_tlast,
  rx_tuser,
  pfc_req_valid,
  pfc_req_ready,
  pfc_req_cev,
  pfc_req_time,
  egr_eligible,
  egr_flush,
  paddr,
  psel,
  penable,
  pwrite,
  pwdata,
  pstrb,
  pprot,
  pready,
  prdata,
  pslverr,
  ready,
  irq
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"

  input wire clk;
  input wire rst_n;

  // admission lanes
  input wire [NUM_LANES-1:0] adm_req_valid;
  input wire [NUM_LANES*PORT_W-1:0] adm_req_in_port;
  input wire [NUM_LANES*PRIO_W-1:0] adm_req_prio;
  input wire [NUM_LANES*PORT_W-1:0] adm_req_eg_port;
  input wire [NUM_LANES*PRIO_W-1:0] adm_req_tc;
  input wire [NUM_LANES*LEN_W-1:0] adm_req_cells;
  output wire [NUM_LANES-1:0] adm_rsp_valid;
  output wire [NUM_LANES-1:0] adm_rsp_admit;
  output wire [NUM_LANES*BUCKET_W-1:0] adm_rsp_bucket;
  output wire [NUM_LANES*REASON_W-1:0] adm_rsp_reason;

  // release lanes
  input wire [NUM_LANES-1:0] rel_req_valid;
  input wire [NUM_LANES*PORT_W-1:0] rel_req_in_port;
  input wire [NUM_LANES*PRIO_W-1:0] rel_req_prio;
  input wire [NUM_LANES*PORT_W-1:0] rel_req_eg_port;
  input wire [NUM_LANES*PRIO_W-1:0] rel_req_tc;
  input wire [NUM_LANES*LEN_W-1:0] rel_req_cells;
  input wire [NUM_LANES-1:0] rel_req_ect;
  input wire [NUM_LANES-1:0] rel_req_discard;
  output wire [NUM_LANES-1:0] rel_rsp_valid;
  output wire [NUM_LANES-1:0] rel_rsp_ce;
  output wire [NUM_LANES-1:0] rel_rsp_uflow;

  // tx fifo credit returns
  input wire [NUM_LANES-1:0] crd_ret_valid;
  input wire [NUM_LANES*PORT_W-1:0] crd_ret_port;
  input wire [NUM_LANES*PRIO_W-1:0] crd_ret_tc;
  input wire [NUM_LANES*LEN_W-1:0] crd_ret_cells;

  // mac control frames from the macs
  input wire rx_tvalid;
  output wire rx_tready;
  input wire [RX_DATA_W-1:0] rx_tdata;
  input wire [RX_KEEP_W-1:0] rx_tkeep;
  input wire rx_tlast;
  input wire [RX_USER_W-1:0] rx_tuser;

  // pfc frame requests, one channel per port
  output wire [NUM_PORTS-1:0] pfc_req_valid;
  input wire [NUM_PORTS-1:0] pfc_req_ready;
  output wire [NUM_PORTS*NUM_PRIOS-1:0] pfc_req_cev;
  output wire [NUM_PORTS*NUM_PRIOS*TIME_W-1:0] pfc_req_time;

  // egress scheduler
  output wire [NUM_QUEUES-1:0] egr_eligible;
  output wire [NUM_QUEUES-1:0] egr_flush;

  // apb4
  input wire [APB_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_DATA_W-1:0] pwdata;
  input wire [APB_STRB_W-1:0] pstrb;
  input wire [2:0] pprot;
  output wire pready;
  output wire [APB_DATA_W-1:0] prdata;
  output wire pslverr;

  // status
  output wire ready;
  output wire irq;

  wire rst_sync_n;

  // active configuration
  // the quantum tick takes the port mode and the quanta per clock of the
  // next clock, so the port mode is read here only by the bound checkers and
  // the quanta per clock not at all
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MODE_W-1:0] cfg_port_mode;
  wire [QPC_W-1:0] cfg_qpc_50g;
  wire [QPC_W-1:0] cfg_qpc_100g;
  wire [QPC_W-1:0] cfg_qpc_400g;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_PORTS-1:0] cfg_port_en;
  wire [NUM_PGS*CNT_W-1:0] cfg_min_limit;
  wire [NUM_PGS*CNT_W-1:0] cfg_hdrm_limit;
  wire [NUM_PGS*CNT_W-1:0] cfg_xoff_thr;
  wire [NUM_PGS*CNT_W-1:0] cfg_xon_thr;
  wire [NUM_PGS*ALPHA_W-1:0] cfg_alpha;
  wire [NUM_PGS*POOL_W-1:0] cfg_pool;
  wire [NUM_PGS-1:0] cfg_lossless;
  wire [NUM_QUEUES*CNT_W-1:0] cfg_ecn_kmin;
  wire [NUM_QUEUES*CNT_W-1:0] cfg_ecn_kmax;
  wire [NUM_QUEUES*ECN_PROB_W-1:0] cfg_ecn_pmax;
  wire [NUM_QUEUES*CNT_W-1:0] cfg_ecn_slope;
  wire [NUM_POOLS*CNT_W-1:0] cfg_pool_size;
  wire [CNT_W-1:0] cfg_ghdrm_size;
  wire [TIME_W-1:0] cfg_pause_time;
  wire [CNT_W-1:0] cfg_min_gap;
  wire [MODE_W-1:0] cfg_port_mode_next;
  wire [QPC_W-1:0] cfg_qpc_50g_next;
  wire [QPC_W-1:0] cfg_qpc_100g_next;
  wire [QPC_W-1:0] cfg_qpc_400g_next;
  wire [NUM_PORTS*RX_MODE_W-1:0] cfg_rx_mode;
  wire [CRD_W-1:0] cfg_crd_rsv_size;
  wire [NUM_PORTS*CRD_W-1:0] cfg_crd_shr_size;
  wire [CRD_W-1:0] cfg_elig_rsv_thr;
  wire [CRD_W-1:0] cfg_elig_shr_thr;
  wire cfg_wd_en;
  wire cfg_wd_drop;
  wire [WD_W-1:0] cfg_wd_tick;
  wire [WD_W-1:0] cfg_wd_limit;
  wire [WD_W-1:0] cfg_wd_restore;

  // counter file
  wire [NUM_PGS*CNT_W-1:0] cnt_pg_min;
  wire [NUM_PGS*CNT_W-1:0] cnt_pg_shared;
  wire [NUM_PGS*CNT_W-1:0] cnt_pg_hdrm;
  wire [NUM_PGS*CNT_W-1:0] cnt_pg_ghdrm;
  wire [NUM_PGS*CNT_W-1:0] cnt_pg_level;
  wire [NUM_PGS*POOL_W-1:0] cnt_pg_pool;
  wire [NUM_QUEUES*CNT_W-1:0] cnt_q_depth;
  wire [NUM_POOLS*CNT_W-1:0] cnt_pool_used;
  wire [CNT_W-1:0] cnt_ghdrm_used;
  wire [CNT_W-1:0] cnt_total;
  wire [NUM_PGS*CNT_W-1:0] cnt_wm_pg_hdrm;
  wire [NUM_QUEUES*CNT_W-1:0] cnt_wm_q_depth;
  wire [NUM_POOLS*CNT_W-1:0] cnt_wm_pool_used;
  wire [CNT_W-1:0] cnt_wm_ghdrm_used;
  wire [CNT_W-1:0] cnt_wm_total;
  wire csr_wm_clr_valid;
  wire [WM_KIND_W-1:0] csr_wm_clr_kind;
  wire [PG_W-1:0] csr_wm_clr_index;

  // admission commits and resolving group
  wire [NUM_LANES-1:0] adm_cm_valid;
  wire [NUM_LANES*PG_W-1:0] adm_cm_pg;
  wire [NUM_LANES*POOL_W-1:0] adm_cm_pool;
  wire [NUM_LANES*QUEUE_W-1:0] adm_cm_queue;
  wire [NUM_LANES*BUCKET_W-1:0] adm_cm_bucket;
  wire [NUM_LANES*CELL_W-1:0] adm_cm_cells;
  wire [NUM_LANES-1:0] adm_cm_xoff;
  wire [NUM_LANES-1:0] adm_rv_valid;
  wire [NUM_LANES*PG_W-1:0] adm_rv_pg;
  wire [NUM_LANES*QUEUE_W-1:0] adm_rv_queue;
  wire [NUM_PGS-1:0] adm_pg_busy;
  wire [NUM_LANES-1:0] adm_evt_lossless_drop;

  // release commits and resolving group
  wire [NUM_LANES-1:0] rel_cm_valid;
  wire [NUM_LANES*PG_W-1:0] rel_cm_pg;
  wire [NUM_LANES*POOL_W-1:0] rel_cm_pool;
  wire [NUM_LANES*QUEUE_W-1:0] rel_cm_queue;
  wire [NUM_LANES*CELL_W-1:0] rel_cm_min;
  wire [NUM_LANES*CELL_W-1:0] rel_cm_shared;
  wire [NUM_LANES*CELL_W-1:0] rel_cm_hdrm;
  wire [NUM_LANES*CELL_W-1:0] rel_cm_ghdrm;
  wire [NUM_LANES*CELL_W-1:0] rel_cm_qcells;
  wire [NUM_LANES*CELL_W-1:0] rel_cm_level;
  wire [NUM_LANES*CELL_W-1:0] rel_cm_total;
  wire [NUM_LANES-1:0] rel_rv_valid;
  wire [NUM_LANES*PG_W-1:0] rel_rv_pg;
  wire [NUM_LANES*POOL_W-1:0] rel_rv_pool;

  // release lanes to ecn marking
  wire [NUM_LANES*QUEUE_W-1:0] rel_pre_queue;
  wire [NUM_LANES-1:0] rel_deq_valid;
  wire [NUM_LANES*CNT_W-1:0] rel_deq_depth;
  wire [NUM_LANES-1:0] rel_deq_ect;
  wire [NUM_LANES-1:0] rel_deq_discard;

  // pfc transmit
  wire [YIELD_W-1:0] tick_yield;
  wire [FRAC_W-1:0] tick_phase;
  wire [NUM_PGS-1:0] pfctx_pg_xoff;
  wire [NUM_PGS-1:0] pfctx_pg_owed;

  // pfc receive
  wire [NUM_QUEUES-1:0] pfcrx_paused;
  wire pfcrx_evt_valid;
  wire [PORT_W-1:0] pfcrx_evt_port;
  wire [RX_REASON_W-1:0] pfcrx_evt_reason;
  wire pfcrx_evt_pause;

  // egress credits and watchdog
  wire egr_evt_crd_err;
  wire [NUM_QUEUES-1:0] egr_evt_storm;
  wire [NUM_QUEUES*CRD_W-1:0] egr_rsv_used;
  wire [NUM_QUEUES*CRD_W-1:0] egr_borrow;
  wire [NUM_PORTS*CRD_W-1:0] egr_shr_used;
  wire [NUM_QUEUES-1:0] egr_recover;

  slb_rst_sync u_rst_sync (
    .clk(clk),
    .rst_n(rst_n),
    .rst_sync_n(rst_sync_n),
    .ready(ready)
  );

  slb_csr #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_csr (
    .clk(clk),
    .rst_n(rst_sync_n),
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
    .cfg_port_mode_next(cfg_port_mode_next),
    .cfg_qpc_50g_next(cfg_qpc_50g_next),
    .cfg_qpc_100g_next(cfg_qpc_100g_next),
    .cfg_qpc_400g_next(cfg_qpc_400g_next),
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
    .wm_clr_valid(csr_wm_clr_valid),
    .wm_clr_kind(csr_wm_clr_kind),
    .wm_clr_index(csr_wm_clr_index),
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

  slb_adm #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_adm (
    .clk(clk),
    .rst_n(rst_sync_n),
    .ready(ready),
    .req_valid(adm_req_valid),
    .req_in_port(adm_req_in_port),
    .req_prio(adm_req_prio),
    .req_eg_port(adm_req_eg_port),
    .req_tc(adm_req_tc),
    .req_cells(adm_req_cells),
    .rsp_valid(adm_rsp_valid),
    .rsp_admit(adm_rsp_admit),
    .rsp_bucket(adm_rsp_bucket),
    .rsp_reason(adm_rsp_reason),
    .evt_lossless_drop(adm_evt_lossless_drop),
    .cfg_port_en(cfg_port_en),
    .cfg_min_limit(cfg_min_limit),
    .cfg_hdrm_limit(cfg_hdrm_limit),
    .cfg_xoff_thr(cfg_xoff_thr),
    .cfg_alpha(cfg_alpha),
    .cfg_lossless(cfg_lossless),
    .cfg_pool_size(cfg_pool_size),
    .cfg_ghdrm_size(cfg_ghdrm_size),
    .cnt_pg_min(cnt_pg_min),
    .cnt_pg_shared(cnt_pg_shared),
    .cnt_pg_hdrm(cnt_pg_hdrm),
    .cnt_pg_ghdrm(cnt_pg_ghdrm),
    .cnt_pg_pool(cnt_pg_pool),
    .cnt_pool_used(cnt_pool_used),
    .cnt_ghdrm_used(cnt_ghdrm_used),
    .cnt_total(cnt_total),
    .cm_valid(adm_cm_valid),
    .cm_pg(adm_cm_pg),
    .cm_pool(adm_cm_pool),
    .cm_queue(adm_cm_queue),
    .cm_bucket(adm_cm_bucket),
    .cm_cells(adm_cm_cells),
    .cm_xoff(adm_cm_xoff),
    .rv_valid(adm_rv_valid),
    .rv_pg(adm_rv_pg),
    .rv_queue(adm_rv_queue),
    .pg_busy(adm_pg_busy),
    .rel_cm_valid(rel_cm_valid),
    .rel_cm_pg(rel_cm_pg),
    .rel_cm_pool(rel_cm_pool),
    .rel_cm_min(rel_cm_min),
    .rel_cm_shared(rel_cm_shared),
    .rel_cm_hdrm(rel_cm_hdrm),
    .rel_cm_ghdrm(rel_cm_ghdrm),
    .rel_rv_valid(rel_rv_valid),
    .rel_rv_pg(rel_rv_pg),
    .rel_rv_pool(rel_rv_pool)
  );

  slb_rel #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_rel (
    .clk(clk),
    .rst_n(rst_sync_n),
    .ready(ready),
    .req_valid(rel_req_valid),
    .req_in_port(rel_req_in_port),
    .req_prio(rel_req_prio),
    .req_eg_port(rel_req_eg_port),
    .req_tc(rel_req_tc),
    .req_cells(rel_req_cells),
    .req_ect(rel_req_ect),
    .req_discard(rel_req_discard),
    .rsp_valid(rel_rsp_valid),
    .rsp_uflow(rel_rsp_uflow),
    .pre_queue(rel_pre_queue),
    .deq_valid(rel_deq_valid),
    .deq_depth(rel_deq_depth),
    .deq_ect(rel_deq_ect),
    .deq_discard(rel_deq_discard),
    .cnt_pg_min(cnt_pg_min),
    .cnt_pg_shared(cnt_pg_shared),
    .cnt_pg_hdrm(cnt_pg_hdrm),
    .cnt_pg_ghdrm(cnt_pg_ghdrm),
    .cnt_pg_pool(cnt_pg_pool),
    .cnt_q_depth(cnt_q_depth),
    .cm_valid(rel_cm_valid),
    .cm_pg(rel_cm_pg),
    .cm_pool(rel_cm_pool),
    .cm_queue(rel_cm_queue),
    .cm_min(rel_cm_min),
    .cm_shared(rel_cm_shared),
    .cm_hdrm(rel_cm_hdrm),
    .cm_ghdrm(rel_cm_ghdrm),
    .cm_qcells(rel_cm_qcells),
    .cm_level(rel_cm_level),
    .cm_total(rel_cm_total),
    .rv_valid(rel_rv_valid),
    .rv_pg(rel_rv_pg),
    .rv_pool(rel_rv_pool),
    .adm_cm_valid(adm_cm_valid),
    .adm_cm_pg(adm_cm_pg),
    .adm_cm_queue(adm_cm_queue),
    .adm_cm_bucket(adm_cm_bucket),
    .adm_cm_cells(adm_cm_cells),
    .adm_rv_valid(adm_rv_valid),
    .adm_rv_pg(adm_rv_pg),
    .adm_rv_queue(adm_rv_queue)
  );

  slb_ecn #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_ecn (
    .clk(clk),
    .rst_n(rst_sync_n),
    .ready(ready),
    .rel_pre_queue(rel_pre_queue),
    .rel_deq_valid(rel_deq_valid),
    .rel_deq_depth(rel_deq_depth),
    .rel_deq_ect(rel_deq_ect),
    .rel_deq_discard(rel_deq_discard),
    .cfg_ecn_kmin(cfg_ecn_kmin),
    .cfg_ecn_kmax(cfg_ecn_kmax),
    .cfg_ecn_pmax(cfg_ecn_pmax),
    .cfg_ecn_slope(cfg_ecn_slope),
    .ce(rel_rsp_ce)
  );

  slb_cnt #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_cnt (
    .clk(clk),
    .rst_n(rst_sync_n),
    .adm_cm_valid(adm_cm_valid),
    .adm_cm_pg(adm_cm_pg),
    .adm_cm_pool(adm_cm_pool),
    .adm_cm_queue(adm_cm_queue),
    .adm_cm_bucket(adm_cm_bucket),
    .adm_cm_cells(adm_cm_cells),
    .rel_cm_valid(rel_cm_valid),
    .rel_cm_pg(rel_cm_pg),
    .rel_cm_pool(rel_cm_pool),
    .rel_cm_queue(rel_cm_queue),
    .rel_cm_min(rel_cm_min),
    .rel_cm_shared(rel_cm_shared),
    .rel_cm_hdrm(rel_cm_hdrm),
    .rel_cm_ghdrm(rel_cm_ghdrm),
    .rel_cm_qcells(rel_cm_qcells),
    .rel_cm_level(rel_cm_level),
    .rel_cm_total(rel_cm_total),
    .cfg_pool(cfg_pool),
    .adm_pg_busy(adm_pg_busy),
    .wm_clr_valid(csr_wm_clr_valid),
    .wm_clr_kind(csr_wm_clr_kind),
    .wm_clr_index(csr_wm_clr_index),
    .pg_min(cnt_pg_min),
    .pg_shared(cnt_pg_shared),
    .pg_hdrm(cnt_pg_hdrm),
    .pg_ghdrm(cnt_pg_ghdrm),
    .pg_level(cnt_pg_level),
    .pg_pool(cnt_pg_pool),
    .q_depth(cnt_q_depth),
    .pool_used(cnt_pool_used),
    .ghdrm_used(cnt_ghdrm_used),
    .total(cnt_total),
    .wm_pg_hdrm(cnt_wm_pg_hdrm),
    .wm_q_depth(cnt_wm_q_depth),
    .wm_pool_used(cnt_wm_pool_used),
    .wm_ghdrm_used(cnt_wm_ghdrm_used),
    .wm_total(cnt_wm_total)
  );

  slb_qtick #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_qtick (
    .clk(clk),
    .rst_n(rst_sync_n),
    .ready(ready),
    .cfg_port_mode_next(cfg_port_mode_next),
    .cfg_qpc_50g_next(cfg_qpc_50g_next),
    .cfg_qpc_100g_next(cfg_qpc_100g_next),
    .cfg_qpc_400g_next(cfg_qpc_400g_next),
    .tick_yield(tick_yield),
    .tick_phase(tick_phase)
  );

  slb_pfctx #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_pfctx (
    .clk(clk),
    .rst_n(rst_sync_n),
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
    .pg_xoff(pfctx_pg_xoff),
    .pg_owed(pfctx_pg_owed)
  );

  slb_pfcrx #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_pfcrx (
    .clk(clk),
    .rst_n(rst_sync_n),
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

  slb_egr #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_egr (
    .clk(clk),
    .rst_n(rst_sync_n),
    .ready(ready),
    .rel_req_valid(rel_req_valid),
    .rel_req_eg_port(rel_req_eg_port),
    .rel_req_tc(rel_req_tc),
    .rel_req_cells(rel_req_cells),
    .rel_req_discard(rel_req_discard),
    .crd_ret_valid(crd_ret_valid),
    .crd_ret_port(crd_ret_port),
    .crd_ret_tc(crd_ret_tc),
    .crd_ret_cells(crd_ret_cells),
    .rx_paused(pfcrx_paused),
    .cnt_q_depth(cnt_q_depth),
    .cfg_port_en(cfg_port_en),
    .cfg_crd_rsv_size(cfg_crd_rsv_size),
    .cfg_crd_shr_size(cfg_crd_shr_size),
    .cfg_elig_rsv_thr(cfg_elig_rsv_thr),
    .cfg_elig_shr_thr(cfg_elig_shr_thr),
    .cfg_wd_en(cfg_wd_en),
    .cfg_wd_drop(cfg_wd_drop),
    .cfg_wd_tick(cfg_wd_tick),
    .cfg_wd_limit(cfg_wd_limit),
    .cfg_wd_restore(cfg_wd_restore),
    .eligible(egr_eligible),
    .flush(egr_flush),
    .evt_crd_err(egr_evt_crd_err),
    .evt_storm(egr_evt_storm),
    .rsv_used(egr_rsv_used),
    .borrow(egr_borrow),
    .shr_used(egr_shr_used),
    .recover(egr_recover)
  );

endmodule
