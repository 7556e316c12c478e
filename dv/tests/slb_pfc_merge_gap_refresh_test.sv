class slb_pfc_merge_gap_refresh_test extends slb_pfc_base_test;
  int merges_checked;
  int gap_pairs_checked;
  int refresh_intervals[3];

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 60000;
    min_ports = 2;
    min_prios = 2;
  endfunction

  // a newer state joins the request that the mac has not taken yet, and a request with
  // nothing left to send falls without a frame
  task merge(int port);
    int a = rng.range(0, num_prios - 1);
    int b = (a + 1 + rng.range(0, num_prios - 2)) % num_prios;
    int frames_before;
    longint mark;
    slb_pfc_frame frame;

    headroom_pg(port, a);
    shared_pg(port, b, 200, 50);
    commit_port(port);
    wait_quiet(port);
    env.mac.set_backpressure(port, 100);

    admit_cells(port, a, 30);
    wait_request(port, a, 1, 50);
    check(request_vector(port) == 8'(1 << a),
          $sformatf("pending vector 0x%0h, only priority %0d expected",
                                                       request_vector(port), a));
    admit_cells(port, b, 210);
    wait_request(port, b, 1, 50);
    check(requests_xoff(port, a), "the first xoff left the request when the second joined it");

    // a drains while still pending, so its class turns to xon in the same request
    release_pg(port, a);
    wait_request(port, a, 0, 50);
    check(requests_xoff(port, b), "the second xoff left the request when the first turned to xon");

    frames_before = env.mac.frames_of_port[port];
    mark = now();
    env.mac.set_backpressure(port, 0);
    wait_frame(port, b, 1, mark, 20, frame);
    wait_clocks(20);
    if (frame != null) begin
      check(frame.cev[a] && frame.times[a] == 0, $sformatf("merged frame %s lacks the xon of %0d",
                                                           frame.sprint(), a));
      check(env.mac.frames_of_port[port] == frames_before + 1,
            $sformatf("%0d frames taken for one merged request",
                      env.mac.frames_of_port[port] - frames_before));
      merges_checked++;
    end

    // an xon-only request falls when the level rises above the xon level before it is taken
    env.mac.set_backpressure(port, 100);
    release_pg(port, b);
    wait_request(port, b, 0, 400);
    frames_before = env.mac.frames_of_port[port];
    admit_cells(port, b, 100);
    wait_sampled();
    check(vif.pfc_req_valid[port] === 1'b0,
          "xon-only request still valid with the level above xon");
    check(env.mac.frames_of_port[port] == frames_before,
          "a frame was taken under full backpressure");
    check(sb.model.xon_owed[pg_of(port, b)], "the withdrawn xon is no longer owed");

    mark = now();
    release_pg(port, b);
    env.mac.set_backpressure(port, 0);
    wait_frame(port, b, 0, mark, 100, frame);
    wait_quiet(port);
    lossy_pg(port, a);
    lossy_pg(port, b);
    commit_port(port);
  endtask

  // refresh and xon-only frames keep the minimum gap, a new xoff does not
  task gap(int port);
    int min_gap = 150;
    int held = rng.range(0, num_prios - 1);
    int toggle = (held + 1 + rng.range(0, num_prios - 2)) % num_prios;
    longint from = now();
    slb_pfc_frame frames[$];
    slb_pfc_frame frame;
    int closest = -1;
    int xon_only = 0;
    int refresh_only = 0;

    reg_write(REG_MIN_GAP, 32'(min_gap));
    reg_write(REG_PAUSE_TIME, 32'd60);
    headroom_pg(port, held);
    headroom_pg(port, toggle);
    commit_port(port);
    env.mac.set_backpressure(port, rng.range(0, 40));
    admit_cells(port, held, 30);
    repeat (4) begin
      longint mark = now();
      admit_cells(port, toggle, 30);
      wait_frame(port, toggle, 1, mark, 200, frame);
      wait_clocks(rng.range(0, 100));
      mark = now();
      release_pg(port, toggle);
      wait_frame(port, toggle, 0, mark, min_gap + 400, frame);
      if (frame == null) return;
      wait_frame(port, held, 1, frame.clock + 1, min_gap + 400, frame);
      wait_clocks(rng.range(0, 100));
    end
    release_pg(port, held);
    wait_quiet(port);
    env.mac.set_backpressure(port, 0);

    foreach (env.mac.frames[i])
      if (env.mac.frames[i].port == port &&
          env.mac.frames[i].clock > from) frames.push_back(env.mac.frames[i]);
    for (int i = 1; i < frames.size(); i++) begin
      bit new_xoff = 0;
      bit any_xon = 0;
      int spacing = int'(frames[i].clock - frames[i-1].clock);
      for (int k = 0; k < num_prios; k++) begin
        bit xoff_now = frames[i].cev[k] && frames[i].times[k] != 0;
        bit xoff_before = frames[i-1].cev[k] && frames[i-1].times[k] != 0;
        if (xoff_now && !xoff_before) new_xoff = 1;
        if (frames[i].cev[k] && frames[i].times[k] == 0) any_xon = 1;
      end
      if (new_xoff) continue;
      if (any_xon) xon_only++;
      else refresh_only++;
      check(spacing >= min_gap + 1,
            $sformatf("frame %s only %0d clocks after the one before, gap %0d",
                                              frames[i].sprint(), spacing, min_gap));
      if (closest < 0 || spacing < closest) closest = spacing;
      gap_pairs_checked++;
    end
    check(xon_only >= 4 && refresh_only >= 4,
          $sformatf("gap seen on %0d xon and %0d refresh frames only", xon_only, refresh_only));
    $display("%s: gap %0d, %0d xon and %0d refresh frames, closest %0d clocks after the one before",
             name, min_gap, xon_only, refresh_only, closest);
    lossy_pg(port, held);
    lossy_pg(port, toggle);
    commit_port(port);
  endtask

  // refresh every PauseTime / 2 quanta at the quantum rate of each port mode
  task refresh(int mode);
    int ports[$];
    int pause_time = rng.range(100, 400);
    int half = pause_time / 2;
    real rate;
    longint mark;

    case (mode)
      MODE_16X50G: rate = real'(32'h0341556) / 16777216.0;
      MODE_8X100G: rate = real'(32'h0682AAB) / 16777216.0;
      default: rate = real'(32'h1A0AAAB) / 16777216.0;
    endcase
    ports.push_back(0);
    if (num_ports > 8) ports.push_back(8);

    set_port_mode(mode);
    reg_write(REG_PAUSE_TIME, 32'(pause_time));
    mark = now();
    foreach (ports[j]) begin
      slb_pfc_frame frame;
      slb_pfc_frame frames[$];
      int prio = rng.range(0, num_prios - 1);
      headroom_pg(ports[j], prio);
      commit_port(ports[j]);
      admit_cells(ports[j], prio, 30);
      wait_frame(ports[j], prio, 1, mark, 100, frame);
      if (frame == null) return;

      // the first interval after the writes is skipped, the next three are measured
      for (int n = 0; n < 4; n++) begin
        mark = frame.clock + 1;
        wait_frame(ports[j], prio, 1, mark, int'(real'(half + 2) / rate) + 20, frame);
        if (frame == null) break;
        frames.push_back(frame);
      end
      for (int n = 1; n < frames.size(); n++) begin
        int counted = int'(frames[n].clock - frames[n-1].clock) - 1;
        check(frames[n].times[prio] == 16'(pause_time),
              $sformatf("refresh %s does not carry PauseTime %0d", frames[n].sprint(), pause_time));
        check(real'(counted) > real'(half - 1) / rate &&
              real'(counted) < real'(half + 1) / rate + 1.0,
              $sformatf("mode %0d: refresh after %0d counted clocks, %0d quanta at %f a clock",
                        mode,
                        counted, half, rate));
        refresh_intervals[mode]++;
        $display("%s: mode %0d port %0d refresh %0d clocks apart, PauseTime %0d, %0d quanta at %f",
                 name, mode, ports[j], counted + 1, pause_time, half, rate);
      end
      release_pg(ports[j], prio);
      wait_quiet(ports[j]);
      lossy_pg(ports[j], prio);
      commit_port(ports[j]);
      mark = now();
    end
  endtask

  virtual task body();
    set_pool_size(1, 0);
    reg_write(REG_MIN_GAP, 32'd0);
    repeat (2) merge(rng.range(0, num_ports - 1));
    gap(rng.range(0, num_ports - 1));
    reg_write(REG_MIN_GAP, 32'd0);
    for (int mode = MODE_16X50G; mode <= MODE_2X400G; mode++) refresh(mode);
    set_port_mode(MODE_16X50G);
  endtask

  virtual task end_checks();
    super.end_checks();
    check(merges_checked == 2, "merged frames not checked");
    check(gap_pairs_checked > 0, "no frame spacing checked");
    for (int mode = 0; mode < 3; mode++)
      check(refresh_intervals[mode] >= 3,
            $sformatf("only %0d refresh intervals measured in mode %0d",
                                                    refresh_intervals[mode], mode));
  endtask
endclass
