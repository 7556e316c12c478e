// the three statistics of every queue, followed from the pins alone
class slb_sch_stat_tracker;
  slb_sch_env env;
  int num_queues;

  // value of each statistic (kind * num_queues + q) at the clock of the last read check
  bit [31:0] value[];

  // reports presented one and two samples ago, and the write that ended at the last sample
  slb_sch_report reports_last[$];
  slb_sch_report reports_before[$];
  bit write_last;
  bit [15:0] write_addr;
  bit [31:0] write_data;
  bit [3:0] write_strb;

  // whether the last write or STAT_CLEAR ended in a clock with an event on
  // what it writes, and the first access clock of the transfer on the pins
  bit last_write_met;
  longint access_start = -1;

  int reads;
  int read_errors;
  int writes;
  int writes_with_event;
  int clears;
  int clears_with_event;
  bit stop;

  function new(slb_sch_env env);
    this.env = env;
    num_queues = env.num_queues;
    value = new[3 * num_queues];
  endfunction

  // statistic index of an address, or -1
  function int index_of(bit [15:0] addr);
    for (int kind = 0; kind < 3; kind++) begin
      int base = stat_reg(kind, 0);
      if (addr >= base && addr < base + 4 * num_queues) return kind * num_queues + (addr - base) / 4;
    end
    return -1;
  endfunction

  task run();
    slb_sch_vif vif = env.vif;
    while (!stop) begin
      bit [31:0] events[int];
      bit write_now;
      bit [15:0] addr_now;
      bit [31:0] data_now;
      bit [3:0] strb_now;
      @(env.clock_sampled);

      // a read ending now returns the value of its first access clock, the clock before
      if (vif.psel === 1'b1 && vif.penable === 1'b1 && access_start < 0) access_start = env.clock;
      if (vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1) begin
        int index = index_of(vif.paddr);
        if (!vif.pwrite && !vif.pslverr && index >= 0) begin
          reads++;
          if (access_start != env.clock - 1) begin
            read_errors++;
            $display("[%0d] stats: read of 0x%04h ended %0d clocks after its first access", env.clock, vif.paddr,
                     env.clock - access_start);
          end else if (vif.prdata !== value[index]) begin
            read_errors++;
            $display("[%0d] stats: read of 0x%04h gave 0x%08h, 0x%08h expected", env.clock, vif.paddr, vif.prdata,
                     value[index]);
          end
        end
        access_start = -1;
      end
      write_now = vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1 && vif.pwrite === 1'b1 &&
          vif.pslverr !== 1'b1;
      addr_now = vif.paddr;
      data_now = vif.pwdata;
      strb_now = vif.pstrb;

      // events of the clock before: grants issued then are on the lanes now,
      // reports applied then were presented the clock before it
      foreach (env.qm.last_grants[i]) begin
        slb_sch_grant grant = env.qm.last_grants[i];
        int index = (grant.discard ? num_queues : 0) + grant.queue;
        events[index] = events.exists(index) ? events[index] + 1 : 1;
      end
      foreach (reports_before[i]) begin
        if (!reports_before[i].discard) begin
          int index = 2 * num_queues + reports_before[i].queue;
          events[index] = (events.exists(index) ? events[index] : 0) + 32'(reports_before[i].bytes);
        end
      end

      // a write or clear of the clock before, under its events
      if (write_last && index_of({write_addr[15:2], 2'b00}) >= 0) begin
        int index = index_of({write_addr[15:2], 2'b00});
        for (int b = 0; b < 4; b++) if (write_strb[b]) value[index][b*8+:8] = write_data[b*8+:8];
        writes++;
        last_write_met = events.exists(index);
        if (last_write_met) writes_with_event++;
      end
      if (write_last && {write_addr[15:2], 2'b00} == ADDR_STAT_CLEAR) begin
        last_write_met = events.size() > 0;
        if (write_strb[0] && write_data[0]) begin
          foreach (value[i]) value[i] = 0;
          clears++;
          if (last_write_met) clears_with_event++;
        end
      end
      foreach (events[index]) value[index] += events[index];

      reports_before = reports_last;
      reports_last = env.qm.last_reports;
      write_last = write_now;
      write_addr = addr_now;
      write_data = data_now;
      write_strb = strb_now;
    end
  endtask
endclass

class slb_sch_stats_test extends slb_sch_base_test;
  int traffic_clocks = 8000;
  slb_sch_traffic traffic;
  slb_sch_stat_tracker tracker;
  bit stop_apb;

  function new(string name, slb_sch_env env, int unsigned seed);
    super.new(name, env, seed);
    watchdog_clocks = 60000;
    traffic = new(env, rng.fork_child());
    tracker = new(env);
  endfunction

  function bit [15:0] random_stat();
    return stat_reg(rng.range(0, 2), rng.range(0, num_queues - 1));
  endfunction

  // reads and writes of statistics, a clear now and then, under traffic
  task apb_traffic();
    bit [31:0] data;
    bit err;
    while (!stop_apb) begin
      case (rng.range(0, 9))
        0, 1: begin
          bit [31:0] value = rng.chance(50) ? 32'hFFFF_FFFF - 32'(rng.range(0, 40)) : 32'(rng.next());
          env.apb.write(random_stat(), value, 4'(rng.range(1, 15)), err);
        end
        2: if (rng.chance(30)) env.apb.write(ADDR_STAT_CLEAR, 32'(rng.range(0, 3)), 4'(rng.range(0, 15)), err);
        default: env.apb.read(random_stat(), data, err);
      endcase
      if (err) fail("pslverr on a statistic");
    end
  endtask

  // writes on the statistics of a queue granted every clock
  task busy_queue_writes();
    int q = rng.range(0, num_queues - 1);
    bit err;
    traffic.only(q);
    traffic.lane_pct = 100;
    traffic.max_backlog = 60;
    fork
      traffic.run(1500);
      begin
        clocks(50);
        repeat (40) begin
          env.apb.write(stat_reg(rng.range(0, 2), q), 32'(rng.next()), 4'(rng.range(1, 15)), err);
          if (rng.chance(25)) env.apb.write(ADDR_STAT_CLEAR, 1, 4'h1, err);
        end
      end
    join
    foreach (traffic.active[i]) traffic.active[i] = 1;
  endtask

  task body();
    bit [31:0] data;
    set_overhead(rng.range(0, 40));
    fork
      tracker.run();
    join_none
    busy_queue_writes();
    stop_apb = 0;
    traffic.lane_pct = 70;
    traffic.max_backlog = 30;
    env.apb.max_idle = 3;
    fork
      traffic.run(traffic_clocks);
      env.elig.random_flushes(traffic_clocks, 5);
      env.elig.random_pauses(traffic_clocks, 10);
      apb_traffic();
      begin
        clocks(traffic_clocks);
        stop_apb = 1;
      end
    join
    wait_idle(20000);
    env.apb.max_idle = 0;
    for (int kind = 0; kind < 3; kind++)
      for (int q = 0; q < num_queues; q++) reg_read(stat_reg(kind, q), data);
    clocks(2);
    tracker.stop = 1;
  endtask

  task end_checks();
    $display("%s: %0d statistic reads compared, %0d writes (%0d with an event in their clock), %0d clears (%0d with an event)",
             name, tracker.reads, tracker.writes, tracker.writes_with_event, tracker.clears, tracker.clears_with_event);
    check(tracker.read_errors == 0, $sformatf("%0d statistic reads differ from the count of the pins",
                                              tracker.read_errors));
    check(tracker.reads > 3 * num_queues, "too few statistic reads");
    check(tracker.writes_with_event > 0 && tracker.clears_with_event > 0,
          "no statistic write or clear met an event in its clock");
  endtask
endclass
