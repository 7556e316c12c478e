module slb_gate_reset_tb;
  parameter int NUM_PORTS = 2;
  parameter int NUM_PRIOS = 2;
  `include "slb_defs.vh"

  localparam int RESET_CLOCKS = 8;
  localparam int CHECK_CLOCKS = 64;
  localparam int READY_CLOCKS = 4;

  logic clk;
  logic rst_n;

  logic [NUM_LANES-1:0] adm_req_valid;
  logic [NUM_LANES*PORT_W-1:0] adm_req_in_port;
  logic [NUM_LANES*PRIO_W-1:0] adm_req_prio;
  logic [NUM_LANES*PORT_W-1:0] adm_req_eg_port;
  logic [NUM_LANES*PRIO_W-1:0] adm_req_tc;
  logic [NUM_LANES*LEN_W-1:0] adm_req_cells;
  wire [NUM_LANES-1:0] adm_rsp_valid;
  wire [NUM_LANES-1:0] adm_rsp_admit;
  wire [NUM_LANES*BUCKET_W-1:0] adm_rsp_bucket;
  wire [NUM_LANES*REASON_W-1:0] adm_rsp_reason;

  logic [NUM_LANES-1:0] rel_req_valid;
  logic [NUM_LANES*PORT_W-1:0] rel_req_in_port;
  logic [NUM_LANES*PRIO_W-1:0] rel_req_prio;
  logic [NUM_LANES*PORT_W-1:0] rel_req_eg_port;
  logic [NUM_LANES*PRIO_W-1:0] rel_req_tc;
  logic [NUM_LANES*LEN_W-1:0] rel_req_cells;
  logic [NUM_LANES-1:0] rel_req_ect;
  logic [NUM_LANES-1:0] rel_req_discard;
  wire [NUM_LANES-1:0] rel_rsp_valid;
  wire [NUM_LANES-1:0] rel_rsp_ce;
  wire [NUM_LANES-1:0] rel_rsp_uflow;

  logic [NUM_LANES-1:0] crd_ret_valid;
  logic [NUM_LANES*PORT_W-1:0] crd_ret_port;
  logic [NUM_LANES*PRIO_W-1:0] crd_ret_tc;
  logic [NUM_LANES*LEN_W-1:0] crd_ret_cells;

  logic rx_tvalid;
  wire rx_tready;
  logic [RX_DATA_W-1:0] rx_tdata;
  logic [RX_KEEP_W-1:0] rx_tkeep;
  logic rx_tlast;
  logic [RX_USER_W-1:0] rx_tuser;

  wire [NUM_PORTS-1:0] pfc_req_valid;
  logic [NUM_PORTS-1:0] pfc_req_ready;
  wire [NUM_PORTS*NUM_PRIOS-1:0] pfc_req_cev;
  wire [NUM_PORTS*NUM_PRIOS*TIME_W-1:0] pfc_req_time;

  wire [NUM_QUEUES-1:0] egr_eligible;
  wire [NUM_QUEUES-1:0] egr_flush;

  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_STRB_W-1:0] pstrb;
  logic [2:0] pprot;
  wire pready;
  wire [APB_DATA_W-1:0] prdata;
  wire pslverr;

  wire ready;
  wire irq;

  // the netlist is built at one size and has no parameters
  slb_top dut (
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

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Handshake inputs are idle and every data input stays unknown, so an
  // unknown that reaches a control output through a data path is seen too.
  initial begin
    rst_n = 1'b0;
    adm_req_valid = '0;
    adm_req_in_port = 'x;
    adm_req_prio = 'x;
    adm_req_eg_port = 'x;
    adm_req_tc = 'x;
    adm_req_cells = 'x;
    rel_req_valid = '0;
    rel_req_in_port = 'x;
    rel_req_prio = 'x;
    rel_req_eg_port = 'x;
    rel_req_tc = 'x;
    rel_req_cells = 'x;
    rel_req_ect = 'x;
    rel_req_discard = 'x;
    crd_ret_valid = '0;
    crd_ret_port = 'x;
    crd_ret_tc = 'x;
    crd_ret_cells = 'x;
    rx_tvalid = 1'b0;
    rx_tdata = 'x;
    rx_tkeep = 'x;
    rx_tlast = 'x;
    rx_tuser = 'x;
    pfc_req_ready = '0;
    paddr = 'x;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 'x;
    pwdata = 'x;
    pstrb = 'x;
    pprot = 'x;
  end

  int errors = 0;

  task automatic check_known(input string phase, input int clock);
    if ($isunknown(ready)) report(phase, clock, "ready");
    if ($isunknown(rx_tready)) report(phase, clock, "rx_tready");
    if ($isunknown(adm_rsp_valid)) report(phase, clock, "adm_rsp_valid");
    if ($isunknown(rel_rsp_valid)) report(phase, clock, "rel_rsp_valid");
    if ($isunknown(pfc_req_valid)) report(phase, clock, "pfc_req_valid");
    if ($isunknown(egr_eligible)) report(phase, clock, "egr_eligible");
    if ($isunknown(egr_flush)) report(phase, clock, "egr_flush");
    if ($isunknown(pready)) report(phase, clock, "pready");
    if ($isunknown(pslverr)) report(phase, clock, "pslverr");
    if ($isunknown(irq)) report(phase, clock, "irq");
  endtask

  task automatic report(input string phase, input int clock, input string name);
    errors++;
    if (errors <= 20) $error("%s clock %0d: %s is unknown", phase, clock, name);
  endtask

  int ready_clock;

  initial begin
    // in reset
    @(posedge clk);
    for (int clock = 1; clock < RESET_CLOCKS; clock++) begin
      @(negedge clk);
      check_known("reset", clock);
      if (ready !== 1'b0) begin
        errors++;
        $error("reset clock %0d: ready is %b", clock, ready);
      end
    end

    // after the release
    rst_n = 1'b1;
    ready_clock = -1;
    for (int clock = 0; clock < CHECK_CLOCKS; clock++) begin
      @(negedge clk);
      check_known("after reset", clock);
      if (ready === 1'b1 && ready_clock < 0) ready_clock = clock;
    end
    if (ready_clock < 0 || ready_clock > READY_CLOCKS) begin
      errors++;
      $error("ready did not rise within %0d clocks of the release", READY_CLOCKS);
    end

    if (errors == 0) $display("gate reset check passed: every control output known over %0d clocks, ready after %0d",
                              RESET_CLOCKS - 1 + CHECK_CLOCKS, ready_clock);
    else $error("gate reset check failed: %0d unknown control outputs", errors);
    $finish;
  end
endmodule
