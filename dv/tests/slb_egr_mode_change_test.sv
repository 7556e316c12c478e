class slb_egr_mode_change_test extends slb_egr_base_test;
  slb_traffic traffic;
  longint flushed_by_phase[3];
  int flush_seen_on_off_ports[3];

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 60000;
    min_ports = 2;
    min_prios = 2;
    traffic = new(env, rng.fork_child());
  endfunction

  // flush bits of ports that the mode has turned off
  task watch_flush(int phase);
    repeat (400) begin
      @(env.sb.stepped);
      for (int q = 0; q < num_ports * num_prios; q++) begin
        if (sb.model.egress.flush[q] && !sb.model.port_enabled(q / num_prios))
          flush_seen_on_off_ports[phase]++;
      end
    end
  endtask

  task phase(int index, int mode, int clocks);
    longint flushed_before = traffic.flushed_releases;
    set_speed_mode(mode);
    fork
      watch_flush(index);
    join_none
    traffic.run(clocks);
    flushed_by_phase[index] = traffic.flushed_releases - flushed_before;
  endtask

  virtual task body();
    // the queues fill faster than the fifos drain, so flushes find cells
    traffic.hold_cells = 3000;
    traffic.adm_percent = 70;
    traffic.discard_percent = 2;
    traffic.start_scheduler();
    env.crd.speedup = 32;
    env.crd.max_delay = 30;
    env.crd.start();
    env.mac.set_backpressure_all(20);
    phase(0, MODE_16X50G, 1500);
    phase(1, MODE_8X100G, 1500);
    phase(2, MODE_2X400G, 1500);
    traffic.adm_percent = 0;
    traffic.drain();
    wait_credits_home();
  endtask

  virtual task end_checks();
    read_counters();
    read_egress_state();
    read_rx_stats();
    check_empty();
    for (int q = 0; q < num_ports * num_prios; q++)
      check(sb.model.egress.credit_used(q) == 0 && sb.model.egress.credit_borrow(q) == 0,
            $sformatf("queue %0d holds credit after the drain", q));
    check(flushed_by_phase[1] > 0 && flushed_by_phase[2] > 0, "no discard release of a flushed queue after a mode change");
    check(flush_seen_on_off_ports[1] > 0 && flush_seen_on_off_ports[2] > 0, "no flush on a port the mode turned off");
    check(sb.model.egress.credit_errors == 0, "a credit error under the scheduler's contract");
    $display("%s: discard releases of flushed queues %0d %0d %0d, flush bits on ports turned off %0d %0d %0d",
             name, flushed_by_phase[0], flushed_by_phase[1], flushed_by_phase[2], flush_seen_on_off_ports[0],
             flush_seen_on_off_ports[1], flush_seen_on_off_ports[2]);
  endtask
endclass
