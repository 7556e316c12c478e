class slb_egr_watchdog_test extends slb_egr_base_test;
  localparam int IN_PORT = 2;
  localparam int PRIO = 3;
  localparam int EG_PORT = 5;

  slb_traffic traffic;
  int storms_seen;
  int storms_in_headroom;
  int flush_clocks;
  int recovering_eligible_clocks;
  bit watching;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 80000;
    traffic = new(env, rng.fork_child());
  endfunction

  // storms of the egress port, with the headroom of the sending pg at the time
  task watch_storms();
    int pg = IN_PORT * num_prios + PRIO;
    forever begin
      @(env.sb.stepped);
      if (!watching) continue;
      for (int i = 0; i < num_prios; i++) begin
        int q = EG_PORT * num_prios + i;
        if (sb.model.side_events.storm[q]) begin
          storms_seen++;
          if (sb.pg_count(pg, 2) + sb.pg_count(pg, 3) > 0) storms_in_headroom++;
        end
        if (sb.model.egress.flush[q]) flush_clocks++;
        if (sb.model.egress.eligible[q] && sb.model.egress.paused(q) && sb.model.egress.recovering(q))
          recovering_eligible_clocks++;
      end
    end
  endtask

  task one_mode(bit drop);
    int times[8];
    int storms_before = storms_seen;
    int headroom_before = storms_in_headroom;
    int flush_before = flush_clocks;
    int eligible_before = recovering_eligible_clocks;
    longint last;

    set_watchdog(1, drop, rng.range(2, 6), rng.range(5, 15), rng.range(20, 60));
    foreach (times[i]) times[i] = 65535;
    send_timed(pfc_frame(EG_PORT, 8'hFF, times), last);
    wait_until(last + 4);

    // fill the pg into headroom while its queues are paused, then let the watchdog drain them
    traffic.adm_percent = 20;
    traffic.run(600);
    traffic.adm_percent = 0;
    traffic.drain();
    wait_clocks(20);

    // end the pause and stop watching
    foreach (times[i]) times[i] = 0;
    send_timed(pfc_frame(EG_PORT, 8'hFF, times), last);
    wait_until(last + 4);
    set_watchdog(0, 0, 480, 200, 200);
    wait_clocks(20);
    check(storms_seen > storms_before, $sformatf("no storm in drop mode %0d", drop));
    check(storms_in_headroom > headroom_before,
          $sformatf("no storm while the pg held headroom, drop mode %0d", drop));
    if (drop) check(flush_clocks > flush_before, "no flush in drop mode");
    else check(recovering_eligible_clocks > eligible_before, "no eligible clock while paused and recovering");
    check_empty();
    read_egress_state();
  endtask

  // priority 3 packets queued in traffic classes 3 and 5 of a port whose partner pauses
  // priority 3: class 3 holds and is watched, class 5 stays eligible
  task classes_apart();
    localparam int PORT = 7;
    int q3 = PORT * num_prios + 3;
    int q5 = PORT * num_prios + 5;
    longint last;
    set_watchdog(1, 0, 2, 20, 40);
    for (int i = 0; i < 4; i++) adm_send(adm_item(1, 3, PORT, 3, 10), adm_item(1, 3, PORT, 5, 10));
    send_timed(pfc_one(PORT, 3, 65535), last);
    expect_eligible(q3, last + 3, 0, "paused class 3");
    expect_eligible(q5, last + 3, 1, "class 5 beside a paused class 3");
    // the tick counter finishes the countdown of the reset WD_TICK before it takes the new one
    wait_until(last + 600);
    check(sb.model.egress.storms_of_queue[q3] > 0, "no storm on the paused class 3");
    check(sb.model.egress.storms_of_queue[q5] == 0, "a storm on class 5, which is not paused");
    for (int i = 0; i < 4; i++) rel_send(rel_item(1, 3, PORT, 5, 10));
    send_timed(pfc_one(PORT, 3, 0), last);
    expect_eligible(q3, last + 3, 1, "class 3 after a time of zero");
    for (int i = 0; i < 4; i++) rel_send(rel_item(1, 3, PORT, 3, 10));
    set_watchdog(0, 0, 480, 200, 200);
    wait_clocks(10);
  endtask

  virtual task body();
    int pg = IN_PORT * num_prios + PRIO;
    program_pg(IN_PORT, PRIO, 8, 400, 4000, 0, 7, 1, 1);
    commit(32'd1 << IN_PORT, last_commit_clock);
    wait_clocks(2);
    traffic.in_ports.push_back(IN_PORT);
    traffic.prios.push_back(PRIO);
    traffic.eg_ports.push_back(EG_PORT);
    traffic.max_cells = 8;
    traffic.hold_cells = 0;
    traffic.discard_percent = 0;
    classes_apart();
    traffic.forget();
    traffic.start_scheduler();
    env.crd.speedup = 16;
    env.crd.start();
    fork
      watch_storms();
    join_none
    watching = 1;
    one_mode(0);
    one_mode(1);
    watching = 0;
    check(sb.drops(pg) == 0, $sformatf("%0d drops on the lossless pg", sb.drops(pg)));
  endtask

  virtual task end_checks();
    wait_clocks(200);
    read_counters();
    read_rx_stats();
    check_empty();
    $display("%s: %0d storms, %0d with headroom held, %0d flush clocks, %0d eligible clocks in recovery",
             name, storms_seen, storms_in_headroom, flush_clocks, recovering_eligible_clocks);
  endtask
endclass
