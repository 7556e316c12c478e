class slb_sch_corners_test extends slb_sch_base_test;
  localparam bit [2:0] ENQ_FULL = 3'b001;

  // latency that holds reports back until the test releases them
  localparam int HELD_LATENCY = 1000000;

  // grants on the lanes, by queue
  longint grant_clocks[][$];
  longint last_grant[];

  // statistics followed from the pins
  slb_sch_stat_tracker stats;

  // an APB transfer driven on the pins by the test, over the env's master
  bit apb_hold;
  bit apb_hold_access;
  bit hold_write;
  bit [15:0] hold_addr;
  bit [31:0] hold_data;
  longint hold_done;
  bit [31:0] hold_rdata;
  bit hold_err;
  longint first_ready;
  longint hold_setup = -1;
  bit seen_reset;

  // packets kept waiting on some queues
  int feed_queues[$];
  int feed_depth = 12;
  bit feeding;

  function new(string name, slb_sch_env env, int unsigned seed);
    super.new(name, env, seed);
    watchdog_clocks = 150000;
    grant_clocks = new[num_queues];
    last_grant = new[num_queues];
    stats = new(env);
    foreach (last_grant[q]) last_grant[q] = -1;
  endfunction

  function int queue_of(int port, int tc);
    return port * num_prios + tc;
  endfunction

  function int grants_since(int q, longint from);
    int total = 0;
    for (int i = 0; i < grant_clocks[q].size(); i++) if (grant_clocks[q][i] >= from) total++;
    return total;
  endfunction

  function longint first_grant_since(int q, longint from);
    for (int i = 0; i < grant_clocks[q].size(); i++) if (grant_clocks[q][i] >= from) return grant_clocks[q][i];
    return -1;
  endfunction

  function int owed(int q);
    int total = 0;
    foreach (env.qm.reports[i]) if (env.qm.reports[i].queue == q && !env.qm.reports[i].injected) total++;
    return total;
  endfunction

  task expect_register(bit [15:0] addr, bit [31:0] want, string what);
    bit [31:0] data;
    reg_read(addr, data);
    check(data == want, $sformatf("%s: 0x%04h reads 0x%08h, 0x%08h expected", what, addr, data, want));
  endtask

  // monitors

  task watch();
    forever begin
      @(env.clock_sampled);
      foreach (env.qm.last_grants[i]) begin
        grant_clocks[env.qm.last_grants[i].queue].push_back(env.qm.last_grants[i].clock);
        last_grant[env.qm.last_grants[i].queue] = env.qm.last_grants[i].clock;
      end
      if (apb_hold) watch_held_transfer();
    end
  endtask

  function void watch_held_transfer();
    if (vif.rst_n !== 1'b1) seen_reset = 1;
    if (hold_setup >= 0 && now() >= hold_setup &&
        (vif.psel !== 1'b1 || (now() > hold_setup && vif.penable !== 1'b1) || vif.paddr !== hold_addr))
      fail($sformatf("held transfer not on the pins at clock %0d", now()));
    if (seen_reset && vif.ready === 1'b1 && first_ready < 0) first_ready = now();
    if (hold_setup >= 0 && vif.pready === 1'b1) begin
      hold_done = now();
      hold_rdata = vif.prdata;
      hold_err = vif.pslverr;
      apb_hold = 0;
    end
  endfunction

  // drivers

  // The env's master drives idle pins at the start of every clock, and these
  // assignments follow it, so the held transfer wins.
  task drive_held_transfer();
    forever begin
      @(env.clock_started);
      if (apb_hold) begin
        vif.psel <= 1'b1;
        vif.penable <= apb_hold_access;
        vif.pwrite <= hold_write;
        vif.paddr <= hold_addr;
        vif.pwdata <= hold_data;
        vif.pstrb <= 4'hF;
        if (!apb_hold_access) hold_setup = now();
        apb_hold_access = 1;
      end
    end
  endtask

  task feeder();
    forever begin
      @(env.clock_started);
      if (feeding)
        foreach (feed_queues[i])
          while (env.qm.backlog(feed_queues[i]) < feed_depth) env.qm.enqueue(feed_queues[i], rng.range(64, 1518));
    end
  endtask

  // reports of queue q held back so far, presented from the next clock
  function longint release_reports(int q, int count);
    int released = 0;
    foreach (env.qm.reports[i]) begin
      if (released == count) break;
      if (env.qm.reports[i].queue != q) begin
        fail($sformatf("report of queue %0d ahead of those of queue %0d", env.qm.reports[i].queue, q));
        break;
      end
      env.qm.reports[i].due = now() + 1;
      released++;
    end
    return now() + 1;
  endfunction

  // statistic writes and clears in the clock of an event

  task stat_action(string what, bit [15:0] addr, bit [31:0] data, bit [3:0] strb, bit [15:0] read_addr);
    bit met = 0;
    bit [31:0] value;
    for (int tries = 0; tries < 8 && !met; tries++) begin
      stats.last_write_met = 0;
      reg_write(addr, data, strb);
      clocks(2);
      met = stats.last_write_met;
      reg_read(read_addr, value);
    end
    check(met, $sformatf("%s never met an event in its clock", what));
  endtask

  task stat_writes();
    int normal_queue = queue_of(rng.range(0, num_ports - 1), rng.range(0, num_prios - 1));
    int flushed_queue = queue_of((normal_queue / num_prios + 1) % num_ports, rng.range(0, num_prios - 1));
    bit [15:0] normal = stat_reg(0, normal_queue);
    bit [15:0] discard = stat_reg(1, flushed_queue);
    bit [15:0] bytes = stat_reg(2, normal_queue);

    set_queue_cfg(normal_queue, 0, 0);
    env.elig.set_flush(flushed_queue, 1);
    feed_queues = '{normal_queue, flushed_queue};
    feeding = 1;
    clocks(40);

    stat_action("full write of a grant count", normal, 32'(rng.next()), 4'hF, normal);
    stat_action("write of two bytes of a grant count", normal, 32'h1234_5678, 4'b0110, normal);
    stat_action("grant count written to its maximum", normal, 32'hFFFF_FFFF, 4'hF, normal);
    stat_action("discard count written to its maximum", discard, 32'hFFFF_FFFF, 4'hF, discard);
    stat_action("byte count written near its maximum", bytes, 32'hFFFF_FF00, 4'hF, bytes);
    stat_action("STAT_CLEAR", ADDR_STAT_CLEAR, 1, 4'hF, normal);
    stat_action("STAT_CLEAR without byte 0", ADDR_STAT_CLEAR, 1, 4'b1110, bytes);

    feeding = 0;
    wait_idle();
    env.elig.set_flush(flushed_queue, 0);
    set_queue_cfg(normal_queue, 1, 0);
    for (int kind = 0; kind < 3; kind++) begin
      bit [31:0] data;
      reg_read(stat_reg(kind, normal_queue), data);
      reg_read(stat_reg(kind, flushed_queue), data);
    end
    clocks(2);
    stats.stop = 1;
    $display("%s: %0d statistic reads compared with the pins", name, stats.reads);
    check(stats.read_errors == 0, $sformatf("%0d statistic reads differ from the pins", stats.read_errors));
    check(stats.reads >= 13, $sformatf("only %0d statistic reads compared", stats.reads));
  endtask

  // The queue stops at OUT_LIMIT outstanding grants with reports held back.
  // Reports that leave it at 64 do not restart it, and one more does.
  task outstanding_limit(bit discard);
    int q = queue_of(rng.range(0, num_ports - 1), rng.range(0, num_prios - 1));
    string kind = discard ? "discard" : "normal";
    bit [31:0] data;
    int outstanding;
    longint from;
    longint presented;
    longint served;

    set_queue_cfg(q, 0, 0);
    env.elig.set_flush(q, discard);
    env.qm.lat_min = HELD_LATENCY;
    env.qm.lat_max = HELD_LATENCY;
    repeat (100) env.qm.enqueue(q, rng.range(64, 1518));
    do clocks(10); while (last_grant[q] < 0 || now() - last_grant[q] < 20);

    reg_read(queue_reg(q, Q_STATE), data);
    outstanding = data[22:16];
    $display("%s: queue %0d stopped with %0d %s grants outstanding", name, q, outstanding, kind);
    check(outstanding == owed(q), $sformatf("queue %0d: %0d outstanding, %0d grants unanswered on the lanes", q,
                                            outstanding, owed(q)));
    check(outstanding >= OUT_LIMIT && outstanding <= OUT_LIMIT + 3,
          $sformatf("queue %0d stopped at %0d outstanding %s grants, %0d to %0d expected", q, outstanding, kind,
                    OUT_LIMIT, OUT_LIMIT + 3));
    check(data[15:0] > 0 && data[25:24] == 0, $sformatf("queue %0d state 0x%08h at the limit", q, data));

    // down to exactly the limit
    from = now();
    void'(release_reports(q, outstanding - OUT_LIMIT));
    clocks(40);
    check(grants_since(q, from) == 0, $sformatf("queue %0d granted at %0d outstanding", q, OUT_LIMIT));
    reg_read(queue_reg(q, Q_STATE), data);
    check(data[22:16] == OUT_LIMIT, $sformatf("queue %0d: %0d outstanding, %0d expected", q, data[22:16], OUT_LIMIT));

    // one below: applied at r + 1, picked at r + 2, granted at r + 4
    presented = release_reports(q, 1);
    clocks(10);
    served = first_grant_since(q, presented);
    check(served == presented + 4, $sformatf("queue %0d resumed at clock %0d, report presented at %0d, %0d expected",
                                             q, served, presented, presented + 4));

    env.qm.lat_min = 1;
    env.qm.lat_max = 29;
    void'(release_reports(q, owed(q)));
    wait_idle();
    env.elig.set_flush(q, 0);
    set_queue_cfg(q, 1, 0);
  endtask

  // A one-clock eligibility pulse at p forms a two-packet candidate at
  // p + 2, which the low bit of p + 1 cancels there, and its packets return
  // at p + 3. extra packets are presented at p + 1 + late.
  task cancel_at_maximum(int q, int extra, bit late, bit overflow);
    longint pulse;
    longint event_clock;
    longint grants_before = env.qm.grants;
    bit [31:0] data;

    env.elig.set_eligible(q, 1);
    pulse = now() + 1;
    clocks(1);
    env.elig.set_eligible(q, 0);
    if (late) clocks(1);
    env.qm.count_limit = 65537 + extra;
    repeat (extra) env.qm.enqueue(q, 64);
    wait_until(pulse + 6);
    wait_sampled();
    env.qm.count_limit = 65535;
    if (overflow) env.qm.drop_tail(q, extra);
    check(env.qm.grants == grants_before, $sformatf("queue %0d granted from a cancelled candidate", q));

    event_clock = pulse + 2;
    if (overflow)
      check(env.irq_rise_clock(pulse) == event_clock + 1,
            $sformatf("irq rose at clock %0d, the cancel's overflow is at %0d", env.irq_rise_clock(pulse),
                      event_clock));
    else check(env.irq_rise_clock(pulse) == -1, $sformatf("irq rose at clock %0d without an overflow",
                                                           env.irq_rise_clock(pulse)));
    expect_register(ADDR_INT_STATUS, overflow ? ENQ_FULL : 0, $sformatf("cancel with %0d packets more", extra));
    reg_read(queue_reg(q, Q_STATE), data);
    check(data[25:0] == 26'hFFFF, $sformatf("queue %0d state 0x%08h after the cancel, count 65535 expected", q, data));
    $display("%s: cancel at clock %0d with %0d packets more, %0d lost", name, event_clock, extra,
             overflow ? extra : 0);
    reg_write(ADDR_INT_STATUS, ENQ_FULL);
  endtask

  task count_limit(int q);
    env.elig.set_eligible(q, 0);
    reg_write(ADDR_INT_ENABLE, ENQ_FULL);
    clocks(3);
    repeat (65535) env.qm.enqueue(q, 64);
    while (env.qm.waiting.size() > 0) clocks(1);
    clocks(3);
    expect_register(ADDR_INT_STATUS, 0, "65,535 packets held");

    // exactly back to the maximum, then past it with the enqueues before and in the cancel's clock
    cancel_at_maximum(q, 0, 0, 0);
    cancel_at_maximum(q, 1, 0, 1);
    cancel_at_maximum(q, 3, 1, 1);
  endtask

  // a transfer that psel and penable hold through the reset has its first
  // access clock at the first clock with ready high
  task held_through_reset(bit write, bit [15:0] addr, bit [31:0] data, bit start_in_reset, bit [31:0] want,
                          string what);
    hold_write = write;
    hold_addr = addr;
    hold_data = data;
    hold_done = -1;
    first_ready = -1;
    hold_setup = -1;
    seen_reset = 0;
    apb_hold_access = 0;
    if (start_in_reset) begin
      fork
        reset(rng.range(3, 6));
      join_none
      while (vif.rst_n === 1'b1) clocks(1);
      apb_hold = 1;
      wait (hold_done >= 0);
    end else begin
      apb_hold = 1;
      clocks(1);
      reset(rng.range(2, 6));
      wait (hold_done >= 0);
    end
    hold_setup = -1;
    clocks(1);
    $display("%s: %s, first clock with ready high %0d, pready at %0d", name, what, first_ready, hold_done);
    check(first_ready >= 0 && hold_done == first_ready + 1,
          $sformatf("%s: ended at clock %0d, first clock with ready high %0d", what, hold_done, first_ready));
    check(!hold_err, $sformatf("%s: pslverr", what));
    if (!write) check(hold_rdata == want, $sformatf("%s: read 0x%08h, 0x%08h expected", what, hold_rdata, want));
    else expect_register(addr, want, what);
  endtask

  task reset_with_transfer(int busy);
    int q = queue_of(rng.range(0, num_ports - 1), rng.range(0, num_prios - 1));
    bit [15:0] overhead_value = 16'(rng.range(21, 255));
    feed_queues = '{q, busy};
    feeding = 1;
    env.elig.set_eligible(busy, 1);
    clocks(50);
    held_through_reset(0, queue_reg(q, Q_STATE), 0, 0, 0, "Q_STATE read held through a reset");
    clocks(30);
    held_through_reset(0, stat_reg(0, q), 0, 1, 0, "statistic read started in reset");
    clocks(30);
    held_through_reset(1, ADDR_OVERHEAD, overhead_value, rng.chance(50), overhead_value,
                       "OVERHEAD write held through a reset");
    overhead = overhead_value;
    env.mon.overhead = overhead_value;
    clocks(30);
    feeding = 0;
    set_overhead(20);
  endtask

  task body();
    int full_queue = queue_of(rng.range(0, num_ports - 1), rng.range(0, num_prios - 1));
    fork
      watch();
      drive_held_transfer();
      feeder();
      stats.run();
    join_none
    stat_writes();
    wait_idle();
    outstanding_limit(0);
    outstanding_limit(1);
    count_limit(full_queue);
    // the reset also drops the full queue
    reset_with_transfer(full_queue);
    wait_idle(20000);
  endtask
endclass
