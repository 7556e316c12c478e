class slb_sch_eligibility_test extends slb_sch_base_test;
  int random_clocks = 6000;
  slb_sch_traffic traffic;
  int cases;
  longint cancels_seen;
  bit stop_toggles;
  int toggles;

  function new(string name, slb_sch_env env, int unsigned seed);
    super.new(name, env, seed);
    watchdog_clocks = 40000;
    traffic = new(env, rng.fork_child());
  endfunction

  function longint model_cancels();
    longint total = 0;
    for (int p = 0; p < num_ports; p++) total += sb.model.cancels_total[p];
    return total;
  endfunction

  // Presents an enqueue of packets to q at c0 with the bits given, then the
  // bits of c0 + 1. The pick at c0 + 1 reads the bits of c0 and the issue at
  // c0 + 2 reads those of c0 + 1, so the grants are on the lanes at c0 + 3.
  task one_case(string what, int q, int packets, bit elig0, bit flush0, bit elig1, bit flush1, int expect_lanes,
                bit expect_discard);
    longint c0;
    longint cancels = model_cancels();
    slb_sch_grant found[$];
    int lanes = 0;
    bit discard_ok = 1;

    env.elig.set_eligible(q, elig0);
    env.elig.set_flush(q, flush0);
    repeat (packets) env.qm.enqueue(q, rng.packet_bytes());
    c0 = now() + 1;
    clocks(1);
    env.elig.set_eligible(q, elig1);
    env.elig.set_flush(q, flush1);
    grants_at(c0 + 3, found);
    foreach (found[i]) begin
      if (found[i].queue != q) continue;
      lanes++;
      if (found[i].discard != expect_discard) discard_ok = 0;
    end
    check(lanes == expect_lanes && discard_ok,
          $sformatf("%s on queue %0d: %0d grants at clock %0d, %0d expected%s", what, q, lanes, c0 + 3,
                    expect_lanes, expect_discard ? " as discards" : ""));
    if (expect_lanes == 0) begin
      wait_sampled();
      check(model_cancels() > cancels, $sformatf("%s on queue %0d: the model saw no cancel", what, q));
    end
    env.elig.set_flush(q, 0);
    env.elig.set_eligible(q, 1);
    wait_idle();
    cases++;
  endtask

  // The largest quantum lets a round pick in its own clock whatever deficit
  // the cases before have left, so every case is picked one clock after its enqueue.
  task directed();
    for (int q = 0; q < num_queues; q++) set_quantum(q, 65535);
    for (int k = 0; k < 2 * num_ports; k++) begin
      int q = rng.range(0, num_queues - 1);
      // eligibility falls between the forming and the issue
      one_case("cancel", q, rng.range(1, 2), 1, 0, 0, 0, 0, 0);
      // flush rises on a pending normal candidate
      one_case("flush rising", q, 2, 1, 0, 1, 1, 2, 1);
      one_case("flush rising, not eligible", q, 1, 1, 0, 0, 1, 1, 1);
      // flush falls on a flush candidate
      one_case("flush falling, eligible", q, 2, 0, 1, 1, 0, 2, 0);
      one_case("flush falling, not eligible", q, 2, 0, 1, 0, 0, 0, 0);
      // flush and eligibility both high
      one_case("flush and eligible", q, 1, 1, 1, 1, 1, 1, 1);
      // a pause of one clock that the pick does not see
      one_case("credit drop at issue", q, 2, 1, 0, 0, 0, 0, 0);
    end
  endtask

  // drops the eligibility of queues that hold a pending candidate, so that
  // candidates waiting for a lane are cancelled
  task toggler();
    while (!stop_toggles) begin
      @(sb.stepped);
      for (int p = 0; p < num_ports; p++) begin
        if (sb.model.cand_valid[p] && rng.chance(20)) begin
          int q = p * num_prios + sb.model.cand_tc[p];
          env.elig.set_eligible(q, 0);
          toggles++;
        end
      end
      for (int q = 0; q < num_queues; q++) if (!env.elig.eligible[q] && rng.chance(30)) env.elig.set_eligible(q, 1);
      for (int q = 0; q < num_queues; q++) begin
        if (rng.range(0, 999) < 3) env.elig.set_flush(q, !env.elig.flush[q]);
      end
    end
    env.elig.set_all_eligible(1);
    env.elig.set_all_flush(0);
  endtask

  task body();
    longint cancels_before;
    directed();
    $display("%s: %0d directed cases at clock %0d", name, cases, now());

    cancels_before = model_cancels();
    traffic.lane_pct = 90;
    traffic.max_backlog = 30;
    env.qm.lat_min = 1;
    env.qm.lat_max = 29;
    stop_toggles = 0;
    fork
      traffic.run(random_clocks);
      env.elig.random_pauses(random_clocks, 30);
      env.elig.random_flushes(random_clocks, 5);
      toggler();
      begin
        clocks(random_clocks);
        stop_toggles = 1;
      end
    join
    cancels_seen = model_cancels() - cancels_before;
    $display("%s: random phase with %0d pauses, %0d credit drops, %0d flushes, %0d toggles", name, env.elig.pauses,
             env.elig.drops, env.elig.flushes, toggles);
    $display("%s: %0d cancels in the random phase", name, cancels_seen);
    check(cancels_seen > 0, "no cancel in the random phase");
  endtask

  task end_checks();
    check(env.qm.discards > 0, "no discard grant");
  endtask
endclass
