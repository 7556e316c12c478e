module slb_csr (
  clk,
  rst_n,
  ready,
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
  cfg_port_mode_next,
  cfg_qpc_50g_next,
  cfg_qpc_100g_next,
  cfg_qpc_400g_next,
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
  wm_clr_valid,
  wm_clr_kind,
  wm_clr_index,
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
  pfcrx_evt_valid,
  pfcrx_evt_port,
  pfcrx_evt_reason,
  pfcrx_evt_pause,
  pfcrx_paused,
  egr_evt_crd_err,
  egr_evt_storm,
  egr_rsv_used,
  egr_borrow,
  egr_shr_used,
  egr_recover,
  irq
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"

  // global registers
  localparam [APB_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam [APB_ADDR_W-1:0] ADDR_PORT_MODE = 16'h0008;
  localparam [APB_ADDR_W-1:0] ADDR_PORT_ENABLE = 16'h000C;
  localparam [APB_ADDR_W-1:0] ADDR_COMMIT = 16'h0010;
  localparam [APB_ADDR_W-1:0] ADDR_GHDRM_SIZE = 16'h0014;
  localparam [APB_ADDR_W-1:0] ADDR_PAUSE_TIME = 16'h0018;
  localparam [APB_ADDR_W-1:0] ADDR_MIN_GAP = 16'h001C;
  localparam [APB_ADDR_W-1:0] ADDR_POOL_SIZE = 16'h0020;
  localparam POOL_SIZE_BLOCK_LSB = 4;
  localparam [APB_ADDR_W-1:0] ADDR_QPC_50G = 16'h0030;
  localparam [APB_ADDR_W-1:0] ADDR_QPC_100G = 16'h0034;
  localparam [APB_ADDR_W-1:0] ADDR_QPC_400G = 16'h0038;
  localparam [APB_ADDR_W-1:0] ADDR_INT_STATUS = 16'h0040;
  localparam [APB_ADDR_W-1:0] ADDR_INT_ENABLE = 16'h0044;
  localparam [APB_ADDR_W-1:0] ADDR_WM_CLEAR = 16'h0048;
  localparam [APB_ADDR_W-1:0] ADDR_STAT_CLEAR = 16'h004C;
  localparam [APB_ADDR_W-1:0] ADDR_RX_MODE = 16'h0050;
  localparam [APB_ADDR_W-1:0] ADDR_CRD_RSV_SIZE = 16'h0054;
  localparam [APB_ADDR_W-1:0] ADDR_ELIG_RSV_THR = 16'h0058;
  localparam [APB_ADDR_W-1:0] ADDR_ELIG_SHR_THR = 16'h005C;
  localparam [APB_ADDR_W-1:0] ADDR_WD_CFG = 16'h0060;
  localparam [APB_ADDR_W-1:0] ADDR_WD_TICK = 16'h0064;
  localparam [APB_ADDR_W-1:0] ADDR_WD_LIMIT = 16'h0068;
  localparam [APB_ADDR_W-1:0] ADDR_WD_RESTORE = 16'h006C;
  localparam [APB_ADDR_W-1:0] ADDR_PFC_STATE = 16'h0080;
  localparam PFC_STATE_BLOCK_LSB = 6;

  // per-port and per-queue blocks
  localparam PORT_BLOCK_LSB = 6;
  localparam [APB_ADDR_W-1:0] ADDR_CRD_SHR_SIZE = 16'h00C0;
  localparam [APB_ADDR_W-1:0] ADDR_PAUSE_STATE = 16'h0100;
  localparam [APB_ADDR_W-1:0] ADDR_CRD_SHR_USED = 16'h0140;
  localparam [APB_ADDR_W-1:0] ADDR_CRD_USED = 16'h0200;
  localparam QUEUE_BLOCK_LSB = 9;

  // per-pg threshold banks
  localparam [APB_ADDR_W-1:0] ADDR_SHADOW = 16'h1000;
  localparam [APB_ADDR_W-1:0] ADDR_ACTIVE = 16'h3000;
  localparam BANK_PORT_LSB = 9;
  localparam BANK_PRIO_LSB = 5;
  localparam BANK_SPAN = 1 << (BANK_PORT_LSB + 4);
  localparam [31:0] PRIOS_PER_PORT_U = NUM_PRIOS;
  localparam [PG_W-1:0] PRIOS_PER_PORT = PRIOS_PER_PORT_U[PG_W-1:0];
  localparam [2:0] FIELD_MIN_LIMIT = 3'd0;
  localparam [2:0] FIELD_HDRM_LIMIT = 3'd1;
  localparam [2:0] FIELD_XOFF_THR = 3'd2;
  localparam [2:0] FIELD_XON_THR = 3'd3;
  localparam [2:0] FIELD_PG_CFG = 3'd4;
  localparam ECN_TC_LSB = 4;
  localparam ECN_SLOT_W = 4;

  // counters and watermarks
  localparam [APB_ADDR_W-1:0] ADDR_PG_CNT = 16'h8000;
  localparam PG_CNT_LSB = 5;
  localparam PG_CNT_BLOCK_LSB = 12;
  localparam [2:0] FIELD_PG_MIN = 3'd0;
  localparam [2:0] FIELD_PG_SHARED = 3'd1;
  localparam [2:0] FIELD_PG_HDRM = 3'd2;
  localparam [2:0] FIELD_PG_GHDRM = 3'd3;
  localparam [2:0] FIELD_PG_POOL = 3'd4;
  localparam [2:0] FIELD_PG_HDRM_WM = 3'd5;
  localparam [APB_ADDR_W-1:0] ADDR_Q_CNT = 16'h9000;
  localparam Q_CNT_BLOCK_LSB = 10;
  localparam [APB_ADDR_W-1:0] ADDR_POOL_CNT = 16'h9400;
  localparam POOL_CNT_BLOCK_LSB = 5;
  localparam PAIR_LSB = 3;
  localparam [APB_ADDR_W-1:0] ADDR_GHDRM_USED = 16'h9420;
  localparam [APB_ADDR_W-1:0] ADDR_GHDRM_USED_WM = 16'h9424;
  localparam [APB_ADDR_W-1:0] ADDR_TOTAL = 16'h9428;
  localparam [APB_ADDR_W-1:0] ADDR_TOTAL_WM = 16'h942C;

  // field positions
  localparam CFG_ALPHA_LSB = 0;
  localparam CFG_POOL_LSB = 4;
  localparam CFG_LOSSLESS_BIT = 8;
  localparam PFC_OWED_LSB = 8;
  localparam WM_INDEX_LSB = 8;
  localparam WM_INDEX_W = 8;
  localparam WD_EN_BIT = 0;
  localparam WD_DROP_BIT = 1;
  localparam PAUSE_RECOVER_LSB = 8;
  localparam CRD_BORROW_LSB = 16;
  localparam WR_W = APB_DATA_W;

  // reset values
  localparam [APB_DATA_W-1:0] ID_VALUE = 32'h534C_4201;
  localparam [CNT_W-1:0] RESET_GHDRM_SIZE = 16'd4096;
  localparam [TIME_W-1:0] RESET_PAUSE_TIME = 16'hFFFF;
  localparam [CNT_W-1:0] RESET_MIN_GAP = 16'd64;
  localparam [CNT_W-1:0] RESET_POOL0_SIZE = 16'd20480;
  localparam [CRD_W-1:0] RESET_CRD_RSV_SIZE = CRD_RSV_RESET;
  localparam [CRD_W-1:0] RESET_CRD_SHR_SIZE = CRD_SHR_RESET;
  localparam [CRD_W-1:0] RESET_ELIG_THR = ELIG_THR_RESET;
  localparam [WD_W-1:0] RESET_WD_TICK = WD_TICK_RESET;
  localparam [WD_W-1:0] RESET_WD_LIMIT = WD_LIMIT_RESET;
  localparam [WD_W-1:0] RESET_WD_RESTORE = WD_RESTORE_RESET;

  // ports present in each port mode
  localparam [15:0] MODE_MASK_16X50G = 16'hFFFF;
  localparam [15:0] MODE_MASK_8X100G = 16'h5555;
  localparam [15:0] MODE_MASK_2X400G = 16'h0101;

  input wire clk;
  input wire rst_n;
  input wire ready;

  // apb4
  // byte lanes are chosen by pstrb, so the two low address bits are unused
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [APB_ADDR_W-1:0] paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_DATA_W-1:0] pwdata;
  input wire [APB_STRB_W-1:0] pstrb;
  // protection attributes carry no meaning for this block
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire pready;
  output wire [APB_DATA_W-1:0] prdata;
  output wire pslverr;

  // active configuration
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
  // port mode and quanta per clock of the next clock, with the write that
  // completes in this clock, so that the quantum tick can work a clock ahead
  output wire [MODE_W-1:0] cfg_port_mode_next;
  output wire [QPC_W-1:0] cfg_qpc_50g_next;
  output wire [QPC_W-1:0] cfg_qpc_100g_next;
  output wire [QPC_W-1:0] cfg_qpc_400g_next;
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

  // counter file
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
  output wire wm_clr_valid;
  output wire [WM_KIND_W-1:0] wm_clr_kind;
  output wire [PG_W-1:0] wm_clr_index;

  // pfc transmit state
  input wire [NUM_PGS-1:0] pfctx_pg_xoff;
  input wire [NUM_PGS-1:0] pfctx_pg_owed;

  // interrupt causes
  input wire [NUM_LANES-1:0] adm_evt_lossless_drop;
  input wire [NUM_LANES-1:0] rel_rsp_valid;
  input wire [NUM_LANES-1:0] rel_rsp_uflow;
  output wire irq;

  // statistics sources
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

  // pfc receive and egress events and status
  input wire pfcrx_evt_valid;
  input wire [PORT_W-1:0] pfcrx_evt_port;
  input wire [RX_REASON_W-1:0] pfcrx_evt_reason;
  input wire pfcrx_evt_pause;
  input wire [NUM_QUEUES-1:0] pfcrx_paused;
  input wire egr_evt_crd_err;
  input wire [NUM_QUEUES-1:0] egr_evt_storm;
  input wire [NUM_QUEUES*CRD_W-1:0] egr_rsv_used;
  input wire [NUM_QUEUES*CRD_W-1:0] egr_borrow;
  input wire [NUM_PORTS*CRD_W-1:0] egr_shr_used;
  input wire [NUM_QUEUES-1:0] egr_recover;

  integer lane;

  // aligned block of the address map
  function in_block;
    input [APB_ADDR_W-1:0] addr;
    input [APB_ADDR_W-1:0] base;
    input integer lsb;
    begin
      in_block = (addr >> lsb) == (base >> lsb);
    end
  endfunction

  // transfer
  reg apb_done_q;
  reg apb_write_q;
  reg apb_err_q;
  reg [APB_ADDR_W-1:2] apb_addr_q;
  reg [WR_W-1:0] apb_wdata_q;
  reg [WR_W-1:0] apb_wmask_q;
  reg [APB_DATA_W-1:0] apb_rdata_q;
  reg apb_shadow_q;
  reg [PG_W-1:0] apb_pg_q;
  reg [2:0] apb_field_q;
  reg apb_ecn_q;
  reg [QUEUE_W-1:0] apb_queue_q;
  reg [ECN_FIELD_W-1:0] apb_ecn_field_q;

  // global registers
  reg [MODE_W-1:0] reg_port_mode_q;
  reg [NUM_PORTS-1:0] reg_port_enable_q;
  reg [NUM_PORTS-1:0] reg_port_en_q;
  reg [CNT_W-1:0] reg_ghdrm_size_q;
  reg [TIME_W-1:0] reg_pause_time_q;
  reg [CNT_W-1:0] reg_min_gap_q;
  reg [NUM_POOLS*CNT_W-1:0] reg_pool_size_q;
  reg [QPC_W-1:0] reg_qpc_50g_q;
  reg [QPC_W-1:0] reg_qpc_100g_q;
  reg [QPC_W-1:0] reg_qpc_400g_q;
  reg [NUM_PORTS*RX_MODE_W-1:0] reg_rx_mode_q;
  reg [CRD_W-1:0] reg_crd_rsv_size_q;
  reg [NUM_PORTS*CRD_W-1:0] reg_crd_shr_size_q;
  reg [CRD_W-1:0] reg_elig_rsv_thr_q;
  reg [CRD_W-1:0] reg_elig_shr_thr_q;
  reg reg_wd_en_q;
  reg reg_wd_drop_q;
  reg [WD_W-1:0] reg_wd_tick_q;
  reg [WD_W-1:0] reg_wd_limit_q;
  reg [WD_W-1:0] reg_wd_restore_q;
  reg [INT_W-1:0] int_status_q;
  reg [INT_W-1:0] int_enable_q;
  reg wm_clr_valid_q;
  reg [WM_KIND_W-1:0] wm_clr_kind_q;
  reg [PG_W-1:0] wm_clr_index_q;

  // shadow bank
  wire [NUM_PGS*CNT_W-1:0] shadow_min_limit;
  wire [NUM_PGS*CNT_W-1:0] shadow_hdrm_limit;
  wire [NUM_PGS*CNT_W-1:0] shadow_xoff_thr;
  wire [NUM_PGS*CNT_W-1:0] shadow_xon_thr;
  wire [NUM_PGS*ALPHA_W-1:0] shadow_alpha;
  wire [NUM_PGS*POOL_W-1:0] shadow_pool;
  wire [NUM_PGS-1:0] shadow_lossless;

  // first access clock
  wire apb_start = psel & penable & ~apb_done_q & ready;
  wire [APB_ADDR_W-1:0] dec_addr = {paddr[APB_ADDR_W-1:2], 2'b00};

  // global block
  wire [1:0] pool_size_index = dec_addr[3:2];
  wire dec_pool_size = in_block(dec_addr, ADDR_POOL_SIZE, POOL_SIZE_BLOCK_LSB);

  wire [PFC_STATE_BLOCK_LSB-1:2] pfc_state_slot = dec_addr[PFC_STATE_BLOCK_LSB-1:2];
  wire [PORT_W-1:0] pfc_state_port = pfc_state_slot[PORT_W+1:2];
  wire pfc_state_block = in_block(dec_addr, ADDR_PFC_STATE, PFC_STATE_BLOCK_LSB);
  wire dec_pfc_state = pfc_state_block && ({28'd0, pfc_state_slot} < NUM_PORTS);

  wire [PORT_W-1:0] slot_port = dec_addr[2+:PORT_W];
  wire [QUEUE_W-1:0] slot_queue = dec_addr[2+:QUEUE_W];
  wire slot_port_valid = {28'd0, dec_addr[PORT_BLOCK_LSB-1:2]} < NUM_PORTS;
  wire slot_queue_valid = {25'd0, dec_addr[QUEUE_BLOCK_LSB-1:2]} < NUM_QUEUES;
  wire dec_crd_shr_size = in_block(dec_addr, ADDR_CRD_SHR_SIZE, PORT_BLOCK_LSB) && slot_port_valid;

  reg dec_global;
  reg dec_global_ro;
  reg [APB_DATA_W-1:0] rd_global;

  always @* begin
    dec_global = 1'b1;
    dec_global_ro = 1'b0;
    rd_global = {APB_DATA_W{1'b0}};
    case (dec_addr)
      ADDR_PORT_MODE: rd_global[MODE_W-1:0] = reg_port_mode_q;
      ADDR_PORT_ENABLE: rd_global[NUM_PORTS-1:0] = reg_port_enable_q;
      ADDR_GHDRM_SIZE: rd_global[CNT_W-1:0] = reg_ghdrm_size_q;
      ADDR_PAUSE_TIME: rd_global[TIME_W-1:0] = reg_pause_time_q;
      ADDR_MIN_GAP: rd_global[CNT_W-1:0] = reg_min_gap_q;
      ADDR_QPC_50G: rd_global[QPC_W-1:0] = reg_qpc_50g_q;
      ADDR_QPC_100G: rd_global[QPC_W-1:0] = reg_qpc_100g_q;
      ADDR_QPC_400G: rd_global[QPC_W-1:0] = reg_qpc_400g_q;
      ADDR_INT_STATUS: rd_global[INT_W-1:0] = int_status_q;
      ADDR_INT_ENABLE: rd_global[INT_W-1:0] = int_enable_q;
      ADDR_RX_MODE: rd_global[NUM_PORTS*RX_MODE_W-1:0] = reg_rx_mode_q;
      ADDR_CRD_RSV_SIZE: rd_global[CRD_W-1:0] = reg_crd_rsv_size_q;
      ADDR_ELIG_RSV_THR: rd_global[CRD_W-1:0] = reg_elig_rsv_thr_q;
      ADDR_ELIG_SHR_THR: rd_global[CRD_W-1:0] = reg_elig_shr_thr_q;
      ADDR_WD_CFG: begin
        rd_global[WD_EN_BIT]   = reg_wd_en_q;
        rd_global[WD_DROP_BIT] = reg_wd_drop_q;
      end
      ADDR_WD_TICK: rd_global[WD_W-1:0] = reg_wd_tick_q;
      ADDR_WD_LIMIT: rd_global[WD_W-1:0] = reg_wd_limit_q;
      ADDR_WD_RESTORE: rd_global[WD_W-1:0] = reg_wd_restore_q;
      ADDR_COMMIT, ADDR_WM_CLEAR, ADDR_STAT_CLEAR: rd_global = {APB_DATA_W{1'b0}};
      default: begin
        if (dec_pool_size) begin
          rd_global[CNT_W-1:0] = reg_pool_size_q[pool_size_index*CNT_W+:CNT_W];
        end else if (dec_pfc_state) begin
          dec_global_ro = 1'b1;
          rd_global[NUM_PRIOS-1:0] = pfctx_pg_xoff[pfc_state_port*NUM_PRIOS+:NUM_PRIOS];
          rd_global[PFC_OWED_LSB+:NUM_PRIOS] = pfctx_pg_owed[pfc_state_port*NUM_PRIOS+:NUM_PRIOS];
        end else if (dec_crd_shr_size) begin
          rd_global[CRD_W-1:0] = reg_crd_shr_size_q[slot_port*CRD_W+:CRD_W];
        end else begin
          dec_global = 1'b0;
        end
      end
    endcase
  end

  // read-only identifier and status
  wire dec_id = dec_addr == ADDR_ID;
  wire dec_pause_state = in_block(dec_addr, ADDR_PAUSE_STATE, PORT_BLOCK_LSB) && slot_port_valid;
  wire dec_crd_shr_used = in_block(dec_addr, ADDR_CRD_SHR_USED, PORT_BLOCK_LSB) && slot_port_valid;
  wire dec_crd_used = in_block(dec_addr, ADDR_CRD_USED, QUEUE_BLOCK_LSB) && slot_queue_valid;
  wire dec_status = dec_id | dec_pause_state | dec_crd_shr_used | dec_crd_used;

  reg [APB_DATA_W-1:0] rd_status;

  always @* begin
    rd_status = {APB_DATA_W{1'b0}};
    if (dec_id) begin
      rd_status = ID_VALUE;
    end
    if (dec_pause_state) begin
      rd_status[NUM_PRIOS-1:0] = pfcrx_paused[slot_port*NUM_PRIOS+:NUM_PRIOS];
      rd_status[PAUSE_RECOVER_LSB+:NUM_PRIOS] = egr_recover[slot_port*NUM_PRIOS+:NUM_PRIOS];
    end
    if (dec_crd_shr_used) begin
      rd_status[CRD_W-1:0] = egr_shr_used[slot_port*CRD_W+:CRD_W];
    end
    if (dec_crd_used) begin
      rd_status[CRD_W-1:0] = egr_rsv_used[slot_queue*CRD_W+:CRD_W];
      rd_status[CRD_BORROW_LSB+:CRD_W] = egr_borrow[slot_queue*CRD_W+:CRD_W];
    end
  end

  // statistics
  wire stat_hit;
  wire [APB_DATA_W-1:0] rd_stat;

  // threshold banks, whose two bases agree in the offset bits, so one subtraction serves both
  wire dec_in_shadow = (dec_addr >= ADDR_SHADOW) && (dec_addr < ADDR_SHADOW + BANK_SPAN);
  wire dec_in_active = (dec_addr >= ADDR_ACTIVE) && (dec_addr < ADDR_ACTIVE + BANK_SPAN);
  wire [BANK_PORT_LSB+3:2] bank_offset =
    dec_addr[BANK_PORT_LSB+3:2] - ADDR_SHADOW[BANK_PORT_LSB+3:2];
  wire [3:0] bank_port = bank_offset[BANK_PORT_LSB+:4];
  wire [2:0] bank_prio = bank_offset[BANK_PRIO_LSB+:3];
  wire [2:0] bank_field = bank_offset[4:2];
  wire bank_hole = bank_offset[BANK_PORT_LSB-1];
  wire bank_valid = ({28'd0, bank_port} < NUM_PORTS)
    && ({29'd0, bank_prio} < NUM_PRIOS)
    && !bank_hole
    && (bank_field <= FIELD_PG_CFG);
  wire dec_shadow = dec_in_shadow && bank_valid;
  wire dec_active = dec_in_active && bank_valid;
  wire [PG_W-1:0] bank_pg = {{PRIO_W{1'b0}}, bank_port[PORT_W-1:0]} * PRIOS_PER_PORT
    + {{PORT_W{1'b0}}, bank_prio[PRIO_W-1:0]};

  wire [CNT_W-1:0] rd_min_limit = dec_in_active
    ? cfg_min_limit[bank_pg*CNT_W+:CNT_W]
    : shadow_min_limit[bank_pg*CNT_W+:CNT_W];
  wire [CNT_W-1:0] rd_hdrm_limit = dec_in_active
    ? cfg_hdrm_limit[bank_pg*CNT_W+:CNT_W]
    : shadow_hdrm_limit[bank_pg*CNT_W+:CNT_W];
  wire [CNT_W-1:0] rd_xoff_thr = dec_in_active
    ? cfg_xoff_thr[bank_pg*CNT_W+:CNT_W]
    : shadow_xoff_thr[bank_pg*CNT_W+:CNT_W];
  wire [CNT_W-1:0] rd_xon_thr = dec_in_active
    ? cfg_xon_thr[bank_pg*CNT_W+:CNT_W]
    : shadow_xon_thr[bank_pg*CNT_W+:CNT_W];
  wire [ALPHA_W-1:0] rd_alpha = dec_in_active
    ? cfg_alpha[bank_pg*ALPHA_W+:ALPHA_W]
    : shadow_alpha[bank_pg*ALPHA_W+:ALPHA_W];
  wire [POOL_W-1:0] rd_pool = dec_in_active
    ? cfg_pool[bank_pg*POOL_W+:POOL_W]
    : shadow_pool[bank_pg*POOL_W+:POOL_W];
  wire rd_lossless = dec_in_active ? cfg_lossless[bank_pg] : shadow_lossless[bank_pg];

  // ecn parameters in the upper half of each port's bank, where slots past the
  // last traffic class are left unmapped
  wire [ECN_SLOT_W-1:0] ecn_slot = bank_offset[ECN_TC_LSB+:ECN_SLOT_W];
  wire [ECN_FIELD_W-1:0] ecn_field = bank_offset[2+:ECN_FIELD_W];
  wire ecn_valid = ({28'd0, bank_port} < NUM_PORTS) && ({28'd0, ecn_slot} < NUM_PRIOS) && bank_hole;
  wire dec_shadow_ecn = dec_in_shadow && ecn_valid;
  wire dec_active_ecn = dec_in_active && ecn_valid;
  wire [QUEUE_W-1:0] bank_queue = {{PRIO_W{1'b0}}, bank_port[PORT_W-1:0]} * PRIOS_PER_PORT
    + {{PORT_W{1'b0}}, ecn_slot[PRIO_W-1:0]};
  wire [CNT_W-1:0] rd_ecn;

  reg [APB_DATA_W-1:0] rd_bank;

  always @* begin
    rd_bank = {APB_DATA_W{1'b0}};
    case (bank_field)
      FIELD_MIN_LIMIT: rd_bank[CNT_W-1:0] = rd_min_limit;
      FIELD_HDRM_LIMIT: rd_bank[CNT_W-1:0] = rd_hdrm_limit;
      FIELD_XOFF_THR: rd_bank[CNT_W-1:0] = rd_xoff_thr;
      FIELD_XON_THR: rd_bank[CNT_W-1:0] = rd_xon_thr;
      FIELD_PG_CFG: begin
        rd_bank[CFG_ALPHA_LSB+:ALPHA_W] = rd_alpha;
        rd_bank[CFG_POOL_LSB+:POOL_W] = rd_pool;
        rd_bank[CFG_LOSSLESS_BIT] = rd_lossless;
      end
      default: rd_bank = {APB_DATA_W{1'b0}};
    endcase
  end

  // pg counters and watermarks
  wire [PG_CNT_BLOCK_LSB-1:PG_CNT_LSB] pg_cnt_slot = dec_addr[PG_CNT_BLOCK_LSB-1:PG_CNT_LSB];
  wire [PG_W-1:0] pg_cnt_index = pg_cnt_slot[PG_CNT_LSB+:PG_W];
  wire [2:0] pg_cnt_field = dec_addr[4:2];
  wire pg_cnt_block = in_block(dec_addr, ADDR_PG_CNT, PG_CNT_BLOCK_LSB);
  wire dec_pg_cnt = pg_cnt_block
    && ({25'd0, pg_cnt_slot} < NUM_PGS)
    && (pg_cnt_field <= FIELD_PG_HDRM_WM);

  reg [APB_DATA_W-1:0] rd_pg_cnt;

  always @* begin
    rd_pg_cnt = {APB_DATA_W{1'b0}};
    case (pg_cnt_field)
      FIELD_PG_MIN: rd_pg_cnt[CNT_W-1:0] = cnt_pg_min[pg_cnt_index*CNT_W+:CNT_W];
      FIELD_PG_SHARED: rd_pg_cnt[CNT_W-1:0] = cnt_pg_shared[pg_cnt_index*CNT_W+:CNT_W];
      FIELD_PG_HDRM: rd_pg_cnt[CNT_W-1:0] = cnt_pg_hdrm[pg_cnt_index*CNT_W+:CNT_W];
      FIELD_PG_GHDRM: rd_pg_cnt[CNT_W-1:0] = cnt_pg_ghdrm[pg_cnt_index*CNT_W+:CNT_W];
      FIELD_PG_POOL: rd_pg_cnt[POOL_W-1:0] = cnt_pg_pool[pg_cnt_index*POOL_W+:POOL_W];
      FIELD_PG_HDRM_WM: rd_pg_cnt[CNT_W-1:0] = cnt_wm_pg_hdrm[pg_cnt_index*CNT_W+:CNT_W];
      default: rd_pg_cnt = {APB_DATA_W{1'b0}};
    endcase
  end

  // queue, pool and pipe counters
  wire [Q_CNT_BLOCK_LSB-1:PAIR_LSB] q_cnt_slot = dec_addr[Q_CNT_BLOCK_LSB-1:PAIR_LSB];
  wire [QUEUE_W-1:0] q_cnt_index = q_cnt_slot[PAIR_LSB+:QUEUE_W];
  wire q_cnt_block = in_block(dec_addr, ADDR_Q_CNT, Q_CNT_BLOCK_LSB);
  wire dec_q_cnt = q_cnt_block && ({25'd0, q_cnt_slot} < NUM_QUEUES);

  wire [POOL_W-1:0] pool_cnt_index = dec_addr[PAIR_LSB+:POOL_W];
  wire dec_pool_cnt = in_block(dec_addr, ADDR_POOL_CNT, POOL_CNT_BLOCK_LSB);

  // the second word of a queue or pool pair is its watermark
  wire pair_peak = dec_addr[2];

  wire [CNT_W-1:0] rd_q_cnt = pair_peak
    ? cnt_wm_q_depth[q_cnt_index*CNT_W+:CNT_W]
    : cnt_q_depth[q_cnt_index*CNT_W+:CNT_W];
  wire [CNT_W-1:0] rd_pool_cnt = pair_peak
    ? cnt_wm_pool_used[pool_cnt_index*CNT_W+:CNT_W]
    : cnt_pool_used[pool_cnt_index*CNT_W+:CNT_W];

  reg dec_pipe_cnt;
  reg [CNT_W-1:0] rd_pipe_cnt;

  always @* begin
    dec_pipe_cnt = 1'b1;
    rd_pipe_cnt  = {CNT_W{1'b0}};
    case (dec_addr)
      ADDR_GHDRM_USED: rd_pipe_cnt = cnt_ghdrm_used;
      ADDR_GHDRM_USED_WM: rd_pipe_cnt = cnt_wm_ghdrm_used;
      ADDR_TOTAL: rd_pipe_cnt = cnt_total;
      ADDR_TOTAL_WM: rd_pipe_cnt = cnt_wm_total;
      default: dec_pipe_cnt = 1'b0;
    endcase
  end

  // read data and response
  wire [CNT_W-1:0] rd_counter = ({CNT_W{dec_q_cnt}} & rd_q_cnt)
    | ({CNT_W{dec_pool_cnt}} & rd_pool_cnt)
    | ({CNT_W{dec_pipe_cnt}} & rd_pipe_cnt);
  wire [APB_DATA_W-1:0] rd_data = ({APB_DATA_W{dec_global}} & rd_global)
    | ({APB_DATA_W{dec_shadow | dec_active}} & rd_bank)
    | ({APB_DATA_W{dec_pg_cnt}} & rd_pg_cnt)
    | {{(APB_DATA_W - CNT_W) {1'b0}}, rd_counter}
    | {{(APB_DATA_W - CNT_W) {1'b0}}, {CNT_W{dec_shadow_ecn | dec_active_ecn}} & rd_ecn}
    | ({APB_DATA_W{dec_status}} & rd_status)
    | rd_stat;

  wire dec_counter = dec_pg_cnt | dec_q_cnt | dec_pool_cnt | dec_pipe_cnt;
  wire dec_hit = dec_global | dec_shadow | dec_active | dec_shadow_ecn | dec_active_ecn | dec_counter
    | dec_status | stat_hit;
  wire dec_read_only = (dec_global & dec_global_ro) | dec_active | dec_active_ecn | dec_counter
    | dec_status;
  wire dec_err = !dec_hit || (pwrite && dec_read_only);

  wire [WR_W-1:0] dec_wmask;

  genvar bit_index;

  generate
    for (bit_index = 0; bit_index < WR_W; bit_index = bit_index + 1) begin : g_wmask
      assign dec_wmask[bit_index] = pstrb[bit_index>>3];
    end
  endgenerate

  // the completing clock works from these flops alone
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_done_q <= 1'b0;
      apb_write_q <= 1'b0;
      apb_err_q <= 1'b0;
      apb_addr_q <= {(APB_ADDR_W - 2) {1'b0}};
      apb_wdata_q <= {WR_W{1'b0}};
      apb_wmask_q <= {WR_W{1'b0}};
      apb_rdata_q <= {APB_DATA_W{1'b0}};
      apb_shadow_q <= 1'b0;
      apb_pg_q <= {PG_W{1'b0}};
      apb_field_q <= 3'd0;
      apb_ecn_q <= 1'b0;
      apb_queue_q <= {QUEUE_W{1'b0}};
      apb_ecn_field_q <= {ECN_FIELD_W{1'b0}};
    end else begin
      apb_done_q  <= apb_start;
      apb_write_q <= apb_start && pwrite && !dec_err;
      apb_err_q   <= apb_start && dec_err;
      apb_rdata_q <= (apb_start && !pwrite && !dec_err) ? rd_data : {APB_DATA_W{1'b0}};
      if (apb_start) begin
        apb_addr_q <= paddr[APB_ADDR_W-1:2];
        apb_wdata_q <= pwdata[WR_W-1:0] & dec_wmask;
        apb_wmask_q <= dec_wmask;
        apb_shadow_q <= dec_shadow;
        apb_pg_q <= bank_pg;
        apb_field_q <= bank_field;
        apb_ecn_q <= dec_shadow_ecn;
        apb_queue_q <= bank_queue;
        apb_ecn_field_q <= ecn_field;
      end
    end
  end

  assign pready  = apb_done_q & ready;
  assign prdata  = apb_rdata_q;
  assign pslverr = apb_err_q;

  // completing clock
  wire wr_fire = apb_done_q & ready & apb_write_q;
  wire [APB_ADDR_W-1:0] wr_addr = {apb_addr_q, 2'b00};
  wire [WR_W-1:0] wr_data = apb_wdata_q;
  wire [WR_W-1:0] wr_keep = ~apb_wmask_q;
  wire [1:0] wr_pool_size_index = wr_addr[3:2];
  wire wr_pool_size = wr_fire && in_block(wr_addr, ADDR_POOL_SIZE, POOL_SIZE_BLOCK_LSB);
  wire wr_shadow = wr_fire && apb_shadow_q;
  wire [PORT_W-1:0] wr_port = wr_addr[2+:PORT_W];
  wire wr_crd_shr_size = wr_fire && in_block(wr_addr, ADDR_CRD_SHR_SIZE, PORT_BLOCK_LSB);

  // port mode and enable, and the enabled ports from the same edge
  wire wr_port_mode = wr_fire && (wr_addr == ADDR_PORT_MODE);
  wire wr_port_enable = wr_fire && (wr_addr == ADDR_PORT_ENABLE);
  wire [MODE_W-1:0] port_mode_next = wr_port_mode
    ? (reg_port_mode_q & wr_keep[MODE_W-1:0]) | wr_data[MODE_W-1:0]
    : reg_port_mode_q;
  wire [NUM_PORTS-1:0] port_enable_next = wr_port_enable
    ? (reg_port_enable_q & wr_keep[NUM_PORTS-1:0]) | wr_data[NUM_PORTS-1:0]
    : reg_port_enable_q;

  reg [NUM_PORTS-1:0] port_mode_mask;

  always @* begin
    case (port_mode_next)
      MODE_16X50G: port_mode_mask = MODE_MASK_16X50G[NUM_PORTS-1:0];
      MODE_8X100G: port_mode_mask = MODE_MASK_8X100G[NUM_PORTS-1:0];
      MODE_2X400G: port_mode_mask = MODE_MASK_2X400G[NUM_PORTS-1:0];
      default: port_mode_mask = {NUM_PORTS{1'b0}};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_port_mode_q <= MODE_16X50G;
      reg_port_enable_q <= {NUM_PORTS{1'b1}};
      reg_port_en_q <= {NUM_PORTS{1'b1}};
    end else begin
      reg_port_mode_q <= port_mode_next;
      reg_port_enable_q <= port_enable_next;
      reg_port_en_q <= port_enable_next & port_mode_mask;
    end
  end

  // quanta per clock, with their values of the next clock like the port mode;
  // one write line each, so that line coverage shows which are written
  reg [QPC_W-1:0] qpc_50g_next;
  reg [QPC_W-1:0] qpc_100g_next;
  reg [QPC_W-1:0] qpc_400g_next;

  always @* begin
    qpc_50g_next = reg_qpc_50g_q;
    qpc_100g_next = reg_qpc_100g_q;
    qpc_400g_next = reg_qpc_400g_q;
    if (wr_fire) begin
      case (wr_addr)
        ADDR_QPC_50G: begin
          qpc_50g_next = (reg_qpc_50g_q & wr_keep[QPC_W-1:0]) | wr_data[QPC_W-1:0];
        end
        ADDR_QPC_100G: begin
          qpc_100g_next = (reg_qpc_100g_q & wr_keep[QPC_W-1:0]) | wr_data[QPC_W-1:0];
        end
        ADDR_QPC_400G: begin
          qpc_400g_next = (reg_qpc_400g_q & wr_keep[QPC_W-1:0]) | wr_data[QPC_W-1:0];
        end
        default: begin
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_qpc_50g_q <= QPC_50G;
      reg_qpc_100g_q <= QPC_100G;
      reg_qpc_400g_q <= QPC_400G;
    end else begin
      reg_qpc_50g_q <= qpc_50g_next;
      reg_qpc_100g_q <= qpc_100g_next;
      reg_qpc_400g_q <= qpc_400g_next;
    end
  end

  // other global settings
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ghdrm_size_q <= RESET_GHDRM_SIZE;
      reg_pause_time_q <= RESET_PAUSE_TIME;
      reg_min_gap_q <= RESET_MIN_GAP;
      reg_pool_size_q <= {{((NUM_POOLS - 1) * CNT_W) {1'b0}}, RESET_POOL0_SIZE};
      reg_rx_mode_q <= {NUM_PORTS{RX_MODE_PFC}};
      reg_crd_rsv_size_q <= RESET_CRD_RSV_SIZE;
      reg_crd_shr_size_q <= {NUM_PORTS{RESET_CRD_SHR_SIZE}};
      reg_elig_rsv_thr_q <= RESET_ELIG_THR;
      reg_elig_shr_thr_q <= RESET_ELIG_THR;
      reg_wd_en_q <= 1'b0;
      reg_wd_drop_q <= 1'b0;
      reg_wd_tick_q <= RESET_WD_TICK;
      reg_wd_limit_q <= RESET_WD_LIMIT;
      reg_wd_restore_q <= RESET_WD_RESTORE;
      int_enable_q <= {INT_W{1'b0}};
    end else if (wr_fire) begin
      case (wr_addr)
        ADDR_GHDRM_SIZE: begin
          reg_ghdrm_size_q <= (reg_ghdrm_size_q & wr_keep[CNT_W-1:0]) | wr_data[CNT_W-1:0];
        end
        ADDR_PAUSE_TIME: begin
          reg_pause_time_q <= (reg_pause_time_q & wr_keep[TIME_W-1:0]) | wr_data[TIME_W-1:0];
        end
        ADDR_MIN_GAP: begin
          reg_min_gap_q <= (reg_min_gap_q & wr_keep[CNT_W-1:0]) | wr_data[CNT_W-1:0];
        end
        ADDR_INT_ENABLE: begin
          int_enable_q <= (int_enable_q & wr_keep[INT_W-1:0]) | wr_data[INT_W-1:0];
        end
        ADDR_RX_MODE: begin
          reg_rx_mode_q <= (reg_rx_mode_q & wr_keep[NUM_PORTS*RX_MODE_W-1:0])
            | wr_data[NUM_PORTS*RX_MODE_W-1:0];
        end
        ADDR_CRD_RSV_SIZE: begin
          reg_crd_rsv_size_q <= (reg_crd_rsv_size_q & wr_keep[CRD_W-1:0]) | wr_data[CRD_W-1:0];
        end
        ADDR_ELIG_RSV_THR: begin
          reg_elig_rsv_thr_q <= (reg_elig_rsv_thr_q & wr_keep[CRD_W-1:0]) | wr_data[CRD_W-1:0];
        end
        ADDR_ELIG_SHR_THR: begin
          reg_elig_shr_thr_q <= (reg_elig_shr_thr_q & wr_keep[CRD_W-1:0]) | wr_data[CRD_W-1:0];
        end
        ADDR_WD_CFG: begin
          reg_wd_en_q   <= (reg_wd_en_q & wr_keep[WD_EN_BIT]) | wr_data[WD_EN_BIT];
          reg_wd_drop_q <= (reg_wd_drop_q & wr_keep[WD_DROP_BIT]) | wr_data[WD_DROP_BIT];
        end
        ADDR_WD_TICK: begin
          reg_wd_tick_q <= (reg_wd_tick_q & wr_keep[WD_W-1:0]) | wr_data[WD_W-1:0];
        end
        ADDR_WD_LIMIT: begin
          reg_wd_limit_q <= (reg_wd_limit_q & wr_keep[WD_W-1:0]) | wr_data[WD_W-1:0];
        end
        ADDR_WD_RESTORE: begin
          reg_wd_restore_q <= (reg_wd_restore_q & wr_keep[WD_W-1:0]) | wr_data[WD_W-1:0];
        end
        default: begin
          if (wr_pool_size) begin
            reg_pool_size_q[wr_pool_size_index*CNT_W+:CNT_W] <=
              (reg_pool_size_q[wr_pool_size_index*CNT_W+:CNT_W] & wr_keep[CNT_W-1:0])
              | wr_data[CNT_W-1:0];
          end
          if (wr_crd_shr_size) begin
            reg_crd_shr_size_q[wr_port*CRD_W+:CRD_W] <=
              (reg_crd_shr_size_q[wr_port*CRD_W+:CRD_W] & wr_keep[CRD_W-1:0])
              | wr_data[CRD_W-1:0];
          end
        end
      endcase
    end
  end

  // interrupt causes, where a cause raised in the clearing clock stays latched
  reg [INT_W-1:0] int_raise;

  always @* begin
    int_raise = {INT_W{1'b0}};
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      int_raise[INT_LOSSLESS_DROP] = int_raise[INT_LOSSLESS_DROP] | adm_evt_lossless_drop[lane];
      int_raise[INT_REL_UFLOW] = int_raise[INT_REL_UFLOW]
        | (rel_rsp_valid[lane] & rel_rsp_uflow[lane]);
    end
    int_raise[INT_CRD_ERR]   = egr_evt_crd_err;
    int_raise[INT_WD_STORM]  = |egr_evt_storm;
    int_raise[INT_RX_REJECT] = pfcrx_evt_valid && (pfcrx_evt_reason != RX_REASON_NONE);
  end

  wire wr_int_status = wr_fire && (wr_addr == ADDR_INT_STATUS);
  wire [INT_W-1:0] int_clear = wr_int_status ? wr_data[INT_W-1:0] : {INT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= {INT_W{1'b0}};
    end else begin
      int_status_q <= (int_status_q & ~int_clear) | int_raise;
    end
  end

  assign irq = |(int_status_q & int_enable_q);

  // watermark clear, issued in the clock after the write completes
  wire [WM_KIND_W-1:0] wr_wm_kind = wr_data[WM_KIND_W-1:0];
  wire [WM_INDEX_W-1:0] wr_wm_index = wr_data[WM_INDEX_LSB+:WM_INDEX_W];

  reg wr_wm_known;

  // an unknown kind, or an index past the end of its kind, clears nothing
  always @* begin
    case (wr_wm_kind)
      WM_PG_HDRM: wr_wm_known = ({24'd0, wr_wm_index} < NUM_PGS);
      WM_QUEUE: wr_wm_known = ({24'd0, wr_wm_index} < NUM_QUEUES);
      WM_POOL: wr_wm_known = ({24'd0, wr_wm_index} < NUM_POOLS);
      WM_GHDRM, WM_TOTAL, WM_ALL: wr_wm_known = 1'b1;
      default: wr_wm_known = 1'b0;
    endcase
  end

  wire wr_wm_clear = wr_fire && (wr_addr == ADDR_WM_CLEAR) && apb_wmask_q[0] && wr_wm_known;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wm_clr_valid_q <= 1'b0;
      wm_clr_kind_q  <= {WM_KIND_W{1'b0}};
      wm_clr_index_q <= {PG_W{1'b0}};
    end else begin
      wm_clr_valid_q <= wr_wm_clear;
      if (wr_wm_clear) begin
        wm_clr_kind_q  <= wr_wm_kind;
        wm_clr_index_q <= wr_wm_index[PG_W-1:0];
      end
    end
  end

  assign wm_clr_valid = wm_clr_valid_q;
  assign wm_clr_kind  = wm_clr_kind_q;
  assign wm_clr_index = wm_clr_index_q;

  // threshold banks
  wire wr_commit = wr_fire && (wr_addr == ADDR_COMMIT);
  wire [NUM_PORTS-1:0] bank_commit = wr_commit ? wr_data[NUM_PORTS-1:0] : {NUM_PORTS{1'b0}};

  slb_csr_bank #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_bank (
    .clk(clk),
    .rst_n(rst_n),
    .wr_pg(apb_pg_q),
    .wr_min_limit(wr_shadow && (apb_field_q == FIELD_MIN_LIMIT)),
    .wr_hdrm_limit(wr_shadow && (apb_field_q == FIELD_HDRM_LIMIT)),
    .wr_xoff_thr(wr_shadow && (apb_field_q == FIELD_XOFF_THR)),
    .wr_xon_thr(wr_shadow && (apb_field_q == FIELD_XON_THR)),
    .wr_pg_cfg(wr_shadow && (apb_field_q == FIELD_PG_CFG)),
    .wr_limit(wr_data[CNT_W-1:0]),
    .wr_limit_mask(apb_wmask_q[CNT_W-1:0]),
    .wr_alpha(wr_data[CFG_ALPHA_LSB+:ALPHA_W]),
    .wr_alpha_mask(apb_wmask_q[CFG_ALPHA_LSB+:ALPHA_W]),
    .wr_pool(wr_data[CFG_POOL_LSB+:POOL_W]),
    .wr_pool_mask(apb_wmask_q[CFG_POOL_LSB+:POOL_W]),
    .wr_lossless(wr_data[CFG_LOSSLESS_BIT]),
    .wr_lossless_mask(apb_wmask_q[CFG_LOSSLESS_BIT]),
    .commit(bank_commit),
    .shadow_min_limit(shadow_min_limit),
    .shadow_hdrm_limit(shadow_hdrm_limit),
    .shadow_xoff_thr(shadow_xoff_thr),
    .shadow_xon_thr(shadow_xon_thr),
    .shadow_alpha(shadow_alpha),
    .shadow_pool(shadow_pool),
    .shadow_lossless(shadow_lossless),
    .cfg_min_limit(cfg_min_limit),
    .cfg_hdrm_limit(cfg_hdrm_limit),
    .cfg_xoff_thr(cfg_xoff_thr),
    .cfg_xon_thr(cfg_xon_thr),
    .cfg_alpha(cfg_alpha),
    .cfg_pool(cfg_pool),
    .cfg_lossless(cfg_lossless)
  );

  slb_csr_ecn #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_ecn (
    .clk(clk),
    .rst_n(rst_n),
    .wr_queue(apb_queue_q),
    .wr_field(apb_ecn_field_q),
    .wr_enable(wr_fire && apb_ecn_q),
    .wr_data(wr_data[CNT_W-1:0]),
    .wr_mask(apb_wmask_q[CNT_W-1:0]),
    .commit(bank_commit),
    .rd_queue(bank_queue),
    .rd_field(ecn_field),
    .rd_active(dec_in_active),
    .rd_data(rd_ecn),
    .cfg_ecn_kmin(cfg_ecn_kmin),
    .cfg_ecn_kmax(cfg_ecn_kmax),
    .cfg_ecn_pmax(cfg_ecn_pmax),
    .cfg_ecn_slope(cfg_ecn_slope)
  );

  // statistics, written with byte strobes or cleared all at once
  wire stat_start = apb_start && pwrite;
  wire stat_clear = stat_start && (dec_addr == ADDR_STAT_CLEAR) && pstrb[0] && pwdata[0];

  slb_csr_stat #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_stat (
    .clk(clk),
    .rst_n(rst_n),
    .ready(ready),
    .adm_req_valid(adm_req_valid),
    .adm_req_in_port(adm_req_in_port),
    .adm_req_prio(adm_req_prio),
    .adm_rsp_valid(adm_rsp_valid),
    .adm_rsp_admit(adm_rsp_admit),
    .adm_rsp_reason(adm_rsp_reason),
    .rel_req_valid(rel_req_valid),
    .rel_req_eg_port(rel_req_eg_port),
    .rel_req_tc(rel_req_tc),
    .rel_rsp_valid(rel_rsp_valid),
    .rel_rsp_ce(rel_rsp_ce),
    .pfc_req_valid(pfc_req_valid),
    .pfc_req_ready(pfc_req_ready),
    .pfcrx_evt_valid(pfcrx_evt_valid),
    .pfcrx_evt_port(pfcrx_evt_port),
    .pfcrx_evt_reason(pfcrx_evt_reason),
    .pfcrx_evt_pause(pfcrx_evt_pause),
    .egr_evt_storm(egr_evt_storm),
    .rd_addr(dec_addr),
    .rd_hit(stat_hit),
    .rd_data(rd_stat),
    .wr_start(stat_start),
    .wr_data(pwdata),
    .wr_mask(dec_wmask),
    .clear_start(stat_clear)
  );

  // configuration outputs
  assign cfg_port_mode = reg_port_mode_q;
  assign cfg_port_en = reg_port_en_q;
  assign cfg_pool_size = reg_pool_size_q;
  assign cfg_ghdrm_size = reg_ghdrm_size_q;
  assign cfg_pause_time = reg_pause_time_q;
  assign cfg_min_gap = reg_min_gap_q;
  assign cfg_qpc_50g = reg_qpc_50g_q;
  assign cfg_qpc_100g = reg_qpc_100g_q;
  assign cfg_qpc_400g = reg_qpc_400g_q;
  assign cfg_port_mode_next = port_mode_next;
  assign cfg_qpc_50g_next = qpc_50g_next;
  assign cfg_qpc_100g_next = qpc_100g_next;
  assign cfg_qpc_400g_next = qpc_400g_next;
  assign cfg_rx_mode = reg_rx_mode_q;
  assign cfg_crd_rsv_size = reg_crd_rsv_size_q;
  assign cfg_crd_shr_size = reg_crd_shr_size_q;
  assign cfg_elig_rsv_thr = reg_elig_rsv_thr_q;
  assign cfg_elig_shr_thr = reg_elig_shr_thr_q;
  assign cfg_wd_en = reg_wd_en_q;
  assign cfg_wd_drop = reg_wd_drop_q;
  assign cfg_wd_tick = reg_wd_tick_q;
  assign cfg_wd_limit = reg_wd_limit_q;
  assign cfg_wd_restore = reg_wd_restore_q;

endmodule
