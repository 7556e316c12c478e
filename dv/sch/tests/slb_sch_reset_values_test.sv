class slb_sch_reset_values_test extends slb_sch_budget_base_test;
  int window = 1500;

  function new(string name, slb_sch_env env, int unsigned seed);
    super.new(name, env, seed);
    watchdog_clocks = 20000;
  endfunction

  virtual task budget_body();
    int served = 0;
    longint fewest = -1;
    longint most = 0;

    // no register is written in this test
    for (int q = 0; q < num_queues; q++) feed(q, 8, 64, 1518);
    window_open();
    wait_clocks(window);
    close_window();
    stop_feeding();

    for (int q = 0; q < num_queues; q++) begin
      if (normal_count[q] > 0) served++;
      else $display("%s: queue %0d got no grant in %0d clocks", name, q, window_clocks());
      if (fewest < 0 || normal_count[q] < fewest) fewest = normal_count[q];
      if (normal_count[q] > most) most = normal_count[q];
    end
    $display("%s: %0d grants in %0d clocks, %0d to %0d per queue", name, grant_total, window_clocks(), fewest,
             most);
    measure("queues served from reset values", real'(served), $sformatf("%0d", num_queues), served == num_queues);
  endtask
endclass
