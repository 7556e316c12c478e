class slb_pfc_xoff_after_xon_test extends slb_pfc_base_test;
  int min_gap = 200;
  int first = 4;
  int second = 3;
  int xon_only_frames;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 40000;
    min_ports = 2;
    min_prios = 2;
    first = prio_at(first);
    second = prio_at(second);
  endfunction

  // an xon of the first priority is taken at a chosen clock while the second goes xoff around it
  task trial(int offset);
    int port = rng.range(0, num_ports - 1);
    int eg_port = rng.range(0, num_ports - 1);
    longint taken_at;
    longint start;
    longint mark;
    slb_pfc_frame frame;

    headroom_pg(port, first);
    headroom_pg(port, second);
    commit_port(port);
    wait_quiet(port);

    mark = now();
    admit_cells(port, first, 30, eg_port);
    wait_frame(port, first, 1, mark, 100, frame);

    // the mac holds ready low, so the xon of the drained first priority stays pending
    env.mac.set_backpressure(port, 100);
    release_pg(port, first);
    wait_request(port, first, 0, min_gap + 200);

    taken_at = now() + 10;
    start = taken_at - 5 + longint'(offset);
    adm_at(start, rng.range(0, 2), adm_item(port, second, eg_port, second, 30));
    fork
      check_xoff_latency("after xon", port, second, start);
      begin
        wait_until(taken_at - 1);
        env.mac.set_backpressure(port, 0);
      end
    join
    wait_until(taken_at + 1);

    frame = frame_at(port, taken_at);
    if (frame == null || !frame.cev[first] || frame.times[first] != 0)
      fail($sformatf("offset %0d: no xon frame for priority %0d taken at clock %0d", offset, first,
                     taken_at));
    else if (!frame.cev[second]) xon_only_frames++;

    release_pg(port, second);
    wait_quiet(port);
    lossy_pg(port, first);
    lossy_pg(port, second);
    commit_port(port);
  endtask

  virtual task body();
    set_pool_size(1, 0);
    reg_write(REG_MIN_GAP, 32'(min_gap));
    for (int offset = -3; offset <= 4; offset++) trial(offset);
  endtask

  virtual task end_checks();
    super.end_checks();
    report_latency();
    check(samples.exists("after xon") && samples["after xon"] == 8,
          "xoff after xon not measured in every trial");
    check(xon_only_frames > 0, "no trial had its xoff after an xon-only frame");
    $display("%s: %0d of 8 trials took an xon-only frame before the xoff", name, xon_only_frames);
  endtask
endclass
