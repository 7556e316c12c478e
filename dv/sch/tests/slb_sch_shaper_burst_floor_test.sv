class slb_sch_shaper_burst_floor_test extends slb_sch_budget_base_test;
  int window_packets = 2000;
  int empty_clocks = 1000;
  int report_lanes = 3;
  int out_limit = 64;

  // Lengths give each shaper about 0.3 packets a clock. The overhead of 4 at
  // 10G keeps its phases as short as the others.
  bit [23:0] rates[4];
  string rate_names[4] = '{"10G", "100G", "400G", "0xFF0000"};
  int overheads[4] = '{4, 24, 24, 24};
  int length_low[4] = '{1, 20, 160, 380};
  int length_high[4] = '{8, 100, 600, 1300};

  // DWRR queues of the port shaper take the largest quantum, so that a round
  // always gives the pick enough credit
  int wide_quantum = 65535;

  typedef struct {
    bit port_shaper;
    int port;
    int queues[$];
    int burst;
    int skip;
    int seen;
    longint start_clock;
    longint end_clock;
    longint bytes;

    // what the cap of the bucket by the rules cut in the window
    int estimate;
    longint lost;
    longint model_next;
    bit model_read;
    longint compared;
  } job_t;

  job_t jobs[2];
  slb_sch_bucket_tracker trackers[2];
  bit counting;
  bit [23:0] phase_rate;

  function new(string name, slb_sch_env env, int unsigned seed);
    super.new(name, env, seed);
    watchdog_clocks = 300000;
    foreach (trackers[j]) trackers[j] = new();
    rates[0] = gbps_rate(10.0);
    rates[1] = gbps_rate(100.0);
    rates[2] = gbps_rate(400.0);
    rates[3] = 24'hFF0000;
  endfunction

  function bit owns(int j, int queue);
    return jobs[j].port_shaper ? port_of(queue) == jobs[j].port : queue == jobs[j].queues[0];
  endfunction

  function string kind(int j);
    return jobs[j].port_shaper ? "port" : "queue";
  endfunction

  function bit job_done(int j);
    return jobs[j].seen >= jobs[j].skip + window_packets;
  endfunction

  // the window runs from the grant after the skipped ones to the last grant counted
  virtual function void grant_seen(slb_sch_grant grant);
    if (!counting || grant.discard) return;
    for (int j = 0; j < 2; j++) begin
      if (!owns(j, grant.queue) || job_done(j)) continue;
      jobs[j].seen++;
      if (jobs[j].seen == jobs[j].skip) jobs[j].start_clock = grant.clock;
      else if (jobs[j].seen > jobs[j].skip) begin
        jobs[j].bytes += longint'(grant.bytes) + longint'(overhead);
        if (job_done(j)) jobs[j].end_clock = grant.clock;
      end
    end
  endfunction

  virtual function void report_seen(int queue, int bytes, bit discard, longint clock);
    if (!counting || discard) return;
    for (int j = 0; j < 2; j++)
      if (owns(j, queue)) trackers[j].report(longint'(bytes) + longint'(overhead) - longint'(jobs[j].estimate));
  endfunction

  virtual function void clock_seen(longint clock);
    if (!counting) return;
    for (int j = 0; j < 2; j++) begin
      longint estimates = 0;
      longint cut;
      foreach (env.qm.last_grants[i])
        if (owns(j, env.qm.last_grants[i].queue) && !env.qm.last_grants[i].discard)
          estimates += longint'(jobs[j].estimate);
      cut = trackers[j].step(phase_rate, estimates, jobs[j].burst);
      if (jobs[j].seen > jobs[j].skip && jobs[j].end_clock == 0) jobs[j].lost += cut;
    end
  endfunction

  // The model holds the next clock's bucket once it has stepped, so each
  // reading is compared with the test's bucket one clock later.
  task bucket_watch();
    forever begin
      @(env.clock_sampled);
      #1;
      if (!counting) continue;
      for (int j = 0; j < 2; j++) begin
        if (jobs[j].model_read) begin
          jobs[j].compared++;
          if (trackers[j].bucket != jobs[j].model_next && !failed)
            fail($sformatf("%s bucket of the test %0d differs from the model's %0d at clock %0d", kind(j),
                           trackers[j].bucket, jobs[j].model_next, now()));
        end
        jobs[j].model_next = jobs[j].port_shaper ? sb.model.port_bucket(jobs[j].port) :
            sb.model.queue_bucket(jobs[j].queues[0]);
        jobs[j].model_read = 1;
      end
    end
  endtask

  // The smallest burst that loses nothing to the cap. A pick sees the bucket
  // above zero by at most RATE plus a credit on every report lane, and its
  // charge lands two updates later, so the bucket can gain that twice before.
  function int burst_floor(bit [23:0] rate, int credit);
    return rates_up(2, rate) + 2 * report_lanes * credit;
  endfunction

  // whole bytes of a number of RATEs, rounded up
  function int rates_up(int count, bit [23:0] rate);
    return (count * int'(rate) + 65535) / 65536;
  endfunction

  task wait_drained();
    while (env.qm.total_backlog() > 0 || env.qm.reports_owed() > 0) wait_clocks(1);
    wait_clocks(4);
  endtask

  // both shapers at one rate and burst until each has counted its window
  task run_phase(bit [23:0] rate, int burst, int estimate, int low, int high);
    for (int j = 0; j < 2; j++) begin
      jobs[j].burst = burst;
      jobs[j].skip = burst / (low + overhead) + 8;
      jobs[j].seen = 0;
      jobs[j].bytes = 0;
      jobs[j].end_clock = 0;
      jobs[j].estimate = estimate;
      trackers[j].start(burst);
      jobs[j].lost = 0;
      jobs[j].model_read = 0;
      jobs[j].compared = 0;
      foreach (jobs[j].queues[i]) set_estimate(jobs[j].queues[i], estimate);
    end
    set_queue_rate(jobs[0].queues[0], rate);
    set_queue_burst(jobs[0].queues[0], burst);
    set_queue_cfg(jobs[0].queues[0], q_dwrr[jobs[0].queues[0]], 1);
    set_port_shaper(jobs[1].port, 1, rate, burst);

    // both buckets are full and nothing is queued, so the tracking starts here
    phase_rate = rate;
    counting = 1;
    for (int j = 0; j < 2; j++) foreach (jobs[j].queues[i]) feed(jobs[j].queues[i], 8, low, high);
    while (!job_done(0) || !job_done(1)) wait_clocks(1);
    counting = 0;
    stop_feeding();

    set_queue_cfg(jobs[0].queues[0], q_dwrr[jobs[0].queues[0]], 0);
    set_port_shaper(jobs[1].port, 0, rate, burst);
    wait_drained();
  endtask

  function void report(string setting, bit [23:0] rate, bit checked);
    real programmed = rate_bytes(rate);
    string note = "";
    if (!checked) note = ", not checked";
    for (int j = 0; j < 2; j++) begin
      real seen = real'(jobs[j].bytes) / real'(jobs[j].end_clock - jobs[j].start_clock);
      real error = 100.0 * (seen - programmed) / programmed;
      real lost = real'(jobs[j].lost) / 65536.0;
      string where = jobs[j].port_shaper ? $sformatf("port %0d", jobs[j].port) :
          $sformatf("queue %0d", jobs[j].queues[0]);
      $display("%s: %s shaper on %s, %s, burst %0d, %0d packets of %0d bytes in clocks %0d to %0d, %0.4f bytes a clock against %0.4f, %0.3f percent, %0.1f bytes cut by the cap, bucket equal to the model's in %0d clocks%s",
               name, kind(j), where, setting, jobs[j].burst, window_packets, jobs[j].bytes, jobs[j].start_clock,
               jobs[j].end_clock, seen, programmed, error, lost, jobs[j].compared, note);
      check(jobs[j].compared > 0, $sformatf("%s bucket never compared with the model", kind(j)));
      if (checked) begin
        measure($sformatf("%s shaper, %s, burst %0d at the floor, rate error in percent", kind(j), setting,
                          jobs[j].burst), error, "within 1", error >= -1.0 && error <= 1.0);
        measure($sformatf("%s shaper, %s, burst %0d at the floor, bytes cut by the cap", kind(j), setting,
                          jobs[j].burst), lost, "0", jobs[j].lost == 0);
      end
    end
  endfunction

  // Every rate with a burst at the floor and a quarter of it. The queue
  // shaper is on a strict-priority queue and the port has two DWRR queues at
  // the widest quantum, so no round holds a pick.
  task floor_phases();
    set_queue_cfg(jobs[0].queues[0], 0, 0);
    foreach (jobs[1].queues[i]) begin
      set_queue_cfg(jobs[1].queues[i], 1, 0);
      set_quantum(jobs[1].queues[i], wide_quantum);
    end

    for (int index = 0; index < 4; index++) begin
      real rate = rate_bytes(rates[index]);
      int oh = overheads[index];
      int low = length_low[index];
      int high = length_high[index];
      int largest = int'($floor((real'(low + oh) - rate) / 2.0));
      int credit = rng.range((largest + 1) / 2, largest);
      int estimate = low + oh + credit;
      int least = burst_floor(rates[index], credit);
      int below = least / 4;
      string setting;

      // Each later clock of a run charges at least one estimate, which must
      // cover RATE and three credits, and a round must cover four estimates
      // and the debits of every grant that a queue can have outstanding.
      check(credit >= 1 && real'(estimate) >= rate + real'(report_lanes * credit),
            $sformatf("estimate %0d below RATE and three credits of %0d at %s", estimate, credit,
                      rate_names[index]));
      check(4 * estimate + (out_limit + 3) * (high + oh - estimate) < wide_quantum,
            $sformatf("quantum %0d cannot cover the debt at %s", wide_quantum, rate_names[index]));

      set_overhead(oh);
      $display("%s: %s, lengths %0d to %0d, overhead %0d, estimate %0d, largest credit %0d, floor %0d bytes",
               name, rate_names[index], low, high, oh, estimate, credit, least);
      setting = $sformatf("%s, estimate %0d", rate_names[index], estimate);
      run_phase(rates[index], least, estimate, low, high);
      report(setting, rates[index], 1);
      run_phase(rates[index], below, estimate, low, high);
      report(setting, rates[index], 0);
    end
  endtask

  // A burst of zero caps the bucket at zero, which never conforms.
  task zero_burst_phase(bit [23:0] rate);
    int held[2];
    longint granted[2];
    longint bytes[2];

    set_queue_rate(jobs[0].queues[0], rate);
    set_queue_burst(jobs[0].queues[0], 0);
    set_queue_cfg(jobs[0].queues[0], q_dwrr[jobs[0].queues[0]], 1);
    set_port_shaper(jobs[1].port, 1, rate, 0);
    for (int j = 0; j < 2; j++) foreach (jobs[j].queues[i]) feed(jobs[j].queues[i], 8, 64, 1518);
    wait_clocks(8);

    window_open();
    wait_clocks(empty_clocks);
    close_window();
    for (int j = 0; j < 2; j++) begin
      granted[j] = 0;
      held[j] = 0;
      bytes[j] = 0;
      for (int q = 0; q < num_queues; q++) begin
        if (!owns(j, q)) continue;
        granted[j] += normal_count[q];
        bytes[j] += byte_count[q];
        held[j] += env.qm.held[q].size();
      end
    end
    stop_feeding();

    for (int j = 0; j < 2; j++) begin
      real seen = real'(bytes[j]) / real'(window_clocks());
      real shortfall = 100.0 * (rate_bytes(rate) - seen) / rate_bytes(rate);
      $display("%s: %s shaper at burst 0, %0d grants in %0d clocks with %0d packets held, %0.4f bytes a clock against %0.4f",
               name, kind(j), granted[j], window_clocks(), held[j], seen, rate_bytes(rate));
      check(held[j] > 0, $sformatf("%s shaper at burst 0 held no packet back", kind(j)));
      measure($sformatf("%s shaper, burst 0, shortfall of the rate in percent", kind(j)), shortfall, "100",
              granted[j] == 0);
    end

    set_queue_cfg(jobs[0].queues[0], q_dwrr[jobs[0].queues[0]], 0);
    set_port_shaper(jobs[1].port, 0, rate, 16384);
    wait_drained();
  endtask

  // A DWRR queue at the reset quantum, charged 1,000 bytes a packet, can
  // owe four estimates after its last pick, so its next pick can need a
  // second round and is then held a clock while the bucket gains RATE. Its
  // floor is three RATEs, not two.
  task held_pick_phases();
    bit [23:0] rate = 24'hFF0000;
    int estimate = 1000;
    int bytes = estimate - 24;
    int two = rates_up(2, rate);
    int three = rates_up(3, rate);
    string setting = "0xFF0000, DWRR at the reset quantum, exact estimate 1000";

    set_overhead(24);
    void'(jobs[1].queues.pop_back());
    set_queue_cfg(jobs[0].queues[0], 1, 0);
    set_quantum(jobs[0].queues[0], 2048);

    // a switch to strict priority and back clears the debt of the wide quantum
    set_queue_cfg(jobs[1].queues[0], 0, 0);
    set_queue_cfg(jobs[1].queues[0], 1, 0);
    set_quantum(jobs[1].queues[0], 2048);

    run_phase(rate, two, estimate, bytes, bytes);
    report({setting, ", two RATEs"}, rate, 0);
    run_phase(rate, three, estimate, bytes, bytes);
    report({setting, ", three RATEs"}, rate, 1);
  endtask

  virtual task budget_body();
    int port_a = rng.range(0, num_ports - 1);
    int port_b = (port_a + rng.range(1, num_ports - 1)) % num_ports;
    int tc = rng.range(0, num_prios - 1);

    jobs[0].port_shaper = 0;
    jobs[0].port = port_a;
    jobs[0].queues.push_back(queue_of(port_a, rng.range(0, num_prios - 1)));
    jobs[1].port_shaper = 1;
    jobs[1].port = port_b;
    jobs[1].queues.push_back(queue_of(port_b, tc));
    jobs[1].queues.push_back(queue_of(port_b, (tc + 1) % num_prios));

    fork
      bucket_watch();
    join_none

    floor_phases();
    zero_burst_phase(rates[2]);
    held_pick_phases();

    set_overhead(20);
    set_queue_cfg(jobs[0].queues[0], 1, 0);
    for (int q = 0; q < num_queues; q++) if (port_of(q) == port_b) set_quantum(q, 2048);
  endtask
endclass
