class slb_sch_bucket_zero_test extends slb_sch_base_test;
  // a packet of 1,004 bytes plus the overhead of 20 is exactly the estimate
  int length = 1004;
  int estimate = 1024;
  int burst = 1024;
  int hold_clocks = 300;

  // clocks of the grants on the lanes, by queue
  longint grant_clocks[][$];

  function new(string name, slb_sch_env env, int unsigned seed);
    super.new(name, env, seed);
    watchdog_clocks = 30000;
    grant_clocks = new[num_queues];
  endfunction

  task watch_grants();
    forever begin
      @(env.clock_sampled);
      foreach (env.qm.last_grants[i]) grant_clocks[env.qm.last_grants[i].queue].push_back(env.qm.last_grants[i].clock);
    end
  endtask

  function int grants_since(int q, longint from);
    int total = 0;
    for (int i = 0; i < grant_clocks[q].size(); i++) if (grant_clocks[q][i] >= from) total++;
    return total;
  endfunction

  function longint first_grant_since(int q, longint from);
    for (int i = 0; i < grant_clocks[q].size(); i++) if (grant_clocks[q][i] >= from) return grant_clocks[q][i];
    return -1;
  endfunction

  function int queue_of(int port, int tc);
    return port * num_prios + tc;
  endfunction

  task expect_register(bit [15:0] addr, bit [31:0] want, string what);
    bit [31:0] data;
    reg_read(addr, data);
    check(data == want, $sformatf("%s: 0x%04h reads 0x%08h, 0x%08h expected", what, addr, data, want));
  endtask

  // waits until a queue's packets are granted and reported
  task wait_granted(int q);
    longint limit = now() + 200;
    while ((env.qm.backlog(q) > 0 || env.qm.reports_owed() > 0) && now() < limit) clocks(1);
    check(env.qm.backlog(q) == 0, $sformatf("queue %0d still holds %0d packets", q, env.qm.backlog(q)));
    clocks(2);
  endtask

  task queue_case(int q);
    longint from;
    longint written;
    longint served;

    // rate 0, so only the grant moves the bucket
    set_queue_rate(q, 0);
    set_queue_burst(q, burst);
    set_estimate(q, estimate);
    set_queue_cfg(q, 1, 1);
    expect_register(queue_reg(q, Q_BUCKET), burst, "queue shaper enabled full");

    from = now();
    env.qm.enqueue(q, length);
    wait_granted(q);
    check(grants_since(q, from) == 1, $sformatf("queue %0d: %0d grants from a full bucket, 1 expected", q,
                                                grants_since(q, from)));
    expect_register(queue_reg(q, Q_BUCKET), 0, "queue bucket after one exact packet");

    // a bucket of exactly zero does not conform
    from = now();
    env.qm.enqueue(q, length);
    clocks(hold_clocks);
    check(grants_since(q, from) == 0, $sformatf("queue %0d granted %0d times with its bucket at zero", q,
                                                grants_since(q, from)));
    expect_register(queue_reg(q, Q_STATE), 1, "queue held at zero");
    expect_register(queue_reg(q, Q_BUCKET), 0, "queue bucket still zero");

    // The smallest rate puts one fraction bit in the bucket, which still
    // reads as zero bytes and conforms. The bucket update of w + 1 shows at
    // w + 2, where the queue is picked, so the grant is on the lanes at w + 4.
    set_queue_rate(q, 24'd1);
    written = env.apb.last_end_clock;
    wait_granted(q);
    served = first_grant_since(q, written);
    check(served == written + 4, $sformatf("queue %0d served at clock %0d after the rate write at %0d, %0d expected",
                                           q, served, written, written + 4));
    expect_register(queue_reg(q, Q_BUCKET), 32'hFFFF_FC00, "queue bucket one estimate below zero");

    set_queue_cfg(q, 1, 0);
    set_queue_rate(q, RATE_RESET);
    set_queue_burst(q, int'(BURST_RESET));
    set_estimate(q, int'(EST_RESET));
  endtask

  // strict and other are two classes of the shaped port, away a queue of another port
  task port_case(int port, int strict, int other, int away);
    longint from;
    longint written;
    longint served;

    set_queue_cfg(strict, 0, 0);
    set_estimate(strict, estimate);
    set_estimate(other, estimate);
    set_port_shaper(port, 1, 0, burst);
    expect_register(port_reg(port, PORT_BUCKET), burst, "port shaper enabled full");

    from = now();
    env.qm.enqueue(strict, length);
    wait_granted(strict);
    check(grants_since(strict, from) == 1, $sformatf("queue %0d: %0d grants from a full port bucket, 1 expected",
                                                     strict, grants_since(strict, from)));
    expect_register(port_reg(port, PORT_BUCKET), 0, "port bucket after one exact packet");

    // both classes of the port wait, the other port is served
    from = now();
    env.qm.enqueue(strict, length);
    env.qm.enqueue(other, length);
    env.qm.enqueue(away, length);
    clocks(hold_clocks);
    check(grants_since(strict, from) == 0 && grants_since(other, from) == 0,
          $sformatf("port %0d granted %0d and %0d times with its bucket at zero", port, grants_since(strict, from),
                    grants_since(other, from)));
    check(grants_since(away, from) == 1, $sformatf("queue %0d of another port granted %0d times, 1 expected", away,
                                                   grants_since(away, from)));
    expect_register(queue_reg(strict, Q_STATE), 1, "strict queue held at zero");
    expect_register(queue_reg(other, Q_STATE), 1, "DWRR queue held at zero");
    expect_register(port_reg(port, PORT_BUCKET), 0, "port bucket still zero");

    // One byte a clock: the strict class is picked at w + 2 and granted at
    // w + 4. The pick at w + 3 sees the bucket before that charge, so the
    // DWRR class follows in the next clock.
    reg_write(port_reg(port, PORT_RATE), 32'h0001_0000);
    written = env.apb.last_end_clock;
    wait_granted(other);
    served = first_grant_since(strict, written);
    check(served == written + 4, $sformatf("queue %0d served at clock %0d after the rate write at %0d, %0d expected",
                                           strict, served, written, written + 4));
    served = first_grant_since(other, written);
    check(served == written + 5, $sformatf("queue %0d served at clock %0d after the rate write at %0d, %0d expected",
                                           other, served, written, written + 5));

    set_port_shaper(port, 0, RATE_RESET, int'(BURST_RESET));
    set_queue_cfg(strict, 1, 0);
    set_estimate(strict, int'(EST_RESET));
    set_estimate(other, int'(EST_RESET));
  endtask

  task body();
    int port = rng.range(0, num_ports - 1);
    int shaped_port = (port + rng.range(1, num_ports - 1)) % num_ports;
    int tc = rng.range(0, num_prios - 1);
    int next_tc = (tc + rng.range(1, num_prios - 1)) % num_prios;

    fork
      watch_grants();
    join_none
    expect_register(ADDR_OVERHEAD, 20, "overhead after reset");

    queue_case(queue_of(port, tc));
    wait_idle();
    port_case(shaped_port, queue_of(shaped_port, tc), queue_of(shaped_port, next_tc), queue_of(port, next_tc));
    wait_idle();
  endtask
endclass
