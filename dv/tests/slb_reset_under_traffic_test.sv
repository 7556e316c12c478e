class slb_reset_under_traffic_test extends slb_base_test;
  slb_traffic traffic;
  bit stop;
  longint ready_clocks[$];
  slb_apb_item first_accesses[$];
  slb_apb_item waiting_accesses[$];
  slb_apb_item cut_accesses[$];

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 40000;
    min_ports = 2;
    min_prios = 2;
    traffic = new(env, rng.fork_child());
  endfunction

  // the first ready clock must find the register bus idle
  function bit near_reset();
    return now() + 12 >= env.rst.assert_at && now() <= env.rst.ready_clock() + 1;
  endfunction

  // single register accesses that stay clear of the reset window
  task apb_background();
    bit [31:0] data;
    while (!stop) begin
      if (near_reset()) begin
        wait_clocks(1);
        continue;
      end
      case (rng.range(0, 5))
        0: reg_write(shadow_addr(rng.range(0, num_ports - 1), rng.range(0, num_prios - 1),
                                 16'(4 * rng.range(0, 4))), 32'(rng.range(0, 600)));
        1: commit_all();
        2: reg_read(pg_cnt_addr(rng.range(0, num_ports * num_prios - 1), CNT_PG_SHARED), data);
        3: reg_read(CNT_TOTAL, data);
        4: reg_read(shadow_addr(rng.range(0, num_ports - 1), rng.range(0, num_prios - 1), PG_CFG), data);
        default: wait_clocks(rng.range(1, 10));
      endcase
    end
  endtask

  // a reset at a random clock, and an admission, a release and an access in its first ready clock
  task one_reset(int index);
    longint at = later(rng.range(30, 300));
    int hold = rng.range(1, 6);
    longint ready_clock;
    slb_apb_item item;
    int port = rng.range(0, num_ports - 1);
    int prio = rng.range(0, num_prios - 1);

    ready_clock = reset(hold, at);
    ready_clocks.push_back(ready_clock);

    // every third reset cuts a register write in its access phase
    if (index % 3 == 2) begin
      wait_until(at - 2);
      item = apb_post(1, (index % 2 == 0) ? REG_COMMIT : shadow_addr(port, prio, PG_MIN_LIMIT),
                      32'(rng.next()));
      cut_accesses.push_back(item);
    end
    wait_until(at);
    traffic.forget(env.rst.release_at + 1);
    ledger_forget(env.rst.release_at + 1);

    // every other reset, a transfer starts while ready is still low and must wait for it
    if (index % 2 == 1) begin
      wait_until(env.rst.release_at + 1);
      item = apb_post(0, CNT_TOTAL);
      waiting_accesses.push_back(item);
    end

    adm_at(ready_clock, rng.range(0, 2), adm_item(port, prio, port, prio, rng.range(1, 63)));
    rel_at(ready_clock, rng.range(0, 2), rel_item(port, prio, port, prio, rng.range(1, 63)));
    wait_until(ready_clock - 1);
    if (index % 2 == 0) begin
      item = apb_post(index % 4 == 0, REG_PAUSE_TIME, 32'(rng.range(2, 65535)));
      first_accesses.push_back(item);
    end
    wait_until(ready_clock);
    wait_sampled();
    check(vif.ready === 1'b1, $sformatf("ready low at clock %0d, the first ready clock of the spec", now()));
    wait_clocks(1);
  endtask

  virtual task body();
    env.mac.set_backpressure_all(30);
    env.apb.max_idle = 3;
    traffic.hold_cells = 3000;
    traffic.bad_len_percent = 2;
    fork
      begin
        traffic.run(4000);
        stop = 1;
      end
      apb_background();
      begin
        for (int i = 0; i < 6; i++) one_reset(i);
      end
    join
    release_all();
  endtask

  virtual task end_checks();
    check(env.rst.resets >= 7, $sformatf("only %0d resets", env.rst.resets));
    foreach (first_accesses[i])
      check(first_accesses[i].start_clock == ready_clocks[2 * i] && first_accesses[i].done &&
            !first_accesses[i].aborted, $sformatf("access %0d did not start in the first ready clock", i));
    foreach (waiting_accesses[i])
      check(waiting_accesses[i].done && !waiting_accesses[i].aborted,
            $sformatf("access %0d started in reset never completed", i));
    foreach (cut_accesses[i])
      check(cut_accesses[i].aborted, $sformatf("write %0d was not cut by the reset", i));
    check(cut_accesses.size() > 0, "no register write was cut by a reset");
    read_pool_counters();
    check_empty();
  endtask
endclass
