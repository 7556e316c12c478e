class slb_ecn_ramp_test extends slb_base_test;
  // ramp of every measured queue
  int kmin = 300;
  int kmax = 1500;
  int pmax = 30000;
  int slope = 12000;

  // one depth below Kmin, three on the ramp (the last one capped by Pmax), one at Kmax
  int depths[5] = '{299, 500, 800, 1200, 1500};
  int dequeues = 20000;
  int tolerance_percent = 2;

  // lane k always releases queue tc_base + k of eg_port, charged to pg (in_port, tc_base + k)
  int in_port = 2;
  int eg_port = 5;
  int tc_base = 1;
  int min_limit = 4000;

  int held;
  int rel_seen;
  real measured[5];
  real programmed[5];
  longint counted[5];
  longint marked[5];
  longint lane_counted[5][3];
  longint lane_marked[5][3];
  longint gated;
  longint gated_marked;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 60000;
  endfunction

  function bit [15:0] ecn_addr(int port, int tc, int field, bit active = 0);
    bit [15:0] offset = 16'('h100 + tc * 'h10 + field * 4);
    return active ? active_addr(port, 0, offset) : shadow_addr(port, 0, offset);
  endfunction

  function int queue_of(int lane);
    return eg_port * num_prios + tc_base + lane;
  endfunction

  // marking probability by the rule of the specification, in units of 1
  function real ramp_probability(int depth);
    longint raw;
    if (depth >= kmax) return 1.0;
    if (depth < kmin) return 0.0;
    raw = (longint'(depth) - longint'(kmin)) * longint'(slope) >>> 8;
    if (raw > longint'(pmax)) raw = longint'(pmax);
    return real'(raw) / 65536.0;
  endfunction

  task program_ramp();
    bit [31:0] data;
    longint clock;
    for (int k = 0; k < 3; k++) begin
      program_pg(in_port, tc_base + k, min_limit, 0, 8000, 4000, 7, 0, 0);
      reg_write(ecn_addr(eg_port, tc_base + k, 0), 32'(kmin));
      reg_write(ecn_addr(eg_port, tc_base + k, 1), 32'(kmax));
      reg_write(ecn_addr(eg_port, tc_base + k, 2), 32'(pmax));
      reg_write(ecn_addr(eg_port, tc_base + k, 3), 32'(slope));
    end
    commit(32'd1 << in_port | 32'd1 << eg_port, clock);

    // the active bank now holds the ramp, compared by the scoreboard
    for (int k = 0; k < 3; k++)
      for (int field = 0; field < 4; field++)
        reg_read(ecn_addr(eg_port, tc_base + k, field, 1), data);
  endtask

  // admits whole packets until every measured queue holds the depth
  task fill_to(int depth);
    while (held < depth) begin
      int cells = (depth - held > 63) ? 63 : depth - held;
      adm_send(adm_item(in_port, tc_base, eg_port, tc_base, cells),
               adm_item(in_port, tc_base + 1, eg_port, tc_base + 1, cells),
               adm_item(in_port, tc_base + 2, eg_port, tc_base + 2, cells));
      held += cells;
    end
    wait_clocks(6);
    for (int k = 0; k < 3; k++) begin
      check(sb.q_index_depth(queue_of(k)) == depth,
            $sformatf("queue %0d holds %0d cells, not %0d", queue_of(k),
                      sb.q_index_depth(queue_of(k)), depth));
    end
  endtask

  // every clock each lane admits and releases the same length on its own queue, so every
  // release sees the depth of the point, its own cells included
  task hold(int point, int clocks, bit measure);
    longint first = now() + 2;
    for (int c = 0; c < clocks; c++) begin
      for (int k = 0; k < 3; k++) begin
        longint at = first + longint'(c);
        int cells = rng.range(1, 63);
        bit ect = 1;
        bit discard = 0;
        if (!measure) begin
          case (rng.range(0, 2))
            0: ect = 0;
            1: discard = 1;
            default: begin
              ect = 0;
              discard = 1;
            end
          endcase
        end
        adm_at(at, k, adm_item(in_port, tc_base + k, eg_port, tc_base + k, cells));
        rel_at(at, k, rel_item(in_port, tc_base + k, eg_port, tc_base + k, cells, ect, discard));
      end
    end

    // the committed depth stays at the point all along
    while (now() < first + longint'(clocks) + 4) begin
      wait_clocks(1);
      for (int k = 0; k < 3; k++) begin
        if (sb.q_index_depth(queue_of(k)) != depths[point]) begin
          fail($sformatf("queue %0d left depth %0d at clock %0d (%0d cells)", queue_of(k),
                         depths[point], now(), sb.q_index_depth(queue_of(k))));
          return;
        end
      end
    end
    wait_clocks(4);
    tally(point, first, first + longint'(clocks) - 1, measure);
  endtask

  // responses of the design, by point and lane
  function void tally(int point, longint first, longint last, bit measure);
    while (rel_seen < env.rel_mon.done.size()) begin
      slb_rel_item item = env.rel_mon.done[rel_seen];
      rel_seen++;
      if (item.req_clock < first || item.req_clock > last) continue;
      if (item.eg_port != eg_port || item.tc != tc_base + item.lane) continue;
      if (!measure) begin
        gated++;
        if (item.ce) gated_marked++;
        continue;
      end
      counted[point]++;
      lane_counted[point][item.lane]++;
      if (item.ce) begin
        marked[point]++;
        lane_marked[point][item.lane]++;
      end
    end
  endfunction

  virtual task body();
    int clocks = (dequeues + 2) / 3;

    program_ramp();
    wait_clocks(2);
    rel_seen = env.rel_mon.done.size();

    foreach (depths[i]) begin
      fill_to(depths[i]);
      hold(i, clocks, 1);
      programmed[i] = ramp_probability(depths[i]);
      measured[i] = (counted[i] > 0) ? real'(marked[i]) / real'(counted[i]) : -1.0;
    end

    // at Kmax every eligible release is marked, so non-ECT and discards show the gating
    hold($size(depths) - 1, 300, 0);

    release_all();
  endtask

  virtual task end_checks();
    $display("%s: Kmin %0d Kmax %0d Pmax %0d Slope %0d", name, kmin, kmax, pmax, slope);
    $display("%s: %6s %12s %12s %9s %8s %10s %10s %10s", name, "depth", "programmed", "measured",
             "dequeues", "marked", "lane 0", "lane 1", "lane 2");
    foreach (depths[i]) begin
      string lanes = "";
      for (int k = 0; k < 3; k++) begin
        real fraction = (lane_counted[i][k] > 0) ?
            real'(lane_marked[i][k]) / real'(lane_counted[i][k]) : 0.0;
        lanes = {lanes, $sformatf(" %9.3f%%", 100.0 * fraction)};
      end
      $display("%s: %6d %11.3f%% %11.3f%% %9d %8d%s", name, depths[i], 100.0 * programmed[i],
               100.0 * measured[i], counted[i], marked[i], lanes);
    end
    $display("%s: %0d non-ECT or discard releases at Kmax, %0d marked", name, gated, gated_marked);

    foreach (depths[i]) begin
      real error = 100.0 * (measured[i] - programmed[i]);
      check(counted[i] >= longint'(dequeues),
            $sformatf("depth %0d: %0d dequeues, %0d wanted", depths[i], counted[i], dequeues));
      check(error <= tolerance_percent && error >= -tolerance_percent,
            $sformatf("depth %0d: measured %.3f%% against %.3f%% programmed", depths[i],
                      100.0 * measured[i], 100.0 * programmed[i]));
    end
    check(gated >= 900 && gated_marked == 0,
          $sformatf("%0d of %0d non-ECT or discard releases marked", gated_marked, gated));
    check(sb.model.marks > 0, "the model predicted no mark");
    check(sb.checks_of("rel_rsp") > 0, "no release response checked");
    check(env.rel_mon.underflows == 0,
          $sformatf("%0d release underflows", env.rel_mon.underflows));
    check(env.adm_mon.admitted == env.adm_mon.requests,
          $sformatf("%0d of %0d admissions dropped", env.adm_mon.requests - env.adm_mon.admitted,
                    env.adm_mon.requests));
    check_empty();
  endtask
endclass
