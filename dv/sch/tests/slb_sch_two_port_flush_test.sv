class slb_sch_two_port_flush_test extends slb_sch_budget_base_test;
  int window = 3000;
  int backlog = 200;

  function new(string name, slb_sch_env env, int unsigned seed);
    super.new(name, env, seed);
    watchdog_clocks = 20000;
  endfunction

  virtual task budget_body();
    // the two ports of the 2 x 400G layout, either one flushing
    int ports[2] = '{0, num_ports / 2};
    int flushing = rng.range(0, 1);
    int flush_port = ports[flushing];
    int send_port = ports[1 - flushing];
    int send_queue = queue_of(send_port, rng.range(0, num_prios - 1));
    int flush_queues[$];
    real flush_rate;
    real send_rate;

    // a backlog held back until the flush starts
    for (int tc = 0; tc < num_prios; tc++) begin
      if (tc == 0 || rng.chance(50)) begin
        int queue = queue_of(flush_port, tc);
        flush_queues.push_back(queue);
        env.elig.set_eligible(queue, 0);
        feed(queue, backlog, 64, 1518);
      end
    end
    env.elig.set_eligible(send_queue, 0);
    set_estimate(send_queue, 64);
    feed(send_queue, backlog, 64, 64);
    wait_clocks(2);
    wait_presented();

    foreach (flush_queues[i]) env.elig.set_flush(flush_queues[i], 1);
    env.elig.set_eligible(send_queue, 1);
    wait_clocks(10);

    window_open();
    wait_clocks(window);
    close_window();
    stop_feeding();

    flush_rate = real'(port_count(flush_port, 1)) / real'(window_clocks());
    send_rate = real'(port_count(send_port)) / real'(window_clocks());
    $display("%s: port %0d flushes %0d queues, port %0d sends 64-byte frames on queue %0d", name, flush_port,
             flush_queues.size(), send_port, send_queue);
    if (port_count(flush_port) != 0 || port_count(send_port, 1) != 0)
      fail($sformatf("%0d normal grants on the flushing port, %0d discards on the other", port_count(flush_port),
                     port_count(send_port, 1)));
    measure($sformatf("discard grants per clock of flushing port %0d", flush_port), flush_rate, "1.5",
            flush_rate >= 1.5);
    measure($sformatf("grants per clock of port %0d at 64-byte frames", send_port), send_rate, "1.5",
            send_rate >= 1.5);
  endtask
endclass
