import slb_reg_pkg::*;

class slb_base_test;
  string name;
  int unsigned seed;
  slb_env env;
  slb_scoreboard sb;
  slb_vif vif;
  slb_rand rng;
  int num_ports;
  int num_prios;

  // cycle watchdog limit, checked by the testbench top
  longint max_clocks = 50000;

  // clocks held in reset at the start
  int reset_hold = 5;

  // the smallest size the test is written for
  int min_ports = 16;
  int min_prios = 8;

  bit failed;
  string fail_reason;
  bit finished;

  // the last commit write, by the clock in which it completed
  longint last_commit_clock = -1;

  // cells admitted less cells released, by pg and queue, from the monitors
  int ledger[int];
  int ledger_adm_seen;
  int ledger_rel_seen;
  longint ledger_from;
  longint ledger_first_ready;

  function new(string name, slb_env env, int unsigned seed);
    this.name = name;
    this.env = env;
    this.seed = seed;
    sb = env.sb;
    vif = env.vif;
    num_ports = env.num_ports;
    num_prios = env.num_prios;
    rng = env.rng.fork_child();
  endfunction

  // the test itself, started in the first clock with ready high
  virtual task body();
  endtask

  // extra checks after the drain, calling fail() on a miss
  virtual task end_checks();
  endtask

  task run();
    if (num_ports < min_ports || num_prios < min_prios) begin
      fail($sformatf("needs at least %0d ports and %0d priorities, built with %0d and %0d", min_ports, min_prios,
                     num_ports, num_prios));
      finish();
      return;
    end
    env.start();
    wait_ready(reset(reset_hold));
    body();
    drain();
    end_checks();
    drain();
    base_checks();
    finish();
  endtask

  // the k-th port or priority of a test, folded into the configured size
  function int port_at(int k);
    return k % num_ports;
  endfunction

  function int prio_at(int k);
    return k % num_prios;
  endfunction

  // a port mask with every configured port set
  function bit [31:0] all_ports();
    return (num_ports >= 32) ? '1 : ((32'd1 << num_ports) - 1);
  endfunction

  // clocks

  function longint now();
    return env.clock;
  endfunction

  // the clock that many clocks after the current one
  function longint later(int clocks);
    return env.clock + longint'(clocks);
  endfunction

  // returns right after the drivers have driven the start of a clock
  task wait_clocks(int count);
    repeat (count) @(env.clock_started);
  endtask

  task wait_until(longint clock);
    while (env.clock < clock) @(env.clock_started);
  endtask

  // returns after the negedge sample of the current clock
  task wait_sampled();
    @(env.clock_sampled);
  endtask

  // waits until every scheduled request and APB transfer has finished and its response is out
  task drain(int margin = 10);
    longint last = now();
    if (env.adm.last_clock() > last) last = env.adm.last_clock();
    if (env.rel.last_clock() > last) last = env.rel.last_clock();
    wait_until(last);
    while (!env.apb.idle()) @(env.clock_started);
    wait_clocks(margin);
  endtask

  // reset

  // asserts rst_n at the next clock for hold clocks and returns the first clock with ready high
  function longint reset(int hold = 4, longint at = -1);
    if (at < 0) at = now() + 1;
    if (at <= now()) fail($sformatf("reset scheduled at clock %0d, already past", at));
    env.rst.put(at, hold);
    return env.rst.ready_clock();
  endfunction

  task wait_ready(longint ready_clock);
    wait_until(ready_clock);
  endtask

  // admissions and releases

  function slb_adm_item adm_item(int in_port, int prio, int eg_port, int tc, int cells);
    slb_adm_item item = new(in_port, prio, eg_port, tc, cells);
    item.num_ports = num_ports;
    item.num_prios = num_prios;
    return item;
  endfunction

  function slb_rel_item rel_item(int in_port, int prio, int eg_port, int tc, int cells,
                                 bit ect = 0, bit discard = 0);
    slb_rel_item item = new(in_port, prio, eg_port, tc, cells, ect, discard);
    item.num_ports = num_ports;
    item.num_prios = num_prios;
    return item;
  endfunction

  function slb_adm_item random_adm(int max_cells = 63);
    slb_adm_item item = adm_item(0, 0, 0, 0, 1);
    item.fill(rng, max_cells);
    return item;
  endfunction

  // presents the item on the lane at the clock, which must be in the future
  function void adm_at(longint clock, int lane, slb_adm_item item);
    if (clock <= now()) fail($sformatf("admission at clock %0d, already past", clock));
    else env.adm.put(clock, lane, item);
  endfunction

  function void rel_at(longint clock, int lane, slb_rel_item item);
    if (clock <= now()) fail($sformatf("release at clock %0d, already past", clock));
    else env.rel.put(clock, lane, item);
  endfunction

  // presents up to three admissions in the next clock and returns at its start
  task adm_send(slb_adm_item lane0, slb_adm_item lane1 = null, slb_adm_item lane2 = null);
    longint at = now() + 1;
    if (lane0 != null) adm_at(at, 0, lane0);
    if (lane1 != null) adm_at(at, 1, lane1);
    if (lane2 != null) adm_at(at, 2, lane2);
    wait_until(at);
  endtask

  task rel_send(slb_rel_item lane0, slb_rel_item lane1 = null, slb_rel_item lane2 = null);
    longint at = now() + 1;
    if (lane0 != null) rel_at(at, 0, lane0);
    if (lane1 != null) rel_at(at, 1, lane1);
    if (lane2 != null) rel_at(at, 2, lane2);
    wait_until(at);
  endtask

  // ledger

  function int ledger_key(int in_port, int prio, int eg_port, int tc);
    return ((in_port * num_prios + prio) * num_ports + eg_port) * num_prios + tc;
  endfunction

  function void ledger_update();
    while (ledger_adm_seen < env.adm_mon.done.size()) begin
      slb_adm_item item = env.adm_mon.done[ledger_adm_seen];
      int key = ledger_key(item.in_port, item.prio, item.eg_port, item.tc);
      ledger_adm_seen++;
      if (!item.admit || item.req_clock < ledger_from) continue;
      if (ledger.exists(key)) ledger[key] += item.cells;
      else ledger[key] = item.cells;
    end
    while (ledger_rel_seen < env.rel_mon.done.size()) begin
      slb_rel_item item = env.rel_mon.done[ledger_rel_seen];
      int key = ledger_key(item.in_port, item.prio, item.eg_port, item.tc);
      ledger_rel_seen++;
      if (item.cells < 1 || item.cells > 63 || item.req_clock <= ledger_first_ready) continue;
      if (ledger.exists(key)) ledger[key] -= item.cells;
      else ledger[key] = -item.cells;
    end
  endfunction

  // a reset leaves nothing to release from before from_clock; the monitors record
  // no request while ready is low, so the clock after the release of rst_n serves
  // Releases in the first ready clock are left out too, because they find every
  // counter cleared and drain nothing, and a later admission to their key would
  // otherwise stay held.
  function void ledger_forget(longint from_clock);
    ledger.delete();
    ledger_from = from_clock;
    ledger_first_ready = env.rst.ready_clock();
    ledger_adm_seen = 0;
    ledger_rel_seen = 0;
  endfunction

  // releases every cell the ledger holds, three lanes a clock, and waits for the responses
  task release_all(bit ect = 0);
    drain();
    ledger_update();
    foreach (ledger[key]) begin
      int tc = key % num_prios;
      int eg_port = (key / num_prios) % num_ports;
      int prio = (key / (num_prios * num_ports)) % num_prios;
      int in_port = key / (num_prios * num_ports * num_prios);
      int left = ledger[key];
      while (left > 0) begin
        slb_rel_item lanes[3];
        foreach (lanes[k]) lanes[k] = null;
        for (int k = 0; k < 3 && left > 0; k++) begin
          int cells = (left > 63) ? 63 : left;
          lanes[k] = rel_item(in_port, prio, eg_port, tc, cells, ect);
          left -= cells;
        end
        rel_send(lanes[0], lanes[1], lanes[2]);
      end
    end
    drain();
    ledger_update();
  endtask

  // cells the model holds for a pg, over its four counters
  function int pg_held(int pg);
    int held = 0;
    for (int kind = 0; kind < 4; kind++) held += sb.pg_count(pg, kind);
    return held;
  endfunction

  // the model holds no cell after a drain
  function void check_empty();
    if (sb.total() == 0) return;
    for (int pg = 0; pg < num_ports * num_prios; pg++) begin
      int held = pg_held(pg);
      if (held > 0) $display("%s: pg %0d.%0d holds %0d cells after the drain", name, pg / num_prios,
                             pg % num_prios, held);
    end
    fail($sformatf("drain left %0d cells in the model", sb.total()));
  endfunction

  // apb

  function slb_apb_item apb_post(bit write, bit [15:0] addr, bit [31:0] wdata = 0,
                                 bit [3:0] strb = 4'hF);
    slb_apb_item item = new();
    item.write = write;
    item.addr = addr;
    item.wdata = wdata;
    item.strb = strb;
    env.apb.post(item);
    return item;
  endfunction

  task apb_wait(slb_apb_item item);
    while (!item.done) @(env.clock_sampled);
  endtask

  // one transfer, whatever its outcome
  task apb_access(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
                  output slb_apb_item item);
    item = apb_post(write, addr, wdata, strb);
    apb_wait(item);
  endtask

  task reg_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    slb_apb_item item;
    env.apb.write(addr, data, strb, item);
    if (!item.aborted && item.slverr) fail($sformatf("unexpected pslverr on %s", item.sprint()));
  endtask

  task reg_read(bit [15:0] addr, output bit [31:0] data);
    slb_apb_item item;
    env.apb.read(addr, item);
    data = item.rdata;
    if (!item.aborted && item.slverr) fail($sformatf("unexpected pslverr on %s", item.sprint()));
  endtask

  // firmware

  task program_pg(int port, int prio, int min_limit, int hdrm_limit, int xoff_thr, int xon_thr,
                  int alpha, int pool, bit lossless);
    int slverrs;
    env.apb.program_pg(port, prio, min_limit, hdrm_limit, xoff_thr, xon_thr, alpha, pool, lossless,
                       slverrs);
    if (slverrs > 0) fail($sformatf("pslverr while programming pg %0d.%0d", port, prio));
  endtask

  // the same set on every priority of a port
  task program_port(int port, int min_limit, int hdrm_limit, int xoff_thr, int xon_thr, int alpha,
                    int pool, bit lossless);
    for (int i = 0; i < num_prios; i++)
      program_pg(port, i, min_limit, hdrm_limit, xoff_thr, xon_thr, alpha, pool, lossless);
  endtask

  // one commit write of the port mask, returning the clock in which it completed
  task commit(bit [31:0] mask, output longint clock);
    slb_apb_item item;
    env.apb.commit(mask, item);
    if (item.slverr) fail($sformatf("commit 0x%0h ended with pslverr", mask));
    clock = item.end_clock;
    last_commit_clock = clock;
  endtask

  task commit_all();
    longint clock;
    commit((num_ports >= 32) ? 32'hFFFF_FFFF : (32'd1 << num_ports) - 1, clock);
  endtask

  task set_pool_size(int pool, int cells);
    reg_write(pool_size_addr(pool), 32'(cells));
  endtask

  task set_port_enable(bit [31:0] mask);
    reg_write(REG_PORT_ENABLE, mask);
  endtask

  task set_port_mode(int mode);
    reg_write(REG_PORT_MODE, 32'(mode));
  endtask

  task set_ghdrm_size(int cells);
    reg_write(REG_GHDRM_SIZE, 32'(cells));
  endtask

  // reads every counter and watermark so the scoreboard compares them
  task read_counters();
    bit [31:0] data;
    for (int pg = 0; pg < num_ports * num_prios; pg++) begin
      reg_read(pg_cnt_addr(pg, CNT_PG_MIN), data);
      reg_read(pg_cnt_addr(pg, CNT_PG_SHARED), data);
      reg_read(pg_cnt_addr(pg, CNT_PG_HDRM), data);
      reg_read(pg_cnt_addr(pg, CNT_PG_GHDRM), data);
      reg_read(pg_cnt_addr(pg, CNT_PG_POOL), data);
      reg_read(pg_cnt_addr(pg, CNT_PG_HDRM_WM), data);
    end
    for (int q = 0; q < num_ports * num_prios; q++) begin
      reg_read(queue_addr(q), data);
      reg_read(queue_addr(q, 1), data);
    end
    read_pool_counters();
  endtask

  task read_pool_counters();
    bit [31:0] data;
    for (int k = 0; k < 4; k++) begin
      reg_read(pool_addr(k), data);
      reg_read(pool_addr(k, 1), data);
    end
    reg_read(CNT_GHDRM_USED, data);
    reg_read(CNT_GHDRM_USED_WM, data);
    reg_read(CNT_TOTAL, data);
    reg_read(CNT_TOTAL_WM, data);
  endtask

  task read_pg_counters(int port, int prio);
    bit [31:0] data;
    int pg = port * num_prios + prio;
    reg_read(pg_cnt_addr(pg, CNT_PG_MIN), data);
    reg_read(pg_cnt_addr(pg, CNT_PG_SHARED), data);
    reg_read(pg_cnt_addr(pg, CNT_PG_HDRM), data);
    reg_read(pg_cnt_addr(pg, CNT_PG_GHDRM), data);
    reg_read(pg_cnt_addr(pg, CNT_PG_POOL), data);
  endtask

  // receive and watchdog statistics and the interrupt status, compared by the scoreboard
  task read_rx_stats();
    slb_apb_item item;
    for (int p = 0; p < num_ports; p++) begin
      apb_access(0, entry_addr(STAT_PFC_RX, p), 0, 4'h0, item);
      apb_access(0, entry_addr(STAT_PAUSE_RX, p), 0, 4'h0, item);
      apb_access(0, entry_addr(STAT_RX_REJECT, p), 0, 4'h0, item);
      apb_access(0, entry_addr(STAT_WD_STORM, p), 0, 4'h0, item);
    end
    for (int r = 1; r <= 6; r++) apb_access(0, entry_addr(STAT_REJECT_REASON, r), 0, 4'h0, item);
    apb_access(0, REG_INT_STATUS, 0, 4'h0, item);
  endtask

  // verdict

  function void fail(string reason);
    if (!failed) fail_reason = reason;
    failed = 1;
    $display("[%0d] %s: %s", now(), name, reason);
  endfunction

  function void check(bit condition, string what);
    if (!condition) fail(what);
  endfunction

  function void base_checks();
    check(sb.errors == 0, $sformatf("scoreboard counted %0d errors", sb.errors));
    check(sb.checks > 0, "scoreboard made no check");
    check(sb.model.internal_errors == 0,
          $sformatf("reference model reported %0d internal errors", sb.model.internal_errors));
    check(env.adm_mon.unmatched == 0 && env.rel_mon.unmatched == 0,
          $sformatf("%0d admission and %0d release responses without a request",
                    env.adm_mon.unmatched, env.rel_mon.unmatched));
    check(env.adm_mon.lost == 0 && env.rel_mon.lost == 0,
          $sformatf("%0d admissions and %0d releases not answered in their slot",
                    env.adm_mon.lost, env.rel_mon.lost));
  endfunction

  function void summary();
    $display("%s: buckets %0d %0d %0d %0d, drop reasons %0d %0d %0d %0d %0d, %0d underflows", name,
             env.adm_mon.by_bucket[0], env.adm_mon.by_bucket[1], env.adm_mon.by_bucket[2],
             env.adm_mon.by_bucket[3], env.adm_mon.by_reason[1], env.adm_mon.by_reason[2],
             env.adm_mon.by_reason[3], env.adm_mon.by_reason[4], env.adm_mon.by_reason[5],
             env.rel_mon.underflows);
    $display("%s: %0d clocks, %0d admissions (%0d admitted), %0d releases, %0d apb transfers, %0d pfc frames, scoreboard %0d checks %0d errors",
             name, now(), env.adm_mon.requests, env.adm_mon.admitted, env.rel_mon.requests,
             env.apb.transfers, env.mac.frame_count(), sb.checks, sb.errors);
  endfunction

  function void finish();
    if (finished) return;
    finished = 1;
    sb.report();
    summary();
    if (failed) begin
      $display("TEST FAILED %s seed=%0d %s", name, seed, fail_reason);
      $error("%s failed", name);
    end else $display("TEST PASSED %s seed=%0d", name, seed);
    $finish;
  endfunction

  // called by the testbench top when the cycle watchdog fires
  function void watchdog();
    fail($sformatf("watchdog fired at clock %0d", now()));
    finish();
  endfunction
endclass
