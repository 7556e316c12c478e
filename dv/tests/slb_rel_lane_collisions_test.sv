class slb_rel_lane_collisions_test extends slb_base_test;
  longint uflows_before;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 40000;
  endfunction

  // every bucket of pg 3.2 filled, its cells queued in class 2 of ports 5 and 6
  task fill();
    set_ghdrm_size(400);
    program_pg(3, 2, 100, 200, 60000, 50000, 3, 0, 1);
    program_pg(9, 1, 20000, 32, 60000, 50000, 7, 0, 0);
    commit_all();
    wait_clocks(2);
    for (int clock = 0; clock < 40; clock++) begin
      adm_send(adm_item(3, 2, 5, 2, rng.range(1, 63)), adm_item(3, 2, 6, 2, rng.range(1, 63)),
               adm_item(3, 2, 5 + rng.range(0, 1), 2, rng.range(1, 63)));
    end
    drain();
    read_pg_counters(3, 2);
  endtask

  // three releases of pg 3.2 every clock, each behind the earlier lanes of its clock
  // on the same pg and often the same queue, while admissions to another queue are
  // in flight every clock, until the pg and both queues run dry
  virtual task body();
    bit [31:0] data;
    fill();
    uflows_before = env.rel_mon.underflows;
    for (int clock = 0; clock < 2000; clock++) begin
      longint at = later(1);
      if (pg_held(3 * num_prios + 2) == 0 && env.rel_mon.underflows > uflows_before) break;
      for (int lane = 0; lane < 3; lane++)
        rel_at(at, lane, rel_item(3, 2, 5 + rng.range(0, 1), 2, rng.range(1, 63)));
      adm_at(at, 0, adm_item(9, 1, 7, 1, rng.range(1, 63)));
      if (rng.chance(30)) adm_at(at, 1, adm_item(9, 1, 7, 1, rng.range(1, 63)));
      wait_until(at);
      if (rng.chance(5)) begin
        read_pg_counters(3, 2);
        reg_read(queue_addr(5 * num_prios + 2), data);
        reg_read(queue_addr(6 * num_prios + 2), data);
      end
    end
    drain();
    read_pg_counters(3, 2);
    reg_read(queue_addr(5 * num_prios + 2), data);
    reg_read(queue_addr(6 * num_prios + 2), data);
    release_all();
  endtask

  virtual task end_checks();
    check(env.rel_mon.underflows > uflows_before, "no release underflow reached");
    check(sb.checks_of("rel_rsp") > 0, "no release response checked");
    read_pool_counters();
    check_empty();
  endtask
endclass
