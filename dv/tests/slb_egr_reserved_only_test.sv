class slb_egr_reserved_only_test extends slb_egr_base_test;
  localparam int PORT = 6;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 60000;
  endfunction

  task expect_reg(bit [15:0] addr, int want, string what);
    bit [31:0] data;
    reg_read(addr, data);
    check(data == want, $sformatf("%s reads %0d, expected %0d", what, data, want));
  endtask

  virtual task body();
    int queues[$];
    longint first;

    expect_reg(REG_CRD_RSV_SIZE, RST_CRD_RSV_SIZE, "CRD_RSV_SIZE");
    expect_reg(REG_ELIG_RSV_THR, RST_ELIG_THR, "ELIG_RSV_THR");
    expect_reg(REG_ELIG_SHR_THR, RST_ELIG_THR, "ELIG_SHR_THR");
    expect_reg(entry_addr(REG_CRD_SHR_SIZE, PORT), RST_CRD_SHR_SIZE, "CRD_SHR_SIZE");
    reg_write(REG_INT_ENABLE, 32'd1 << INT_CRD_ERR);
    watch_irq();

    // no shared credit, and every class eligible on its reserved credit from the enable on
    set_port_enable(32'hFFFF & ~(32'd1 << PORT));
    reg_write(entry_addr(REG_CRD_SHR_SIZE, PORT), 0);
    set_port_enable(32'hFFFF);
    first = now() + 2;
    for (int i = 0; i < num_prios; i++) expect_eligible(PORT * num_prios + i, first, 1, "enabled with no shared credit");
    expect_reg(entry_addr(REG_CRD_SHR_SIZE, PORT), 0, "CRD_SHR_SIZE");

    for (int i = 0; i < num_prios; i++) queues.push_back(PORT * num_prios + i);
    watch_reserved(queues, RST_CRD_RSV_SIZE, RST_ELIG_THR);
    env.crd.min_delay = 0;
    env.crd.max_delay = rng.range(0, 30);
    env.crd.speedup = rng.range(32, 512);
    env.crd.start();
    clear_peaks();
    serve(queues, 1500);
    wait_credits_home();
    reserved_watch.delete();
    read_port_credits(PORT, 0);
  endtask

  virtual task end_checks();
    foreach (sent_cells[q]) check(sent_cells[q] > 0, $sformatf("queue %0d.%0d sent nothing", q / num_prios, q % num_prios));
    check(peak_borrow == 0 && peak_shr_used == 0,
          $sformatf("borrow %0d and shared use %0d with no shared credit", peak_borrow, peak_shr_used));
    check(peak_rsv_used > RST_CRD_RSV_SIZE - RST_ELIG_THR, $sformatf("reserved use peaked at only %0d", peak_rsv_used));
    check(sb.model.egress.credit_errors == 0,
          $sformatf("the model counted %0d credit errors", sb.model.egress.credit_errors));
    check(irq_high_clocks == 0, $sformatf("irq high for %0d clocks", irq_high_clocks));
    check(reserved_checks > 0, "no clock checked on the reserved term");
    check(env.rel_mon.underflows == 0, $sformatf("%0d release underflows", env.rel_mon.underflows));
    read_egress_state();
    check_empty();
    $display("%s: %0d cells consumed, peak reserved use %0d, %0d reserved-term checks, %0d lanes held back", name,
             sb.model.egress.consumptions, peak_rsv_used, reserved_checks, blocked_lanes);
  endtask
endclass
