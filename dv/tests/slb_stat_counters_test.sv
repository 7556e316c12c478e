class slb_stat_counters_test extends slb_stat_base_test;
  slb_traffic traffic;
  longint clear_clock = -1;
  int wrap_kind[$];
  int wrap_entry[$];
  int timed_reads;
  int timed_nonzero;
  bit stop;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 60000;
    traffic = new(env, rng.fork_child());
  endfunction

  function bit [15:0] ecn_addr(int port, int tc, int field);
    return shadow_addr(port, 0, 16'('h100 + tc * 'h10 + field * 4));
  endfunction

  task program_ecn(int port, int kmin, int kmax, int pmax, int slope);
    for (int tc = 0; tc < num_prios; tc++) begin
      reg_write(ecn_addr(port, tc, 0), 32'(kmin));
      reg_write(ecn_addr(port, tc, 1), 32'(kmax));
      reg_write(ecn_addr(port, tc, 2), 32'(pmax));
      reg_write(ecn_addr(port, tc, 3), 32'(slope));
    end
  endtask

  // drops, marks and frames of every kind
  task configure();
    set_ghdrm_size(200);
    reg_write(REG_PAUSE_TIME, 64);
    for (int port = 0; port < num_ports; port++) begin
      program_pg(port, 0, 8, 24, 100, 40, 0, 0, 1);
      program_pg(port, 1, 16, 40, 150, 60, 1, 0, 1);
      program_pg(port, 2, 0, 0, 512, 256, 0, 0, 0);
    end
    for (int port = 4; port < 8; port++) program_ecn(port, 0, 40, 40000, 'hFFFF);
    program_ecn(8, 0, 0, 0, 0);
    commit_all();
    set_port_enable(((32'd1 << num_ports) - 1) & ~(32'd1 << (num_ports - 1)));
  endtask

  // the entry of a kind with the highest count in the model
  function int busiest(int kind);
    int best = first_entry(kind);
    for (int entry = first_entry(kind); entry <= last_entry(kind); entry++)
      if (stats().get(kind, entry) > stats().get(kind, best)) best = entry;
    return best;
  endfunction

  function bit all_wrapped();
    foreach (wrap_kind[i]) if (stats().wraps_of(wrap_kind[i], wrap_entry[i]) == 0) return 0;
    return 1;
  endfunction

  // Statistics are loaded close to the wrap under traffic and read until each has wrapped.
  // The PFC_TX port has a PG in XOFF, which is refreshed or ends with an XON frame soon.
  task wrap_counters();
    bit [31:0] data;
    int xoff_port = -1;
    int reason;
    int pg;
    wrap_kind = '{stats_t::STAT_PFC_TX, stats_t::STAT_DROP_REASON, stats_t::STAT_DROP_PG,
                  stats_t::STAT_ECN_MARK};
    for (int i = 0; i < 3000 && xoff_port < 0; i++) begin
      for (int pg = 0; pg < num_ports * num_prios; pg++)
        if (sb.pg_xoff(pg) && sb.model.port_enabled(pg / num_prios)) xoff_port = pg / num_prios;
      if (xoff_port < 0) wait_clocks(1);
    end
    check(xoff_port >= 0, "no pg in XOFF for the PFC_TX wrap");
    wrap_entry.push_back((xoff_port < 0) ? 0 : xoff_port);
    for (int i = 1; i < wrap_kind.size(); i++) wrap_entry.push_back(busiest(wrap_kind[i]));
    stat_write(wrap_kind[0], wrap_entry[0], 32'hFFFF_FFFF);
    stat_write(wrap_kind[1], wrap_entry[1], 32'hFFFF_FFF0);
    stat_write(wrap_kind[2], wrap_entry[2], 32'hFFFF_FFFE);
    stat_write(wrap_kind[3], wrap_entry[3], 32'hFFFF_FFFC);
    for (int round = 0; round < 100 && !all_wrapped(); round++) begin
      foreach (wrap_kind[i]) stat_read(wrap_kind[i], wrap_entry[i], data);
      wait_clocks(20);
    end
    foreach (wrap_kind[i]) stat_read(wrap_kind[i], wrap_entry[i], data);

    // byte strobes, with carries out of the loaded byte
    reason = busiest(stats_t::STAT_DROP_REASON);
    pg = busiest(stats_t::STAT_DROP_PG);
    stat_write(stats_t::STAT_DROP_REASON, reason, 32'h1234_56FF, 4'h1);
    stat_read(stats_t::STAT_DROP_REASON, reason, data);
    stat_write(stats_t::STAT_DROP_PG, pg, 32'hA5A5_A5A5, 4'hA);
    stat_read(stats_t::STAT_DROP_PG, pg, data);
    stat_read(stats_t::STAT_DROP_REASON, reason, data);
  endtask

  // admission drops with a reason, answered in the clock range
  function int drops_between(int reason, longint from, longint to);
    int total = 0;
    foreach (env.adm_mon.done[i]) begin
      slb_adm_item item = env.adm_mon.done[i];
      if (item.admit || item.rsp_clock < from || item.rsp_clock > to) continue;
      if (reason < 0 || item.reason == reason) total++;
    end
    return total;
  endfunction

  // clears that must do nothing, then one that does, each followed by reads under traffic
  task clears();
    longint clock;
    stat_clear(32'h1, 4'h0, clock);
    read_random_stats(4);
    stat_clear(32'hFFFF_FFFE, 4'hF, clock);
    read_random_stats(4);
    stat_clear(32'h1, 4'h1, clear_clock);
    read_random_stats(4);
  endtask

  // each read returns the drops answered from the clock before the clear to two clocks
  // before its first access clock, counted here from the responses
  task timed_reads_after_clear();
    for (int i = 0; i < 30; i++) begin
      int reason = 1 + i % stats_t::DROP_REASONS;
      slb_apb_item item;
      int expected;
      apb_access(0, stat_address(stats_t::STAT_DROP_REASON, reason), 0, 4'h0, item);
      expected = drops_between(reason, clear_clock - 1, item.start_clock + 1 - 2);
      timed_reads++;
      if (expected > 0) timed_nonzero++;
      check(item.rdata == 32'(expected) && !item.slverr,
            $sformatf("DROP_REASON %0d read 0x%0h after the clear, %0d drops answered since", reason,
                      item.rdata, expected));
      wait_clocks(rng.range(0, 5));
    end
  endtask

  virtual task body();
    configure();
    env.mac.set_backpressure_all(30);
    traffic.bad_len_percent = 3;
    traffic.ect_percent = 60;
    traffic.hold_cells = 3000;

    fork
      while (!stop) traffic.run(1);
      begin
        wait_clocks(1500);
        read_random_stats(20);
        wrap_counters();
        wait_clocks(300);
        clears();

        // buffer full: a pool larger than the buffer, releases only near the buffer size
        set_pool_size(0, 40000);
        traffic.hold_cells = 32600;
        wait_clocks(1000);
        timed_reads_after_clear();
        read_all_stats();
        traffic.hold_cells = 3000;
        wait_clocks(500);
        stop = 1;
      end
    join
    release_all();
    read_all_stats();
  endtask

  virtual task end_checks();
    int nonzero_pgs = 0;
    int nonzero_queues = 0;
    int nonzero_ports = 0;

    foreach (wrap_kind[i]) begin
      check(stats().wraps_of(wrap_kind[i], wrap_entry[i]) > 0,
            $sformatf("statistic %0d entry %0d loaded near the wrap did not wrap", wrap_kind[i],
                      wrap_entry[i]));
    end
    check(stats().clears == 1, $sformatf("%0d clears in the model, 1 expected", stats().clears));
    check(timed_reads == 30 && timed_nonzero >= 20,
          $sformatf("%0d of %0d drop reason reads after the clear saw drops", timed_nonzero,
                    timed_reads));

    // the model's counts against the responses and frames seen from the clock before the clear
    // to two clocks ago, the last that the model has counted
    for (int reason = 1; reason <= stats_t::DROP_REASONS; reason++) begin
      int seen = drops_between(reason, clear_clock - 1, now() - 2);
      check(seen > 0, $sformatf("no drop with reason %0d after the clear", reason));
      check(stats().get(stats_t::STAT_DROP_REASON, reason) == 32'(seen),
            $sformatf("model DROP_REASON %0d is %0d, %0d drops seen", reason,
                      stats().get(stats_t::STAT_DROP_REASON, reason), seen));
    end

    for (int pg = 0; pg < num_ports * num_prios; pg++) begin
      int seen = 0;
      foreach (env.adm_mon.done[i]) begin
        slb_adm_item item = env.adm_mon.done[i];
        if (!item.admit && item.rsp_clock >= clear_clock - 1 && item.rsp_clock <= now() - 2 &&
            item.pg() == pg)
          seen++;
      end
      if (seen > 0) nonzero_pgs++;
      check(stats().get(stats_t::STAT_DROP_PG, pg) == 32'(seen),
            $sformatf("model DROP_PG %0d is %0d, %0d drops seen", pg,
                      stats().get(stats_t::STAT_DROP_PG, pg), seen));
    end

    for (int q = 0; q < num_ports * num_prios; q++) begin
      int seen = 0;
      foreach (env.rel_mon.done[i]) begin
        slb_rel_item item = env.rel_mon.done[i];
        if (item.ce && item.rsp_clock >= clear_clock - 1 && item.rsp_clock <= now() - 2 &&
            item.eg_port * num_prios + item.tc == q)
          seen++;
      end
      if (seen > 0) nonzero_queues++;
      check(stats().get(stats_t::STAT_ECN_MARK, q) == 32'(seen),
            $sformatf("model ECN_MARK %0d is %0d, %0d marks seen", q,
                      stats().get(stats_t::STAT_ECN_MARK, q), seen));
    end

    for (int port = 0; port < num_ports; port++) begin
      int seen = 0;
      foreach (env.mac.frames[i]) begin
        slb_pfc_frame frame = env.mac.frames[i];
        if (frame.port == port && frame.clock >= clear_clock - 1 && frame.clock <= now() - 2) seen++;
      end
      if (seen > 0) nonzero_ports++;
      check(stats().get(stats_t::STAT_PFC_TX, port) == 32'(seen),
            $sformatf("model PFC_TX %0d is %0d, %0d frames seen", port,
                      stats().get(stats_t::STAT_PFC_TX, port), seen));
    end

    check(nonzero_pgs >= 20, $sformatf("drops on only %0d pgs", nonzero_pgs));
    check(nonzero_queues >= 8, $sformatf("ecn marks on only %0d queues", nonzero_queues));
    check(nonzero_ports >= 8, $sformatf("pfc frames on only %0d ports", nonzero_ports));
    $display("%s: %0d pgs with drops, %0d queues with marks, %0d ports with frames since the clear",
             name, nonzero_pgs, nonzero_queues, nonzero_ports);
    check_empty();
  endtask
endclass
