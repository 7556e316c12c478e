class slb_pfc_xoff_after_refresh_test extends slb_pfc_base_test;
  int min_gap = 200;
  int pause_time = 200;
  int held = 4;
  int second = 3;
  int refresh_only_frames;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 40000;
    min_ports = 2;
    min_prios = 2;
    held = prio_at(held);
    second = prio_at(second);
  endfunction

  // a refresh of the held priority is taken at a chosen clock while the second goes xoff around it
  task trial(int port, int offset);
    int eg_port = rng.range(0, num_ports - 1);
    int second_pg = pg_of(port, second);
    longint taken_at;
    longint start;
    slb_pfc_frame frame;

    while (sb.model.pg_xoff[second_pg] || sb.model.xon_owed[second_pg]) wait_clocks(1);

    // with ready low the next refresh stays pending
    env.mac.set_backpressure(port, 100);
    wait_request(port, held, 1, 4000);
    check(request_vector(port) == 8'(1 << held),
          $sformatf("offset %0d: pending request 0x%0h is not a refresh of priority %0d alone",
                    offset,
                    request_vector(port), held));

    taken_at = now() + 10;
    start = taken_at - 5 + longint'(offset);
    adm_at(start, rng.range(0, 2), adm_item(port, second, eg_port, second, 30));
    fork
      check_xoff_latency("after refresh", port, second, start);
      begin
        wait_until(taken_at - 1);
        env.mac.set_backpressure(port, 0);
      end
    join
    wait_until(taken_at + 1);

    frame = frame_at(port, taken_at);
    if (frame == null || !frame.cev[held] || frame.times[held] != 16'(pause_time))
      fail($sformatf("offset %0d: no refresh of priority %0d taken at clock %0d", offset, held,
                     taken_at));
    else if (!frame.cev[second]) refresh_only_frames++;

    release_pg(port, second);
  endtask

  virtual task body();
    int port = rng.range(0, num_ports - 1);
    longint mark;
    slb_pfc_frame frame;

    set_pool_size(1, 0);
    reg_write(REG_MIN_GAP, 32'(min_gap));
    reg_write(REG_PAUSE_TIME, 32'(pause_time));
    headroom_pg(port, held);
    headroom_pg(port, second);
    commit_port(port);

    // the held priority stays in xoff for the whole test
    mark = now();
    admit_cells(port, held, 30, rng.range(0, num_ports - 1));
    wait_frame(port, held, 1, mark, 100, frame);
    for (int offset = -3; offset <= 4; offset++) trial(port, offset);
    release_pg(port, held);
    wait_quiet(port);
  endtask

  virtual task end_checks();
    super.end_checks();
    report_latency();
    check(samples.exists("after refresh") && samples["after refresh"] == 8,
          "xoff after refresh not measured in every trial");
    check(refresh_only_frames > 0, "no trial had its xoff after a refresh-only frame");
    $display("%s: %0d of 8 trials took a refresh-only frame before the xoff", name,
             refresh_only_frames);
  endtask
endclass
