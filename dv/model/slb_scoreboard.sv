class slb_scoreboard;
  slb_vif vif;
  int num_ports;
  int num_prios;
  int port_w;
  int prio_w;

  slb_model model;
  slb_pins seen;
  slb_pins expected;
  slb_plan_coverage plan_coverage;

  // clock index, counted in rising edges like the drivers
  longint clock;

  // the model has stepped the current clock, so it holds the outputs of the next
  event stepped;

  int errors;
  longint checks;
  longint checks_by_kind[string];
  int errors_by_kind[string];
  int max_printed = 20;

  // xoff latency log, one entry per PG newly set to XOFF on an enabled port
  int xoff_latency[$];
  int xoff_latency_pg[$];
  int xoff_latency_source[$];
  longint xoff_latency_start[$];
  slb_xoff_start xoff_pending[$];
  int xoff_dropped;

  function new(slb_vif vif, int num_ports, int num_prios);
    this.vif = vif;
    this.num_ports = num_ports;
    this.num_prios = num_prios;
    port_w = (num_ports > 1) ? $clog2(num_ports) : 1;
    prio_w = (num_prios > 1) ? $clog2(num_prios) : 1;
    model = new(num_ports, num_prios);
    seen = new(num_ports, num_prios);
    expected = new(num_ports, num_prios);
    plan_coverage = new(model, num_ports, num_prios);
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

  function int field(logic [31:0] bus, int index, int width);
    return int'((bus >> (index * width)) & ((32'd1 << width) - 1));
  endfunction

  function void sample_inputs();
    seen.rst_n = vif.rst_n === 1'b1;
    for (int k = 0; k < 3; k++) begin
      seen.adm_valid[k] = vif.adm_req_valid[k] === 1'b1;
      seen.adm_in_port[k] = field(32'(vif.adm_req_in_port), k, port_w);
      seen.adm_prio[k] = field(32'(vif.adm_req_prio), k, prio_w);
      seen.adm_eg_port[k] = field(32'(vif.adm_req_eg_port), k, port_w);
      seen.adm_tc[k] = field(32'(vif.adm_req_tc), k, prio_w);
      seen.adm_cells[k] = field(32'(vif.adm_req_cells), k, 8);
      seen.rel_valid[k] = vif.rel_req_valid[k] === 1'b1;
      seen.rel_in_port[k] = field(32'(vif.rel_req_in_port), k, port_w);
      seen.rel_prio[k] = field(32'(vif.rel_req_prio), k, prio_w);
      seen.rel_eg_port[k] = field(32'(vif.rel_req_eg_port), k, port_w);
      seen.rel_tc[k] = field(32'(vif.rel_req_tc), k, prio_w);
      seen.rel_cells[k] = field(32'(vif.rel_req_cells), k, 8);
      seen.rel_ect[k] = vif.rel_req_ect[k] === 1'b1;
      seen.rel_discard[k] = vif.rel_req_discard[k] === 1'b1;
    end
    for (int p = 0; p < num_ports; p++) seen.pfc_ready[p] = vif.pfc_req_ready[p] === 1'b1;
    for (int k = 0; k < 3; k++) begin
      seen.crd_valid[k] = vif.crd_ret_valid[k] === 1'b1;
      seen.crd_port[k] = field(32'(vif.crd_ret_port), k, port_w);
      seen.crd_tc[k] = field(32'(vif.crd_ret_tc), k, prio_w);
      seen.crd_cells[k] = field(32'(vif.crd_ret_cells), k, 8);
    end
    seen.rx_tvalid = vif.rx_tvalid === 1'b1;
    seen.rx_tdata = vif.rx_tdata;
    seen.rx_tkeep = vif.rx_tkeep;
    seen.rx_tlast = vif.rx_tlast === 1'b1;
    seen.rx_tuser = int'(vif.rx_tuser);
    seen.psel = vif.psel === 1'b1;
    seen.penable = vif.penable === 1'b1;
    seen.pwrite = vif.pwrite === 1'b1;
    seen.paddr = int'(vif.paddr);
    seen.pwdata = vif.pwdata;
    seen.pstrb = vif.pstrb;
  endfunction

  function void check(string kind, string where, int want, logic [31:0] got);
    checks++;
    checks_by_kind[kind]++;
    if (!$isunknown(got) && got == want) return;
    errors++;
    if (errors_by_kind.exists(kind)) errors_by_kind[kind]++;
    else errors_by_kind[kind] = 1;
    if (errors <= max_printed) begin
      $display("slb_scoreboard: clock %0d %s %s: expected 0x%0h seen 0x%0h", clock, kind, where,
               want, got);
    end
    if (errors == max_printed)
      $display("slb_scoreboard: later mismatches are counted, not printed");
  endfunction

  function void check_bit(string kind, string where, bit want, logic got);
    check(kind, where, int'(want), {31'd0, got});
  endfunction

  // one check per vector, naming the first queues that differ
  function void check_queues(string kind, string what, bit want[], logic [slb_model::MAX_QUEUES-1:0] got);
    string differ = "";
    int count = 0;
    checks++;
    checks_by_kind[kind]++;
    foreach (want[q]) begin
      if (got[q] === logic'(want[q])) continue;
      if (count < 4) differ = {differ, $sformatf(" %0d.%0d=%b", q / num_prios, q % num_prios, got[q])};
      count++;
    end
    if (count == 0) return;
    errors++;
    if (errors_by_kind.exists(kind)) errors_by_kind[kind]++;
    else errors_by_kind[kind] = 1;
    if (errors <= max_printed) begin
      $display("slb_scoreboard: clock %0d %s %s: %0d queues differ, seen%s%s", clock, kind, what,
               count, differ, (count > 4) ? " ..." : "");
    end
    if (errors == max_printed)
      $display("slb_scoreboard: later mismatches are counted, not printed");
  endfunction

  function void compare();
    bit access = seen.psel && seen.penable;

    check_bit("ready", "", expected.ready, vif.ready);
    check_bit("irq", "", expected.irq, vif.irq);
    check_bit("rx_tready", "", expected.rx_tready, vif.rx_tready);
    check_queues("egr", "eligible", expected.egr_eligible, slb_model::MAX_QUEUES'(vif.egr_eligible));
    check_queues("egr", "flush", expected.egr_flush, slb_model::MAX_QUEUES'(vif.egr_flush));

    for (int k = 0; k < 3; k++) begin
      string lane = $sformatf("lane %0d", k);
      logic [31:0] bucket;
      logic [31:0] reason;
      check_bit("adm_rsp", {lane, " valid"}, expected.adm_rsp_valid[k], vif.adm_rsp_valid[k]);
      if (expected.adm_rsp_valid[k]) begin
        check_bit("adm_rsp", {lane, " admit"}, expected.adm_rsp_admit[k], vif.adm_rsp_admit[k]);
        bucket = {30'd0, vif.adm_rsp_bucket[k*2+:2]};
        reason = {29'd0, vif.adm_rsp_reason[k*3+:3]};
        check("adm_rsp", {lane, " bucket"}, expected.adm_rsp_bucket[k], bucket);
        check("adm_rsp", {lane, " reason"}, expected.adm_rsp_reason[k], reason);
      end
      check_bit("rel_rsp", {lane, " valid"}, expected.rel_rsp_valid[k], vif.rel_rsp_valid[k]);
      if (expected.rel_rsp_valid[k]) begin
        check_bit("rel_rsp", {lane, " ce"}, expected.rel_rsp_ce[k], vif.rel_rsp_ce[k]);
        check_bit("rel_rsp", {lane, " uflow"}, expected.rel_rsp_uflow[k], vif.rel_rsp_uflow[k]);
      end
    end

    for (int p = 0; p < num_ports; p++) begin
      string port = $sformatf("port %0d", p);
      check_bit("pfc_req", {port, " valid"}, expected.pfc_valid[p], vif.pfc_req_valid[p]);
      for (int i = 0; i < num_prios; i++) begin
        int pg = p * num_prios + i;
        logic [31:0] pause = {16'd0, vif.pfc_req_time[pg*16+:16]};
        check_bit("pfc_req", $sformatf("%s cev %0d", port, i), expected.pfc_cev[pg],
                  vif.pfc_req_cev[pg]);
        check("pfc_req", $sformatf("%s time %0d", port, i), expected.pfc_time[pg], pause);
      end
    end

    // pready is defined in access clocks, and low everywhere while ready is low
    if (access || !expected.ready) check_bit("apb", "pready", expected.pready, vif.pready);
    if (expected.pready) begin
      check_bit("apb", $sformatf("pslverr 0x%04h", model.apb_addr), expected.pslverr, vif.pslverr);
      if (access && !seen.pwrite) begin
        check("apb", $sformatf("prdata 0x%04h", model.apb_addr), int'(expected.prdata), vif.prdata);
      end
    end
  endfunction

  // latency of each new XOFF, measured on the outputs of the design
  function void track_xoff();
    for (int e = xoff_pending.size() - 1; e >= 0; e--) begin
      int pg = xoff_pending[e].pg;
      int port = pg / num_prios;
      logic [15:0] pause = vif.pfc_req_time[pg*16+:16];
      bit requested = vif.pfc_req_valid[port] === 1'b1 && vif.pfc_req_cev[pg] === 1'b1;
      bit still_xoff = model.xoff(pg) || model.req_kind[pg] == 1 || expected.pfc_time[pg] != 0;
      bit gone = !model.port_enabled(port) || !still_xoff;
      if (requested && !$isunknown(pause) && pause != 0) begin
        xoff_latency.push_back(int'(clock - xoff_pending[e].start_clock));
        xoff_latency_pg.push_back(pg);
        xoff_latency_source.push_back(xoff_pending[e].source);
        xoff_latency_start.push_back(xoff_pending[e].start_clock);
        xoff_pending.delete(e);
      end else if (gone) begin
        xoff_dropped++;
        xoff_pending.delete(e);
      end
    end
    while (model.xoff_starts.size() > 0) begin
      slb_xoff_start start = model.xoff_starts.pop_front();
      if (model.port_enabled(start.pg / num_prios)) xoff_pending.push_back(start);
    end
  endfunction

  function void step();
    sample_inputs();
    plan_coverage.before_step(seen, clock);
    model.step(seen, expected, clock);
    compare();
    plan_coverage.after_step(seen, expected);
    if (!seen.rst_n) begin
      xoff_pending.delete();
      model.xoff_starts.delete();
    end else track_xoff();
    ->stepped;
  endfunction

  // for the tests
  function longint checks_of(string kind);
    return checks_by_kind.exists(kind) ? checks_by_kind[kind] : 0;
  endfunction

  function int errors_of(string kind);
    return errors_by_kind.exists(kind) ? errors_by_kind[kind] : 0;
  endfunction

  function int pg_count(int pg, int kind);
    return model.pg_count(pg, kind);
  endfunction

  function int q_index_depth(int q_index);
    return model.queue_depth(q_index);
  endfunction

  function int pool_used(int pool);
    return model.pool_used(pool);
  endfunction

  function int ghdrm_used();
    return model.ghdrm_used();
  endfunction

  function int total();
    return model.total();
  endfunction

  function int pg_hdrm_peak(int pg);
    return model.pg_hdrm_peak(pg);
  endfunction

  function bit pg_xoff(int pg);
    return model.xoff(pg);
  endfunction

  function longint drops(int pg, int reason = -1);
    return model.drops(pg, reason);
  endfunction

  function longint admits(int pg, int bucket = -1);
    return model.admits(pg, bucket);
  endfunction

  // worst logged latency of a source (-1 for both), -1 when none
  function int xoff_latency_max(int source = -1);
    int worst = -1;
    foreach (xoff_latency[i]) begin
      if ((source < 0 || xoff_latency_source[i] == source) && xoff_latency[i] > worst)
        worst = xoff_latency[i];
    end
    return worst;
  endfunction

  function int xoff_latency_count(int source = -1);
    int count = 0;
    foreach (xoff_latency[i]) if (source < 0 || xoff_latency_source[i] == source) count++;
    return count;
  endfunction

  function void report();
    $display("slb_scoreboard: %0d clocks, %0d checks, %0d errors", clock, checks, errors);
    foreach (checks_by_kind[kind]) begin
      $display("slb_scoreboard:   %s: %0d checks, %0d errors", kind, checks_by_kind[kind],
               errors_of(kind));
    end
    $display(
        "slb_scoreboard: xoff latency worst %0d of %0d events, %0d level, %0d pending, %0d dropped",
        xoff_latency_max(slb_model::XOFF_BY_EVENT), xoff_latency_count(slb_model::XOFF_BY_EVENT),
        xoff_latency_count(slb_model::XOFF_BY_LEVEL), xoff_pending.size(), xoff_dropped);
    if (model.internal_errors != 0)
      $display("slb_scoreboard: %0d model errors", model.internal_errors);
  endfunction
endclass
