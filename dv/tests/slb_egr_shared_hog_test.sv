class slb_egr_shared_hog_test extends slb_egr_base_test;
  localparam int PORT = 2;
  localparam int HOG_TC = 3;
  localparam int OTHER_TC = 5;

  bit watching_hog;
  longint hog_eligible_clocks;
  longint other_eligible_clocks;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 60000;
  endfunction

  task watch_classes();
    forever begin
      @(env.clock_sampled);
      if (!watching_hog) continue;
      if (vif.egr_eligible[PORT*num_prios+HOG_TC] !== 1'b0) hog_eligible_clocks++;
      if (vif.egr_eligible[PORT*num_prios+OTHER_TC] === 1'b1) other_eligible_clocks++;
    end
  endtask

  virtual task body();
    int hog = PORT * num_prios + HOG_TC;
    int other = PORT * num_prios + OTHER_TC;
    int queues[$];
    int still = 0;
    longint last;

    env.crd.start_direct();
    direct_returns = 1;
    return_min = 0;
    return_max = 6;
    hold_queue[hog] = 1;
    reg_write(REG_INT_ENABLE, 32'd1 << INT_CRD_ERR);
    watch_irq();
    fork
      watch_classes();
    join_none

    // the hog sends while the vector lets it, and the mac keeps its cells
    queues.push_back(hog);
    send_queues = queues;
    feed_budget[hog] = 40 * SEND_CELLS;
    ready_cells[hog] = 0;
    pending_cells[hog] = 0;
    sent_cells[hog] = 0;
    held_by_mac[hog] = 0;
    start_contract_scheduler();
    sending = 1;
    for (int i = 0; i < 4000 && still < 50; i++) begin
      @(env.sb.stepped);
      still = sb.model.egress.eligible[hog] ? 0 : still + 1;
    end
    sending = 0;
    feed_budget[hog] = 0;
    send_queues.delete();
    drain();
    check(still >= 50, "the hog class never ran out of credit");
    check(RST_CRD_SHR_SIZE - sb.model.egress.shared_used(PORT) < RST_ELIG_THR,
          $sformatf("the port's shared use is only %0d", sb.model.egress.shared_used(PORT)));
    $display("%s: the hog holds %0d cells in the mac, reserved %0d, borrow %0d, port shared use %0d", name,
             held_by_mac[hog], sb.model.egress.credit_used(hog), sb.model.egress.credit_borrow(hog),
             sb.model.egress.shared_used(PORT));

    // the partner pauses the hog
    send_timed(pfc_one(PORT, HOG_TC, 65535), last);
    expect_eligible(hog, last + 3, 0, "hog paused");

    // the other class sends at full rate on its reserved credit alone
    watching_hog = 1;
    queues.delete();
    queues.push_back(other);
    watch_reserved(queues, RST_CRD_RSV_SIZE, RST_ELIG_THR);
    serve(queues, 300 * SEND_CELLS);
    watching_hog = 0;
    reserved_watch.delete();
    check(hog_eligible_clocks == 0, $sformatf("the paused hog was eligible in %0d clocks", hog_eligible_clocks));
    check(other_eligible_clocks > 0 && reserved_checks > 0, "the other class was never eligible");
    check(sent_cells[other] == 300 * SEND_CELLS, $sformatf("the other class sent %0d cells", sent_cells[other]));

    // the pause ends and the mac sends what it held
    send_timed(pfc_one(PORT, HOG_TC, 0), last);
    release_held(hog);
    queues.delete();
    queues.push_back(hog);
    serve(queues, 0);
    wait_credits_home();
    read_port_credits(PORT, 0);
  endtask

  virtual task end_checks();
    check(sb.model.egress.credit_errors == 0,
          $sformatf("the model counted %0d credit errors", sb.model.egress.credit_errors));
    check(irq_high_clocks == 0, $sformatf("irq high for %0d clocks", irq_high_clocks));
    check(env.rel_mon.underflows == 0, $sformatf("%0d release underflows", env.rel_mon.underflows));
    read_egress_state();
    check_empty();
    $display("%s: the other class eligible in %0d clocks, %0d reserved-term checks, %0d clocks with three releases",
             name, other_eligible_clocks, reserved_checks, full_clocks);
  endtask
endclass
