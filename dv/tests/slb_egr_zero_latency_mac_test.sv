class slb_egr_zero_latency_mac_test extends slb_egr_base_test;
  localparam int PORT = 5;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 40000;
  endfunction

  // every release comes back on a return lane in its own clock
  task one_phase(string what, int queues[$], int cells_each);
    longint full_before = full_clocks;
    longint blocked_before = blocked_lanes;
    serve(queues, cells_each);
    wait_credits_home();
    check(blocked_lanes == blocked_before,
          $sformatf("%s: the vector held back %0d lanes", what, blocked_lanes - blocked_before));
    $display("%s: %s, %0d clocks with three releases", name, what, full_clocks - full_before);
  endtask

  virtual task body();
    int queues[$];
    env.crd.start_direct();
    direct_returns = 1;
    return_min = 0;
    return_max = 0;
    reg_write(REG_INT_ENABLE, 32'd1 << INT_CRD_ERR);
    watch_irq();

    queues.push_back(PORT * num_prios + 6);
    one_phase("one queue", queues, 400 * SEND_CELLS);
    queues.delete();
    for (int i = 0; i < num_prios; i++) queues.push_back(PORT * num_prios + i);
    one_phase("eight queues", queues, 60 * SEND_CELLS);
  endtask

  virtual task end_checks();
    bit [31:0] data;
    check(env.crd.late_lanes == 0, $sformatf("%0d returns later than their release", env.crd.late_lanes));
    check(env.crd.cells_returned == env.crd.cells_taken && env.crd.cells_taken > 0,
          $sformatf("%0d cells returned of %0d", env.crd.cells_returned, env.crd.cells_taken));
    check(sb.model.egress.credit_errors == 0,
          $sformatf("the model counted %0d credit errors", sb.model.egress.credit_errors));
    check(irq_high_clocks == 0, $sformatf("irq high for %0d clocks", irq_high_clocks));
    reg_read(REG_INT_STATUS, data);
    check(data[INT_CRD_ERR] == 0, "the credit-error cause is set");
    for (int p = 0; p < num_ports; p++) read_port_credits(p, 0);
    check(env.rel_mon.underflows == 0, $sformatf("%0d release underflows", env.rel_mon.underflows));
    check_empty();
    $display("%s: %0d cells consumed and returned in the clock of their release", name,
             sb.model.egress.consumptions);
  endtask
endclass
