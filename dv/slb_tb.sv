module slb_tb;
  parameter int NUM_PORTS = `SLB_NUM_PORTS;
  parameter int NUM_PRIOS = `SLB_NUM_PRIOS;

  logic clk;

  slb_if #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) bus (
    .clk(clk)
  );

  slb_top #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) dut (
    .clk(clk),
    .rst_n(bus.rst_n),
    .adm_req_valid(bus.adm_req_valid),
    .adm_req_in_port(bus.adm_req_in_port),
    .adm_req_prio(bus.adm_req_prio),
    .adm_req_eg_port(bus.adm_req_eg_port),
    .adm_req_tc(bus.adm_req_tc),
    .adm_req_cells(bus.adm_req_cells),
    .adm_rsp_valid(bus.adm_rsp_valid),
    .adm_rsp_admit(bus.adm_rsp_admit),
    .adm_rsp_bucket(bus.adm_rsp_bucket),
    .adm_rsp_reason(bus.adm_rsp_reason),
    .rel_req_valid(bus.rel_req_valid),
    .rel_req_in_port(bus.rel_req_in_port),
    .rel_req_prio(bus.rel_req_prio),
    .rel_req_eg_port(bus.rel_req_eg_port),
    .rel_req_tc(bus.rel_req_tc),
    .rel_req_cells(bus.rel_req_cells),
    .rel_req_ect(bus.rel_req_ect),
    .rel_req_discard(bus.rel_req_discard),
    .rel_rsp_valid(bus.rel_rsp_valid),
    .rel_rsp_ce(bus.rel_rsp_ce),
    .rel_rsp_uflow(bus.rel_rsp_uflow),
    .crd_ret_valid(bus.crd_ret_valid),
    .crd_ret_port(bus.crd_ret_port),
    .crd_ret_tc(bus.crd_ret_tc),
    .crd_ret_cells(bus.crd_ret_cells),
    .rx_tvalid(bus.rx_tvalid),
    .rx_tready(bus.rx_tready),
    .rx_tdata(bus.rx_tdata),
    .rx_tkeep(bus.rx_tkeep),
    .rx_tlast(bus.rx_tlast),
    .rx_tuser(bus.rx_tuser),
    .pfc_req_valid(bus.pfc_req_valid),
    .pfc_req_ready(bus.pfc_req_ready),
    .pfc_req_cev(bus.pfc_req_cev),
    .pfc_req_time(bus.pfc_req_time),
    .egr_eligible(bus.egr_eligible),
    .egr_flush(bus.egr_flush),
    .paddr(bus.paddr),
    .psel(bus.psel),
    .penable(bus.penable),
    .pwrite(bus.pwrite),
    .pwdata(bus.pwdata),
    .pstrb(bus.pstrb),
    .pprot(bus.pprot),
    .pready(bus.pready),
    .prdata(bus.prdata),
    .pslverr(bus.pslverr),
    .ready(bus.ready),
    .irq(bus.irq)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  slb_env env;
  slb_base_test test;

  // inputs are known from time zero, with the block in reset
  initial begin
    bus.rst_n = 1'b0;
    bus.adm_req_valid = '0;
    bus.adm_req_in_port = '0;
    bus.adm_req_prio = '0;
    bus.adm_req_eg_port = '0;
    bus.adm_req_tc = '0;
    bus.adm_req_cells = '0;
    bus.rel_req_valid = '0;
    bus.rel_req_in_port = '0;
    bus.rel_req_prio = '0;
    bus.rel_req_eg_port = '0;
    bus.rel_req_tc = '0;
    bus.rel_req_cells = '0;
    bus.rel_req_ect = '0;
    bus.rel_req_discard = '0;
    bus.crd_ret_valid = '0;
    bus.crd_ret_port = '0;
    bus.crd_ret_tc = '0;
    bus.crd_ret_cells = '0;
    bus.rx_tvalid = 1'b0;
    bus.rx_tdata = '0;
    bus.rx_tkeep = '0;
    bus.rx_tlast = 1'b0;
    bus.rx_tuser = '0;
    bus.pfc_req_ready = '0;
    bus.paddr = '0;
    bus.psel = 1'b0;
    bus.penable = 1'b0;
    bus.pwrite = 1'b0;
    bus.pwdata = '0;
    bus.pstrb = '0;
    bus.pprot = '0;
  end

  // test selection
  initial begin
    string test_name;
    int unsigned seed;
    longint max_clocks;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    env = new(bus, NUM_PORTS, NUM_PRIOS, seed);
    test = slb_select_test(test_name, env, seed);
    if (test == null) begin
      $display("TEST FAILED %s seed=%0d no such test", test_name, seed);
      $error("no test named '%s'", test_name);
      $finish;
    end else begin
      if ($value$plusargs("MAX_CLOCKS=%d", max_clocks)) test.max_clocks = max_clocks;
      $display("TEST START %s seed=%0d", test_name, seed);
      test.run();
    end
  end

  // cycle watchdog
  always @(negedge clk) begin
    if (test != null && !test.finished && env.clock > test.max_clocks) test.watchdog();
  end
endmodule
