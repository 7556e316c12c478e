import slb_sch_reg_pkg::*;

// lane counts and traffic helpers shared by the budget tests
virtual class slb_sch_budget_base_test extends slb_sch_base_test;
  // kept filled to this many packets not yet granted, 0 for none
  int feed_depth[];
  int feed_low[];
  int feed_high[];

  // counts of the clocks from window_first to window_end
  longint window_first = -1;
  longint window_end = -1;
  longint normal_count[];
  longint discard_count[];
  longint byte_count[];
  longint grant_total;
  longint short_clocks;
  longint lane_use[4];

  longint body_start;

  function new(string name, slb_sch_env env, int unsigned seed);
    super.new(name, env, seed);
    feed_depth = new[num_queues];
    feed_low = new[num_queues];
    feed_high = new[num_queues];
    normal_count = new[num_queues];
    discard_count = new[num_queues];
    byte_count = new[num_queues];
  endfunction

  function int queue_of(int port, int tc);
    return port * num_prios + tc;
  endfunction

  function int port_of(int queue);
    return queue / num_prios;
  endfunction

  // one register field per clock rate, rounded to the nearest step
  function bit [23:0] gbps_rate(real gbps);
    return 24'(longint'(gbps * 1.0e9 / 8.0 / 480.0e6 * 65536.0 + 0.5));
  endfunction

  function real rate_bytes(bit [23:0] rate);
    return real'(rate) / 65536.0;
  endfunction

  task wait_clocks(int count);
    repeat (count) @(env.clock_sampled);
  endtask

  // traffic
  function void send(int queue, int bytes);
    env.qm.enqueue(queue, bytes);
  endfunction

  function void feed(int queue, int depth, int low, int high);
    feed_depth[queue] = depth;
    feed_low[queue] = low;
    feed_high[queue] = high;
  endfunction

  function void stop_feeding();
    foreach (feed_depth[q]) feed_depth[q] = 0;
  endfunction

  virtual function int next_length(int queue);
    return rng.range(feed_low[queue], feed_high[queue]);
  endfunction

  // Tops every fed queue up in the clock before it is presented, so that the
  // lanes stay busy while grants take packets.
  task feeder();
    forever begin
      @(env.clock_sampled);
      for (int q = 0; q < num_queues; q++) begin
        if (feed_depth[q] > 0) begin
          int missing = feed_depth[q] - env.qm.backlog(q);
          repeat (missing) send(q, next_length(q));
        end
      end
    end
  endtask

  // The window starts with the next clock and ends with the current one, so a
  // clock is counted once whichever of the test and the watch runs first.
  function void window_open();
    window_first = env.clock + 1;
    window_end = 64'h7FFF_FFFF_FFFF_FFFF;
    foreach (normal_count[q]) begin
      normal_count[q] = 0;
      discard_count[q] = 0;
      byte_count[q] = 0;
    end
    grant_total = 0;
    short_clocks = 0;
    foreach (lane_use[k]) lane_use[k] = 0;
  endfunction

  function void window_close();
    window_end = env.clock;
  endfunction

  // the watch has counted the clock of the close by the next one
  task close_window();
    window_close();
    wait_clocks(1);
  endtask

  // waits until every packet handed to the queue manager has been presented
  task wait_presented();
    while (env.qm.waiting.size() > 0) wait_clocks(1);
  endtask

  // Presents the first packets of the fed queues while they are held
  // ineligible, because at full rate the lanes carry no more than the grants
  // take and a backlog still waiting for a lane would never be presented.
  task prefill();
    for (int q = 0; q < num_queues; q++) if (feed_depth[q] > 0) env.elig.set_eligible(q, 0);
    wait_clocks(2);
    wait_presented();
    for (int q = 0; q < num_queues; q++) if (feed_depth[q] > 0) env.elig.set_eligible(q, 1);
  endtask

  function bit in_window(longint clock);
    return window_first >= 0 && clock >= window_first && clock <= window_end;
  endfunction

  // clocks counted so far
  function longint window_clocks();
    longint last = (window_end < env.clock) ? window_end : env.clock;
    return (window_first < 0) ? 0 : last - window_first + 1;
  endfunction

  function longint port_count(int port, bit discards = 0);
    longint total = 0;
    for (int tc = 0; tc < num_prios; tc++)
      total += discards ? discard_count[queue_of(port, tc)] : normal_count[queue_of(port, tc)];
    return total;
  endfunction

  // hooks for the tests, called once per clock after the queue manager has sampled
  virtual function void enqueue_seen(int queue, longint clock);
  endfunction

  virtual function void grant_seen(slb_sch_grant grant);
  endfunction

  virtual function void report_seen(int queue, int bytes, bit discard, longint clock);
  endfunction

  virtual function void clock_seen(longint clock);
  endfunction

  function int lane_field(logic [3*QUEUE_W-1:0] lanes, int lane);
    return int'(lanes[lane*QUEUE_W+:QUEUE_W]);
  endfunction

  task lane_watch();
    forever begin
      @(env.clock_sampled);
      sample_lanes(env.clock);
    end
  endtask

  function void sample_lanes(longint clock);
    int granted = env.qm.last_grants.size();
    bit counted = in_window(clock);
    if (env.vif.ready === 1'b1) begin
      for (int lane = 0; lane < 3; lane++) begin
        if (env.vif.enq_valid[lane] === 1'b1) enqueue_seen(lane_field(env.vif.enq_queue, lane), clock);
        if (env.vif.rpt_valid[lane] === 1'b1)
          report_seen(lane_field(env.vif.rpt_queue, lane), int'(env.vif.rpt_bytes[lane*14+:14]),
                      env.vif.rpt_discard[lane], clock);
      end
    end
    foreach (env.qm.last_grants[i]) begin
      slb_sch_grant grant = env.qm.last_grants[i];
      if (counted) begin
        if (grant.discard) discard_count[grant.queue]++;
        else begin
          normal_count[grant.queue]++;
          byte_count[grant.queue] += grant.bytes + overhead;
        end
      end
      grant_seen(grant);
    end
    if (counted) begin
      grant_total += granted;
      lane_use[granted]++;
      if (granted < 3) short_clocks++;
    end
    clock_seen(clock);
  endfunction

  // starts the lane watch and the feeder, then the test's own steps
  virtual task body();
    body_start = env.clock;
    env.elig.set_all_flush(0);
    env.elig.set_all_eligible(1);
    fork
      lane_watch();
      feeder();
    join_none
    budget_body();
    stop_feeding();
    $display("%s: %0d clocks from ready to the end of the measurement", name, env.clock - body_start);
  endtask

  pure virtual task budget_body();
endclass
