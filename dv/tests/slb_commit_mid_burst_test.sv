class slb_commit_mid_burst_test extends slb_base_test;
  slb_traffic traffic;
  longint commit_clocks[$];

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 40000;
    traffic = new(env, rng.fork_child());
  endfunction

  task read_active(int port);
    bit [31:0] data;
    for (int prio = 0; prio < num_prios; prio += 3) begin
      reg_read(active_addr(port, prio, PG_MIN_LIMIT), data);
      reg_read(active_addr(port, prio, PG_CFG), data);
      reg_read(shadow_addr(port, prio, PG_CFG), data);
    end
  endtask

  task commit_at_random(bit [31:0] mask);
    longint clock;
    wait_clocks(rng.range(0, 40));
    commit(mask, clock);
    commit_clocks.push_back(clock);
  endtask

  // full-rate traffic on ports 0 to 3 while their shadow banks are rewritten and committed
  task burst_commits();
    traffic.in_ports = '{0, 1, 2, 3};
    traffic.hold_cells = 3000;
    fork
      traffic.run(2500);
      begin
        wait_clocks(100);
        read_active(2);
        program_port(2, 0, 50, 100, 50, 2, 0, 1);
        read_active(2);
        commit_at_random(32'h4);
        read_active(2);

        // three ports in one write, one of them back to the reset set
        program_port(0, 64, 40, 300, 100, 9, 0, 1);
        program_port(1, 8, 0, 512, 256, 0, 0, 0);
        program_port(2, 32, 32, 512, 256, 7, 0, 0);
        commit_at_random(32'h7);
        read_active(0);

        // a commit of a bank that was not changed, and an empty mask
        commit_at_random(32'h8);
        commit_at_random(32'h0);

        // per pg sets, alternating lossless and lossy, committed while the burst runs
        for (int prio = 0; prio < num_prios; prio++)
          program_pg(3, prio, rng.range(0, 40), rng.range(0, 60), rng.range(20, 400), rng.range(0, 20),
                     rng.range(0, 10), 0, bit'(prio % 2));
        commit_at_random(32'h8);
      end
    join
  endtask

  // a pg holding shared cells is moved to another pool, and follows it only once drained
  task pool_move();
    int port = 5;
    int prio = 3;
    bit [31:0] data;

    set_pool_size(1, 5000);
    traffic.in_ports = '{port};
    traffic.prios = '{prio};
    traffic.adm_percent = 40;
    traffic.max_cells = 40;
    traffic.hold_cells = 600;
    traffic.forget();

    // charge shared cells to pool 0
    for (int i = 0; i < 6; i++) adm_send(adm_item(port, prio, 9, prio, 32 + i));
    wait_clocks(6);
    check(sb.pg_count(port * num_prios + prio, slb_model::CNT_SHARED) > 0,
          "pool move: the pg holds no shared cells before the commit");
    program_pg(port, prio, 32, 32, 512, 256, 7, 1, 0);
    fork
      traffic.run(600);
      begin
        wait_clocks(rng.range(5, 30));
        commit_at_random(32'h1 << port);
        repeat (10) begin
          reg_read(pg_cnt_addr(port * num_prios + prio, CNT_PG_POOL), data);
          read_pool_counters();
        end
      end
    join
    release_all();
    reg_read(pg_cnt_addr(port * num_prios + prio, CNT_PG_POOL), data);

    // charges now go to pool 1, then the pg moves back while holding them
    for (int i = 0; i < 6; i++) adm_send(adm_item(port, prio, 9, prio, 40 + i));
    program_pg(port, prio, 32, 32, 512, 256, 7, 0, 0);
    commit_at_random(32'h1 << port);
    traffic.run(300);
    release_all();
    reg_read(pg_cnt_addr(port * num_prios + prio, CNT_PG_POOL), data);
    read_pool_counters();
  endtask

  virtual task body();
    env.mac.set_backpressure_all(25);
    burst_commits();
    release_all();
    pool_move();
  endtask

  virtual task end_checks();
    check(commit_clocks.size() >= 6, "fewer commits than planned");
    check(env.adm_mon.count(2) > 0, "no admission on port 2");

    // the first commit must fall inside the burst, with port 2 traffic on both sides
    if (commit_clocks.size() > 0) begin
      int earlier = 0;
      int following = 0;
      foreach (env.adm_mon.done[i]) begin
        slb_adm_item item = env.adm_mon.done[i];
        if (item.in_port != 2) continue;
        if (item.req_clock <= commit_clocks[0] && item.req_clock > commit_clocks[0] - 4) earlier++;
        if (item.req_clock > commit_clocks[0] && item.req_clock <= commit_clocks[0] + 4) following++;
      end
      check(earlier > 0 && following > 0, $sformatf("commit at clock %0d not inside port 2 traffic",
                                               commit_clocks[0]));
    end
    for (int k = 0; k < 4; k++)
      check(sb.pool_used(k) == 0, $sformatf("pool %0d holds %0d cells in the model after drain", k,
                                            sb.pool_used(k)));
    read_pool_counters();
    check_empty();
  endtask
endclass
