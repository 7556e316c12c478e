import slb_sch_reg_pkg::*;

virtual class slb_sch_base_test;
  string name;
  slb_sch_env env;
  int unsigned seed;
  slb_sch_scoreboard sb;
  slb_sch_vif vif;
  slb_sch_rand rng;
  int num_ports;
  int num_prios;
  int num_queues;

  // the cycle watchdog, checked by the testbench top
  int unsigned watchdog_clocks = 200000;

  // clocks held in reset at the start
  int reset_hold = 4;

  // the smallest size the test is written for
  int min_ports = 2;
  int min_prios = 2;

  // INT_STATUS causes that may be latched at the end of the test
  bit [2:0] allowed_causes;

  // clocks the drain waits for normal grants before it flushes what is left
  int drain_normal_clocks = 3000;
  int drain_flushed;

  // clocks that a scoreboard error is left to print its neighbours before the run stops
  int stop_margin = 20;

  // settings as last written, for tests that compute from them
  bit q_dwrr[];
  bit q_shaper[];
  int q_quantum[];
  int q_estimate[];
  int overhead = 20;

  // grants checked against the bits presented two clocks before them
  longint contract_checks;
  int contract_errors;

  bit failed;
  string fail_reason;
  int failures;
  bit finished;

  function new(string name, slb_sch_env env, int unsigned seed);
    this.name = name;
    this.env = env;
    this.seed = seed;
    sb = env.sb;
    vif = env.vif;
    num_ports = env.num_ports;
    num_prios = env.num_prios;
    num_queues = env.num_queues;
    rng = env.rng.fork_child();
    q_dwrr = new[num_queues];
    q_shaper = new[num_queues];
    q_quantum = new[num_queues];
    q_estimate = new[num_queues];
    forget_settings();
  endfunction

  // the test, started in the clock before the first clock with ready high
  pure virtual task body();

  // checks after the drain, calling fail() on a miss
  virtual task end_checks();
  endtask

  task run();
    if (num_ports < min_ports || num_prios < min_prios) begin
      fail($sformatf("needs at least %0d ports and %0d classes, built with %0d and %0d", min_ports, min_prios,
                     num_ports, num_prios));
      finish();
      return;
    end
    env.rst.release_at_clock(reset_hold);
    env.run();
    fork
      stop_on_errors();
      check_contract();
    join_none
    env.rst.wait_ready();
    env.elig.set_all_eligible(1);
    body();
    drain();
    end_checks();
    base_checks();
    finish();
  endtask

  // clocks

  function longint now();
    return env.clock;
  endfunction

  // returns right after the drivers have driven the start of a clock
  task clocks(int n);
    repeat (n) @(env.clock_started);
  endtask

  task wait_until(longint clock);
    while (env.clock < clock) @(env.clock_started);
  endtask

  // returns after the negedge sample of the current clock, with the model stepped
  task wait_sampled();
    @(env.clock_sampled);
    #1;
  endtask

  // the grants on the lanes at a clock not yet sampled
  task grants_at(longint clock, output slb_sch_grant found[$]);
    found.delete();
    if (clock <= now()) begin
      fail($sformatf("grants of clock %0d asked for at clock %0d", clock, now()));
      return;
    end
    wait_until(clock);
    @(env.clock_sampled);
    found = env.qm.last_grants;
  endtask

  // waits until the queue manager holds and owes nothing
  task wait_idle(int limit = 5000);
    longint deadline = now() + limit;
    while (!env.qm.idle() && now() < deadline) clocks(1);
    if (!env.qm.idle()) fail($sformatf("queue manager not idle after %0d clocks", limit));
    clocks(2);
  endtask

  // reset

  // asserts rst_n in the next clock for hold clocks and returns in the clock
  // before the first clock with ready high
  task reset(int hold = 4);
    env.rst.apply(hold);
    env.rst.wait_ready();
    forget_settings();
    env.mon.overhead = 20;
  endtask

  function void forget_settings();
    foreach (q_dwrr[q]) begin
      q_dwrr[q] = 1;
      q_shaper[q] = 0;
      q_quantum[q] = 2048;
      q_estimate[q] = 1024;
    end
    overhead = 20;
  endfunction

  // registers

  task reg_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit err;
    env.apb.write(addr, data, strb, err);
    if (err) fail($sformatf("pslverr on the write of 0x%08h to 0x%04h", data, addr));
  endtask

  task reg_read(bit [15:0] addr, output bit [31:0] data);
    bit err;
    env.apb.read(addr, data, err);
    if (err) fail($sformatf("pslverr on the read of 0x%04h", addr));
  endtask

  task set_queue_cfg(int q, bit dwrr, bit shaper);
    reg_write(queue_reg(q, Q_CFG), {30'd0, shaper, dwrr});
    q_dwrr[q] = dwrr;
    q_shaper[q] = shaper;
  endtask

  task set_quantum(int q, int bytes);
    reg_write(queue_reg(q, Q_QUANTUM), 32'(bytes));
    q_quantum[q] = (bytes[15:0] < 256) ? 256 : int'(bytes[15:0]);
  endtask

  task set_estimate(int q, int bytes);
    reg_write(queue_reg(q, Q_ESTIMATE), 32'(bytes));
    q_estimate[q] = (bytes[13:0] == 0) ? 1 : int'(bytes[13:0]);
  endtask

  task set_queue_rate(int q, bit [23:0] rate_8_16);
    reg_write(queue_reg(q, Q_RATE), {8'd0, rate_8_16});
  endtask

  task set_queue_burst(int q, int bytes);
    reg_write(queue_reg(q, Q_BURST), 32'(bytes));
  endtask

  // rate and burst first, so an enabled shaper starts with its new settings
  task set_port_shaper(int p, bit en, bit [23:0] rate_8_16, int burst);
    reg_write(port_reg(p, PORT_RATE), {8'd0, rate_8_16});
    reg_write(port_reg(p, PORT_BURST), 32'(burst));
    reg_write(port_reg(p, PORT_SHAPER), {31'd0, en});
  endtask

  task set_overhead(int bytes);
    reg_write(ADDR_OVERHEAD, 32'(bytes));
    overhead = bytes & 8'hFF;
    env.mon.overhead = overhead;
  endtask

  // every setting of a queue, in an order that leaves no mixed state in use
  task set_queue(int q, slb_sch_queue_cfg cfg);
    set_quantum(q, cfg.quantum);
    set_estimate(q, cfg.estimate);
    set_queue_rate(q, cfg.rate);
    set_queue_burst(q, cfg.burst);
    set_queue_cfg(q, cfg.dwrr, cfg.shaper);
  endtask

  // drain

  // Waits until every packet is granted and every report is in, flushing what
  // the shapers hold back past drain_normal_clocks, then reads every queue's
  // state, which must be zero.
  task drain();
    longint limit;
    bit [31:0] data;
    int left;

    env.elig.stop_random();
    env.elig.set_all_flush(0);
    env.elig.set_all_eligible(1);
    env.qm.lat_max = (env.qm.lat_max > 29) ? 29 : env.qm.lat_max;
    if (env.qm.lat_min > env.qm.lat_max) env.qm.lat_min = env.qm.lat_max;

    limit = now() + drain_normal_clocks;
    while (env.qm.total_backlog() > 0 && now() < limit) clocks(1);
    left = env.qm.total_backlog();
    if (left > 0) begin
      drain_flushed = left;
      $display("%s: drain flushes %0d packets held back by shapers or pauses", name, left);
      env.elig.set_all_flush(1);
      while (env.qm.total_backlog() > 0) clocks(1);
      env.elig.set_all_flush(0);
    end
    while (env.qm.reports_owed() > 0) clocks(1);
    while (!env.apb.idle()) clocks(1);
    clocks(4);

    for (int q = 0; q < num_queues; q++) begin
      reg_read(queue_reg(q, Q_STATE), data);
      if (data[25:0] != 0)
        fail($sformatf("queue %0d not idle after the drain: count %0d, outstanding %0d, candidate %0d", q,
                       data[15:0], data[22:16], data[25:24]));
    end
    reg_read(ADDR_INT_STATUS, data);
    if ((data[2:0] & ~allowed_causes) != 0)
      fail($sformatf("INT_STATUS 0x%0h after the drain, causes 0x%0h allowed", data, allowed_causes));
  endtask

  // verdict

  function void fail(string why);
    if (!failed) fail_reason = why;
    failed = 1;
    failures++;
    $display("[%0d] %s: %s", now(), name, why);
  endfunction

  function void check(bit condition, string what);
    if (!condition) fail(what);
  endfunction

  function void measure(string figure, real value, string target, bit pass);
    $display("MEASURED %s: %0g (target %s) %s", figure, value, target, pass ? "PASS" : "FAIL");
    if (!pass) fail($sformatf("%s is %0g, target %s", figure, value, target));
  endfunction

  // every packet taken was granted once and answered once
  function void base_checks();
    slb_sch_qm_model qm = env.qm;
    check(sb.errors() == 0, $sformatf("scoreboard counted %0d errors", sb.errors()));
    check(sb.checks() > 0, "scoreboard made no check");
    check(qm.phantom_grants == 0, $sformatf("%0d grants for queues without a packet", qm.phantom_grants));
    check(qm.taken == qm.grants + qm.overflow_lost + qm.lost_at_reset,
          $sformatf("%0d packets taken, %0d granted, %0d lost to overflow, %0d to reset", qm.taken, qm.grants,
                    qm.overflow_lost, qm.lost_at_reset));
    check(qm.total_backlog() == 0 && qm.reports_owed() == 0,
          $sformatf("queue manager holds %0d packets and owes %0d reports", qm.total_backlog(), qm.reports_owed()));
  endfunction

  // The contract at the grant: a normal grant at g only when the queue's
  // eligible bit presented at g - 2 was high and its flush bit low, a discard
  // grant only when the flush bit was high.
  task check_contract();
    forever begin
      @(env.clock_sampled);
      foreach (env.qm.last_grants[i]) begin
        slb_sch_grant grant = env.qm.last_grants[i];
        bit eligible = env.elig.presented_eligible(grant.clock - 2, grant.queue);
        bit flushed = env.elig.presented_flush(grant.clock - 2, grant.queue);
        contract_checks++;
        if (grant.discard ? !flushed : (!eligible || flushed)) begin
          contract_errors++;
          fail($sformatf("grant at clock %0d lane %0d queue %0d%s, with eligible %0b and flush %0b at clock %0d",
                         grant.clock, grant.lane, grant.queue, grant.discard ? " discard" : "", eligible,
                         flushed, grant.clock - 2));
        end
      end
    end
  endtask

  // stops a run soon after the scoreboard's first error
  task stop_on_errors();
    forever begin
      @(env.clock_sampled);
      if (sb.errors() > 0 || env.qm.phantom_grants > 0) begin
        clocks(stop_margin);
        fail($sformatf("stopped at clock %0d: %0d scoreboard errors, %0d grants without a packet", now(),
                       sb.errors(), env.qm.phantom_grants));
        finish();
      end
    end
  endtask

  function void summary();
    slb_sch_qm_model qm = env.qm;
    $display("%s: %0d clocks, %0d enqueued, %0d grants (%0d discards), %0d reports (%0d injected), %0d apb transfers (%0d restarted), %0d resets",
             name, now(), qm.taken, qm.grants, qm.discards, qm.reports_sent, qm.injected, env.apb.transfers,
             env.apb.restarted, env.rst.resets);
    $display("%s: %0d grants checked against the eligibility two clocks before, %0d failed", name,
             contract_checks, contract_errors);
    $display("%s: clocks with 0 1 2 3 grants: %0d %0d %0d %0d", name, env.mon.lane_use[0], env.mon.lane_use[1],
             env.mon.lane_use[2], env.mon.lane_use[3]);
  endfunction

  function void finish();
    if (finished) return;
    finished = 1;
    if (sb != null) sb.summary();
    summary();
    if (failed) begin
      $display("TEST FAILED %s seed=%0d %s", name, seed, fail_reason);
      $error("%s failed", name);
    end else $display("TEST PASSED %s seed=%0d", name, seed);
    $finish;
  endfunction

  // called by the testbench top when the cycle watchdog fires
  function void watchdog();
    fail($sformatf("watchdog fired at clock %0d", now()));
    finish();
  endfunction
endclass
