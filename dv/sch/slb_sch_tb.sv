module slb_sch_tb;
  parameter int NUM_PORTS = `SLB_NUM_PORTS;
  parameter int NUM_PRIOS = `SLB_NUM_PRIOS;

  logic clk;

  slb_sch_if #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) bus (
    .clk(clk)
  );

  slb_sch_top #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) dut (
    .clk(clk),
    .rst_n(bus.rst_n),
    .enq_valid(bus.enq_valid),
    .enq_queue(bus.enq_queue),
    .egr_eligible(bus.egr_eligible),
    .egr_flush(bus.egr_flush),
    .gnt_valid(bus.gnt_valid),
    .gnt_queue(bus.gnt_queue),
    .gnt_discard(bus.gnt_discard),
    .rpt_valid(bus.rpt_valid),
    .rpt_queue(bus.rpt_queue),
    .rpt_bytes(bus.rpt_bytes),
    .rpt_discard(bus.rpt_discard),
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

  slb_sch_env env;
  slb_sch_base_test test;

  // Inputs are known from time zero. rst_n falls after time zero, so that the
  // asynchronous resets see an edge whatever the random initial state.
  initial begin
    bus.rst_n = 1'b1;
    #1 bus.rst_n = 1'b0;
  end

  initial begin
    bus.enq_valid = '0;
    bus.enq_queue = '0;
    bus.egr_eligible = '0;
    bus.egr_flush = '0;
    bus.rpt_valid = '0;
    bus.rpt_queue = '0;
    bus.rpt_bytes = '0;
    bus.rpt_discard = '0;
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
    int unsigned limit;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    env = new(bus, seed);
    test = slb_sch_select_test(test_name, env, seed);
    if (test == null) begin
      $display("TEST FAILED %s seed=%0d no such test", test_name, seed);
      $error("no test named '%s'", test_name);
      $finish;
    end else begin
      if ($value$plusargs("MAX_CLOCKS=%d", limit)) test.watchdog_clocks = limit;
      $display("TEST START %s seed=%0d size %0dx%0d", test_name, seed, NUM_PORTS, NUM_PRIOS);
      test.run();
    end
  end

  // cycle watchdog
  always @(negedge clk) begin
    if (test != null && !test.finished && env.clock > longint'(test.watchdog_clocks)) test.watchdog();
  end
endmodule
