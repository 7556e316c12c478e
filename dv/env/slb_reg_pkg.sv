package slb_reg_pkg;

  // global registers
  localparam bit [15:0] REG_ID = 16'h0000;
  localparam bit [15:0] REG_PORT_MODE = 16'h0008;
  localparam bit [15:0] REG_PORT_ENABLE = 16'h000C;
  localparam bit [15:0] REG_COMMIT = 16'h0010;
  localparam bit [15:0] REG_GHDRM_SIZE = 16'h0014;
  localparam bit [15:0] REG_PAUSE_TIME = 16'h0018;
  localparam bit [15:0] REG_MIN_GAP = 16'h001C;
  localparam bit [15:0] REG_POOL_SIZE = 16'h0020;
  localparam bit [15:0] REG_QPC_50G = 16'h0030;
  localparam bit [15:0] REG_QPC_100G = 16'h0034;
  localparam bit [15:0] REG_QPC_400G = 16'h0038;
  localparam bit [15:0] REG_INT_STATUS = 16'h0040;
  localparam bit [15:0] REG_INT_ENABLE = 16'h0044;
  localparam bit [15:0] REG_WM_CLEAR = 16'h0048;
  localparam bit [15:0] REG_STAT_CLEAR = 16'h004C;
  localparam bit [15:0] REG_PFC_STATE = 16'h0080;

  // receive, credits and watchdog
  localparam bit [15:0] REG_RX_MODE = 16'h0050;
  localparam bit [15:0] REG_CRD_RSV_SIZE = 16'h0054;
  localparam bit [15:0] REG_ELIG_RSV_THR = 16'h0058;
  localparam bit [15:0] REG_ELIG_SHR_THR = 16'h005C;
  localparam bit [15:0] REG_WD_CFG = 16'h0060;
  localparam bit [15:0] REG_WD_TICK = 16'h0064;
  localparam bit [15:0] REG_WD_LIMIT = 16'h0068;
  localparam bit [15:0] REG_WD_RESTORE = 16'h006C;
  localparam bit [15:0] REG_CRD_SHR_SIZE = 16'h00C0;
  localparam bit [15:0] REG_PAUSE_STATE = 16'h0100;
  localparam bit [15:0] REG_CRD_SHR_USED = 16'h0140;
  localparam bit [15:0] REG_CRD_USED = 16'h0200;

  // per-pg threshold offsets
  localparam bit [15:0] PG_MIN_LIMIT = 16'h00;
  localparam bit [15:0] PG_HDRM_LIMIT = 16'h04;
  localparam bit [15:0] PG_XOFF_THR = 16'h08;
  localparam bit [15:0] PG_XON_THR = 16'h0C;
  localparam bit [15:0] PG_CFG = 16'h10;
  localparam bit [15:0] SHADOW_BASE = 16'h1000;
  localparam bit [15:0] ACTIVE_BASE = 16'h3000;

  // counters and watermarks
  localparam bit [15:0] CNT_PG_BASE = 16'h8000;
  localparam bit [15:0] CNT_PG_MIN = 16'h00;
  localparam bit [15:0] CNT_PG_SHARED = 16'h04;
  localparam bit [15:0] CNT_PG_HDRM = 16'h08;
  localparam bit [15:0] CNT_PG_GHDRM = 16'h0C;
  localparam bit [15:0] CNT_PG_POOL = 16'h10;
  localparam bit [15:0] CNT_PG_HDRM_WM = 16'h14;
  localparam bit [15:0] CNT_Q_BASE = 16'h9000;
  localparam bit [15:0] CNT_POOL_BASE = 16'h9400;
  localparam bit [15:0] CNT_GHDRM_USED = 16'h9420;
  localparam bit [15:0] CNT_GHDRM_USED_WM = 16'h9424;
  localparam bit [15:0] CNT_TOTAL = 16'h9428;
  localparam bit [15:0] CNT_TOTAL_WM = 16'h942C;

  // statistics, by pg, queue, port or reason
  localparam bit [15:0] STAT_DROP_PG = 16'hA000;
  localparam bit [15:0] STAT_ECN_MARK = 16'hA200;
  localparam bit [15:0] STAT_PFC_TX = 16'hA400;
  localparam bit [15:0] STAT_PFC_RX = 16'hA440;
  localparam bit [15:0] STAT_PAUSE_RX = 16'hA480;
  localparam bit [15:0] STAT_RX_REJECT = 16'hA4C0;
  localparam bit [15:0] STAT_WD_STORM = 16'hA500;
  localparam bit [15:0] STAT_DROP_REASON = 16'hA540;
  localparam bit [15:0] STAT_REJECT_REASON = 16'hA560;
  localparam int STAT_DROP_REASONS = 5;
  localparam int STAT_REJECT_REASONS = 6;

  // field values
  localparam int MODE_16X50G = 0;
  localparam int MODE_8X100G = 1;
  localparam int MODE_2X400G = 2;
  localparam int MODE_NONE = 3;
  localparam int WM_PG_HDRM = 0;
  localparam int WM_QUEUE = 1;
  localparam int WM_POOL = 2;
  localparam int WM_GHDRM = 3;
  localparam int WM_TOTAL = 4;
  localparam int WM_ALL = 7;
  localparam int INT_LOSSLESS_DROP = 0;
  localparam int INT_REL_UFLOW = 1;
  localparam int INT_CRD_ERR = 2;
  localparam int INT_WD_STORM = 3;
  localparam int INT_RX_REJECT = 4;
  localparam int RX_MODE_OFF = 0;
  localparam int RX_MODE_PAUSE = 1;
  localparam int RX_MODE_PFC = 2;
  localparam int WD_ENABLE = 1;
  localparam int WD_DROP = 2;

  // reset values
  localparam int RST_MIN_LIMIT = 32;
  localparam int RST_HDRM_LIMIT = 32;
  localparam int RST_XOFF_THR = 512;
  localparam int RST_XON_THR = 256;
  localparam int RST_ALPHA = 7;
  localparam int RST_POOL0_SIZE = 20480;
  localparam int RST_GHDRM_SIZE = 4096;
  localparam int BUFFER_CELLS = 32768;

  // encodings
  localparam int BUCKET_MIN = 0;
  localparam int BUCKET_SHARED = 1;
  localparam int BUCKET_HDRM = 2;
  localparam int BUCKET_GHDRM = 3;
  localparam int REASON_NONE = 0;
  localparam int REASON_BAD_LEN = 1;
  localparam int REASON_PORT_OFF = 2;
  localparam int REASON_BUF_FULL = 3;
  localparam int REASON_LOSSY = 4;
  localparam int REASON_LOSSLESS = 5;
  localparam int REJECT_BAD = 1;
  localparam int REJECT_LENGTH = 2;
  localparam int REJECT_DA = 3;
  localparam int REJECT_ETHERTYPE = 4;
  localparam int REJECT_OPCODE = 5;
  localparam int REJECT_MODE = 6;
  localparam int RST_CRD_RSV_SIZE = 384;
  localparam int RST_CRD_SHR_SIZE = 1024;
  localparam int RST_ELIG_THR = 378;

  function automatic bit [15:0] shadow_addr(int port, int prio, bit [15:0] offset);
    return SHADOW_BASE + 16'(port * 'h200) + 16'(prio * 'h20) + offset;
  endfunction

  function automatic bit [15:0] active_addr(int port, int prio, bit [15:0] offset);
    return ACTIVE_BASE + 16'(port * 'h200) + 16'(prio * 'h20) + offset;
  endfunction

  function automatic bit [15:0] pg_cnt_addr(int pg, bit [15:0] offset);
    return CNT_PG_BASE + 16'(pg * 'h20) + offset;
  endfunction

  function automatic bit [15:0] queue_addr(int queue, bit watermark = 0);
    return CNT_Q_BASE + 16'(queue * 8) + (watermark ? 16'h4 : 16'h0);
  endfunction

  function automatic bit [15:0] pool_addr(int pool, bit watermark = 0);
    return CNT_POOL_BASE + 16'(pool * 8) + (watermark ? 16'h4 : 16'h0);
  endfunction

  function automatic bit [15:0] pool_size_addr(int pool);
    return REG_POOL_SIZE + 16'(pool * 4);
  endfunction

  function automatic bit [15:0] pfc_state_addr(int port);
    return REG_PFC_STATE + 16'(port * 4);
  endfunction

  // entry is a pg, queue, port or reason, after the base of its register block
  function automatic bit [15:0] entry_addr(bit [15:0] base, int entry);
    return base + 16'(entry * 4);
  endfunction

  function automatic bit [15:0] crd_used_addr(int queue);
    return REG_CRD_USED + 16'(queue * 4);
  endfunction

  function automatic bit [31:0] pg_cfg_value(int alpha, int pool, bit lossless);
    return {23'd0, lossless, 2'd0, 2'(pool), 4'(alpha)};
  endfunction

endpackage
