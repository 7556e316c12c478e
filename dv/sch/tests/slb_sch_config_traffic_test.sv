class slb_sch_config_traffic_test extends slb_sch_base_test;
  int traffic_clocks = 10000;
  slb_sch_traffic traffic;
  bit stop_writes;

  // bursts as last written, in bytes
  int q_burst[];
  int p_burst[];
  bit p_shaper[];

  int writes;
  int writes_busy;
  int view_reads;
  int rule_checks;

  function new(string name, slb_sch_env env, int unsigned seed);
    super.new(name, env, seed);
    watchdog_clocks = 60000;
    traffic = new(env, rng.fork_child());
    q_burst = new[num_queues];
    p_burst = new[num_ports];
    p_shaper = new[num_ports];
    foreach (q_burst[q]) q_burst[q] = 16384;
    foreach (p_burst[p]) p_burst[p] = 16384;
  endfunction

  // a queue that the model shows with packets or a candidate, if one is found quickly
  function int busy_queue();
    for (int tries = 0; tries < 16; tries++) begin
      int q = rng.range(0, num_queues - 1);
      if (sb.model.count[q] > 0 || sb.model.outstanding[q] > 0 || sb.model.packets_in_candidate(q) > 0) return q;
    end
    return rng.range(0, num_queues - 1);
  endfunction

  function bit busy(int q);
    return sb.model.count[q] > 0 || sb.model.outstanding[q] > 0 || sb.model.packets_in_candidate(q) > 0;
  endfunction

  // the read is set up in the clock after the write ends, so its first access is two clocks after it
  task read_signed(bit [15:0] addr, output int value);
    bit [31:0] data;
    reg_read(addr, data);
    value = int'(data);
    view_reads++;
  endtask

  task one_write();
    int q = busy_queue();
    int p = q / num_prios;
    int value;
    if (busy(q)) writes_busy++;
    writes++;
    case (rng.range(0, 9))
      0: set_quantum(q, rng.chance(30) ? rng.range(0, 300) : rng.range(256, 8000));
      1: set_estimate(q, rng.chance(20) ? 0 : rng.range(1, 16383));
      2: set_queue_rate(q, 24'(rng.range(24'h01_0000, 24'h90_0000)));
      3: begin
        // a burst below the bucket cuts it
        q_burst[q] = rng.range(0, 3000);
        set_queue_burst(q, q_burst[q]);
        read_signed(queue_reg(q, Q_BUCKET), value);
        rule_checks++;
        check(value <= q_burst[q], $sformatf("queue %0d bucket %0d above its new burst %0d", q, value, q_burst[q]));
      end
      4, 5: begin
        // to strict priority: the deficit is zero two clocks after the write
        set_queue_cfg(q, !q_dwrr[q], q_shaper[q]);
        if (!q_dwrr[q]) begin
          read_signed(queue_reg(q, Q_DEFICIT), value);
          rule_checks++;
          check(value == 0, $sformatf("queue %0d switched to strict priority with deficit %0d", q, value));
        end
      end
      6: begin
        // a disabled shaper is full two clocks after the write
        set_queue_cfg(q, q_dwrr[q], !q_shaper[q]);
        if (!q_shaper[q]) begin
          read_signed(queue_reg(q, Q_BUCKET), value);
          rule_checks++;
          check(value == q_burst[q], $sformatf("queue %0d shaper disabled with bucket %0d, burst %0d", q, value,
                                               q_burst[q]));
        end
      end
      7: begin
        p_shaper[p] = !p_shaper[p];
        reg_write(port_reg(p, PORT_SHAPER), {31'd0, p_shaper[p]});
        if (!p_shaper[p]) begin
          read_signed(port_reg(p, PORT_BUCKET), value);
          rule_checks++;
          check(value == p_burst[p], $sformatf("port %0d shaper disabled with bucket %0d, burst %0d", p, value,
                                               p_burst[p]));
        end
      end
      8: begin
        if (rng.chance(50)) reg_write(port_reg(p, PORT_RATE), 32'(rng.range(24'h02_0000, 24'hA0_0000)));
        else begin
          p_burst[p] = rng.range(0, 20000);
          reg_write(port_reg(p, PORT_BURST), 32'(p_burst[p]));
        end
      end
      default: set_overhead(rng.range(0, 255));
    endcase
    // views of the queue, compared with the model by the scoreboard
    if (rng.chance(50)) read_signed(queue_reg(q, rng.chance(50) ? Q_DEFICIT : Q_STATE), value);
    if (rng.chance(30)) read_signed(port_reg(p, PORT_BUCKET), value);
  endtask

  task writer();
    while (!stop_writes) begin
      one_write();
      clocks(rng.range(0, 30));
    end
  endtask

  task body();
    env.apb.max_idle = 0;
    traffic.lane_pct = 80;
    traffic.max_backlog = 40;
    traffic.len_min = 1;
    traffic.len_max = 9000;
    stop_writes = 0;
    fork
      traffic.run(traffic_clocks);
      env.elig.random_pauses(traffic_clocks, 10);
      writer();
      begin
        clocks(traffic_clocks);
        stop_writes = 1;
      end
    join
  endtask

  task end_checks();
    $display("%s: %0d writes under traffic (%0d on a busy queue), %0d view reads, %0d rule checks", name, writes,
             writes_busy, view_reads, rule_checks);
    check(writes_busy > 100, $sformatf("only %0d writes met a busy queue", writes_busy));
  endtask
endclass
