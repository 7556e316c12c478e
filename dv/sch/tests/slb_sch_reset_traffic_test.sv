class slb_sch_reset_traffic_test extends slb_sch_base_test;
  int resets = 12;
  slb_sch_traffic traffic;
  bit stop_writes;
  int iteration;
  int stale_injected;
  int first_clock_grants;
  int restarted_checked;
  longint outstanding_at_reset;
  int candidates_at_reset;

  function new(string name, slb_sch_env env, int unsigned seed);
    super.new(name, env, seed);
    watchdog_clocks = 60000;
    traffic = new(env, rng.fork_child());
  endfunction

  function int model_outstanding();
    int total = 0;
    for (int q = 0; q < num_queues; q++) total += sb.model.outstanding[q];
    return total;
  endfunction

  function int model_candidates();
    int total = 0;
    for (int p = 0; p < num_ports; p++) total += sb.model.cand_valid[p];
    return total;
  endfunction

  task writer();
    slb_sch_queue_cfg cfg = new();
    int mine = iteration;
    while (!stop_writes && mine == iteration) begin
      int q = rng.range(0, num_queues - 1);
      cfg.fill(rng, 70, 20);
      case (rng.range(0, 3))
        0: set_quantum(q, cfg.quantum);
        1: set_estimate(q, cfg.estimate);
        2: set_queue_cfg(q, cfg.dwrr, cfg.shaper);
        default: set_overhead(rng.range(0, 60));
      endcase
      clocks(rng.range(0, 20));
    end
  endtask

  // traffic until the model holds grants outstanding and a candidate pending,
  // then a reset of hold clocks asserted within a clock
  task traffic_then_reset(int hold, bit cut_apb);
    longint deadline;
    stop_writes = 0;
    traffic.lane_pct = rng.range(60, 100);
    traffic.max_backlog = rng.range(8, 40);
    env.qm.lat_min = rng.range(1, 10);
    env.qm.lat_max = 29;
    env.qm.stale_reports.delete();
    fork
      traffic.run(100000);
      env.elig.random_pauses(100000, 10);
      if (cut_apb) writer();
    join_none
    clocks(rng.range(200, 800));
    deadline = now() + 2000;
    while ((model_outstanding() == 0 || model_candidates() == 0) && now() < deadline) clocks(1);
    check(model_outstanding() > 0 && model_candidates() > 0, "no grant outstanding or no candidate before the reset");
    outstanding_at_reset += model_outstanding();
    candidates_at_reset += model_candidates();
    stop_writes = 1;
    while (!env.apb.idle()) clocks(1);
    // a write of OVERHEAD in its setup or access clocks when the reset comes
    if (cut_apb) begin
      fork
        set_overhead(rng.range(21, 255));
      join_none
      clocks(1 + rng.range(0, 2));
    end
    traffic.stop = 1;
    env.rst.apply(hold);
    env.elig.stop_random();
    env.elig.set_all_eligible(1);
    env.elig.set_all_flush(0);
    forget_settings();
    env.mon.overhead = 20;
  endtask

  // an enqueue, a stale report and an APB write in the first clock with
  // ready high; kind sets the write up 2, 1 or 0 clocks before that clock
  task first_clock(int kind);
    longint ready = env.rst.ready_clock();
    int q = rng.range(0, num_queues - 1);
    int stale_queue = (q + 1 + rng.range(0, num_queues - 2)) % num_queues;
    bit [31:0] data;
    longint write_end;
    longint irq_from;
    slb_sch_grant found[$];
    int lanes = 0;
    slb_sch_apb_item item = new();

    wait_until(ready - 3 + kind);
    item.write = 1;
    item.addr = ADDR_INT_ENABLE;
    item.wdata = {29'd0, 3'b010};
    env.apb.post(item);

    // the enqueue and the report are presented in the first ready clock
    wait_until(ready - 1);
    env.qm.enqueue(q, rng.packet_bytes());
    env.qm.inject_report(stale_queue, (env.qm.stale_reports.size() > 0) ? env.qm.stale_reports[0].bytes : 64, 0,
                         ready);
    stale_injected++;

    // an idle queue of an idle port is granted three clocks after its enqueue
    grants_at(ready + 3, found);
    foreach (found[i]) if (found[i].queue == q && !found[i].discard) lanes++;
    check(lanes == 1, $sformatf("enqueue to queue %0d in the first ready clock %0d: %0d grants at clock %0d", q,
                                ready, lanes, ready + 3));
    if (lanes == 1) first_clock_grants++;

    // the write ends one clock after its first access clock, which is the
    // first ready clock at the earliest; the cause is set from ready + 2
    while (!item.done) @(env.clock_sampled);
    write_end = (kind == 2) ? ready + 2 : ready + 1;
    check(item.end_clock == write_end, $sformatf("write set up at clock %0d ended at %0d, not %0d", item.start_clock,
                                                 item.end_clock, write_end));
    irq_from = (write_end + 1 > ready + 2) ? write_end + 1 : ready + 2;
    check(env.irq_rise_clock(ready) == irq_from,
          $sformatf("irq rose at clock %0d after the reset, %0d expected", env.irq_rise_clock(ready), irq_from));

    // the stale report was unexpected, so it counted no bytes
    reg_read(ADDR_INT_STATUS, data);
    check(data[2:0] == 3'b010, $sformatf("INT_STATUS 0x%0h after a stale report", data));
    reg_read(stat_reg(2, stale_queue), data);
    check(data == 0, $sformatf("queue %0d counted %0d bytes of a stale report", stale_queue, data));
    reg_write(ADDR_INT_STATUS, 32'h7);
    reg_write(ADDR_INT_ENABLE, 32'h0);

    // the rest of the stale reports, each unexpected
    for (int i = 1; i < env.qm.stale_reports.size() && i < 40; i++) begin
      slb_sch_report report = env.qm.stale_reports[i];
      if (report.queue == q) continue;
      env.qm.inject_report(report.queue, report.bytes, report.discard);
      stale_injected++;
    end
    wait_idle();
    reg_read(ADDR_INT_STATUS, data);
    if (env.qm.stale_reports.size() > 1)
      check(data[1] == 1'b1, $sformatf("INT_STATUS 0x%0h after the stale reports", data));
    reg_write(ADDR_INT_STATUS, 32'h7);
  endtask

  // a transfer cut by the reset is set up again afterwards, and takes effect
  task restarted_write();
    bit [31:0] data;
    wait_until(env.rst.ready_clock());
    while (!env.apb.idle()) clocks(1);
    reg_read(ADDR_OVERHEAD, data);
    if (overhead != 20) restarted_checked++;
    check(data == overhead, $sformatf("OVERHEAD reads %0d after the reset, %0d written", data, overhead));
    reg_write(ADDR_INT_STATUS, 32'h7);
  endtask

  task body();
    env.qm.allow_bad_reports = 1;
    for (int i = 0; i < resets; i++) begin
      bit cut_apb = i % 4 == 3;
      int hold = rng.range(1, 8);
      iteration = i;
      traffic_then_reset(hold, cut_apb);
      $display("%s: reset %0d at clock %0d for %0d clocks, %0d reports of older grants dropped%s", name, i,
               env.rst.assert_clock, hold, env.qm.stale_reports.size(), cut_apb ? ", apb transfer cut" : "");
      if (cut_apb) restarted_write();
      else first_clock(i % 3);
    end
    env.qm.allow_bad_reports = 0;
  endtask

  task end_checks();
    $display("%s: %0d resets with %0d grants outstanding and %0d candidates pending in all, %0d stale reports injected",
             name, env.rst.resets, outstanding_at_reset, candidates_at_reset, stale_injected);
    $display("%s: %0d first-clock enqueues granted on time, %0d restarted writes seen in effect", name,
             first_clock_grants, restarted_checked);
  endtask
endclass
