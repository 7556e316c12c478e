class slb_sch_scoreboard;
  slb_sch_vif vif;
  int num_ports;
  int num_prios;
  int queue_w;

  slb_sch_model model;
  slb_sch_pins seen;
  slb_sch_pins expected;

  // clock index, counted in rising edges like the drivers
  longint clock;

  // the model has stepped the current clock, so it holds the state of the next
  event stepped;

  int unsigned error_count;
  int unsigned check_count;
  int unsigned checks_by_kind[string];
  int unsigned errors_by_kind[string];
  int max_printed = 20;

  function new(slb_sch_vif bus);
    vif = bus;
    num_ports = `SLB_NUM_PORTS;
    num_prios = `SLB_NUM_PRIOS;
    queue_w = ((num_ports > 1) ? $clog2(num_ports) : 1) + ((num_prios > 1) ? $clog2(num_prios) : 1);
    model = new(num_ports, num_prios);
    seen = new();
    expected = new();
  endfunction

  task run();
    fork
      forever begin
        @(posedge vif.clk);
        clock++;
      end
    join_none
    forever begin
      @(negedge vif.clk);
      step();
    end
  endtask

  function void step();
    sample_inputs();
    model.step(seen, expected);
    compare();
    ->stepped;
  endfunction

  function int lane_field(logic [31:0] bus, int lane, int width);
    return int'((bus >> (lane * width)) & ((32'd1 << width) - 1));
  endfunction

  function void sample_inputs();
    seen.rst_n = vif.rst_n === 1'b1;
    for (int k = 0; k < slb_sch_pins::NUM_LANES; k++) begin
      seen.enq_valid[k]   = vif.enq_valid[k] === 1'b1;
      seen.enq_queue[k]   = lane_field(32'(vif.enq_queue), k, queue_w);
      seen.rpt_valid[k]   = vif.rpt_valid[k] === 1'b1;
      seen.rpt_queue[k]   = lane_field(32'(vif.rpt_queue), k, queue_w);
      seen.rpt_bytes[k]   = int'(vif.rpt_bytes[k*14+:14]);
      seen.rpt_discard[k] = vif.rpt_discard[k] === 1'b1;
    end
    seen.eligible = slb_sch_pins::MAX_QUEUES'(vif.egr_eligible);
    seen.flush = slb_sch_pins::MAX_QUEUES'(vif.egr_flush);
    seen.psel = vif.psel === 1'b1;
    seen.penable = vif.penable === 1'b1;
    seen.pwrite = vif.pwrite === 1'b1;
    seen.paddr = int'(vif.paddr);
    seen.pwdata = vif.pwdata;
    seen.pstrb = vif.pstrb;
  endfunction

  function void mismatch(string kind, string where, longint want, logic [31:0] got);
    error_count++;
    if (errors_by_kind.exists(kind)) errors_by_kind[kind]++;
    else errors_by_kind[kind] = 1;
    if (error_count <= max_printed) begin
      $display("slb_sch_scoreboard: clock %0d %s %s: expected 0x%0h seen 0x%0h", clock, kind,
               where, want, got);
    end
    if (error_count == max_printed)
      $display("slb_sch_scoreboard: later mismatches are counted, not printed");
  endfunction

  function void check(string kind, string where, longint want, logic [31:0] got);
    check_count++;
    checks_by_kind[kind]++;
    if (!$isunknown(got) && got == 32'(want)) return;
    mismatch(kind, where, want, got);
  endfunction

  function void check_bit(string kind, string where, bit want, logic got);
    check(kind, where, longint'(want), {31'd0, got});
  endfunction

  // one check per lane, a mismatch showing {valid, discard, queue}
  function void check_grants();
    logic [31:0] queues = 32'(vif.gnt_queue);
    logic [31:0] mask = (32'd1 << queue_w) - 1;
    for (int k = 0; k < slb_sch_pins::NUM_LANES; k++) begin
      logic [31:0] lane_queue = (queues >> (k * queue_w)) & mask;
      logic [31:0] got = {14'd0, vif.gnt_valid[k], vif.gnt_discard[k], lane_queue[15:0]};
      longint want = longint'({
        expected.gnt_valid[k], expected.gnt_discard[k], 16'(expected.gnt_queue[k])
      });
      check_count++;
      checks_by_kind["grant"]++;
      if (!$isunknown(got) && got == 32'(want)) continue;
      mismatch("grant", $sformatf("lane %0d", k), want, got);
    end
  endfunction

  function void compare();
    check_bit("ready", "", expected.ready, vif.ready);
    check_bit("irq", "", expected.irq, vif.irq);
    check_grants();

    // pready every clock, the response at every completing transfer
    check_bit("apb", "pready", expected.pready, vif.pready);
    if (expected.pready) begin
      check_bit("apb", $sformatf("pslverr 0x%04h", model.apb_addr), expected.pslverr, vif.pslverr);
      if (!model.apb_write)
        check("apb", $sformatf("prdata 0x%04h", model.apb_addr), longint'(expected.prdata),
              vif.prdata);
    end
  endfunction

  function int unsigned errors();
    return error_count;
  endfunction

  function int unsigned checks();
    return check_count;
  endfunction

  function int unsigned errors_of(string kind);
    return errors_by_kind.exists(kind) ? errors_by_kind[kind] : 0;
  endfunction

  function int unsigned checks_of(string kind);
    return checks_by_kind.exists(kind) ? checks_by_kind[kind] : 0;
  endfunction

  function void summary();
    $display("slb_sch_scoreboard: %0d clocks, %0d checks, %0d errors", clock, check_count,
             error_count);
    foreach (checks_by_kind[kind]) begin
      $display("slb_sch_scoreboard:   %s: %0d checks, %0d errors", kind, checks_by_kind[kind],
               errors_of(kind));
    end
  endfunction
endclass
