class slb_sch_strict_priority_test extends slb_sch_base_test;
  int phases = 3;
  int phase_clocks = 3000;
  slb_sch_traffic traffic;
  bit stop_watch;

  // per port, some strict-priority queue was ready in the state the model holds
  bit strict_ready[];
  longint strict_ready_clocks;
  longint dwrr_picks_checked;
  longint strict_picks_checked;
  longint normal_grants;
  int order_errors;

  function new(string name, slb_sch_env env, int unsigned seed);
    super.new(name, env, seed);
    watchdog_clocks = 40000;
    traffic = new(env, rng.fork_child());
    strict_ready = new[num_ports];
    formed = new[num_ports];
    formed_prev = new[num_ports];
    foreach (formed[p]) begin
      formed[p] = '{-1, -1, -1, 0};
      formed_prev[p] = '{-1, -1, -1, 0};
    end
  endfunction

  // ready by the rules of the specification, on the model's state
  function bit queue_ready(int q);
    slb_sch_model model = sb.model;
    int p = q / num_prios;
    return model.count[q] > 0 && model.outstanding[q] < 64 && model.elig_s1[q] && !model.flush_s1[q] &&
        model.conforms(q) && model.conforms(num_queues + p);
  endfunction

  function bit flushable(int q);
    slb_sch_model model = sb.model;
    return model.flush_s1[q] && model.count[q] > 0 && model.outstanding[q] < 64;
  endfunction

  // highest ready strict-priority class of a port, or -1
  function int top_strict(int p);
    for (int tc = num_prios - 1; tc >= 0; tc--) begin
      int q = p * num_prios + tc;
      if (!sb.model.q_dwrr[q] && queue_ready(q)) return tc;
    end
    return -1;
  endfunction

  // the last two candidates formed on each port, with their strict-priority state at forming
  typedef struct {
    longint clock;
    int kind;
    int tc;
    bit strict_ready;
  } formed_t;
  formed_t formed[];
  formed_t formed_prev[];
  longint dwrr_grants_checked;

  // Every normal grant on the lanes at g comes from the candidate of its port
  // formed last at g - 2 or before; a DWRR one must not have been formed while
  // a strict-priority queue of the port was ready.
  function void check_grants();
    foreach (env.qm.last_grants[i]) begin
      slb_sch_grant grant = env.qm.last_grants[i];
      int p = grant.queue / num_prios;
      formed_t source = (formed[p].clock <= grant.clock - 2) ? formed[p] : formed_prev[p];
      if (grant.discard || source.clock < 0) continue;
      if (source.tc != grant.queue % num_prios) begin
        fail($sformatf("grant at clock %0d of queue %0d matches no candidate formed on its port", grant.clock,
                       grant.queue));
        continue;
      end
      if (source.kind != 2 && source.kind != 3) continue;
      dwrr_grants_checked++;
      if (source.strict_ready) begin
        order_errors++;
        fail($sformatf("DWRR grant at clock %0d of queue %0d from a candidate formed at clock %0d beside a ready strict queue",
                       grant.clock, grant.queue, source.clock));
      end
    end
  endfunction

  // After every step of the model: the picks of the clock just stepped against
  // the strict-priority state taken before it, then that state for the next.
  task watch();
    int top[];
    longint picks[];
    top = new[num_ports];
    picks = new[num_ports * 4];
    foreach (top[p]) top[p] = -1;
    foreach (picks[i]) picks[i] = sb.model.picks_total[i];
    while (!stop_watch) begin
      @(sb.stepped);
      #1;
      check_grants();
      for (int p = 0; p < num_ports; p++) begin
        // the kind of this clock's pick from the model's totals, its class from the new candidate
        int kind = -1;
        int tc = sb.model.cand_tc[p];
        for (int k = 0; k < 4; k++) begin
          if (sb.model.picks_total[p*4+k] != picks[p*4+k]) kind = k;
          picks[p*4+k] = sb.model.picks_total[p*4+k];
        end
        if (kind >= 0) begin
          formed_prev[p] = formed[p];
          formed[p] = '{env.clock, kind, tc, (kind == 2 || kind == 3) && top[p] >= 0};
        end
        if (kind == 2 || kind == 3) begin
          dwrr_picks_checked++;
          if (top[p] >= 0) begin
            order_errors++;
            fail($sformatf("port %0d formed a DWRR candidate of class %0d at clock %0d while strict class %0d was ready",
                           p, tc, sb.model.now - 1, top[p]));
          end
        end else if (kind == 1) begin
          strict_picks_checked++;
          if (tc != top[p]) begin
            order_errors++;
            fail($sformatf("port %0d formed a strict candidate of class %0d at clock %0d, highest ready %0d", p, tc,
                           sb.model.now - 1, top[p]));
          end
        end
      end
      for (int p = 0; p < num_ports; p++) begin
        top[p] = top_strict(p);
        if (top[p] >= 0) strict_ready_clocks++;
      end
    end
  endtask

  task configure();
    for (int p = 0; p < num_ports; p++) begin
      // at least one strict and one DWRR class on every port
      int strict_tc = rng.range(0, num_prios - 1);
      int dwrr_tc = (strict_tc + rng.range(1, num_prios - 1)) % num_prios;
      for (int tc = 0; tc < num_prios; tc++) begin
        int q = p * num_prios + tc;
        bit dwrr = (tc == strict_tc) ? 0 : (tc == dwrr_tc) ? 1 : rng.chance(50);
        bit shaper = rng.chance(25);
        if (shaper) begin
          set_queue_rate(q, 24'(rng.range(24'h02_0000, 24'h40_0000)));
          set_queue_burst(q, rng.range(0, 8000));
        end
        if (dwrr) set_quantum(q, rng.range(256, 4096));
        set_estimate(q, rng.range(64, 1518));
        set_queue_cfg(q, dwrr, shaper);
      end
      if (rng.chance(25)) set_port_shaper(p, 1, 24'(rng.range(24'h08_0000, 24'h80_0000)), rng.range(0, 16000));
    end
  endtask

  task body();
    configure();
    stop_watch = 0;
    fork
      watch();
    join_none
    for (int phase = 0; phase < phases; phase++) begin
      traffic.lane_pct = rng.range(40, 100);
      traffic.max_backlog = rng.range(4, 40);
      env.qm.lat_min = rng.range(1, 5);
      env.qm.lat_max = rng.range(env.qm.lat_min, 29);
      fork
        traffic.run(phase_clocks);
        env.elig.random_pauses(phase_clocks, rng.range(0, 30));
      join
      // strict queues switched to DWRR and back under traffic
      for (int k = 0; k < num_ports; k++) begin
        int q = rng.range(0, num_queues - 1);
        set_queue_cfg(q, !q_dwrr[q], q_shaper[q]);
      end
    end
    wait_idle(20000);
    stop_watch = 1;
  endtask

  task end_checks();
    for (int q = 0; q < num_queues; q++) begin
      for (int i = 0; i < env.qm.granted_discard[q].size(); i++) if (!env.qm.granted_discard[q][i]) normal_grants++;
    end
    $display("%s: %0d DWRR and %0d strict picks checked against the strict state, %0d port clocks with a strict queue ready, %0d normal grants",
             name, dwrr_picks_checked, strict_picks_checked, strict_ready_clocks, normal_grants);
    $display("%s: %0d DWRR grants traced to the candidate they came from", name, dwrr_grants_checked);
    check(dwrr_grants_checked >= 10 * num_ports, $sformatf("only %0d DWRR grants traced", dwrr_grants_checked));
    check(dwrr_picks_checked >= 10 * num_ports && strict_picks_checked >= 10 * num_ports,
          $sformatf("too few picks checked: %0d DWRR, %0d strict", dwrr_picks_checked, strict_picks_checked));
    check(order_errors == 0, $sformatf("%0d picks out of strict-priority order", order_errors));
  endtask
endclass
