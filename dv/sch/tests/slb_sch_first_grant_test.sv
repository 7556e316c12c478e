class slb_sch_first_grant_test extends slb_sch_budget_base_test;
  int trials = 1000;

  // the trial packet in flight, by clocks of its enqueue and its grant
  int trial_queue = -1;
  longint enqueued_at;
  longint granted_at;
  int background_port;

  function new(string name, slb_sch_env env, int unsigned seed);
    super.new(name, env, seed);
    watchdog_clocks = 100000;
  endfunction

  virtual function void enqueue_seen(int queue, longint clock);
    if (queue == trial_queue && enqueued_at < 0) enqueued_at = clock;
  endfunction

  virtual function void grant_seen(slb_sch_grant grant);
    if (grant.queue == trial_queue && granted_at < 0) granted_at = grant.clock;
  endfunction

  // every packet of the port granted, so it holds no candidate
  function bit port_idle(int port);
    for (int tc = 0; tc < num_prios; tc++)
      if (env.qm.backlog(queue_of(port, tc)) > 0) return 0;
    return 1;
  endfunction

  virtual task budget_body();
    longint worst = 0;
    longint total = 0;
    int late = 0;
    int background_queue;

    // strict and DWRR classes mixed
    for (int q = 0; q < num_queues; q++) if (rng.chance(40)) set_queue_cfg(q, 0, 0);

    // One other port is kept busy. A two-packet candidate leaves a lane free,
    // so the target holds with it.
    background_port = rng.range(0, num_ports - 1);
    background_queue = queue_of(background_port, rng.range(0, num_prios - 1));
    feed(background_queue, 16, 64, 1518);

    for (int n = 0; n < trials; n++) begin
      int port;
      longint latency;
      do port = rng.range(0, num_ports - 1); while (port == background_port);
      while (!port_idle(port)) wait_clocks(1);
      wait_clocks(rng.range(0, 12));

      trial_queue = queue_of(port, rng.range(0, num_prios - 1));
      enqueued_at = -1;
      granted_at = -1;
      send(trial_queue, rng.range(64, 1518));
      while (granted_at < 0) begin
        wait_clocks(1);
        if (enqueued_at >= 0 && env.clock - enqueued_at > 200) break;
      end

      if (enqueued_at < 0 || granted_at < 0) begin
        fail($sformatf("trial %0d on queue %0d: enqueue at %0d, no grant after 200 clocks", n, trial_queue,
                       enqueued_at));
        break;
      end
      latency = granted_at - enqueued_at;
      total += latency;
      if (latency > worst) worst = latency;
      if (latency > 4) begin
        late++;
        $display("%s: trial %0d queue %0d enqueued at %0d granted at %0d", name, n, trial_queue, enqueued_at,
                 granted_at);
      end
      trial_queue = -1;
    end
    stop_feeding();

    $display("%s: %0d trials beside busy port %0d, mean %0.2f clocks, %0d late", name, trials, background_port,
             real'(total) / real'(trials), late);
    measure("worst clocks from enqueue to grant", real'(worst), "4", worst <= 4 && late == 0);
  endtask
endclass
