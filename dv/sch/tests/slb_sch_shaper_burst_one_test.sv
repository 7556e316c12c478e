class slb_sch_shaper_burst_one_test extends slb_sch_budget_base_test;
  int phase_clocks = 3000;

  // the bound of the specification, in packets beyond a bucket at zero
  int bound = 4;

  typedef struct {
    bit port_shaper;
    int port;
    int queues[$];
    int estimate[int];
    bit [23:0] rate;
    int burst;

    // packets granted while the bucket by the rules is at zero or below
    int run;
    int worst_run;

    // bytes granted against the token-bucket envelope
    longint sent;
    real lowest;
    real worst_excess;
    longint origin;
    int packets;
  } job_t;

  job_t jobs[2];
  slb_sch_bucket_tracker trackers[2];
  bit tracking;
  bit exact;
  int length = 64;

  // lengths of the phase with a wrong estimate
  int low = 64;
  int high = 600;

  function new(string name, slb_sch_env env, int unsigned seed);
    super.new(name, env, seed);
    watchdog_clocks = 40000;
    foreach (trackers[j]) trackers[j] = new();
  endfunction

  function bit owns(int j, int queue);
    return jobs[j].port_shaper ? port_of(queue) == jobs[j].port : queue == jobs[j].queues[0];
  endfunction

  virtual function int next_length(int queue);
    return exact ? length : rng.range(low, high);
  endfunction

  virtual function void report_seen(int queue, int bytes, bit discard, longint clock);
    if (!tracking || discard) return;
    for (int j = 0; j < 2; j++)
      if (owns(j, queue)) trackers[j].report(longint'(bytes + overhead - jobs[j].estimate[queue]));
  endfunction

  virtual function void clock_seen(longint clock);
    if (!tracking) return;
    for (int j = 0; j < 2; j++) begin
      longint estimates = 0;
      int issued = 0;
      longint bytes = 0;
      real level;
      foreach (env.qm.last_grants[i]) begin
        slb_sch_grant grant = env.qm.last_grants[i];
        if (!owns(j, grant.queue) || grant.discard) continue;
        issued++;
        estimates += jobs[j].estimate[grant.queue];
        bytes += grant.bytes + overhead;
      end

      void'(trackers[j].step(jobs[j].rate, estimates, jobs[j].burst));
      if (trackers[j].bucket <= 0) begin
        jobs[j].run += issued;
        if (jobs[j].run > jobs[j].worst_run) jobs[j].worst_run = jobs[j].run;
      end else jobs[j].run = 0;

      // the most that any run of clocks sent beyond burst plus rate times clocks
      jobs[j].sent += bytes;
      jobs[j].packets += issued;
      level = real'(jobs[j].sent) - rate_bytes(jobs[j].rate) * real'(clock - jobs[j].origin);
      if (level - jobs[j].lowest - jobs[j].burst > jobs[j].worst_excess)
        jobs[j].worst_excess = level - jobs[j].lowest - jobs[j].burst;
      if (level < jobs[j].lowest) jobs[j].lowest = level;
    end
  endfunction

  task run_phase(bit exact_estimate, int ports[2]);
    int max_bytes = exact_estimate ? length + overhead : high + overhead;
    tracking = 0;
    exact = exact_estimate;
    for (int j = 0; j < 2; j++) begin
      int mean_estimate = rng.chance(50) ? (low + high) / 4 : low + high;
      jobs[j].port_shaper = j;
      jobs[j].port = ports[j];
      jobs[j].queues.delete();
      jobs[j].estimate.delete();
      jobs[j].queues.push_back(queue_of(ports[j], rng.range(0, num_prios - 1)));
      if (j == 1 && num_prios > 1)
        jobs[j].queues.push_back(queue_of(ports[j], (jobs[j].queues[0] % num_prios + 1) % num_prios));
      jobs[j].rate = 24'(rng.range(12, 40) * 65536 + rng.range(0, 65535));
      foreach (jobs[j].queues[i]) begin
        int queue = jobs[j].queues[i];
        jobs[j].estimate[queue] = exact_estimate ? length + overhead : mean_estimate + rng.range(-20, 20);
        set_estimate(queue, jobs[j].estimate[queue]);
      end

      // a burst of one packet as charged
      jobs[j].burst = jobs[j].estimate[jobs[j].queues[0]];
      if (jobs[j].port_shaper) set_port_shaper(jobs[j].port, 1, jobs[j].rate, jobs[j].burst);
      else begin
        set_queue_rate(jobs[j].queues[0], jobs[j].rate);
        set_queue_burst(jobs[j].queues[0], jobs[j].burst);
        set_queue_cfg(jobs[j].queues[0], 1, 1);
      end
    end
    wait_clocks(4);

    // both buckets are full and idle here
    for (int j = 0; j < 2; j++) begin
      trackers[j].start(jobs[j].burst);
      jobs[j].run = 0;
      jobs[j].worst_run = 0;
      jobs[j].sent = 0;
      jobs[j].packets = 0;
      jobs[j].lowest = 0.0;
      jobs[j].worst_excess = 0.0;
      jobs[j].origin = env.clock;
      foreach (jobs[j].queues[i]) feed(jobs[j].queues[i], 8, low, high);
    end
    tracking = 1;
    wait_clocks(phase_clocks);
    stop_feeding();
    while (env.qm.total_backlog() > 0 || env.qm.reports_owed() > 0) wait_clocks(1);
    wait_clocks(3);
    tracking = 0;

    for (int j = 0; j < 2; j++) begin
      string what;
      string estimate;
      if (jobs[j].port_shaper) what = $sformatf("port shaper on port %0d", jobs[j].port);
      else what = $sformatf("queue shaper on queue %0d", jobs[j].queues[0]);
      if (exact_estimate) estimate = "exact";
      else estimate = "wrong";
      $display("%s: %s, rate %0.3f bytes a clock, burst %0d, %0d packets, %s estimate", name, what,
               rate_bytes(jobs[j].rate), jobs[j].burst, jobs[j].packets, estimate);
      if (jobs[j].packets < 100) fail($sformatf("%s sent only %0d packets", what, jobs[j].packets));
      measure($sformatf("%s, packets granted beyond the bucket at zero, %s estimate", what, estimate), real'(jobs[j].worst_run), $sformatf("at most %0d", bound),
              jobs[j].worst_run <= bound);
      if (exact_estimate)
        measure($sformatf("%s, bytes sent beyond burst plus rate, in packets", what),
                jobs[j].worst_excess / real'(max_bytes), $sformatf("at most %0d", bound),
                jobs[j].worst_excess <= real'(bound * max_bytes));
      else
        $display("%s: %s, %0.0f bytes sent beyond burst plus rate, from the wrong estimate", name, what,
                 jobs[j].worst_excess);
      if (jobs[j].port_shaper) set_port_shaper(jobs[j].port, 0, jobs[j].rate, 16384);
      else set_queue_cfg(jobs[j].queues[0], 1, 0);
    end
  endtask

  virtual task budget_body();
    int ports[2];
    ports[0] = rng.range(0, num_ports - 1);
    ports[1] = (ports[0] + rng.range(1, num_ports - 1)) % num_ports;

    // reports at the longest latency that the specification assumes
    env.qm.lat_min = 24;
    env.qm.lat_max = 29;
    run_phase(1, ports);
    run_phase(0, ports);
    env.qm.lat_min = 1;
    env.qm.lat_max = 29;
  endtask
endclass
