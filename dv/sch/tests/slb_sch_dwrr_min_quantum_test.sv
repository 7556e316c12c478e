class slb_sch_dwrr_min_quantum_test extends slb_sch_budget_base_test;
  int window = 2000;
  int shaped_window = 40000;
  bit [23:0] rate_400g = 24'h682AAB;

  int port;
  int queue;

  // grants of the port by clock, while recording
  bit recording;
  byte port_grants[$];
  longint record_from;

  function new(string name, slb_sch_env env, int unsigned seed);
    super.new(name, env, seed);
    watchdog_clocks = 80000;
  endfunction

  virtual function void clock_seen(longint clock);
    if (recording) begin
      if (port_grants.size() == 0) record_from = clock;
      port_grants.push_back(byte'(env.qm.last_grants.size()));
    end
  endfunction

  task measure_alone(int written);
    real rate;
    set_quantum(queue, written);
    wait_clocks(50);
    window_open();
    wait_clocks(window);
    close_window();
    rate = real'(normal_count[queue]) / real'(window_clocks());
    measure($sformatf("grants per clock, quantum written as %0d, port unshaped", written), rate, "1.24",
            rate >= 1.24);
  endtask

  virtual task budget_body();
    int first = -1;
    int last = -1;
    longint packets = 0;
    real rate;

    port = rng.range(0, num_ports - 1);
    queue = queue_of(port, rng.range(0, num_prios - 1));
    set_estimate(queue, 64);
    feed(queue, 24, 64, 64);
    wait_clocks(2);
    wait_presented();

    // the minimum written as it is, and a smaller write that takes the minimum
    measure_alone(256);
    measure_alone(64);

    // On a port shaped to 400G the grants follow the bucket. The window runs
    // from the first grant after a clock without one to another such grant.
    // The bucket is then in (0, 2 x RATE] at both ends, because a deficit
    // below minus one quantum holds the pick for a clock, so a correct port
    // shows at least 1.24002 over 40,000 clocks. The estimate covers the
    // overhead, so no report corrects a charge.
    set_estimate(queue, 64 + overhead);
    set_port_shaper(port, 1, rate_400g, 1024);
    wait_clocks(400);
    recording = 1;
    wait_clocks(shaped_window + 200);
    recording = 0;
    stop_feeding();
    set_port_shaper(port, 0, rate_400g, 16384);

    for (int k = 1; k < port_grants.size(); k++) begin
      if (port_grants[k] > 0 && port_grants[k - 1] == 0) begin
        if (first < 0) first = k;
        else if (k - first >= shaped_window) begin
          last = k;
          break;
        end
      end
    end
    if (first < 0 || last < 0) begin
      fail("no grant pattern with gaps on the 400G-shaped port");
      return;
    end
    for (int k = first; k < last; k++) packets += port_grants[k];
    rate = real'(packets) / real'(last - first);
    $display("%s: queue %0d, %0d grants in clocks %0d to %0d on the 400G-shaped port, %0.5f bytes a clock", name,
             queue, packets, record_from + first, record_from + last - 1, rate * (64 + overhead));
    measure("grants per clock at 64-byte frames, port shaped to 400G", rate, "1.24", rate >= 1.24);
  endtask
endclass
