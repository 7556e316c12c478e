// testbench size
// The classes hold one virtual interface type, so the size is fixed at compile
// time by these macros, which also give the interface its default parameters.
`ifndef SLB_NUM_PORTS
`define SLB_NUM_PORTS 16
`endif
`ifndef SLB_NUM_PRIOS
`define SLB_NUM_PRIOS 8
`endif

interface slb_sch_if #(
  parameter int NUM_PORTS = `SLB_NUM_PORTS,
  parameter int NUM_PRIOS = `SLB_NUM_PRIOS
) (
  input logic clk
);
  localparam int NUM_LANES = 3;
  localparam int NUM_QUEUES = NUM_PORTS * NUM_PRIOS;
  localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int PRIO_W = (NUM_PRIOS > 1) ? $clog2(NUM_PRIOS) : 1;
  localparam int QUEUE_W = PORT_W + PRIO_W;
  localparam int BYTES_W = 14;

  logic rst_n;

  logic [NUM_LANES-1:0] enq_valid;
  logic [NUM_LANES*QUEUE_W-1:0] enq_queue;

  logic [NUM_QUEUES-1:0] egr_eligible;
  logic [NUM_QUEUES-1:0] egr_flush;

  logic [NUM_LANES-1:0] gnt_valid;
  logic [NUM_LANES*QUEUE_W-1:0] gnt_queue;
  logic [NUM_LANES-1:0] gnt_discard;

  logic [NUM_LANES-1:0] rpt_valid;
  logic [NUM_LANES*QUEUE_W-1:0] rpt_queue;
  logic [NUM_LANES*BYTES_W-1:0] rpt_bytes;
  logic [NUM_LANES-1:0] rpt_discard;

  logic [15:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  logic ready;
  logic irq;
endinterface

typedef virtual slb_sch_if #(
  .NUM_PORTS(`SLB_NUM_PORTS),
  .NUM_PRIOS(`SLB_NUM_PRIOS)
) slb_sch_vif;
