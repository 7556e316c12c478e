class slb_sch_full_rate_test extends slb_sch_budget_base_test;
  int window = 10000;

  function new(string name, slb_sch_env env, int unsigned seed);
    super.new(name, env, seed);
    watchdog_clocks = 40000;
  endfunction

  virtual task budget_body();
    int ports = (num_ports < 3) ? num_ports : rng.range(3, num_ports);
    int first = rng.range(0, num_ports - 1);
    int fed = 0;

    // backlogged classes on a run of ports from a random one
    for (int k = 0; k < ports; k++) begin
      int port = (first + k) % num_ports;
      int classes = rng.range(1, (num_prios < 3) ? num_prios : 3);
      for (int n = 0; n < classes; n++) begin
        int queue = queue_of(port, rng.range(0, num_prios - 1));
        if (feed_depth[queue] > 0) continue;
        if (rng.chance(30)) set_queue_cfg(queue, 0, 0);
        else begin
          // An estimate at the longest packet makes every correction a credit.
          // After a split candidate the pick sees three estimates charged
          // against one round, so a quantum of four estimates keeps a
          // candidate at every pick.
          set_estimate(queue, 1518 + overhead);
          set_quantum(queue, 4 * (1518 + overhead));
        end
        feed(queue, 16, 64, 1518);
        fed++;
      end
    end
    prefill();
    wait_clocks(8);

    window_open();
    wait_clocks(window);
    close_window();
    stop_feeding();

    $display("%s: %0d ports, %0d queues backlogged, clocks with 0 to 3 grants %0d %0d %0d %0d", name, ports, fed,
             lane_use[0], lane_use[1], lane_use[2], lane_use[3]);
    measure("grants per clock", real'(grant_total) / real'(window_clocks()), "3",
            grant_total == 3 * window_clocks());
    measure("clocks with fewer than 3 grants", real'(short_clocks), "0", short_clocks == 0);
  endtask
endclass
