class slb_pfc_port_reenable_test extends slb_pfc_base_test;
  int min_gap = 400;
  int worst_reenable = -1;
  int trials_done;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 40000;
  endfunction

  // a port mode that does not have the port
  function int mode_without(int port);
    return (port % 2 == 1) ? MODE_8X100G : MODE_2X400G;
  endfunction

  task disable_port(bit by_mode, int port);
    if (by_mode) set_port_mode(mode_without(port));
    else set_port_enable(all_ports() & ~(32'd1 << port));
  endtask

  // one pg goes xoff while the port is enabled, a second while it is disabled, and both
  // must reach the mac as soon as the port is enabled again
  task trial(bit by_mode, bit pending);
    int port = by_mode ? 1 + 2 * rng.range(0, num_ports / 2 - 1) : rng.range(0, num_ports - 1);
    int prio = rng.range(0, num_prios - 1);
    int late_prio = (prio + 1 + rng.range(0, num_prios - 2)) % num_prios;
    string how = by_mode ? "port mode" : "port enable";
    longint mark;
    longint enabled_at;
    int latency;
    slb_apb_item item;
    slb_pfc_frame frame;
    slb_pfc_frame last;

    // an even port of the 2 x 400G trials, other than 0 and 8
    if (by_mode && pending) port = 2 + 2 * rng.range(0, 2) + 8 * rng.range(0, 1);

    headroom_pg(port, prio);
    shared_pg(port, late_prio, 1000, 0);
    commit_port(port);
    wait_quiet(port);
    admit_cells(port, late_prio, 100);

    // the first xoff is either taken, which starts the gap, or left pending under backpressure
    if (pending) env.mac.set_backpressure(port, 100);
    mark = now();
    admit_cells(port, prio, 30);
    if (pending) wait_request(port, prio, 1, 50);
    else wait_frame(port, prio, 1, mark, 100, frame);

    disable_port(by_mode, port);
    shared_pg(port, late_prio, 50, 0);
    commit_port(port);
    repeat (rng.range(5, 60)) begin
      wait_sampled();
      check(vif.pfc_req_valid[port] !== 1'b1, $sformatf("%s: request on disabled port %0d", how,
                                                        port));
      wait_clocks(1);
    end
    check(sb.pg_xoff(pg_of(port, late_prio)), $sformatf("%s: pg %0d.%0d not in xoff by its level",
                                                        how,
                                                        port, late_prio));
    env.mac.set_backpressure(port, 0);

    fork
      watch_xoff(port, prio, 300);
      if (by_mode) apb_access(1, REG_PORT_MODE, MODE_16X50G, 4'hF, item);
      else apb_access(1, REG_PORT_ENABLE, all_ports(), 4'hF, item);
    join
    enabled_at = item.end_clock;

    if (watch_seen < 0) begin
      fail($sformatf("%s: no xoff on port %0d after it was enabled at clock %0d", how, port,
                     enabled_at));
      return;
    end
    latency = int'(watch_seen - enabled_at);
    check(latency > 0 && latency <= 2,
          $sformatf("%s: xoff on port %0d %0d clocks after the enabling write completed", how,
                    port, latency));
    if (latency > worst_reenable) worst_reenable = latency;

    // the gap of the last frame would still hold anything but a new xoff
    last = null;
    for (int i = env.mac.frames.size() - 1; i >= 0 && last == null; i--)
      if (env.mac.frames[i].port == port &&
          env.mac.frames[i].clock < watch_seen) last = env.mac.frames[i];
    if (!pending) check(last != null && watch_seen - last.clock <= longint'(min_gap),
                        $sformatf("%s: the gap was over before the port was enabled again", how));

    wait_clocks(2);
    frame = frame_at(port, watch_seen);
    if (frame == null) fail($sformatf("%s: request at clock %0d not taken with ready high", how,
                                      watch_seen));
    else check(frame.cev[late_prio] && frame.times[late_prio] != 0,
               $sformatf("%s: priority %0d, xoff while the port was disabled, missing from %s", how,
                         late_prio, frame.sprint()));

    release_pg(port, prio);
    release_pg(port, late_prio);
    wait_quiet(port);
    lossy_pg(port, prio);
    lossy_pg(port, late_prio);
    commit_port(port);
    trials_done++;
  endtask

  virtual task body();
    set_pool_size(1, 0);
    reg_write(REG_MIN_GAP, 32'(min_gap));
    for (int i = 0; i < 8; i++) trial(bit'(i % 2), bit'((i / 2) % 2));
  endtask

  virtual task end_checks();
    super.end_checks();
    check(trials_done == 8, "not every trial ran to its end");
    $display("%s: worst xoff %0d clocks after the enabling write over %0d trials", name,
             worst_reenable,
             trials_done);
  endtask
endclass
