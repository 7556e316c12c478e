class slb_sch_random_test extends slb_sch_base_test;
  int phases = 6;
  int phase_clocks = 2500;
  slb_sch_traffic traffic;
  bit stop_writes;
  int writes;

  function new(string name, slb_sch_env env, int unsigned seed);
    super.new(name, env, seed);
    watchdog_clocks = 60000;
    traffic = new(env, rng.fork_child());
  endfunction

  // random settings on every queue and port
  task configure();
    slb_sch_queue_cfg cfg = new();
    for (int q = 0; q < num_queues; q++) begin
      cfg.fill(rng, 60, 25);
      set_queue(q, cfg);
    end
    for (int p = 0; p < num_ports; p++) begin
      if (rng.chance(30)) set_port_shaper(p, 1, 24'(rng.range(24'h04_0000, 24'h80_0000)), rng.range(0, 20000));
    end
    set_overhead(rng.range(0, 40));
  endtask

  // one random register write of a queue or port setting
  task random_write();
    slb_sch_queue_cfg cfg = new();
    int q = rng.range(0, num_queues - 1);
    cfg.fill(rng, 60, 25);
    case (rng.range(0, 6))
      0: set_quantum(q, cfg.quantum);
      1: set_estimate(q, cfg.estimate);
      2: set_queue_rate(q, cfg.rate);
      3: set_queue_burst(q, cfg.burst);
      4: set_queue_cfg(q, cfg.dwrr, cfg.shaper);
      5: set_port_shaper(rng.range(0, num_ports - 1), rng.chance(50), 24'(rng.range(24'h04_0000, 24'h80_0000)),
                         rng.range(0, 20000));
      default: set_overhead(rng.range(0, 255));
    endcase
    writes++;
  endtask

  task writer();
    while (!stop_writes) begin
      random_write();
      clocks(rng.range(5, 200));
    end
  endtask

  task body();
    configure();
    for (int phase = 0; phase < phases; phase++) begin
      int pause_pct = rng.range(0, 40);
      int flush_pct = rng.range(0, 10);
      // the first phases hold the report latency at its ends
      env.qm.lat_min = (phase == 0) ? 1 : (phase == 1) ? 29 : rng.range(1, 10);
      env.qm.lat_max = (phase < 2) ? env.qm.lat_min : rng.range(env.qm.lat_min, 29);
      env.qm.lat_repeat_pct = rng.range(0, 80);
      env.qm.enq_idle_pct = rng.range(0, 30);
      traffic.lane_pct = rng.range(20, 100);
      traffic.same_queue_pct = rng.range(0, 60);
      traffic.max_backlog = rng.range(4, 80);
      traffic.len_min = rng.chance(50) ? 64 : rng.range(1, 64);
      traffic.len_max = rng.chance(80) ? 1518 : rng.range(traffic.len_min, 16383);
      env.apb.max_idle = rng.range(0, 20);
      $display("%s: phase %0d at clock %0d, pauses %0d%%, flushes %0d%%, latency %0d to %0d, lanes %0d%%", name,
               phase, now(), pause_pct, flush_pct, env.qm.lat_min, env.qm.lat_max, traffic.lane_pct);
      stop_writes = 0;
      fork
        traffic.run(phase_clocks);
        env.elig.random_pauses(phase_clocks, pause_pct);
        env.elig.random_flushes(phase_clocks, flush_pct);
        writer();
        begin
          clocks(phase_clocks);
          stop_writes = 1;
        end
      join
    end
  endtask

  task end_checks();
    longint by_kind[4];
    longint cancels;
    for (int p = 0; p < num_ports; p++) begin
      for (int k = 0; k < 4; k++) by_kind[k] += sb.model.picks_total[p * 4 + k];
      cancels += sb.model.cancels_total[p];
    end
    $display("%s: %0d register writes under traffic, %0d pauses, %0d credit drops, %0d flushes", name, writes,
             env.elig.pauses, env.elig.drops, env.elig.flushes);
    $display("%s: picks by flush %0d, strict priority %0d, dwrr in credit %0d, after a round %0d, cancels %0d",
             name, by_kind[0], by_kind[1], by_kind[2], by_kind[3], cancels);
    check(env.qm.grants > 1000, $sformatf("only %0d grants", env.qm.grants));
    check(env.qm.discards > 0, "no discard grant");
  endtask
endclass
