class slb_adm_full_rate_test extends slb_base_test;
  int clocks = 4000;
  slb_traffic traffic;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 20000;
    min_ports = 2;
    min_prios = 2;
    traffic = new(env, rng.fork_child());
  endfunction

  virtual task body();
    // a few lossless pgs among the lossy defaults
    for (int port = 0; port < num_ports; port += 5) begin
      program_pg(port, prio_at(2), 32, 64, 512, 256, 7, 0, 1);
      program_pg(port, prio_at(6), 16, 32, 300, 100, 5, 0, 1);
    end
    commit_all();
    env.mac.set_backpressure_all(20);

    // a light load, then one that keeps the pools near their thresholds
    traffic.hold_cells = 6000;
    traffic.run(clocks / 2);
    traffic.hold_cells = 16000;
    traffic.run(clocks / 2);
    release_all();
  endtask

  virtual task end_checks();
    longint answered = env.adm_mon.responses - env.adm_mon.unmatched;
    check(env.adm_mon.requests >= 3 * clocks - 3, $sformatf("only %0d admissions presented",
                                                           env.adm_mon.requests));
    check(answered == env.adm_mon.requests,
          $sformatf("%0d admissions, %0d answered at t + 4", env.adm_mon.requests, answered));
    check(env.rel_mon.requests == env.rel_mon.responses - env.rel_mon.unmatched,
          $sformatf("%0d releases, %0d answered at t + 6", env.rel_mon.requests,
                    env.rel_mon.responses - env.rel_mon.unmatched));
    check(env.adm_mon.by_bucket[BUCKET_MIN] > 0 && env.adm_mon.by_bucket[BUCKET_SHARED] > 0,
          "minimum and shared charges not both seen");
    check(sb.checks_of("adm_rsp") > 0, "no admission response checked");
    read_pool_counters();
  endtask
endclass
