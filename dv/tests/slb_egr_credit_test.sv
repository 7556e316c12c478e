class slb_egr_credit_test extends slb_egr_base_test;
  slb_traffic traffic;
  int rounds_at_threshold;
  int shared_rounds;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 90000;
    traffic = new(env, rng.fork_child());
  endfunction

  // cells held in a pg so that the releases below drain real cells
  task fill(int port, int prio, int cells);
    while (cells > 0) begin
      int size = (cells > 63) ? 63 : cells;
      adm_send(adm_item(port, prio, port, prio, size));
      cells -= size;
    end
    wait_clocks(6);
  endtask

  task expect_credit(int port, int prio, int used, int borrowed);
    bit [31:0] data;
    reg_read(crd_used_addr(port * num_prios + prio), data);
    check(data[11:0] == used && data[27:16] == borrowed,
          $sformatf("queue %0d.%0d credit reads used %0d borrow %0d, expected %0d and %0d", port, prio,
                    data[11:0], data[27:16], used, borrowed));
  endtask

  task expect_shared(int port, int used);
    bit [31:0] data;
    reg_read(entry_addr(REG_CRD_SHR_USED, port), data);
    check(data[11:0] == used, $sformatf("port %0d shared use reads %0d, expected %0d", port, data[11:0], used));
  endtask

  // priority 0 borrows 50 shared cells, priority 1 uses 10 reserved ones and returns them
  // first; neither return may repay the other's borrow
  task own_borrow();
    localparam int PORT = 4;
    set_port_enable(32'hFFFF & ~(32'd1 << PORT));
    reg_write(REG_CRD_RSV_SIZE, 20);
    reg_write(entry_addr(REG_CRD_SHR_SIZE, PORT), 100);
    reg_write(REG_ELIG_RSV_THR, 1);
    reg_write(REG_ELIG_SHR_THR, 1);
    set_port_enable(32'hFFFF);
    fill(PORT, 0, 70);
    fill(PORT, 1, 10);
    rel_send(rel_item(PORT, 0, PORT, 0, 35), rel_item(PORT, 0, PORT, 0, 35), rel_item(PORT, 1, PORT, 1, 10));
    wait_clocks(3);
    expect_credit(PORT, 0, 20, 50);
    expect_credit(PORT, 1, 10, 0);
    expect_shared(PORT, 50);
    env.crd.force_return(now() + 1, 0, PORT, 1, 10);
    wait_clocks(4);
    expect_credit(PORT, 1, 0, 0);
    expect_credit(PORT, 0, 20, 50);
    expect_shared(PORT, 50);
    env.crd.force_return(now() + 1, 1, PORT, 0, 30);
    env.crd.force_return(now() + 1, 2, PORT, 0, 40);
    wait_clocks(4);
    expect_credit(PORT, 0, 0, 0);
    expect_shared(PORT, 0);
    check(sb.model.egress.credit_errors == 0, "a false credit error in the borrow sequence");
  endtask

  // a port turned off by the port mode with cells in its fifo holds its credit at zero and
  // ignores late returns, and comes back with full credit
  task disabled_with_fifo();
    localparam int PORT = 5;
    longint errors_before = sb.model.egress.credit_errors;
    fill(PORT, 0, 300);
    rel_send(rel_item(PORT, 0, PORT, 0, 60), rel_item(PORT, 0, PORT, 0, 60), rel_item(PORT, 0, PORT, 0, 60));
    rel_send(rel_item(PORT, 0, PORT, 0, 60), rel_item(PORT, 0, PORT, 0, 60));
    wait_clocks(3);
    expect_credit(PORT, 0, 20, 280);
    expect_shared(PORT, 280);
    set_speed_mode(MODE_8X100G);
    wait_clocks(2);
    expect_eligible(PORT * num_prios, now() + 1, 0, "port turned off by the mode");
    expect_credit(PORT, 0, 0, 0);
    expect_shared(PORT, 0);
    env.crd.force_return(now() + 1, 0, PORT, 0, 100);
    env.crd.force_return(now() + 2, 1, PORT, 0, 200);
    wait_clocks(4);
    expect_credit(PORT, 0, 0, 0);
    set_speed_mode(MODE_16X50G);
    expect_eligible(PORT * num_prios, now() + 3, 1, "port back in the mode");
    rel_send(rel_item(1, 1, PORT, 0, 63));
    wait_clocks(3);
    expect_credit(PORT, 0, 20, 43);
    env.crd.force_return(now() + 1, 2, PORT, 0, 63);
    wait_clocks(4);
    expect_credit(PORT, 0, 0, 0);
    expect_shared(PORT, 0);
    check(sb.model.egress.credit_errors == errors_before, "a credit error around the port mode change");
  endtask

  // three 63-cell releases whenever the queue is eligible with its credit exactly at the threshold
  task at_threshold(bit shared, int rounds);
    localparam int PORT = 6;
    int done = 0;
    int waited = 0;
    set_port_enable(32'hFFFF & ~(32'd1 << PORT));
    reg_write(REG_CRD_RSV_SIZE, shared ? 0 : 378);
    reg_write(entry_addr(REG_CRD_SHR_SIZE, PORT), shared ? 378 : 0);
    reg_write(REG_ELIG_RSV_THR, 378);
    reg_write(REG_ELIG_SHR_THR, 378);
    set_port_enable(32'hFFFF);
    if (shared) for (int i = 0; i < 3; i++) fill(PORT, i, 63 * rounds);
    else fill(PORT, 0, 3 * 63 * rounds);
    while (done < rounds && waited < 20000) begin
      @(env.sb.stepped);
      waited++;
      if (shared) begin
        // one packet to each of three priorities in one clock
        if (sb.model.egress.eligible[PORT*num_prios] && sb.model.egress.eligible[PORT*num_prios+1] &&
            sb.model.egress.eligible[PORT*num_prios+2]) begin
          for (int k = 0; k < 3; k++) env.rel.put(now() + 1, k, rel_item(PORT, k, PORT, k, 63));
          done++;
        end
      end else if (sb.model.egress.eligible[PORT*num_prios]) begin
        for (int k = 0; k < 3; k++) env.rel.put(now() + 1, k, rel_item(PORT, 0, PORT, 0, 63));
        done++;
      end
    end
    check(done == rounds, $sformatf("only %0d of %0d rounds at the threshold", done, rounds));
    wait_credits_home();
    if (shared) shared_rounds += done;
    else rounds_at_threshold += done;
    check(sb.model.egress.credit_errors == 0, "a credit error at the threshold");
    expect_shared(PORT, 0);
    expect_credit(PORT, 0, 0, 0);
  endtask

  // random traffic on every port under the scheduler's contract, then with thresholds below
  // the contract and with returns past zero, where errors are expected
  task random_credit(int clocks, int thr_low, int thr_high, int overreturn);
    set_port_enable(32'h0);
    reg_write(REG_CRD_RSV_SIZE, rng.range(0, 1200));
    for (int p = 0; p < num_ports; p++) reg_write(entry_addr(REG_CRD_SHR_SIZE, p), rng.range(0, 2000));
    reg_write(REG_ELIG_RSV_THR, rng.range(thr_low, thr_high));
    reg_write(REG_ELIG_SHR_THR, rng.range(thr_low, thr_high));
    set_port_enable(32'hFFFF);
    env.crd.overreturn_percent = overreturn;
    env.crd.max_delay = rng.range(0, 60);
    traffic.adm_percent = 60;
    traffic.run(clocks);
    traffic.adm_percent = 0;
    traffic.drain();
    wait_credits_home();
    env.crd.overreturn_percent = 0;
    read_egress_state();
  endtask

  virtual task body();
    longint errors_before;
    own_borrow();
    adm_send(adm_item(1, 1, 5, 0, 63));
    disabled_with_fifo();
    env.crd.speedup = 16;
    env.crd.start();
    at_threshold(0, 12);
    at_threshold(1, 12);

    traffic.hold_cells = 500;
    traffic.discard_percent = 5;
    traffic.forget();
    traffic.start_scheduler();
    env.crd.speedup = 24;
    random_credit(3000, 378, 800, 0);
    check(sb.model.egress.credit_errors == 0, "a credit error under the scheduler's contract");
    check(sb.model.egress.consumptions > 20000, "too few cells consumed");
    errors_before = sb.model.egress.credit_errors;
    random_credit(2000, 0, 60, 0);
    random_credit(2000, 378, 800, 5);
    check(sb.model.egress.credit_errors > errors_before, "no credit error with low thresholds and excess returns");
  endtask

  virtual task end_checks();
    for (int q = 0; q < num_ports * num_prios; q++) begin
      check(sb.model.egress.credit_used(q) == 0 && sb.model.egress.credit_borrow(q) == 0,
            $sformatf("queue %0d holds credit after the drain", q));
    end
    read_egress_state();
    read_rx_stats();
    check_empty();
    $display("%s: %0d rounds at the reserved threshold, %0d on the shared one, %0d cells consumed, %0d credit errors",
             name, rounds_at_threshold, shared_rounds, sb.model.egress.consumptions, sb.model.egress.credit_errors);
  endtask
endclass
