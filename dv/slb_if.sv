interface slb_if #(
  parameter int NUM_PORTS = 16,
  parameter int NUM_PRIOS = 8
) (
  input logic clk
);
  localparam int NUM_LANES = 3;
  localparam int NUM_QUEUES = NUM_PORTS * NUM_PRIOS;
  localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int PRIO_W = (NUM_PRIOS > 1) ? $clog2(NUM_PRIOS) : 1;
  localparam int LEN_W = 8;
  localparam int TIME_W = 16;

  logic rst_n;

  logic [NUM_LANES-1:0] adm_req_valid;
  logic [NUM_LANES*PORT_W-1:0] adm_req_in_port;
  logic [NUM_LANES*PRIO_W-1:0] adm_req_prio;
  logic [NUM_LANES*PORT_W-1:0] adm_req_eg_port;
  logic [NUM_LANES*PRIO_W-1:0] adm_req_tc;
  logic [NUM_LANES*LEN_W-1:0] adm_req_cells;
  logic [NUM_LANES-1:0] adm_rsp_valid;
  logic [NUM_LANES-1:0] adm_rsp_admit;
  logic [NUM_LANES*2-1:0] adm_rsp_bucket;
  logic [NUM_LANES*3-1:0] adm_rsp_reason;

  logic [NUM_LANES-1:0] rel_req_valid;
  logic [NUM_LANES*PORT_W-1:0] rel_req_in_port;
  logic [NUM_LANES*PRIO_W-1:0] rel_req_prio;
  logic [NUM_LANES*PORT_W-1:0] rel_req_eg_port;
  logic [NUM_LANES*PRIO_W-1:0] rel_req_tc;
  logic [NUM_LANES*LEN_W-1:0] rel_req_cells;
  logic [NUM_LANES-1:0] rel_req_ect;
  logic [NUM_LANES-1:0] rel_req_discard;
  logic [NUM_LANES-1:0] rel_rsp_valid;
  logic [NUM_LANES-1:0] rel_rsp_ce;
  logic [NUM_LANES-1:0] rel_rsp_uflow;

  logic [NUM_LANES-1:0] crd_ret_valid;
  logic [NUM_LANES*PORT_W-1:0] crd_ret_port;
  logic [NUM_LANES*PRIO_W-1:0] crd_ret_tc;
  logic [NUM_LANES*LEN_W-1:0] crd_ret_cells;

  logic rx_tvalid;
  logic rx_tready;
  logic [63:0] rx_tdata;
  logic [7:0] rx_tkeep;
  logic rx_tlast;
  logic [PORT_W:0] rx_tuser;

  logic [NUM_PORTS-1:0] pfc_req_valid;
  logic [NUM_PORTS-1:0] pfc_req_ready;
  logic [NUM_PORTS*NUM_PRIOS-1:0] pfc_req_cev;
  logic [NUM_PORTS*NUM_PRIOS*TIME_W-1:0] pfc_req_time;

  logic [NUM_QUEUES-1:0] egr_eligible;
  logic [NUM_QUEUES-1:0] egr_flush;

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

// testbench size
// The classes hold one virtual interface type, so the size is fixed at compile
// time by these macros. The Makefile sets both for a reduced-size build.
`ifndef SLB_NUM_PORTS
`define SLB_NUM_PORTS 16
`endif
`ifndef SLB_NUM_PRIOS
`define SLB_NUM_PRIOS 8
`endif

typedef virtual slb_if #(
  .NUM_PORTS(`SLB_NUM_PORTS),
  .NUM_PRIOS(`SLB_NUM_PRIOS)
) slb_vif;
