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

  // pauses a class that holds cells and gives the clock of its first storm, -1 when none comes within window
  task stall(int port, int tc, int window, string label, output longint last, output longint storm);
    int q = port * num_prios + tc;
    longint storms_before = sb.model.egress.storms_of_queue[q];
    send_timed(pfc_one(port, tc, 65535), last);
    while (sb.model.egress.storms_of_queue[q] == storms_before && now() < last + window) @(env.sb.stepped);
    storm = (sb.model.egress.storms_of_queue[q] != storms_before) ? now() : -1;
    if (storm >= 0) begin
      expect_eligible(q, storm + 1, 0, {label, ": paused in the clock after the storm"});
      expect_eligible(q, storm + 2, 1, {label, ": recovering two clocks after the storm"});
    end
  endtask

  // WD_LIMIT at both ends of its range, on a queue with cells that its partner pauses
  task limit_ends();
    localparam int PORT = 9;
    localparam int TC = 2;
    int q = PORT * num_prios + TC;
    longint storms_before;
    longint storm;
    longint last;
    bit [31:0] data;

    // a limit of 0 storms at the first tick of the stall
    set_watchdog(1, 0, 4, 0, 20);
    adm_send(adm_item(1, TC, PORT, TC, 10));
    // wait out the countdown of 480 that classes_apart left, so the stall meets the new WD_TICK
    wait_clocks(480);
    stall(PORT, TC, 40, "WD_LIMIT 0", last, storm);
    check(storm >= last + 2 && storm <= last + 5,
          $sformatf("WD_LIMIT 0: storm at clock %0d (-1 for none by %0d), expected at the first tick, %0d to %0d",
                    storm, last + 40, last + 2, last + 5));
    reg_read(entry_addr(REG_PAUSE_STATE, PORT), data);
    check(data[TC] && data[8+TC],
          $sformatf("WD_LIMIT 0: PAUSE_STATE %0d reads 0x%04h, expected class %0d paused and recovering", PORT,
                    data[15:0], TC));

    // end the stall with the watchdog off, so the next one starts from zero counts
    send_timed(pfc_one(PORT, TC, 0), last);
    expect_eligible(q, last + 3, 1, "WD_LIMIT 0: class after a time of zero");
    rel_send(rel_item(1, TC, PORT, TC, 10));
    reg_write(REG_WD_CFG, 0);
    read_rx_stats();

    // a limit of 0xFFFF storms at the 65,535th tick, one tick a clock
    set_watchdog(1, 0, 0, 'hFFFF, 20);
    adm_send(adm_item(1, TC, PORT, TC, 10));
    wait_clocks(10);
    storms_before = sb.model.egress.storms_of_queue[q];
    stall(PORT, TC, 70000, "WD_LIMIT 0xFFFF", last, storm);
    check(storm == last + 2 + 65534,
          $sformatf("WD_LIMIT 0xFFFF: storm at clock %0d (-1 for none by %0d), expected at %0d, the 65,535th tick",
                    storm, last + 70000, last + 2 + 65534));

    // restore the pause, the queue and the watchdog
    wait_clocks(40);
    send_timed(pfc_one(PORT, TC, 0), last);
    expect_eligible(q, last + 3, 1, "WD_LIMIT 0xFFFF: class after a time of zero");
    rel_send(rel_item(1, TC, PORT, TC, 10));
    set_watchdog(0, 0, 480, 200, 200);
    wait_clocks(10);
    check(sb.model.egress.storms_of_queue[q] == storms_before + 1,
          $sformatf("WD_LIMIT 0xFFFF: %0d storms in the stall, expected 1",
                    sb.model.egress.storms_of_queue[q] - storms_before));
    read_rx_stats();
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
    limit_ends();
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
