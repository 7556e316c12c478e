class slb_adm_buffer_churn_test extends slb_base_test;
  int churn_clocks = 3000;
  int released[2];
  int admitted[2];
  int adm_seen;
  int near_full_releases;
  longint shared_drops;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 60000;
  endfunction

  // the two pgs of a phase and their queues
  function int pg_port(int phase, int which);
    return (phase == 0) ? 6 + which : 2 + which;
  endfunction

  function int eg_port(int which);
    return 8 + which;
  endfunction

  // cells admitted to each pg of the phase, from the responses seen so far
  function void count_admitted(int phase);
    while (adm_seen < env.adm_mon.done.size()) begin
      slb_adm_item item = env.adm_mon.done[adm_seen];
      adm_seen++;
      for (int which = 0; which < 2; which++)
        if (item.admit && item.in_port == pg_port(phase, which) && item.prio == 0)
          admitted[which] += item.cells;
    end
  endfunction

  // used cells of the limit the phase churns against
  function int used(int phase);
    return (phase == 0) ? sb.total() : sb.pool_used(1);
  endfunction

  // three admissions every clock, and releases of up to three packets whenever the
  // use is within margin cells of the limit, so admissions meet the limit one and
  // two clocks after releases
  task churn(int phase, int limit, int margin);
    released = '{0, 0};
    admitted = '{0, 0};
    adm_seen = env.adm_mon.done.size();
    for (int clock = 0; clock < churn_clocks; clock++) begin
      longint at = later(1);
      count_admitted(phase);
      for (int lane = 0; lane < 3; lane++) begin
        int which = rng.range(0, 1);
        adm_at(at, lane, adm_item(pg_port(phase, which), 0, eg_port(which), 0, rng.range(1, 63)));
      end
      if (used(phase) > limit - margin) begin
        near_full_releases++;
        for (int lane = 0; lane < 3; lane++) begin
          int which = rng.range(0, 1);
          int avail = admitted[which] - released[which];
          int cells = rng.range(1, 63);
          if (avail < cells) continue;
          released[which] += cells;
          rel_at(at, lane, rel_item(pg_port(phase, which), 0, eg_port(which), 0, cells));
        end
      end
      wait_until(at);
    end
    read_pool_counters();
    release_all();
  endtask

  virtual task body();
    // phase 0: minimum limits far above the buffer, so only the buffer total stops a packet
    program_pg(pg_port(0, 0), 0, 65535, 32, 65535, 65000, 7, 0, 0);
    program_pg(pg_port(0, 1), 0, 65535, 32, 65535, 65000, 7, 0, 0);
    commit_all();
    wait_clocks(2);
    churn(0, BUFFER_CELLS, 150);

    // phase 1: no minimum and alpha 8 on a 3,000-cell pool shared by two pgs, which
    // settle near 2,820 cells, where the dynamic threshold stops a packet and release
    // credits reach the shared room
    set_pool_size(1, 3000);
    program_pg(pg_port(1, 0), 0, 0, 32, 65535, 65000, 10, 1, 0);
    program_pg(pg_port(1, 1), 0, 0, 32, 65535, 65000, 10, 1, 0);
    commit_all();
    wait_clocks(2);
    shared_drops = env.adm_mon.by_reason[REASON_LOSSY];
    churn(1, 3000, 400);
    shared_drops = env.adm_mon.by_reason[REASON_LOSSY] - shared_drops;
  endtask

  virtual task end_checks();
    check(env.adm_mon.by_reason[REASON_BUF_FULL] > 100, "too few buffer-full drops");
    check(shared_drops > 100, "too few drops at the shared pool limit");
    check(env.adm_mon.by_bucket[BUCKET_MIN] > 1000, "too few admissions to the minimum");
    check(env.adm_mon.by_bucket[BUCKET_SHARED] > 1000, "too few admissions to shared");
    check(near_full_releases > 1000, "too few clocks with releases near a limit");
    check_empty();
  endtask
endclass
