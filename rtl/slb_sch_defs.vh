// included inside every scheduler module body, after its NUM_PORTS and NUM_PRIOS parameters

// every module uses only some of these names
/* verilator lint_off UNUSEDPARAM */

// sizes
localparam NUM_LANES = 3;
localparam NUM_QUEUES = NUM_PORTS * NUM_PRIOS;
localparam PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
localparam PRIO_W = (NUM_PRIOS > 1) ? $clog2(NUM_PRIOS) : 1;
localparam QUEUE_W = PORT_W + PRIO_W;

// packets per queue and per candidate
localparam COUNT_W = 16;
localparam [COUNT_W-1:0] COUNT_MAX = 16'hFFFF;
localparam PKTS_W = 2;
localparam OUT_W = 7;
localparam OUT_LIMIT = 64;

// byte fields
localparam BYTES_W = 14;
localparam EST_W = 14;
localparam [EST_W-1:0] EST_RESET = 14'd1024;
localparam [EST_W-1:0] EST_MIN = 14'd1;
localparam QUANTUM_W = 16;
localparam [QUANTUM_W-1:0] QUANTUM_RESET = 16'd2048;
localparam [QUANTUM_W-1:0] QUANTUM_MIN = 16'd256;
localparam OVERHEAD_W = 8;
localparam [OVERHEAD_W-1:0] OVERHEAD_RESET = 8'd20;

// report correction, bytes + overhead - estimate, signed
localparam CORR_W = 16;

// dwrr deficit, signed bytes, saturating
localparam DEFICIT_W = 24;

// token buckets, signed bytes with RATE_FRAC_W fraction bits, saturating low
localparam RATE_W = 24;
localparam RATE_FRAC_W = 16;
localparam [RATE_W-1:0] RATE_RESET = 24'h682AAB;
localparam BURST_W = 20;
localparam [BURST_W-1:0] BURST_RESET = 20'd16384;
localparam BUCKET_INT_W = 22;
localparam BUCKET_W = BUCKET_INT_W + RATE_FRAC_W;

// statistics
localparam STAT_W = 32;

// interrupt causes
localparam INT_W = 3;
localparam INT_ENQ_FULL = 0;
localparam INT_RPT_UNEXPECTED = 1;
localparam INT_RPT_ZERO = 2;

// apb
localparam APB_ADDR_W = 16;
localparam APB_DATA_W = 32;
localparam APB_STRB_W = 4;

// register map
localparam [APB_DATA_W-1:0] SCH_ID = 32'h534C_5301;
localparam [APB_ADDR_W-1:0] ADDR_ID = 16'h0000;
localparam [APB_ADDR_W-1:0] ADDR_PARAMS = 16'h0004;
localparam [APB_ADDR_W-1:0] ADDR_OVERHEAD = 16'h0010;
localparam [APB_ADDR_W-1:0] ADDR_INT_STATUS = 16'h0040;
localparam [APB_ADDR_W-1:0] ADDR_INT_ENABLE = 16'h0044;
localparam [APB_ADDR_W-1:0] ADDR_STAT_CLEAR = 16'h004C;
localparam [APB_ADDR_W-1:0] ADDR_PORT_BASE = 16'h0100;
localparam PORT_STRIDE = 16'h0010;
localparam [APB_ADDR_W-1:0] ADDR_QUEUE_BASE = 16'h1000;
localparam QUEUE_STRIDE = 16'h0020;
localparam [APB_ADDR_W-1:0] ADDR_STAT_NORMAL = 16'h4000;
localparam [APB_ADDR_W-1:0] ADDR_STAT_DISCARD = 16'h4200;
localparam [APB_ADDR_W-1:0] ADDR_STAT_BYTES = 16'h4400;

// offsets within a port's registers
localparam [APB_ADDR_W-1:0] PORT_SHAPER = 16'h0000;
localparam [APB_ADDR_W-1:0] PORT_RATE = 16'h0004;
localparam [APB_ADDR_W-1:0] PORT_BURST = 16'h0008;
localparam [APB_ADDR_W-1:0] PORT_BUCKET = 16'h000C;

// offsets within a queue's registers
localparam [APB_ADDR_W-1:0] Q_CFG = 16'h0000;
localparam [APB_ADDR_W-1:0] Q_QUANTUM = 16'h0004;
localparam [APB_ADDR_W-1:0] Q_ESTIMATE = 16'h0008;
localparam [APB_ADDR_W-1:0] Q_RATE = 16'h000C;
localparam [APB_ADDR_W-1:0] Q_BURST = 16'h0010;
localparam [APB_ADDR_W-1:0] Q_STATE = 16'h0014;
localparam [APB_ADDR_W-1:0] Q_DEFICIT = 16'h0018;
localparam [APB_ADDR_W-1:0] Q_BUCKET = 16'h001C;

// Q_CFG bits
localparam Q_CFG_DWRR = 0;
localparam Q_CFG_SHAPER = 1;
/* verilator lint_on UNUSEDPARAM */
