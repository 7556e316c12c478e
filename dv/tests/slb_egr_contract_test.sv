class slb_egr_contract_test extends slb_egr_base_test;
  localparam int PORT = 3;
  localparam int BOUND = 378;

  bit reading;
  int credit_reads;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 120000;
  endfunction

  // the port's credit registers over and over, each compared with the model
  task credit_reader();
    bit [31:0] data;
    while (reading) begin
      int q = (send_queues.size() > 0) ? send_queues[rng.range(0, send_queues.size() - 1)] : PORT * num_prios;
      reg_read(entry_addr(REG_CRD_SHR_USED, PORT), data);
      reg_read(crd_used_addr(q), data);
      credit_reads += 2;
    end
  endtask

  // return rate and delay drawn again every 100 clocks, from far below to far above the rate
  // of three 63-cell releases a clock
  task vary_returns();
    while (reading) begin
      env.crd.speedup = rng.chance(30) ? rng.range(4, 64) : rng.range(200, 4000);
      env.crd.max_delay = rng.range(0, 40);
      wait_clocks(100);
    end
  endtask

  task credits(int rsv_size, int shr_size);
    set_port_enable(32'h0);
    reg_write(REG_CRD_RSV_SIZE, 32'(rsv_size));
    reg_write(entry_addr(REG_CRD_SHR_SIZE, PORT), 32'(shr_size));
    set_port_enable(32'hFFFF);
  endtask

  task one_phase(string what, int queues[$], int cells_each);
    longint blocked_before = blocked_lanes;
    longint full_before = full_clocks;
    clear_peaks();
    reading = 1;
    fork
      credit_reader();
      vary_returns();
    join_none
    serve(queues, cells_each);
    reading = 0;
    wait_credits_home();
    read_port_credits(PORT, 0);
    check(blocked_lanes > blocked_before, $sformatf("%s: the vector never held a release back", what));
    $display("%s: %s, %0d clocks with three releases, %0d lanes held back, peak reserved %0d borrow %0d shared %0d",
             name, what, full_clocks - full_before, blocked_lanes - blocked_before, peak_rsv_used, peak_borrow,
             peak_shr_used);
  endtask

  virtual task body();
    bit [31:0] data;
    int single[$];
    int spread[$];
    reg_read(REG_ELIG_RSV_THR, data);
    check(data == BOUND, $sformatf("ELIG_RSV_THR reads %0d after reset", data));
    reg_read(REG_ELIG_SHR_THR, data);
    check(data == BOUND, $sformatf("ELIG_SHR_THR reads %0d after reset", data));
    reg_write(REG_INT_ENABLE, 32'd1 << INT_CRD_ERR);
    watch_irq();
    env.crd.min_delay = 0;
    env.crd.start();

    // one queue on a reserved credit equal to the threshold, with no shared credit to borrow
    credits(BOUND, 0);
    single.push_back(PORT * num_prios + 2);
    one_phase("reserved", single, 24000);
    check(peak_rsv_used == BOUND, $sformatf("reserved use peaked at %0d, not at the bound %0d", peak_rsv_used, BOUND));
    check(peak_borrow == 0 && peak_shr_used == 0, "a borrow on the reserved credit alone");

    // the eight queues of the port on a shared credit equal to the threshold, with no reserved one
    credits(0, BOUND);
    for (int i = 0; i < num_prios; i++) spread.push_back(PORT * num_prios + i);
    one_phase("shared", spread, 3000);
    check(peak_shr_used == BOUND, $sformatf("shared use peaked at %0d, not at the bound %0d", peak_shr_used, BOUND));

    // both credits at their reset sizes
    credits(RST_CRD_RSV_SIZE, RST_CRD_SHR_SIZE);
    one_phase("reset credits", spread, 2000);
  endtask

  virtual task end_checks();
    bit [31:0] data;
    reg_read(REG_INT_STATUS, data);
    check(data[INT_CRD_ERR] == 0, "the credit-error cause is set");
    check(sb.model.egress.credit_errors == 0,
          $sformatf("the model counted %0d credit errors", sb.model.egress.credit_errors));
    check(irq_high_clocks == 0, $sformatf("irq high for %0d clocks, first at %0d", irq_high_clocks, first_irq_clock));
    check(env.rel_mon.underflows == 0, $sformatf("%0d release underflows", env.rel_mon.underflows));
    for (int i = 0; i < num_prios; i++) begin
      int pg = SEND_IN_PORT * num_prios + i;
      check(sb.drops(pg) == 0, $sformatf("%0d drops on pg %0d.%0d", sb.drops(pg), SEND_IN_PORT, i));
    end
    read_egress_state();
    check_empty();
    $display("%s: %0d cells consumed, %0d credit reads, %0d credit errors", name, sb.model.egress.consumptions,
             credit_reads, sb.model.egress.credit_errors);
  endtask
endclass
