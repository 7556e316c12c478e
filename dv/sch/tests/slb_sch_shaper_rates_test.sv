class slb_sch_shaper_rates_test extends slb_sch_budget_base_test;
  // packets per window, more at the higher rates where the time allows it
  int window_packets[5] = '{2000, 4000, 4000, 4000, 6000};
  real rates_gbps[5] = '{1.0, 10.0, 50.0, 100.0, 400.0};

  // Lengths for each rate, short at the low rates to keep the run short. Every
  // shaper then sends about 0.1 packets a clock, and 1G about 0.03.
  int length_low[5] = '{1, 1, 16, 64, 64};
  int length_high[5] = '{8, 40, 200, 400, 1500};

  typedef struct {
    bit port_shaper;
    int rate_index;
    bit [23:0] rate;
    int port;
    int queues[$];
    int burst;
    int skip;
    int seen;
    longint start_clock;
    longint end_clock;
    longint bytes;
    bit done;
  } job_t;

  job_t jobs[$];
  int active[$];
  bit started[];

  function new(string name, slb_sch_env env, int unsigned seed);
    super.new(name, env, seed);
    watchdog_clocks = 400000;
  endfunction

  virtual function void grant_seen(slb_sch_grant grant);
    foreach (active[i]) begin
      int j = active[i];
      bit mine = jobs[j].port_shaper ? port_of(grant.queue) == jobs[j].port : grant.queue == jobs[j].queues[0];
      if (!mine || jobs[j].done) continue;
      jobs[j].seen++;
      if (jobs[j].seen == jobs[j].skip) jobs[j].start_clock = grant.clock;
      else if (jobs[j].seen > jobs[j].skip) begin
        jobs[j].bytes += grant.bytes + overhead;
        if (jobs[j].seen == jobs[j].skip + window_packets[jobs[j].rate_index]) begin
          jobs[j].end_clock = grant.clock;
          jobs[j].done = 1;
        end
      end
    end
  endfunction

  // an estimate half or twice the mean length
  function int wrong_estimate(int index);
    int mean = (length_low[index] + length_high[index]) / 2;
    int bytes = rng.chance(50) ? mean / 2 : mean * 2;
    return (bytes < 1) ? 1 : bytes;
  endfunction

  task start_job(int j, int port, int classes[$]);
    int index = jobs[j].rate_index;
    int estimates[$];
    int largest = 0;
    jobs[j].port = port;
    foreach (classes[i]) begin
      estimates.push_back(wrong_estimate(index));
      if (estimates[i] > largest) largest = estimates[i];
    end

    // A report of an estimate above the length credits the bucket later, and
    // a burst below those credits would cut them and lower the rate, so the
    // burst holds four estimates beside the longest packet.
    jobs[j].burst = length_high[index] + overhead + 4 * largest;
    jobs[j].skip = jobs[j].burst / (length_low[index] + overhead) + 8;
    foreach (classes[i]) begin
      int queue = queue_of(port, classes[i]);
      jobs[j].queues.push_back(queue);
      set_estimate(queue, estimates[i]);
      if (!jobs[j].port_shaper) begin
        set_queue_rate(queue, jobs[j].rate);
        set_queue_burst(queue, jobs[j].burst);
        set_queue_cfg(queue, 1, 1);
      end else if (i == 0 && rng.chance(50)) set_queue_cfg(queue, 0, 0);
    end
    if (jobs[j].port_shaper) set_port_shaper(port, 1, jobs[j].rate, jobs[j].burst);
    foreach (jobs[j].queues[i]) feed(jobs[j].queues[i], 8, length_low[index], length_high[index]);
    active.push_back(j);
    started[j] = 1;
  endtask

  function int remaining();
    int count = 0;
    foreach (started[j]) if (!started[j]) count++;
    return count;
  endfunction

  // the first job not started, or with queue_only the first such queue shaper
  function int next_job(bit queue_only);
    foreach (jobs[j]) if (!started[j] && !(queue_only && jobs[j].port_shaper)) return j;
    return -1;
  endfunction

  task stop_job(int j);
    foreach (jobs[j].queues[i]) begin
      feed_depth[jobs[j].queues[i]] = 0;
      if (!jobs[j].port_shaper) set_queue_cfg(jobs[j].queues[i], 1, 0);
    end
    if (jobs[j].port_shaper) set_port_shaper(jobs[j].port, 0, jobs[j].rate, jobs[j].burst);
  endtask

  function bit phase_done();
    foreach (active[i]) if (!jobs[active[i]].done) return 0;
    return 1;
  endfunction

  virtual task budget_body();
    int queue_jobs[$];
    int port_jobs[$];
    int phase = 0;

    set_overhead(4);

    // the slowest first, alternating queue and port shapers
    for (int index = 0; index < 5; index++) begin
      for (int kind = 0; kind < 2; kind++) begin
        job_t job;
        job.port_shaper = kind;
        job.rate_index = index;
        job.rate = gbps_rate(rates_gbps[index]);
        jobs.push_back(job);
      end
    end

    // Each phase gives every port one port shaper or as many queue shapers as
    // it has classes. Ports enough for all run everything in one phase.
    started = new[jobs.size()];
    while (remaining() > 0) begin
      longint phase_start = env.clock;
      active.delete();
      for (int port = 0; port < num_ports && remaining() > 0; port++) begin
        int first = next_job(0);
        int classes[$];
        if (jobs[first].port_shaper) begin
          classes.push_back(rng.range(0, num_prios - 1));
          if (num_prios > 1) classes.push_back((classes[0] + rng.range(1, num_prios - 1)) % num_prios);
          start_job(first, port, classes);
        end else begin
          int tc = rng.range(0, num_prios - 1);
          int j = first;
          for (int n = 0; n < num_prios && j >= 0; n++) begin
            int single[$];
            single.push_back((tc + n) % num_prios);
            start_job(j, port, single);
            j = next_job(1);
          end
        end
      end

      while (!phase_done()) wait_clocks(100);
      foreach (active[i]) stop_job(active[i]);
      $display("%s: phase %0d, %0d shapers, %0d clocks", name, phase, active.size(), env.clock - phase_start);
      while (env.qm.total_backlog() > 0) wait_clocks(10);
      phase++;
    end

    foreach (jobs[j]) begin
      real programmed = rate_bytes(jobs[j].rate);
      real seen = real'(jobs[j].bytes) / real'(jobs[j].end_clock - jobs[j].start_clock);
      real error = 100.0 * (seen - programmed) / programmed;
      string kind;
      string where;
      if (jobs[j].port_shaper) begin
        kind = "port";
        where = $sformatf("port %0d", jobs[j].port);
      end else begin
        kind = "queue";
        where = $sformatf("queue %0d", jobs[j].queues[0]);
      end
      $display("%s: %s shaper %0.0fG on %s, %0d packets of %0d bytes in clocks %0d to %0d, %0.5f bytes a clock against %0.5f",
               name, kind, rates_gbps[jobs[j].rate_index], where, window_packets[jobs[j].rate_index], jobs[j].bytes,
               jobs[j].start_clock, jobs[j].end_clock, seen, programmed);
      measure($sformatf("%s shaper at %0.0f Gb/s, rate error in percent", kind, rates_gbps[jobs[j].rate_index]),
              error, "within 1", error <= 1.0 && error >= -1.0);
    end
    set_overhead(20);
  endtask
endclass
