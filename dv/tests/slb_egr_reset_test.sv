class slb_egr_reset_test extends slb_egr_base_test;
  slb_traffic traffic;
  bit stop;
  longint ready_clocks[$];
  int cut_before;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 40000;
    min_ports = 2;
    min_prios = 2;
    traffic = new(env, rng.fork_child());
  endfunction

  function slb_rx_frame random_frame();
    int times[8];
    slb_rx_frame frame;
    foreach (times[i]) times[i] = rng.chance(20) ? 0 : rng.range(1, 300);
    if (rng.chance(10)) frame = slb_rx_frame::pause(rng.range(0, num_ports - 1), rng.range(0, 300));
    else frame = pfc_frame(rng.range(0, num_ports - 1), 8'(rng.next()), times);
    if (rng.chance(10)) frame.spoil(rng.range(REJECT_BAD, REJECT_OPCODE), rng);
    frame.keep_mode = rng.chance(80) ? slb_rx_frame::KEEP_PACKED : rng.range(1, 2);
    return frame;
  endfunction

  // the stream is never empty, so every reset cuts a frame or catches one at its first beat
  task stream();
    while (!stop) begin
      while (env.rx.pending.size() < 4) env.rx.put(random_frame());
      wait_clocks(1);
    end
  endtask

  task one_reset();
    longint at = later(rng.range(150, 500));
    longint ready_clock = reset(rng.range(1, 5), at);
    int port = rng.range(0, num_ports - 1);
    ready_clocks.push_back(ready_clock);
    wait_until(at);
    traffic.forget(env.rst.release_at + 1);
    ledger_forget(env.rst.release_at + 1);
    env.crd.force_return(ready_clock, rng.range(0, 2), port, rng.range(0, num_prios - 1), rng.range(0, 255));
    wait_until(ready_clock + 1);
  endtask

  virtual task body();
    traffic.hold_cells = 1000;
    traffic.adm_percent = 60;
    traffic.start_scheduler();
    env.crd.speedup = 32;
    env.crd.start();
    set_watchdog(1, 1, 4, 20, 30);
    env.rx.gap_percent = 5;
    fork
      stream();
      begin
        traffic.run(3500);
        stop = 1;
      end
      begin
        for (int i = 0; i < 5; i++) one_reset();
      end
    join
    env.rx.drop_all();
    traffic.adm_percent = 0;
    traffic.drain();
    wait_credits_home();
  endtask

  virtual task end_checks();
    int first_beats = 0;
    foreach (ready_clocks[i]) begin
      foreach (env.rx_mon.frames[n]) if (env.rx_mon.frames[n].first_clock == ready_clocks[i]) first_beats++;
    end
    read_egress_state();
    read_rx_stats();
    check_empty();
    check(env.rst.resets >= 6, $sformatf("only %0d resets", env.rst.resets));
    check(env.rx.frames_cut >= 3, $sformatf("only %0d frames cut by a reset", env.rx.frames_cut));
    check(first_beats == ready_clocks.size(),
          $sformatf("%0d of %0d first ready clocks took a frame's first beat", first_beats, ready_clocks.size()));
    check(sb.model.egress.frames_acted > 100, "too few frames acted");
    $display("%s: %0d frames taken, %0d cut by resets, %0d acted, %0d credit errors", name, frames_taken(),
             env.rx.frames_cut, sb.model.egress.frames_acted, sb.model.egress.credit_errors);
  endtask
endclass
