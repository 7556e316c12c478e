class slb_pfc_xoff_latency_test extends slb_pfc_base_test;
  int trials = 16;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 60000;
    min_ports = 2;
    min_prios = 2;
  endfunction

  // admissions on the other ports in the clocks around the trigger, which are lossy
  task noise(int port, longint from, longint to, bit [2:0] busy_lanes[longint]);
    for (longint c = from; c <= to; c++) begin
      for (int k = 0; k < 3; k++) begin
        slb_adm_item item;
        if (busy_lanes.exists(c) && busy_lanes[c][k]) continue;
        if (!rng.chance(50)) continue;
        item = random_adm(40);
        if (item.in_port == port) item.in_port = (port + 1 + rng.range(0,
                                                                       num_ports - 2)) % num_ports;
        adm_at(c, k, item);
      end
    end
  endtask

  // one pg is set up for the trigger, filled to just short of it, and the trigger is measured
  task trial(string trigger);
    int port = rng.range(0, num_ports - 1);
    int prio = rng.range(0, num_prios - 1);
    int lane = rng.range(0, 2);
    int eg_port = rng.range(0, num_ports - 1);
    int prefill;
    int cells;
    int bucket;
    int chunks[$];
    longint start;
    bit [2:0] busy_lanes[longint];

    // pgs of earlier trials are lossy again, so a fresh pg can be drawn
    if (trigger == "shared threshold") begin
      int xoff_thr = rng.range(64, 600);
      shared_pg(port, prio, xoff_thr, xoff_thr / 2);
      cells = rng.range(1, 63);
      prefill = xoff_thr - cells + rng.range(0, (cells - 1 < 4) ? cells - 1 : 4);
      bucket = BUCKET_SHARED;
    end else begin
      int min_limit = rng.range(0, 40);
      bit to_global = trigger == "global headroom";
      headroom_pg(port, prio, min_limit, to_global ? 0 : 300);
      prefill = rng.range(0, min_limit);
      cells = rng.range(min_limit - prefill + 1, 63);
      bucket = to_global ? BUCKET_GHDRM : BUCKET_HDRM;
    end
    commit_port(port);
    env.mac.set_backpressure(port, rng.chance(50) ? rng.range(10, 90) : 0);

    // cells held before the trigger, the last part sometimes in an earlier lane of its clock
    for (int left = prefill; left > 0;) begin
      int part = rng.range(1, (left > 63) ? 63 : left);
      chunks.push_back(part);
      left -= part;
    end
    start = now() + 4 + longint'(chunks.size());
    for (int j = 0; j < chunks.size(); j++) begin
      longint at = start - longint'(chunks.size()) + longint'(j);
      int chunk_lane = rng.range(0, 2);
      if (j == chunks.size() - 1 && lane > 0 && rng.chance(50)) begin
        at = start;
        chunk_lane = rng.range(0, lane - 1);
      end
      adm_at(at, chunk_lane, adm_item(port, prio, eg_port, prio, chunks[j]));
      busy_lanes[at] = (busy_lanes.exists(at) ? busy_lanes[at] : 3'b0) | (3'b1 << chunk_lane);
    end
    adm_at(start, lane, adm_item(port, prio, eg_port, prio, cells));
    busy_lanes[start] = (busy_lanes.exists(start) ? busy_lanes[start] : 3'b0) | (3'b1 << lane);
    noise(port, now() + 1, start + 2, busy_lanes);

    fork
      check_xoff_latency(trigger, port, prio, start);
      expect_bucket(start, lane, bucket, trigger);
    join

    release_all();
    wait_xon(port, prio);
    lossy_pg(port, prio);
    commit_port(port);
    env.mac.set_backpressure(port, 0);
  endtask

  virtual task body();
    set_pool_size(1, 0);
    for (int i = 0; i < trials; i++) begin
      trial("headroom");
      trial("global headroom");
      trial("shared threshold");
    end
  endtask

  virtual task end_checks();
    super.end_checks();
    report_latency();
    check(samples.exists("headroom") && samples["headroom"] == trials,
          "headroom trigger not measured on every trial");
    check(samples.exists("global headroom") && samples["global headroom"] == trials,
          "global headroom trigger not measured on every trial");
    check(samples.exists("shared threshold") && samples["shared threshold"] == trials,
          "shared threshold trigger not measured on every trial");
  endtask
endclass
