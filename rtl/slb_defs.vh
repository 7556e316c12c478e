// included inside every module body, after its NUM_PORTS and NUM_PRIOS parameters

// every module uses only some of these names
/* verilator lint_off UNUSEDPARAM */

// sizes
localparam NUM_LANES = 3;
localparam NUM_POOLS = 4;
localparam NUM_PGS = NUM_PORTS * NUM_PRIOS;
localparam NUM_QUEUES = NUM_PORTS * NUM_PRIOS;
localparam PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
localparam PRIO_W = (NUM_PRIOS > 1) ? $clog2(NUM_PRIOS) : 1;
localparam PG_W = PORT_W + PRIO_W;
localparam QUEUE_W = PORT_W + PRIO_W;
localparam POOL_W = 2;

// packet lengths in cells
localparam LEN_W = 8;
localparam CELL_W = 6;
localparam MAX_CELLS = 63;

// counters
localparam CNT_W = 16;
localparam BUFFER_CELLS = 32768;

// alpha code a gives alpha = 2^(a - ALPHA_ONE)
localparam ALPHA_W = 4;
localparam ALPHA_ONE = 7;
localparam ALPHA_MAX = 10;

// admission buckets
localparam BUCKET_W = 2;
localparam BUCKET_MIN = 2'd0;
localparam BUCKET_SHARED = 2'd1;
localparam BUCKET_HDRM = 2'd2;
localparam BUCKET_GHDRM = 2'd3;

// drop reasons
localparam REASON_W = 3;
localparam REASON_NONE = 3'd0;
localparam REASON_BAD_LEN = 3'd1;
localparam REASON_PORT_OFF = 3'd2;
localparam REASON_BUF_FULL = 3'd3;
localparam REASON_LOSSY = 3'd4;
localparam REASON_LOSSLESS = 3'd5;

// pipeline latencies in clocks
localparam ADM_LATENCY = 4;
localparam REL_LATENCY = 6;

// port modes
localparam MODE_W = 2;
localparam MODE_16X50G = 2'd0;
localparam MODE_8X100G = 2'd1;
localparam MODE_2X400G = 2'd2;

// pfc
localparam TIME_W = 16;
localparam FRAC_W = 24;
localparam QPC_W = 26;
localparam QPC_50G = 26'h0341556;
localparam QPC_100G = 26'h0682AAB;
localparam QPC_400G = 26'h1A0AAAB;
localparam YIELD_W = 2;

// mac control receive stream
localparam RX_DATA_W = 64;
localparam RX_KEEP_W = 8;
localparam RX_USER_W = PORT_W + 1;

// mac control frames, fcs removed
localparam RX_FRAME_BYTES = 60;
localparam [47:0] MAC_CTRL_DA = 48'h0180_C200_0001;
localparam [15:0] MAC_CTRL_ETHERTYPE = 16'h8808;
localparam [15:0] OPCODE_PFC = 16'h0101;
localparam [15:0] OPCODE_PAUSE = 16'h0001;

// receive modes
localparam RX_MODE_W = 2;
localparam RX_MODE_OFF = 2'd0;
localparam RX_MODE_PAUSE = 2'd1;
localparam RX_MODE_PFC = 2'd2;

// frame reject reasons
localparam RX_REASON_W = 3;
localparam RX_REASON_NONE = 3'd0;
localparam RX_REASON_BAD = 3'd1;
localparam RX_REASON_LENGTH = 3'd2;
localparam RX_REASON_DA = 3'd3;
localparam RX_REASON_ETHERTYPE = 3'd4;
localparam RX_REASON_OPCODE = 3'd5;
localparam RX_REASON_MODE = 3'd6;
localparam RX_REASONS = 6;

// pause timers, signed remaining quanta
localparam TIMER_W = TIME_W + 2;

// tx fifo credits in cells
localparam CRD_W = 12;
localparam CRD_RSV_RESET = 384;
localparam CRD_SHR_RESET = 1024;
localparam ELIG_THR_RESET = 378;

// pfc watchdog
localparam WD_W = 16;
localparam WD_TICK_RESET = 480;
localparam WD_LIMIT_RESET = 200;
localparam WD_RESTORE_RESET = 200;

// statistics
localparam STAT_W = 32;
localparam DROP_REASONS = 5;

// interrupt causes
localparam INT_W = 5;
localparam INT_LOSSLESS_DROP = 0;
localparam INT_REL_UFLOW = 1;
localparam INT_CRD_ERR = 2;
localparam INT_WD_STORM = 3;
localparam INT_RX_REJECT = 4;

// apb
localparam APB_ADDR_W = 16;
localparam APB_DATA_W = 32;
localparam APB_STRB_W = 4;

// watermark kinds for a clear
localparam WM_KIND_W = 3;
localparam WM_PG_HDRM = 3'd0;
localparam WM_QUEUE = 3'd1;
localparam WM_POOL = 3'd2;
localparam WM_GHDRM = 3'd3;
localparam WM_TOTAL = 3'd4;
localparam WM_ALL = 3'd7;

// ecn marking, probability in units of 2^-16 and slope in units of 2^-24 per cell
localparam ECN_PROB_W = 16;
localparam ECN_SLOPE_SHIFT = 8;
localparam ECN_FIELD_W = 2;
localparam ECN_FIELD_KMIN = 2'd0;
localparam ECN_FIELD_KMAX = 2'd1;
localparam ECN_FIELD_PMAX = 2'd2;
localparam ECN_FIELD_SLOPE = 2'd3;

// ecn draw lfsr of each release lane, seeds packed by lane
localparam ECN_LFSR_W = 32;
localparam [ECN_LFSR_W-1:0] ECN_LFSR_POLY = 32'h8020_0003;
localparam ECN_LFSR_STEPS = 16;
localparam [NUM_LANES*ECN_LFSR_W-1:0] ECN_LFSR_SEEDS = {
  32'h2468_ACE0, 32'h1357_9BDF, 32'hACE1_2461
};
/* verilator lint_on UNUSEDPARAM */
