class slb_sch_dwrr_shares_test extends slb_sch_budget_base_test;
  int min_packets = 1200;
  int max_window = 60000;

  int port;
  int dwrr_queues[$];
  int strict_queues[$];
  int quantum[int];
  bit strict_traffic;

  // a packet on some strict-priority class in about 3 clocks of 200
  int strict_per_mille = 15;

  function new(string name, slb_sch_env env, int unsigned seed);
    super.new(name, env, seed);
    watchdog_clocks = 100000;
  endfunction

  virtual function int next_length(int queue);
    return rng.packet_bytes(64, 1518);
  endfunction

  virtual function void clock_seen(longint clock);
    if (strict_traffic)
      foreach (strict_queues[i]) if (rng.range(0, 999) < strict_per_mille) send(strict_queues[i], rng.range(64, 1518));
  endfunction

  function longint fewest_grants();
    longint fewest = -1;
    foreach (dwrr_queues[i])
      if (fewest < 0 || normal_count[dwrr_queues[i]] < fewest) fewest = normal_count[dwrr_queues[i]];
    return fewest;
  endfunction

  virtual task budget_body();
    int strict_count = (num_prios > 2) ? rng.range(1, 2) : 0;
    int dwrr_count = num_prios - strict_count;
    int quantum_sum = 0;
    longint byte_sum = 0;
    int classes[$];

    if (dwrr_count > 4) dwrr_count = 4;
    port = rng.range(0, num_ports - 1);
    // shuffled from the test's own generator, so both simulators draw alike
    for (int tc = 0; tc < num_prios; tc++) classes.push_back(tc);
    for (int k = num_prios - 1; k > 0; k--) begin
      int other = rng.range(0, k);
      int held = classes[k];
      classes[k] = classes[other];
      classes[other] = held;
    end

    // distinct quanta and estimates that differ from the lengths
    for (int k = 0; k < dwrr_count; k++) begin
      int queue = queue_of(port, classes[k]);
      int bytes;
      bit taken;
      do begin
        bytes = rng.range(600, 4000);
        taken = 0;
        foreach (quantum[q]) if (quantum[q] > bytes - 100 && quantum[q] < bytes + 100) taken = 1;
      end while (taken);
      quantum[queue] = bytes;
      quantum_sum += bytes;
      dwrr_queues.push_back(queue);
      set_quantum(queue, bytes);
      set_estimate(queue, rng.range(200, 1200));
      feed(queue, 24, 64, 1518);
    end
    for (int k = dwrr_count; k < dwrr_count + strict_count; k++) begin
      int queue = queue_of(port, classes[k]);
      strict_queues.push_back(queue);
      set_queue_cfg(queue, 0, 0);
    end
    strict_traffic = 1;
    wait_clocks(2);
    wait_presented();
    wait_clocks(200);

    window_open();
    while (fewest_grants() < min_packets && window_clocks() < max_window) wait_clocks(100);
    close_window();
    stop_feeding();
    strict_traffic = 0;

    foreach (dwrr_queues[i]) byte_sum += byte_count[dwrr_queues[i]];
    $display("%s: port %0d, %0d DWRR and %0d strict-priority classes, %0d clocks, %0d strict grants", name, port,
             dwrr_count, strict_count, window_clocks(), port_count(port) - sum_normal(dwrr_queues));
    foreach (dwrr_queues[i]) begin
      int queue = dwrr_queues[i];
      real expected = real'(quantum[queue]) / real'(quantum_sum);
      real seen = real'(byte_count[queue]) / real'(byte_sum);
      real error = 100.0 * (seen - expected) / expected;
      $display("%s: queue %0d quantum %0d, %0d packets, %0d bytes, share %0.3f%% against %0.3f%%", name, queue,
               quantum[queue], normal_count[queue], byte_count[queue], 100.0 * seen, 100.0 * expected);
      if (normal_count[queue] < 1000)
        fail($sformatf("queue %0d got %0d packets in the window, fewer than 1000", queue, normal_count[queue]));
      measure($sformatf("share error of queue %0d, percent of its quantum's share", queue), error,
              "within 2", error <= 2.0 && error >= -2.0);
    end
  endtask

  function longint sum_normal(int queues[$]);
    longint total = 0;
    foreach (queues[i]) total += normal_count[queues[i]];
    return total;
  endfunction
endclass
