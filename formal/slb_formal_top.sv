module slb_formal_top (
  clk,
  rst_n,
  adm_req_valid,
  adm_req_in_port,
  adm_req_prio,
  adm_req_eg_port,
  adm_req_tc,
  adm_req_cells,
  rel_req_valid,
  rel_req_in_port,
  rel_req_prio,
  rel_req_eg_port,
  rel_req_tc,
  rel_req_cells,
  crd_ret_port,
  crd_ret_tc,
  crd_ret_cells,
  rx_tdata,
  rx_tkeep,
  rx_tlast,
  rx_tuser,
  pfc_req_ready,
  paddr,
  psel,
  penable,
  pwrite,
  pwdata,
  pstrb,
  pprot
);
  parameter NUM_PORTS = 2;
  parameter NUM_PRIOS = 2;
  parameter CHECKS = 5'b11111;
  // READS 0: no register reads, 1: counter registers only, 2: PFC_STATE only
  parameter READS = 1;
  // RELEASES 0 holds the release lanes idle
  parameter RELEASES = 1;
  `include "slb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [NUM_LANES-1:0] adm_req_valid;
  input logic [NUM_LANES*PORT_W-1:0] adm_req_in_port;
  input logic [NUM_LANES*PRIO_W-1:0] adm_req_prio;
  input logic [NUM_LANES*PORT_W-1:0] adm_req_eg_port;
  input logic [NUM_LANES*PRIO_W-1:0] adm_req_tc;
  input logic [NUM_LANES*LEN_W-1:0] adm_req_cells;
  input logic [NUM_LANES-1:0] rel_req_valid;
  input logic [NUM_LANES*PORT_W-1:0] rel_req_in_port;
  input logic [NUM_LANES*PRIO_W-1:0] rel_req_prio;
  input logic [NUM_LANES*PORT_W-1:0] rel_req_eg_port;
  input logic [NUM_LANES*PRIO_W-1:0] rel_req_tc;
  input logic [NUM_LANES*LEN_W-1:0] rel_req_cells;
  input logic [NUM_LANES*PORT_W-1:0] crd_ret_port;
  input logic [NUM_LANES*PRIO_W-1:0] crd_ret_tc;
  input logic [NUM_LANES*LEN_W-1:0] crd_ret_cells;
  input logic [RX_DATA_W-1:0] rx_tdata;
  input logic [RX_KEEP_W-1:0] rx_tkeep;
  input logic rx_tlast;
  input logic [RX_USER_W-1:0] rx_tuser;
  input logic [NUM_PORTS-1:0] pfc_req_ready;
  input logic [APB_ADDR_W-1:0] paddr;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [APB_DATA_W-1:0] pwdata;
  input logic [APB_STRB_W-1:0] pstrb;
  input logic [2:0] pprot;

  logic [NUM_LANES-1:0] adm_rsp_valid;
  logic [NUM_LANES-1:0] adm_rsp_admit;
  logic [NUM_LANES*BUCKET_W-1:0] adm_rsp_bucket;
  logic [NUM_LANES*REASON_W-1:0] adm_rsp_reason;
  logic [NUM_LANES-1:0] rel_rsp_valid;
  logic [NUM_LANES-1:0] rel_rsp_ce;
  logic [NUM_LANES-1:0] rel_rsp_uflow;
  logic rx_tready;
  logic [NUM_PORTS-1:0] pfc_req_valid;
  logic [NUM_PGS-1:0] pfc_req_cev;
  logic [NUM_PGS*TIME_W-1:0] pfc_req_time;
  logic [NUM_QUEUES-1:0] egr_eligible;
  logic [NUM_QUEUES-1:0] egr_flush;
  logic pready;
  logic [APB_DATA_W-1:0] prdata;
  logic pslverr;
  logic ready;
  logic irq;
  wire [NUM_LANES-1:0] rel_valid = RELEASES != 0 ? rel_req_valid : '0;

  slb_top #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_top (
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
    .rel_req_valid(rel_valid),
    .rel_req_in_port(rel_req_in_port),
    .rel_req_prio(rel_req_prio),
    .rel_req_eg_port(rel_req_eg_port),
    .rel_req_tc(rel_req_tc),
    .rel_req_cells(rel_req_cells),
    .rel_req_ect({NUM_LANES{1'b0}}),
    .rel_req_discard({NUM_LANES{1'b0}}),
    .rel_rsp_valid(rel_rsp_valid),
    .rel_rsp_ce(rel_rsp_ce),
    .rel_rsp_uflow(rel_rsp_uflow),
    .crd_ret_valid({NUM_LANES{1'b0}}),
    .crd_ret_port(crd_ret_port),
    .crd_ret_tc(crd_ret_tc),
    .crd_ret_cells(crd_ret_cells),
    .rx_tvalid(1'b0),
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

  slb_spec_checker #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS),
    .CHECKS(CHECKS)
  ) u_spec (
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
    .rel_req_valid(rel_valid),
    .rel_req_in_port(rel_req_in_port),
    .rel_req_prio(rel_req_prio),
    .rel_req_eg_port(rel_req_eg_port),
    .rel_req_tc(rel_req_tc),
    .rel_req_cells(rel_req_cells),
    .rel_rsp_valid(rel_rsp_valid),
    .pfc_req_valid(pfc_req_valid),
    .pfc_req_cev(pfc_req_cev),
    .pfc_req_time(pfc_req_time),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .prdata(prdata),
    .pslverr(pslverr),
    .ready(ready)
  );

  // the first clock is in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  a_reset_first: assume property (@(posedge clk) started || !rst_n);

  // APB4 master: setup, then access held until pready
  logic setup_q;
  logic wait_q;
  logic [APB_ADDR_W-1:0] paddr_q;
  logic pwrite_q;
  logic [APB_DATA_W-1:0] pwdata_q;
  logic [APB_STRB_W-1:0] pstrb_q;

  always_ff @(posedge clk) begin
    setup_q <= psel && !penable;
    wait_q <= psel && penable && !pready;
    paddr_q <= paddr;
    pwrite_q <= pwrite;
    pwdata_q <= pwdata;
    pstrb_q <= pstrb;
  end

  wire held = setup_q || wait_q;

  a_apb_enable: assume property (@(posedge clk) !started || penable == (psel && held));

  a_apb_keep: assume property (@(posedge clk)
    !started || !held || (psel && paddr == paddr_q && pwrite == pwrite_q && pwdata == pwdata_q &&
                          pstrb == pstrb_q));

  // register rules of the specification: PauseTime of 2 or more, QPC below 3.0
  wire write_setup = psel && !penable && pwrite;
  wire [APB_ADDR_W-1:0] word = {paddr[APB_ADDR_W-1:2], 2'b00};

  a_pause_time: assume property (@(posedge clk)
    !(write_setup && word == 16'h0018) || (pstrb[1:0] == 2'b11 && pwdata[15:0] >= 16'd2));

  // register reads the task observes
  wire read_setup = psel && !penable && !pwrite;

  a_reads: assume property (@(posedge clk)
    !read_setup || (READS == 1 && word >= 16'h8000 && word <= 16'h942C) ||
    (READS == 2 && word >= 16'h0080 && word < 16'h0080 + 4 * NUM_PORTS));

  a_qpc: assume property (@(posedge clk)
    !(write_setup && word >= 16'h0030 && word <= 16'h0038 && pstrb[3]) || pwdata[25:24] != 2'd3);
endmodule
