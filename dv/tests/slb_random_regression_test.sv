class slb_random_regression_test extends slb_base_test;
  slb_traffic traffic;
  slb_pg_cfg cfg;
  bit stop;
  int epochs = 8;
  int epoch_clocks = 700;
  int commits;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 60000;
    traffic = new(env, rng.fork_child());
    cfg = new();
    cfg.srandom(seed);
    if ($value$plusargs("EPOCHS=%d", epochs)) max_clocks = 2000 + longint'(epochs) * 2 * epoch_clocks;
  endfunction

  task random_port_set(int port);
    for (int prio = 0; prio < num_prios; prio++) begin
      if (cfg.randomize() == 0) fail("pg threshold set did not randomize");
      program_pg(port, prio, cfg.min_limit, cfg.hdrm_limit, cfg.xoff_thr, cfg.xon_thr, cfg.alpha,
                 cfg.pool, cfg.lossless);
    end
  endtask

  task random_globals();
    int left = 24000;
    for (int k = 0; k < 4; k++) begin
      int size = rng.range(0, left);
      set_pool_size(k, size);
      left -= size;
    end
    set_ghdrm_size(rng.range(0, 6000));
    reg_write(REG_PAUSE_TIME, 32'(rng.range(2, 4000)));
    reg_write(REG_MIN_GAP, 32'(rng.range(0, 200)));
  endtask

  function bit near_reset();
    return now() + 12 >= env.rst.assert_at && now() <= env.rst.ready_clock() + 1;
  endfunction

  // firmware under traffic: counter reads, commits, enables and pool sizes
  task firmware();
    bit [31:0] data;
    while (!stop) begin
      if (near_reset()) begin
        wait_clocks(1);
        continue;
      end
      case (rng.range(0, 9))
        0: begin
          int port = rng.range(0, num_ports - 1);
          if (cfg.randomize() == 0) fail("pg threshold set did not randomize");
          program_pg(port, rng.range(0, num_prios - 1), cfg.min_limit, cfg.hdrm_limit, cfg.xoff_thr,
                     cfg.xon_thr, cfg.alpha, cfg.pool, cfg.lossless);
          if (!near_reset()) begin
            commit_all();
            commits++;
          end
        end
        1: if (rng.chance(30)) set_port_enable(32'(rng.next()) | 32'h0000_FF00);
           else set_port_enable(32'h0000_FFFF);
        2: set_pool_size(rng.range(0, 3), rng.range(0, 12000));
        3: reg_read(CNT_TOTAL, data);
        4: reg_read(pool_addr(rng.range(0, 3)), data);
        5: reg_read(pg_cnt_addr(rng.range(0, num_ports * num_prios - 1), 16'(4 * rng.range(0, 5))), data);
        6: reg_read(queue_addr(rng.range(0, num_ports * num_prios - 1), rng.chance(50)), data);
        7: reg_read(pfc_state_addr(rng.range(0, num_ports - 1)), data);
        8: reg_read(REG_INT_STATUS, data);
        default: wait_clocks(rng.range(1, 20));
      endcase
    end
  endtask

  task epoch(int index);
    traffic.adm_percent = rng.range(40, 100);
    traffic.rel_percent = rng.range(60, 100);
    traffic.max_cells = rng.chance(30) ? rng.range(1, 16) : 63;
    traffic.hold_cells = rng.range(200, 9000);
    traffic.bad_len_percent = rng.chance(20) ? 3 : 0;
    traffic.in_ports.delete();
    traffic.prios.delete();
    if (rng.chance(30)) begin
      // incast onto a few pgs
      repeat (rng.range(1, 3)) traffic.in_ports.push_back(rng.range(0, num_ports - 1));
      repeat (rng.range(1, 2)) traffic.prios.push_back(rng.range(0, num_prios - 1));
    end
    for (int port = 0; port < num_ports; port++)
      env.mac.set_backpressure(port, rng.chance(50) ? rng.range(0, 95) : 0);
    if (rng.chance(20)) env.mac.stall(rng.range(0, num_ports - 1), rng.range(10, 300));

    if (index > 0 && rng.chance(25)) begin
      longint at = later(rng.range(20, epoch_clocks - 50));
      void'(reset(rng.range(1, 5), at));
      fork
        begin
          wait_until(at);
          traffic.forget(env.rst.release_at + 1);
          ledger_forget(env.rst.release_at + 1);
        end
      join_none
    end
    traffic.run(epoch_clocks);
  endtask

  virtual task body();
    for (int port = 0; port < num_ports; port++) random_port_set(port);
    commit_all();
    random_globals();
    env.apb.max_idle = 2;
    fork
      begin
        for (int i = 0; i < epochs; i++) epoch(i);
        stop = 1;
      end
      firmware();
    join
    set_port_enable(32'h0000_FFFF);
    release_all();
  endtask

  virtual task end_checks();
    check(env.adm_mon.admitted > 1000, "too few admissions admitted");
    check(env.rel_mon.requests > 1000, "too few releases");
    read_pool_counters();
    for (int pg = 0; pg < num_ports * num_prios; pg += 7) read_pg_counters(pg / num_prios, pg % num_prios);
    check_empty();
  endtask
endclass
