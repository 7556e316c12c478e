class slb_sch_grant_rate_estimates_test extends slb_sch_budget_base_test;
  int window = 6000;
  int random_pairs = 3;
  int quantum = 2048;

  int queues[2];
  int estimates[2];
  int granted_now[2];
  longint port_grants[2];
  longint clocks_without[2];

  function new(string name, slb_sch_env env, int unsigned seed);
    super.new(name, env, seed);
    watchdog_clocks = 100000;
  endfunction

  virtual function void grant_seen(slb_sch_grant grant);
    for (int i = 0; i < 2; i++) if (grant.queue == queues[i] && !grant.discard) granted_now[i]++;
  endfunction

  virtual function void clock_seen(longint clock);
    for (int i = 0; i < 2; i++) begin
      if (in_window(clock)) begin
        port_grants[i] += longint'(granted_now[i]);
        if (granted_now[i] == 0) clocks_without[i]++;
      end
      granted_now[i] = 0;
    end
  endfunction

  // Both queues backlogged with packets whose length plus overhead is the
  // estimate, so no report corrects a charge.
  task run_pair(int first, int second);
    real rate;
    estimates[0] = first;
    estimates[1] = second;
    for (int i = 0; i < 2; i++) begin
      // a switch to strict priority and back starts the deficit from zero
      set_queue_cfg(queues[i], 0, 0);
      set_queue_cfg(queues[i], 1, 0);
      set_quantum(queues[i], quantum);
      set_estimate(queues[i], estimates[i]);
      feed(queues[i], 16, estimates[i] - overhead, estimates[i] - overhead);
    end
    prefill();
    wait_clocks(8);

    for (int i = 0; i < 2; i++) begin
      port_grants[i] = 0;
      clocks_without[i] = 0;
    end
    window_open();
    wait_clocks(window);
    close_window();
    stop_feeding();

    rate = real'(grant_total) / real'(window_clocks());
    $display("%s: estimates %0d and %0d, %0d grants in %0d clocks, %0.4f a clock, port %0d %0.4f and port %0d %0.4f",
             name, first, second, grant_total, window_clocks(), rate, port_of(queues[0]),
             real'(port_grants[0]) / real'(window_clocks()), port_of(queues[1]),
             real'(port_grants[1]) / real'(window_clocks()));

    // With an estimate of half the quantum the deficit moves from zero in
    // whole estimates and a free port never owes more than one candidate
    // beyond the packets it is issuing, so every round gives its pick credit
    // and the port holds a candidate in every clock. Such a port is granted
    // in every clock, and two of them fill the three lanes in every clock.
    for (int i = 0; i < 2; i++)
      if (2 * estimates[i] == quantum)
        measure($sformatf("clocks without a grant to the port at estimate %0d, beside %0d", estimates[i],
                          estimates[1 - i]), real'(clocks_without[i]), "0", clocks_without[i] == 0);
    if (2 * first == quantum && 2 * second == quantum)
      measure($sformatf("grants per clock, estimates %0d and %0d", first, second), rate, "3",
              grant_total == 3 * window_clocks());

    while (env.qm.total_backlog() > 0 || env.qm.reports_owed() > 0) wait_clocks(1);
    wait_clocks(4);
  endtask

  virtual task budget_body();
    int port = rng.range(0, num_ports - 1);
    int other = (port + rng.range(1, num_ports - 1)) % num_ports;

    // One latency for every report, so that no more than three fall due in a
    // clock and the outstanding count stays below 2 x (latency + 2).
    env.qm.lat_min = rng.range(1, 29);
    env.qm.lat_max = env.qm.lat_min;
    $display("%s: report latency %0d clocks", name, env.qm.lat_min);

    queues[0] = queue_of(port, rng.range(0, num_prios - 1));
    queues[1] = queue_of(other, rng.range(0, num_prios - 1));

    run_pair(1538, 1538);
    run_pair(1024, 1538);
    run_pair(1024, 1024);
    repeat (random_pairs) begin
      int first = rng.range(1024, 1538);
      int second = rng.range(1024, 1538);
      run_pair(first, second);
    end

    env.qm.lat_min = 1;
    env.qm.lat_max = 29;
  endtask
endclass
