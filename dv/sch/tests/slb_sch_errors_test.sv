class slb_sch_errors_test extends slb_sch_base_test;
  localparam bit [2:0] ENQ_FULL = 3'b001;
  localparam bit [2:0] UNEXPECTED = 3'b010;
  localparam bit [2:0] ZERO = 3'b100;

  int status_checks;
  int irq_checks;

  function new(string name, slb_sch_env env, int unsigned seed);
    super.new(name, env, seed);
    watchdog_clocks = 120000;
  endfunction

  task expect_status(bit [2:0] want, string what);
    bit [31:0] data;
    reg_read(ADDR_INT_STATUS, data);
    status_checks++;
    check(data == {29'd0, want}, $sformatf("%s: INT_STATUS 0x%0h, 0x%0h expected", what, data, want));
  endtask

  // irq in the clock after the current one, which must be high exactly when a cause is set and enabled
  task expect_irq(bit want, string what);
    clocks(1);
    wait_sampled();
    irq_checks++;
    check(vif.irq === want, $sformatf("%s: irq %b at clock %0d, %b expected", what, vif.irq, now(), want));
  endtask

  task clear_status(bit [2:0] causes);
    reg_write(ADDR_INT_STATUS, {29'd0, causes});
  endtask

  // a queue with no grant outstanding
  function int idle_queue();
    return rng.range(0, num_queues - 1);
  endfunction

  task unexpected_report();
    int q = idle_queue();
    env.qm.inject_report(q, rng.range(1, 1518), rng.chance(50));
    wait_idle();
    expect_status(UNEXPECTED, "report without a grant");
    expect_irq(0, "cause latched, not enabled");
    reg_write(ADDR_INT_ENABLE, {29'd0, UNEXPECTED});
    expect_irq(1, "cause enabled");
    clear_status(UNEXPECTED);
    expect_irq(0, "cause cleared");
    expect_status(0, "after the clear");
  endtask

  // a granted packet of zero bytes is reported with zero bytes and accepted
  task zero_byte_report();
    int q = idle_queue();
    env.qm.enqueue(q, 0);
    wait_idle();
    expect_status(ZERO, "zero-byte report of a grant");
    reg_write(ADDR_INT_ENABLE, {29'd0, ZERO});
    expect_irq(1, "zero-byte cause enabled");
    reg_write(ADDR_INT_ENABLE, {29'd0, UNEXPECTED});
    expect_irq(0, "zero-byte cause disabled");
    clear_status(ZERO);
    expect_status(0, "after the clear");
  endtask

  // three reports in one clock on a queue with one grant outstanding: the
  // first is accepted with zero bytes, the others are unexpected
  task reports_in_one_clock();
    int q = idle_queue();
    longint at;
    env.qm.lat_min = 29;
    env.qm.lat_max = 29;
    env.qm.enqueue(q, rng.packet_bytes());
    // granted at the fourth clock, reported 29 clocks later
    clocks(8);
    at = now() + 2;
    env.qm.inject_report(q, 0, 0, at);
    env.qm.inject_report(q, rng.range(1, 100), 0, at);
    env.qm.inject_report(q, 0, 0, at);
    wait_until(at + 3);
    expect_status(UNEXPECTED | ZERO, "three reports in one clock");
    clear_status(UNEXPECTED | ZERO);
    // the report of the grant is now unexpected too
    wait_idle();
    env.qm.lat_min = 1;
    expect_status(UNEXPECTED, "the grant's own report after the accepted injection");
    clear_status(UNEXPECTED);

    // a zero-byte report without a grant raises both causes
    env.qm.inject_report(idle_queue(), 0, rng.chance(50));
    wait_idle();
    expect_status(UNEXPECTED | ZERO, "zero-byte report without a grant");
    clear_status(UNEXPECTED | ZERO);
    expect_status(0, "after the clear");
  endtask

  // a write of one to a cause in the clock of an event of that cause leaves it set
  task clear_with_event();
    bit err;
    longint posted;
    int q = idle_queue();
    env.apb.max_idle = 0;
    for (int tries = 0; tries < 4; tries++) begin
      env.qm.inject_report(q, 64, 0);
      wait_idle();
      expect_status(UNEXPECTED, "before the clear with an event");
      // the write is set up in the next clock and ends two clocks later; the
      // report is presented one clock before, so it is applied in the clock the write ends
      posted = now();
      env.qm.inject_report(q, 64, 0, posted + 2);
      env.apb.write(ADDR_INT_STATUS, {29'd0, UNEXPECTED}, 4'hF, err);
      if (env.apb.last_end_clock == posted + 3) begin
        clocks(1);
        expect_status(UNEXPECTED, "clear in the clock of an unexpected report");
        break;
      end
      $display("%s: the clear ended at clock %0d, not %0d, tried again", name, env.apb.last_end_clock, posted + 3);
    end
    clear_status(UNEXPECTED);
    expect_status(0, "after the clear");

    // a clear of one cause keeps another raised in the same clock
    posted = now();
    env.qm.inject_report(q, 0, 0, posted + 2);
    env.qm.enqueue(idle_queue(), 0);
    env.apb.write(ADDR_INT_STATUS, {29'd0, ZERO}, 4'hF, err);
    wait_idle();
    expect_status(UNEXPECTED | ZERO, "clear of the zero-byte cause in the clock of both events");

    // a clear whose byte 0 is not strobed clears nothing
    reg_write(ADDR_INT_STATUS, 32'h0000_0707, 4'b1110);
    expect_status(UNEXPECTED | ZERO, "clear without the strobe of byte 0");
    clear_status(UNEXPECTED | ZERO);
    expect_status(0, "after the clear");
  endtask

  // a queue filled to the count's maximum while it is neither eligible nor
  // flushed, so it holds no candidate and every packet stays in its count
  task overflow();
    int q = idle_queue();
    bit [31:0] data;
    longint event_clock;
    env.elig.set_eligible(q, 0);
    clocks(3);
    repeat (65533) env.qm.enqueue(q, 64);
    while (env.qm.waiting.size() > 0) clocks(1);
    clocks(2);
    expect_status(0, "65,533 packets held");

    // three lanes on the queue in one clock pass the maximum by one
    repeat (3) env.qm.enqueue(q, 64);
    while (env.qm.waiting.size() > 0) clocks(1);
    clocks(2);
    expect_status(ENQ_FULL, "three lanes passing 65,535");
    reg_read(queue_reg(q, Q_STATE), data);
    check(data[15:0] == 16'hFFFF, $sformatf("queue %0d count %0d, 65535 expected", q, data[15:0]));
    check(env.qm.overflow_lost == 1, $sformatf("%0d packets lost, 1 expected", env.qm.overflow_lost));
    check(env.qm.held[q].size() == 65535, $sformatf("queue manager holds %0d packets of queue %0d",
                                                    env.qm.held[q].size(), q));

    reg_write(ADDR_INT_ENABLE, {29'd0, ENQ_FULL});
    expect_irq(1, "overflow cause enabled");
    clear_status(ENQ_FULL);
    expect_irq(0, "overflow cause cleared");

    // one more at the maximum, in the clock in which a zero-byte report
    // without a grant is applied, so that all three causes rise together
    env.qm.inject_report((q + 1) % num_queues, 0, 0, now() + 1);
    clocks(1);
    env.qm.enqueue(q, 64);
    event_clock = now() + 1;
    wait_until(event_clock + 2);
    wait_sampled();
    check(env.irq_rise_clock(event_clock) == event_clock + 1,
          $sformatf("irq rose at clock %0d after the overflow at %0d", env.irq_rise_clock(event_clock), event_clock));
    expect_status(ENQ_FULL | UNEXPECTED | ZERO, "enqueue at the maximum and a zero-byte report in one clock");
    clear_status(ENQ_FULL | UNEXPECTED | ZERO);
    expect_status(0, "after the clear");

    // A one-clock eligibility pulse forms a two-packet candidate, two more
    // packets refill the count, and the cancel of the candidate passes the
    // maximum by two.
    begin
      longint pulse;
      env.elig.set_eligible(q, 1);
      pulse = now() + 1;
      clocks(1);
      env.elig.set_eligible(q, 0);
      // the two packets of the candidate are held beside the full count
      env.qm.count_limit = 65537;
      repeat (2) env.qm.enqueue(q, 64);
      wait_until(pulse + 4);
      wait_sampled();
      check(env.qm.last_grants.size() == 0, "grant from a candidate that was to be cancelled");
      env.qm.drop_tail(q, 2);
      env.qm.count_limit = 65535;
      clocks(2);
      expect_status(ENQ_FULL, "cancel returning packets past 65,535");
      reg_read(queue_reg(q, Q_STATE), data);
      check(data[15:0] == 16'hFFFF && data[25:24] == 0,
            $sformatf("queue %0d state 0x%08h after the cancel, count 65535 and no candidate expected", q, data));
      clear_status(ENQ_FULL);
    end

    // the full queue drains by discards, which ignore its DWRR state and shapers
    env.elig.set_flush(q, 1);
    env.elig.set_eligible(q, 1);
    while (env.qm.backlog(q) > 0) clocks(100);
    env.elig.set_flush(q, 0);
    wait_idle();
    $display("%s: queue %0d filled to 65,535 and drained at clock %0d, %0d packets lost", name, q, now(),
             env.qm.overflow_lost);
  endtask

  task body();
    env.qm.allow_bad_reports = 1;
    unexpected_report();
    zero_byte_report();
    reports_in_one_clock();
    clear_with_event();
    overflow();
    reg_write(ADDR_INT_ENABLE, 0);
    expect_status(0, "at the end");
  endtask

  task end_checks();
    $display("%s: %0d INT_STATUS reads and %0d irq samples checked", name, status_checks, irq_checks);
  endtask
endclass
