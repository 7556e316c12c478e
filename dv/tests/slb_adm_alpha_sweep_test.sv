class slb_adm_alpha_sweep_test extends slb_base_test;
  typedef struct {
    longint clock;
    int lane_drop;
    int lane_admit;
    string what;
  } boundary_t;

  boundary_t boundaries[$];
  localparam int POOL = 1;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 30000;
  endfunction

  // a pg alone in pool 1, charged only to shared, holding prefill cells
  task setup_pg(int port, int prio, int alpha, int prefill, bit lossless = 0);
    int pg = port * num_prios + prio;
    set_pool_size(POOL, 20000);
    program_pg(port, prio, 0, lossless ? 63 : 0, 4000, 2000, alpha, POOL, lossless);
    commit_all();
    wait_clocks(2);
    while (prefill > 0) begin
      int cells = (prefill > 63) ? 63 : prefill;
      adm_send(adm_item(port, prio, port, prio, cells));
      prefill -= cells;
    end
    wait_clocks(8);
  endtask

  function void expect_boundary(longint clock, int lane_drop, int lane_admit, string what);
    boundary_t entry;
    entry.clock = clock;
    entry.lane_drop = lane_drop;
    entry.lane_admit = lane_admit;
    entry.what = what;
    boundaries.push_back(entry);
  endfunction

  // the largest n that passes is target; below alpha 1 the free cells either meet the
  // boundary exactly or leave the most slack that no rounding may turn into a pass
  task sweep_code(int alpha, int target, bit lossless = 0, bit slack = 0);
    int e = ((alpha > 10) ? 10 : alpha) - 7;
    int port = alpha % num_ports;
    int prio = lossless ? 2 : 1;
    int held;
    int free_cells;
    longint at;

    if (e >= 0) begin
      free_cells = 64;
      held = (free_cells << e) - target;
    end else begin
      held = 10;
      free_cells = ((held + target) << -e) + (slack ? (1 << -e) - 1 : 0);
    end
    setup_pg(port, prio, alpha, held, lossless);
    if (sb.pg_count(port * num_prios + prio, slb_model::CNT_SHARED) != held)
      fail($sformatf("alpha code %0d: setup holds %0d shared cells, not %0d", alpha,
                     sb.pg_count(port * num_prios + prio, slb_model::CNT_SHARED), held));
    set_pool_size(POOL, held + free_cells);

    // one cell over the boundary, then exactly at it, then one more cell
    at = later(1 + rng.range(0, 2));
    adm_at(at, 0, adm_item(port, prio, port, prio, target + 1));
    adm_at(at, 1, adm_item(port, prio, port, prio, target));
    adm_at(at, 2, adm_item(port, prio, port, prio, 1));
    expect_boundary(at, lossless ? -1 : 0, 1, $sformatf("alpha code %0d%s", alpha, slack ? " with slack" : ""));
    wait_until(at + 1);
    release_all();
  endtask

  // alpha 1/128, F 20,000, S 10, n 63 is admitted
  task low_alpha_room();
    int port = 11;
    int prio = 3;
    longint at;
    setup_pg(port, prio, 0, 10);
    set_pool_size(POOL, 20010);
    at = now() + 2;
    adm_at(at, 0, adm_item(port, prio, port, prio, 63));
    adm_at(at, 1, adm_item(port, prio, port, prio, 63));
    adm_at(at, 2, adm_item(port, prio, port, prio, 20));
    adm_at(at + 1, 0, adm_item(port, prio, port, prio, 19));
    expect_boundary(at, 2, 0, "alpha 1/128 with 20,000 free cells");
    wait_until(at + 1);
    release_all();
  endtask

  // a nearly full pool, a release of shared cells and the boundary admission a clock later
  task release_then_boundary(int pool_size, int release_cells, int target, string what);
    int port = 12;
    int prio = 4;
    longint at;
    setup_pg(port, prio, 7, 100);
    set_pool_size(POOL, pool_size);
    at = now() + 2;

    // the same clock does not see the release
    rel_at(at, 0, rel_item(port, prio, port, prio, release_cells));
    adm_at(at, 0, adm_item(port, prio, port, prio, 1));
    if (target > 0) begin
      adm_at(at + 1, 0, adm_item(port, prio, port, prio, target + 1));
      adm_at(at + 1, 1, adm_item(port, prio, port, prio, target));
      expect_boundary(at + 1, 0, 1, what);
    end else adm_at(at + 1, 0, adm_item(port, prio, port, prio, 1));
    wait_until(at + 2);
    release_all();
  endtask

  virtual task body();
    env.mac.set_backpressure_all(5);
    for (int alpha = 0; alpha <= 10; alpha++) sweep_code(alpha, 20 + alpha);
    for (int alpha = 0; alpha < 7; alpha++) sweep_code(alpha, 30 - alpha, 0, 1);
    sweep_code(11, 30);
    sweep_code(15, 30);
    sweep_code(3, 41, 1);
    sweep_code(9, 17, 1);

    low_alpha_room();

    // 100 shared cells, 5 free: a release of 60 allows 25 cells, one of 10 allows none
    release_then_boundary(105, 60, 25, "release of 60 shared cells a clock before");
    release_then_boundary(105, 10, 0, "release of 10 shared cells a clock before");
    // pool lowered to 90, below its use of 100: a release of 60 allows 10 cells
    release_then_boundary(90, 60, 10, "release after the pool was lowered below its use");
    set_pool_size(POOL, 0);
  endtask

  virtual task end_checks();
    foreach (boundaries[i]) begin
      bit dropped = boundaries[i].lane_drop < 0;
      bit admitted = 0;
      foreach (env.adm_mon.done[j]) begin
        slb_adm_item item = env.adm_mon.done[j];
        if (item.req_clock != boundaries[i].clock) continue;
        if (item.lane == boundaries[i].lane_drop && !item.admit) dropped = 1;
        if (item.lane == boundaries[i].lane_admit && item.admit && item.bucket == BUCKET_SHARED)
          admitted = 1;
      end
      check(dropped && admitted, $sformatf("%s: the boundary at clock %0d was not hit",
                                           boundaries[i].what, boundaries[i].clock));
    end
    read_pool_counters();
    check_empty();
  endtask
endclass
