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
  input wire [NUM_LANES-1:0] crd_ret_valid;
  input wire [NUM_LANES*PORT_W-1:0] crd_ret_port;
  input wire [NUM_LANES*PRIO_W-1:0] crd_ret_tc;
  input wire [NUM_LANES*LEN_W-1:0] crd_ret_cells;
  input wire rx_tvalid;
  output wire rx_tready;
  input wire [RX_DATA_W-1:0] rx_tdata;
  input wire [RX_KEEP_W-1:0] rx_tkeep;
  input wire rx_tlast;
  input wire [RX_USER_W-1:0] rx_tuser;
  output wire [NUM_PORTS-1:0] pfc_req_valid;
  input wire [NUM_PORTS-1:0] pfc_req_ready;
  output wire [NUM_PORTS*NUM_PRIOS-1:0] pfc_req_cev;
  output wire [NUM_PORTS*NUM_PRIOS*TIME_W-1:0] pfc_req_time;
  output wire [NUM_QUEUES-1:0] egr_eligible;
  output wire [NUM_QUEUES-1:0] egr_flush;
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
  output wire ready;
  output wire irq;

  // the netlist is built at one size, given by the two macros
  initial begin
    if (NUM_PORTS != `SLB_NETLIST_PORTS || NUM_PRIOS != `SLB_NETLIST_PRIOS) begin
      $fatal(1, "the netlist is built at %0d x %0d, the testbench runs at %0d x %0d",
             `SLB_NETLIST_PORTS, `SLB_NETLIST_PRIOS, NUM_PORTS, NUM_PRIOS);
    end
  end

  slb_top_netlist u_netlist (
    .clk(clk),
    .rst_n(rst_n),
    .adm_req_valid(adm_req_valid),
    .adm_req_in_port(adm_req_in_port),
    .adm_req_prio(adm_req_prio),
    .adm_req_eg_port(adm_req_eg_port),
    .adm_req_tc(adm_req_tc),
    .adm_req_cells(adm_req_cells),
    .adm_rsp_valid(adm_rsp_valid),
    .adm_rsp_admit(adm_rsp_admit),
    .adm_rsp_bucket(adm_rsp_bucket),
    .adm_rsp_reason(adm_rsp_reason),
    .rel_req_valid(rel_req_valid),
    .rel_req_in_port(rel_req_in_port),
    .rel_req_prio(rel_req_prio),
    .rel_req_eg_port(rel_req_eg_port),
    .rel_req_tc(rel_req_tc),
    .rel_req_cells(rel_req_cells),
    .rel_req_ect(rel_req_ect),
    .rel_req_discard(rel_req_discard),
    .rel_rsp_valid(rel_rsp_valid),
    .rel_rsp_ce(rel_rsp_ce),
    .rel_rsp_uflow(rel_rsp_uflow),
    .crd_ret_valid(crd_ret_valid),
    .crd_ret_port(crd_ret_port),
    .crd_ret_tc(crd_ret_tc),
    .crd_ret_cells(crd_ret_cells),
    .rx_tvalid(rx_tvalid),
    .rx_tready(rx_tready),
    .rx_tdata(rx_tdata),
    .rx_tkeep(rx_tkeep),
    .rx_tlast(rx_tlast),
    .rx_tuser(rx_tuser),
    .pfc_req_valid(pfc_req_valid),
    .pfc_req_ready(pfc_req_ready),
    .pfc_req_cev(pfc_req_cev),
    .pfc_req_time(pfc_req_time),
    .egr_eligible(egr_eligible),
    .egr_flush(egr_flush),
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
    .ready(ready),
    .irq(irq)
  );

endmodule
