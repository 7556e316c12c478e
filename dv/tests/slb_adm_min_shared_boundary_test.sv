class slb_adm_min_shared_boundary_test extends slb_base_test;
  // boundary clocks, whose responses must mix minimum and shared charges
  longint boundary_clocks[$];

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 20000;
  endfunction

  // prefill cells (minimum first), then three lanes on the pg in one clock with a release of the pg
  // at rel_offset clocks from it (0 in the same clock, -1 one clock before, no release when 0 cells)
  task scenario(int port, int prio, int min_limit, int prefill, int cells0, int cells1, int cells2,
                int rel_cells, int rel_offset, bit expect_mix = 1);
    int eg_port = (port + 3) % num_ports;
    int first = (prefill > min_limit) ? min_limit : prefill;
    longint at;

    // the minimum first, whole packets only
    if (first > 0) adm_send(adm_item(port, prio, eg_port, prio, first));
    prefill -= first;
    while (prefill > 0) begin
      int cells = (prefill > 63) ? 63 : prefill;
      adm_send(adm_item(port, prio, eg_port, prio, cells));
      prefill -= cells;
    end

    // a spread of 0 to 3 clocks from the prefill, so the forwarding paths see the group
    at = later(1 + rng.range(0, 3) + ((rel_offset < 0) ? 1 : 0));
    adm_at(at, 0, adm_item(port, prio, eg_port, prio, cells0));
    adm_at(at, 1, adm_item(port, prio, eg_port, prio, cells1));
    adm_at(at, 2, adm_item(port, prio, eg_port, prio, cells2));
    if (rel_cells > 0) rel_at(at + longint'(rel_offset), rng.range(0, 2), rel_item(port, prio, eg_port, prio, rel_cells));
    if (expect_mix) boundary_clocks.push_back(at);

    // one more admission that sees all of it
    adm_at(at + 1, rng.range(0, 2), adm_item(port, prio, eg_port, prio, 1));
    wait_until(at + 2);
  endtask

  virtual task body();
    // defaults: minimum 32, shared pool 0 with alpha 1, lossy
    env.mac.set_backpressure_all(10);
    scenario(0, 0, 32, 30, 1, 1, 1, 0, 0);
    scenario(1, 1, 32, 31, 1, 1, 1, 0, 0);
    scenario(2, 2, 32, 32, 1, 1, 1, 0, 0, 0);
    scenario(3, 3, 32, 20, 12, 1, 5, 0, 0);
    scenario(4, 4, 32, 20, 13, 12, 1, 0, 0);
    scenario(5, 5, 32, 0, 32, 1, 63, 0, 0);
    scenario(6, 6, 32, 0, 63, 33, 32, 0, 0);

    // a release of the pg in the same clock is not seen
    scenario(7, 0, 32, 30, 3, 2, 1, 10, 0);
    scenario(8, 1, 32, 31, 1, 1, 1, 31, 0);
    scenario(9, 2, 32, 40, 1, 1, 1, 5, 0, 0);

    // a release one clock before is seen, shared first
    scenario(10, 3, 32, 30, 12, 1, 1, 10, -1);
    scenario(11, 4, 32, 40, 2, 1, 1, 10, -1);
    scenario(12, 5, 32, 35, 1, 2, 1, 4, -1);

    // lossless pgs whose pool has no room, so the boundary is minimum to headroom
    set_pool_size(1, 0);
    for (int port = 0; port < 4; port++) program_pg(port, 7, 10, 32, 512, 256, 7, 1, 1);
    commit_all();
    scenario(0, 7, 10, 9, 1, 1, 1, 0, 0, 0);
    scenario(1, 7, 10, 8, 1, 2, 1, 3, 0, 0);
    scenario(2, 7, 10, 9, 2, 1, 1, 5, -1, 0);
    scenario(3, 7, 10, 0, 10, 1, 31, 0, 0, 0);

    release_all();
  endtask

  virtual task end_checks();
    int mixed = 0;
    foreach (boundary_clocks[i]) begin
      bit saw_min = 0;
      bit saw_shared = 0;
      foreach (env.adm_mon.done[j]) begin
        slb_adm_item item = env.adm_mon.done[j];
        if (item.req_clock != boundary_clocks[i] || !item.admit) continue;
        if (item.bucket == BUCKET_MIN) saw_min = 1;
        if (item.bucket == BUCKET_SHARED) saw_shared = 1;
      end
      if (saw_min && saw_shared) mixed++;
      else fail($sformatf("boundary clock %0d did not charge both minimum and shared", boundary_clocks[i]));
    end
    check(mixed > 0, "no boundary clock");
    check(env.adm_mon.by_bucket[BUCKET_HDRM] > 0, "no headroom charge");
    for (int port = 0; port < 13; port++) read_pg_counters(port, port % 7);
    for (int port = 0; port < 4; port++) read_pg_counters(port, 7);
    read_pool_counters();
    check_empty();
  endtask
endclass
