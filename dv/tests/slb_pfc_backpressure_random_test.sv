class slb_pfc_backpressure_random_test extends slb_pfc_base_test;
  slb_traffic traffic;
  int epochs = 10;
  int epoch_clocks = 900;
  int lossless_ports = 8;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 60000;
    traffic = new(env, rng.fork_child());
    void'($value$plusargs("EPOCHS=%d", epochs));
  endfunction

  // thresholds low enough for a few packets to cross them in either direction
  task random_pg(int port, int prio);
    int xoff_thr = rng.range(60, 400);
    int xon_thr = rng.range(0, xoff_thr - 40);
    program_pg(port, prio, rng.range(0, 32), rng.range(0, 200), xoff_thr, xon_thr, rng.range(5, 10),
               0, 1);
  endtask

  task epoch();
    bit fill = rng.chance(50);
    traffic.adm_percent = fill ? rng.range(50, 100) : rng.range(10, 40);
    traffic.rel_percent = fill ? rng.range(10, 60) : 100;
    traffic.hold_cells = fill ? rng.range(500, 3000) : rng.range(0, 200);
    traffic.max_cells = rng.chance(30) ? rng.range(1, 16) : 63;
    for (int port = 0; port < num_ports; port++) begin
      env.mac.set_backpressure(port, rng.chance(70) ? rng.range(0, 95) : 0);
      if (rng.chance(15)) env.mac.stall(port, rng.range(10, 400));
    end
    if (rng.chance(40)) reg_write(REG_PAUSE_TIME, 32'(rng.range(20, 400)));
    if (rng.chance(40)) reg_write(REG_MIN_GAP, 32'(rng.range(0, 120)));
    traffic.run(epoch_clocks);
  endtask

  virtual task body();
    set_pool_size(0, 8000);
    for (int port = 0; port < lossless_ports && port < num_ports; port++) begin
      traffic.in_ports.push_back(port);
      for (int prio = 0; prio < num_prios; prio++) random_pg(port, prio);
    end
    commit_all();
    reg_write(REG_PAUSE_TIME, 32'(rng.range(20, 400)));
    reg_write(REG_MIN_GAP, 32'(rng.range(0, 120)));
    repeat (epochs) epoch();

    // drained with the macs taking every frame, so every owed xon goes out
    traffic.drain();
    env.mac.set_backpressure_all(0);
    for (int port = 0; port < num_ports; port++) env.mac.stall(port, 0);
    release_all();
    for (int port = 0; port < num_ports; port++) wait_quiet(port, 2000);
  endtask

  virtual task end_checks();
    int xoff_frames = 0;
    int refresh_frames = 0;
    int xon_frames = 0;
    slb_pfc_frame previous[int];

    super.end_checks();
    foreach (env.mac.frames[i]) begin
      slb_pfc_frame frame = env.mac.frames[i];
      bit new_xoff = 0;
      bit any_xoff = 0;
      bit any_xon = 0;
      for (int k = 0; k < num_prios; k++) begin
        bit xoff_now = frame.cev[k] && frame.times[k] != 0;
        if (xoff_now) any_xoff = 1;
        if (frame.cev[k] && frame.times[k] == 0) any_xon = 1;
        if (xoff_now && (!previous.exists(frame.port) || !(previous[frame.port].cev[k] &&
                                                           previous[frame.port].times[k] != 0)))
          new_xoff = 1;
      end
      if (new_xoff) xoff_frames++;
      else if (any_xon) xon_frames++;
      else if (any_xoff) refresh_frames++;
      previous[frame.port] = frame;
    end

    $display("%s: %0d frames: %0d with a new xoff, %0d xon, %0d refresh only", name,
             env.mac.frames.size(),
             xoff_frames, xon_frames, refresh_frames);
    $display("%s: worst xoff latency %0d clocks over %0d xoff events, budget %0d", name,
             sb.xoff_latency_max(), sb.xoff_latency_count(), XOFF_BUDGET);
    check(sb.xoff_latency_count() >= 20, $sformatf("only %0d xoff events",
                                                   sb.xoff_latency_count()));
    check(sb.xoff_latency_max() <= XOFF_BUDGET, $sformatf("xoff latency %0d clocks over the budget",
                                                          sb.xoff_latency_max()));
    check(xon_frames >= 10, $sformatf("only %0d xon frames", xon_frames));
    check(refresh_frames >= 5, $sformatf("only %0d refresh frames", refresh_frames));
    for (int pg = 0; pg < num_ports * num_prios; pg++)
      check(!sb.model.pg_xoff[pg] && !sb.model.xon_owed[pg],
            $sformatf("pg %0d.%0d left in xoff or owing an xon after the drain", pg / num_prios,
                      pg % num_prios));
  endtask
endclass
