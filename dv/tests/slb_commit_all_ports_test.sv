class slb_commit_all_ports_test extends slb_base_test;
  localparam int ROUNDS = 6;

  slb_traffic traffic;
  bit stop;
  longint traffic_clocks;

  // the commit clock w of the round, whose admissions at w and w + 1 are the test's own
  longint boundary_clock = -1;
  slb_adm_item at_commit[3];
  slb_adm_item after_commit[3];
  bit switch_seen[];
  longint commit_clocks[$];
  int rounds_done;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 40000;
    min_ports = 2;
    min_prios = 2;
    traffic = new(env, rng.fork_child());
    switch_seen = new[num_ports];
  endfunction

  // Set A charges every packet to a large minimum and set B has no minimum, so the bucket of
  // one admission shows the set it used. The low XOFF level of set A sends the PGs that hold
  // shared cells to XOFF at the commit edge.
  task program_all(bit set_a);
    for (int port = 0; port < num_ports; port++) begin
      for (int prio = 0; prio < num_prios; prio++) begin
        if (set_a) program_pg(port, prio, 2000, 40, 12, 4, 9, 0, 1);
        else program_pg(port, prio, 0, 20, 400, 100, 5, 0, 0);
      end
    end
  endtask

  // three admissions and three releases every clock, the test's own lanes at the commit
  task drive_traffic();
    while (!stop) begin
      longint at = later(1);
      if (boundary_clock > 0 && (at == boundary_clock || at == boundary_clock + 1)) begin
        traffic.collect();
        for (int k = 0; k < 3; k++) begin
          adm_at(at, k, (at == boundary_clock) ? at_commit[k] : after_commit[k]);
          if (traffic.held.size() > 0) env.rel.put(at, k, traffic.take_release());
        end
      end else traffic.put(at);
      traffic_clocks++;
      wait_clocks(1);
    end
  endtask

  // the response to the admission on a lane at a clock, as the monitor saw it
  function slb_adm_item response(longint clock, int lane);
    for (int i = env.adm_mon.done.size() - 1; i >= 0; i--) begin
      slb_adm_item item = env.adm_mon.done[i];
      if (item.req_clock == clock && item.lane == lane) return item;
      if (item.req_clock < clock) break;
    end
    return null;
  endfunction

  function bit took_minimum(slb_adm_item item);
    return item.admit && item.bucket == BUCKET_MIN;
  endfunction

  // the shadow banks of every port rewritten over APB, then one write of the port mask
  task commit_round(int round);
    bit to_set_a = round % 2 == 0;
    slb_apb_item item;
    bit [31:0] data;

    program_all(to_set_a);
    for (int k = 0; k < 3; k++) begin
      int port = (3 * round + k) % num_ports;
      int prio = rng.range(0, num_prios - 1);
      at_commit[k] = adm_item(port, prio, rng.range(0, num_ports - 1), prio, rng.range(1, 8));
      after_commit[k] = adm_item(port, prio, rng.range(0, num_ports - 1), prio, rng.range(1, 8));
    end

    // the master is idle, so the write is set up next clock and completes two clocks later
    boundary_clock = later(3);
    item = apb_post(1, REG_COMMIT, (32'd1 << num_ports) - 1);
    apb_wait(item);
    last_commit_clock = item.end_clock;
    commit_clocks.push_back(item.end_clock);
    check(!item.slverr && item.end_clock == boundary_clock,
          $sformatf("commit completed at clock %0d, planned for %0d", item.end_clock,
                    boundary_clock));
    wait_clocks(8);

    for (int k = 0; k < 3; k++) begin
      slb_adm_item old_rsp = response(boundary_clock, k);
      slb_adm_item new_rsp = response(boundary_clock + 1, k);
      bit old_ok;
      bit new_ok;
      if (old_rsp == null || new_rsp == null) begin
        fail($sformatf("round %0d lane %0d: admissions around the commit not answered", round, k));
        continue;
      end
      old_ok = took_minimum(old_rsp) == !to_set_a;
      new_ok = took_minimum(new_rsp) == to_set_a;
      check(old_ok, $sformatf("round %0d: %s at the commit clock did not use the old set", round,
                              old_rsp.sprint()));
      check(new_ok, $sformatf("round %0d: %s after the commit clock did not use the new set",
                              round, new_rsp.sprint()));
      if (old_ok && new_ok) switch_seen[old_rsp.in_port] = 1;
      reg_read(active_addr(old_rsp.in_port, old_rsp.prio, PG_MIN_LIMIT), data);
      reg_read(active_addr(old_rsp.in_port, old_rsp.prio, PG_CFG), data);
    end
    boundary_clock = -1;
    rounds_done++;
  endtask

  virtual task body();
    program_all(0);
    commit_all();
    env.mac.set_backpressure_all(20);
    traffic.hold_cells = 2000;

    fork
      drive_traffic();
      begin
        wait_clocks(300);
        for (int round = 0; round < ROUNDS; round++) commit_round(round);
        stop = 1;
      end
    join
    release_all();
  endtask

  // releases at the commit clocks, counted from the release monitor
  function int releases_at(longint clock);
    int count = 0;
    foreach (env.rel_mon.done[i]) if (env.rel_mon.done[i].req_clock == clock) count++;
    return count;
  endfunction

  virtual task end_checks();
    check(rounds_done == ROUNDS, $sformatf("%0d of %0d commit rounds", rounds_done, ROUNDS));
    foreach (switch_seen[port])
      check(switch_seen[port], $sformatf("the switch of port %0d was not seen at its commit", port));
    foreach (commit_clocks[i]) begin
      check(releases_at(commit_clocks[i]) == 3 && releases_at(commit_clocks[i] + 1) == 3,
            $sformatf("not three releases at the commit of clock %0d and the clock after",
                      commit_clocks[i]));
    end
    check(env.adm_mon.requests >= 3 * (traffic_clocks - 2),
          $sformatf("%0d admissions in %0d clocks of traffic", env.adm_mon.requests, traffic_clocks));
    check(env.rel_mon.requests >= 2 * traffic_clocks,
          $sformatf("%0d releases in %0d clocks of traffic", env.rel_mon.requests, traffic_clocks));
    read_pool_counters();
    check_empty();
  endtask
endclass
