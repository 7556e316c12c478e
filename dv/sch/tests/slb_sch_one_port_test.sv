class slb_sch_one_port_test extends slb_sch_budget_base_test;
  int window = 3000;

  function new(string name, slb_sch_env env, int unsigned seed);
    super.new(name, env, seed);
    watchdog_clocks = 20000;
  endfunction

  virtual task budget_body();
    int port = rng.range(0, num_ports - 1);
    int classes = rng.range(1, (num_prios < 3) ? num_prios : 3);
    real rate;

    for (int n = 0; n < classes; n++) begin
      int queue = queue_of(port, rng.range(0, num_prios - 1));
      if (feed_depth[queue] > 0) continue;
      if (rng.chance(30)) set_queue_cfg(queue, 0, 0);
      feed(queue, 16, 64, 1518);
    end
    prefill();
    wait_clocks(8);

    window_open();
    wait_clocks(window);
    close_window();
    stop_feeding();

    rate = real'(port_count(port)) / real'(window_clocks());
    $display("%s: port %0d, clocks with 0 to 2 grants %0d %0d %0d", name, port, lane_use[0], lane_use[1],
             lane_use[2]);
    measure($sformatf("grants per clock of port %0d alone", port), rate, "1.5", rate >= 1.5);
  endtask
endclass
