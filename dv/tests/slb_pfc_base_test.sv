class slb_pfc_base_test extends slb_base_test;
  // the specification's budget from admission to the XOFF request at the port
  localparam int XOFF_BUDGET = 6;

  // worst and count of measured latencies, by trigger
  int worst[string];
  int samples[string];

  // first clock in which the watched pg was requested as xoff, -1 before
  longint watch_seen;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
  endfunction

  function int pg_of(int port, int prio);
    return port * num_prios + prio;
  endfunction

  function bit [31:0] all_ports();
    return (num_ports >= 32) ? 32'hFFFF_FFFF : (32'd1 << num_ports) - 1;
  endfunction

  // pg settings

  // the first cells go to minimum, the rest to headroom, because pool 1 is left empty
  task headroom_pg(int port, int prio, int min_limit = 8, int hdrm_limit = 300);
    program_pg(port, prio, min_limit, hdrm_limit, 4000, 0, 7, 1, 1);
  endtask

  // everything goes to shared at alpha 8 until the level reaches xoff_thr
  task shared_pg(int port, int prio, int xoff_thr, int xon_thr, int hdrm_limit = 100);
    program_pg(port, prio, 0, hdrm_limit, xoff_thr, xon_thr, 10, 0, 1);
  endtask

  task lossy_pg(int port, int prio);
    program_pg(port, prio, RST_MIN_LIMIT, RST_HDRM_LIMIT, RST_XOFF_THR, RST_XON_THR, RST_ALPHA, 0,
               0);
  endtask

  // a pg follows the pool of its new set only in a clock without its admissions in flight,
  // so the next admission waits two clocks
  task commit_port(int port);
    longint clock;
    commit(32'd1 << port, clock);
    wait_clocks(2);
  endtask

  // outputs sampled in the current clock

  function bit requests_xoff(int port, int prio);
    int pg = pg_of(port, prio);
    logic [15:0] pause = vif.pfc_req_time[pg*16+:16];
    return vif.pfc_req_valid[port] === 1'b1 && vif.pfc_req_cev[pg] === 1'b1 && !$isunknown(pause) &&
           pause != 0;
  endfunction

  function bit requests_xon(int port, int prio);
    int pg = pg_of(port, prio);
    return vif.pfc_req_valid[port] === 1'b1 && vif.pfc_req_cev[pg] === 1'b1 &&
           vif.pfc_req_time[pg*16+:16] === 16'd0;
  endfunction

  function bit [7:0] request_vector(int port);
    bit [7:0] vector = '0;
    for (int i = 0; i < num_prios && i < 8; i++)
      vector[i] = vif.pfc_req_cev[port*num_prios+i] === 1'b1;
    return vector;
  endfunction

  // model state, for choosing stimulus

  function bit port_quiet(int port);
    for (int i = 0; i < num_prios; i++) begin
      int pg = pg_of(port, i);
      if (sb.model.pg_xoff[pg] || sb.model.xon_owed[pg]) return 0;
    end
    return sb.model.req_valid[port] == 0;
  endfunction

  // frames taken by the mac model

  function slb_pfc_frame frame_at(int port, longint clock);
    for (int i = env.mac.frames.size() - 1; i >= 0; i--) begin
      if (env.mac.frames[i].clock < clock) break;
      if (env.mac.frames[i].clock == clock &&
          env.mac.frames[i].port == port) return env.mac.frames[i];
    end
    return null;
  endfunction

  function slb_pfc_frame last_frame(int port);
    for (int i = env.mac.frames.size() - 1; i >= 0; i--)
      if (env.mac.frames[i].port == port) return env.mac.frames[i];
    return null;
  endfunction

  // waits for a frame on the port taken at or after the clock that carries the priority as xoff
  // (xoff = 1) or xon (xoff = 0)
  task wait_frame(int port, int prio, bit xoff, longint from, int limit,
                  output slb_pfc_frame frame);
    frame = null;
    for (int i = 0; i < limit; i++) begin
      for (int k = env.mac.frames.size() - 1; k >= 0; k--) begin
        slb_pfc_frame f = env.mac.frames[k];
        if (f.clock < from) break;
        if (f.port == port && f.cev[prio] && ((f.times[prio] != 0) == xoff)) frame = f;
      end
      if (frame != null) return;
      wait_clocks(1);
    end
    fail($sformatf("no %s frame for priority %0d on port %0d within %0d clocks",
                   xoff ? "xoff" : "xon",
                   prio, port, limit));
  endtask

  task wait_xon(int port, int prio, int limit = 2000);
    for (int i = 0; i < limit; i++) begin
      if (!sb.pg_xoff(pg_of(port, prio))) return;
      wait_clocks(1);
    end
    fail($sformatf("pg %0d.%0d still in xoff after %0d clocks", port, prio, limit));
  endtask

  // waits until no pg of the port is in xoff or owes an xon and nothing is pending
  task wait_quiet(int port, int limit = 4000);
    for (int i = 0; i < limit; i++) begin
      if (port_quiet(port)) return;
      wait_clocks(1);
    end
    fail($sformatf("port %0d still has pfc state to send after %0d clocks", port, limit));
  endtask

  // waits until the port requests the priority as xoff (xoff = 1) or xon, sampled
  task wait_request(int port, int prio, bit xoff, int limit);
    for (int i = 0; i < limit; i++) begin
      wait_sampled();
      if (xoff ? requests_xoff(port, prio) : requests_xon(port, prio)) return;
      wait_clocks(1);
    end
    fail($sformatf("port %0d did not request priority %0d as %s within %0d clocks", port, prio,
                   xoff ? "xoff" : "xon", limit));
  endtask

  // latency

  // samples from clock start on, returns the clocks to the first xoff request of the pg, or -1
  task measure_xoff(int port, int prio, longint start, int limit, output int latency);
    latency = -1;
    if (start <= now()) begin
      fail($sformatf("latency measure from clock %0d started late, at %0d", start, now()));
      return;
    end
    wait_until(start);
    for (int i = 0; i <= limit; i++) begin
      wait_sampled();
      if (requests_xoff(port, prio)) begin
        latency = int'(now() - start);
        return;
      end
      wait_clocks(1);
    end
  endtask

  function int logged_latency(int pg, longint start);
    for (int i = sb.xoff_latency.size() - 1; i >= 0; i--)
      if (sb.xoff_latency_pg[i] == pg &&
          sb.xoff_latency_start[i] == start) return sb.xoff_latency[i];
    return -1;
  endfunction

  function void record(string trigger, int latency);
    if (!worst.exists(trigger)) begin
      worst[trigger] = latency;
      samples[trigger] = 1;
    end else begin
      if (latency > worst[trigger]) worst[trigger] = latency;
      samples[trigger] = samples[trigger] + 1;
    end
  endfunction

  // measures the xoff of an admission presented at start, against the budget and the scoreboard log
  task check_xoff_latency(string trigger, int port, int prio, longint start);
    int latency;
    int logged;
    measure_xoff(port, prio, start, 60, latency);
    wait_clocks(2);
    if (latency < 0) begin
      fail($sformatf("%s: pg %0d.%0d admitted at clock %0d never requested as xoff", trigger, port,
                     prio, start));
      return;
    end
    logged = logged_latency(pg_of(port, prio), start);
    check(logged == latency, $sformatf("%s: pg %0d.%0d latency %0d clocks, scoreboard log has %0d",
                                       trigger, port, prio, latency, logged));
    check(latency <= XOFF_BUDGET,
          $sformatf("%s: pg %0d.%0d xoff %0d clocks after its admission at %0d, budget %0d",
                                            trigger, port, prio, latency, start, XOFF_BUDGET));
    record(trigger, latency);
  endtask

  // samples every clock until watch_seen is set or the limit passes
  task watch_xoff(int port, int prio, int limit);
    watch_seen = -1;
    for (int i = 0; i < limit && watch_seen < 0; i++) begin
      wait_sampled();
      if (requests_xoff(port, prio)) watch_seen = now();
      else wait_clocks(1);
    end
  endtask

  // the response of an admission presented at the clock on the lane, null when none was seen
  function slb_adm_item adm_done(longint clock, int lane);
    for (int i = env.adm_mon.done.size() - 1; i >= 0; i--) begin
      if (env.adm_mon.done[i].req_clock < clock) break;
      if (env.adm_mon.done[i].req_clock == clock &&
          env.adm_mon.done[i].lane == lane) return env.adm_mon.done[i];
    end
    return null;
  endfunction

  // the stimulus must land in the bucket it was built for, or the test measures nothing
  task expect_bucket(longint clock, int lane, int bucket, string what);
    slb_adm_item item;
    wait_until(clock + 5);
    wait_sampled();
    item = adm_done(clock, lane);
    if (item == null) fail($sformatf("%s: no response for the admission at clock %0d lane %0d",
                                     what, clock, lane));
    else if (!item.admit || item.bucket != bucket)
      fail($sformatf("%s: admission at clock %0d lane %0d went to %s, built for bucket %0d", what,
                     clock,
                     lane, item.sprint(), bucket));
  endtask

  // releases the cells that the ledger holds for one pg
  task release_pg(int port, int prio);
    drain();
    ledger_update();
    foreach (ledger[key]) begin
      int tc = key % num_prios;
      int eg_port = (key / num_prios) % num_ports;
      int key_prio = (key / (num_prios * num_ports)) % num_prios;
      int in_port = key / (num_prios * num_ports * num_prios);
      int left = ledger[key];
      if (in_port != port || key_prio != prio) continue;
      while (left > 0) begin
        int cells = (left > 63) ? 63 : left;
        rel_send(rel_item(in_port, key_prio, eg_port, tc, cells));
        left -= cells;
      end
    end
    drain();
    ledger_update();
  endtask

  // releases exactly this many cells of the pg, taken from what the ledger holds
  task release_cells(int port, int prio, int cells);
    drain();
    ledger_update();
    foreach (ledger[key]) begin
      int tc = key % num_prios;
      int eg_port = (key / num_prios) % num_ports;
      int key_prio = (key / (num_prios * num_ports)) % num_prios;
      int in_port = key / (num_prios * num_ports * num_prios);
      int left = (ledger[key] < cells) ? ledger[key] : cells;
      if (in_port != port || key_prio != prio) continue;
      cells -= left;
      while (left > 0) begin
        int part = (left > 63) ? 63 : left;
        rel_send(rel_item(in_port, key_prio, eg_port, tc, part));
        left -= part;
      end
    end
    drain();
    ledger_update();
  endtask

  // admits cells to the pg in packets of up to 63, one a clock
  task admit_cells(int port, int prio, int cells, int eg_port = 0);
    while (cells > 0) begin
      int part = (cells > 63) ? 63 : cells;
      adm_send(adm_item(port, prio, eg_port, prio, part));
      cells -= part;
    end
    drain();
  endtask

  function void report_latency();
    foreach (worst[trigger])
      $display("%s: worst xoff latency %-16s %0d clocks over %0d admissions (budget %0d)", name,
               trigger,
               worst[trigger], samples[trigger], XOFF_BUDGET);
  endfunction

  virtual task end_checks();
    release_all();
    check_empty();
  endtask
endclass
