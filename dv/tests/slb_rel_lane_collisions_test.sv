class slb_rel_lane_collisions_test extends slb_base_test;
  longint uflows_before;

  // the drained pg and its two queues, and the pg and queue of the admissions beside them
  int port;
  int prio;
  int other_port;
  int other_prio;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 40000;
    min_ports = 2;
    min_prios = 2;
    port = port_at(3);
    prio = prio_at(2);
    other_port = port_at(9);
    other_prio = prio_at(1);
  endfunction

  function int eg_port(int k);
    return port_at(5 + k);
  endfunction

  // every bucket of the pg filled, its cells queued in its class of two egress ports
  task fill();
    set_ghdrm_size(400);
    program_pg(port, prio, 100, 200, 60000, 50000, 3, 0, 1);
    program_pg(other_port, other_prio, 20000, 32, 60000, 50000, 7, 0, 0);
    commit_all();
    wait_clocks(2);
    for (int clock = 0; clock < 40; clock++) begin
      adm_send(adm_item(port, prio, eg_port(0), prio, rng.range(1, 63)),
               adm_item(port, prio, eg_port(1), prio, rng.range(1, 63)),
               adm_item(port, prio, eg_port(rng.range(0, 1)), prio, rng.range(1, 63)));
    end
    drain();
    read_pg_counters(port, prio);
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
      if (pg_held(port * num_prios + prio) == 0 && env.rel_mon.underflows > uflows_before) break;
      for (int lane = 0; lane < 3; lane++)
        rel_at(at, lane, rel_item(port, prio, eg_port(rng.range(0, 1)), prio, rng.range(1, 63)));
      adm_at(at, 0, adm_item(other_port, other_prio, port_at(7), other_prio, rng.range(1, 63)));
      if (rng.chance(30)) adm_at(at, 1, adm_item(other_port, other_prio, port_at(7), other_prio, rng.range(1, 63)));
      wait_until(at);
      if (rng.chance(5)) begin
        read_pg_counters(port, prio);
        reg_read(queue_addr(eg_port(0) * num_prios + prio), data);
        reg_read(queue_addr(eg_port(1) * num_prios + prio), data);
      end
    end
    drain();
    read_pg_counters(port, prio);
    reg_read(queue_addr(eg_port(0) * num_prios + prio), data);
    reg_read(queue_addr(eg_port(1) * num_prios + prio), data);
    release_all();
  endtask

  virtual task end_checks();
    check(env.rel_mon.underflows > uflows_before, "no release underflow reached");
    check(sb.checks_of("rel_rsp") > 0, "no release response checked");
    read_pool_counters();
    check_empty();
  endtask
endclass
