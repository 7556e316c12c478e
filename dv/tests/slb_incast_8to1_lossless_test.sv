class slb_incast_8to1_lossless_test extends slb_pfc_base_test;
  // 50G in cells per 480 MHz clock, 50e9 / (8 x 256) / 480e6 = 625 / 12288
  localparam int RATE_NUM = 625;
  localparam int RATE_DEN = 12288;

  // one pause quantum at 50G (512 bit times, 10.24 ns) is 3072 / 625 clocks
  localparam int QUANTUM_NUM = 3072;
  localparam int QUANTUM_DEN = 625;

  localparam int SENDERS = 8;
  localparam int PRIO = 3;
  localparam int EG_PORT = 12;
  localparam int MIN_CELLS = 4;
  localparam int MAX_CELLS = 36;

  // The MAC finishes the data frame on the wire before it sends a PFC frame. The largest is
  // MAX_CELLS cells of 256 bytes (9216 bytes) with preamble and gap, 73,888 bits at 50G.
  localparam int CELL_BYTES = 256;
  localparam int WIRE_EXTRA_BYTES = 20;
  localparam int MAC_WAIT_CLOCKS = ((MAX_CELLS * CELL_BYTES + WIRE_EXTRA_BYTES) * 8 * 480 + 49999) / 50000;

  // The partner stops 480 clocks (1 us) after the MAC takes the frame: the frame on the wire,
  // the partner's decode and reaction, and its data already on the wire toward the block.
  localparam int RESPONSE_CLOCKS = 480;

  // the refresh at half this time reaches the partner long before its pause runs out
  localparam int PAUSE_QUANTA = 600;
  localparam int MIN_GAP = 64;

  localparam int MIN_LIMIT = 8;
  localparam int POOL_CELLS = 1024;

  // thresholds of the active set
  int xoff_thr = 48;
  int xon_thr = 32;
  int alpha_code = 4;
  int ghdrm_cells = 64;

  // xoff-to-xon cycles and refresh frames that every sender must see
  localparam int CYCLES = 3;
  localparam int REFRESHES = 3;
  localparam int TRAFFIC_LIMIT = 150000;

  // Headroom sizing. After the admission that raises XOFF the sender goes on for the XOFF
  // latency budget, the MAC's wait for the wire and the response time, and then finishes the
  // packet it has started. That packet can be the largest, and the packet that raised XOFF by
  // entering headroom can be too.
  int in_flight_cells;
  int hdrm_needed;
  int hdrm_limit;

  // senders, credit in 1 / RATE_DEN cells
  longint credit[SENDERS];
  int next_len[SENDERS];
  longint pause_end[SENDERS];
  longint partner_apply[$];
  int partner_port[$];
  int partner_time[$];
  slb_adm_item ready_packets[$];

  // egress queue, drained in admission order
  slb_adm_item egress[$];
  longint egress_credit;
  int adm_seen;

  // frames of the senders' priority, per port
  int frames_seen;
  bit port_xoff[SENDERS];
  int xoff_frames[SENDERS];
  int xon_frames[SENDERS];
  int refresh_frames[SENDERS];

  // drops per pg and reason, and global headroom charges, from the responses
  int drops[SENDERS][8];
  int responses[SENDERS];
  int ghdrm_charges;
  int ghdrm_peak;

  slb_pfc_capture capture;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 250000;
    in_flight_cells = (RATE_NUM * (RESPONSE_CLOCKS + XOFF_BUDGET + MAC_WAIT_CLOCKS) + RATE_DEN - 1) /
                      RATE_DEN + MAX_CELLS;
    hdrm_needed = in_flight_cells + MAX_CELLS;
    hdrm_limit = hdrm_needed;
    capture = new(env);
  endfunction

  function int pause_clocks(int quanta);
    return (quanta * QUANTUM_NUM + QUANTUM_DEN - 1) / QUANTUM_DEN;
  endfunction

  // link partners

  function void take_frames();
    while (frames_seen < env.mac.frames.size()) begin
      slb_pfc_frame frame = env.mac.frames[frames_seen];
      int port = frame.port;
      frames_seen++;
      if (port >= SENDERS || !frame.cev[PRIO]) continue;
      partner_apply.push_back(frame.clock + RESPONSE_CLOCKS);
      partner_port.push_back(port);
      partner_time.push_back(int'(frame.times[PRIO]));
      if (frame.times[PRIO] == 0) xon_frames[port]++;
      else if (port_xoff[port]) refresh_frames[port]++;
      else xoff_frames[port]++;
      port_xoff[port] = frame.times[PRIO] != 0;
    end
  endfunction

  function void apply_partners(longint clock);
    while (partner_apply.size() > 0 && partner_apply[0] <= clock) begin
      longint at = partner_apply.pop_front();
      int port = partner_port.pop_front();
      int quanta = partner_time.pop_front();
      pause_end[port] = at + pause_clocks(quanta);
    end
  endfunction

  // a paused sender starts no packet, but finishes the one it has started
  function void senders_step(longint clock);
    int first = int'(clock % SENDERS);
    for (int i = 0; i < SENDERS; i++) begin
      int port = (first + i) % SENDERS;
      bit paused = clock < pause_end[port];
      if (paused && credit[port] == 0) continue;
      credit[port] += RATE_NUM;
      if (credit[port] >= longint'(next_len[port]) * RATE_DEN) begin
        ready_packets.push_back(adm_item(port, PRIO, EG_PORT, PRIO, next_len[port]));
        credit[port] -= longint'(next_len[port]) * RATE_DEN;
        if (paused) credit[port] = 0;
        next_len[port] = rng.range(MIN_CELLS, MAX_CELLS);
      end
    end
    for (int lane = 0; lane < 3 && ready_packets.size() > 0; lane++)
      adm_at(clock, lane, ready_packets.pop_front());
  endfunction

  // egress

  function void take_responses();
    while (adm_seen < env.adm_mon.done.size()) begin
      slb_adm_item item = env.adm_mon.done[adm_seen];
      adm_seen++;
      if (item.in_port >= SENDERS || item.prio != PRIO) continue;
      responses[item.in_port]++;
      if (item.admit && item.bucket == BUCKET_GHDRM) ghdrm_charges++;
      if (item.admit) egress.push_back(item);
      else drops[item.in_port][item.reason]++;
    end
  endfunction

  function void egress_step(longint clock);
    slb_adm_item head;
    if (egress.size() == 0) begin
      egress_credit = 0;
      return;
    end
    head = egress[0];
    egress_credit += RATE_NUM;
    if (egress_credit < longint'(head.cells) * RATE_DEN) return;
    egress_credit -= longint'(head.cells) * RATE_DEN;
    rel_at(clock, 0, rel_item(head.in_port, head.prio, head.eg_port, head.tc, head.cells));
    void'(egress.pop_front());
  endfunction

  function bit cycles_done();
    for (int port = 0; port < SENDERS; port++)
      if (xon_frames[port] < CYCLES || refresh_frames[port] < REFRESHES) return 0;
    return 1;
  endfunction

  // setup

  task configure();
    string path;
    set_port_mode(MODE_16X50G);
    set_port_enable(all_ports());
    set_pool_size(0, POOL_CELLS);
    set_ghdrm_size(ghdrm_cells);
    reg_write(REG_PAUSE_TIME, PAUSE_QUANTA);
    reg_write(REG_MIN_GAP, MIN_GAP);
    for (int port = 0; port < SENDERS; port++)
      program_pg(port, PRIO, MIN_LIMIT, hdrm_limit, xoff_thr, xon_thr, alpha_code, 0, 1);
    commit_all();
    wait_clocks(2);
    env.mac.set_backpressure_all(0);
    env.mac.set_frame_clocks_all(MAC_WAIT_CLOCKS);
    env.mac.keep_frames = 1;

    $display("%s: %0d senders at %0d/%0d cells a clock into port %0d tc %0d, response %0d clocks, pause %0d quanta (%0d clocks)",
             name, SENDERS, RATE_NUM, RATE_DEN, EG_PORT, PRIO, RESPONSE_CLOCKS, PAUSE_QUANTA,
             pause_clocks(PAUSE_QUANTA));
    $display("%s: mac waits up to %0d clocks for a %0d-byte frame on the wire", name,
             MAC_WAIT_CLOCKS, MAX_CELLS * CELL_BYTES);
    $display("%s: headroom per pg %0d cells (%0d in flight after the xoff, %0d of the packet that raised it), xoff %0d xon %0d, global headroom %0d",
             name, hdrm_limit, in_flight_cells, MAX_CELLS, xoff_thr, xon_thr, ghdrm_cells);

    if ($value$plusargs("PFC_CAPTURE=%s", path)) begin
      if (!capture.open(path)) fail($sformatf("cannot open the pfc capture %s", path));
      else begin
        fork
          capture.run();
        join_none
      end
    end
  endtask

  // traffic until every sender has seen its xoff/xon cycles and refreshes

  task traffic();
    longint limit = now() + TRAFFIC_LIMIT;
    for (int port = 0; port < SENDERS; port++) next_len[port] = rng.range(MIN_CELLS, MAX_CELLS);
    while (!cycles_done()) begin
      longint clock = now() + 1;
      if (now() >= limit) begin
        fail($sformatf("xoff/xon cycles not complete after %0d clocks", TRAFFIC_LIMIT));
        break;
      end
      take_frames();
      take_responses();
      apply_partners(clock);
      senders_step(clock);
      egress_step(clock);
      wait_clocks(1);
    end
  endtask

  // results

  task read_peaks();
    bit [31:0] data;
    $display("%s:   pg  peak headroom  limit  admitted  dropped  xoff  refresh  xon", name);
    for (int port = 0; port < SENDERS; port++) begin
      int pg = pg_of(port, PRIO);
      int dropped = 0;
      for (int reason = 0; reason < 8; reason++) dropped += drops[port][reason];
      reg_read(pg_cnt_addr(pg, CNT_PG_HDRM_WM), data);
      $display("%s:  %0d.%0d  %13d  %5d  %8d  %7d  %4d  %7d  %3d", name, port, PRIO, data[15:0],
               hdrm_limit, responses[port] - dropped, dropped, xoff_frames[port], refresh_frames[port],
               xon_frames[port]);
      for (int reason = 1; reason < 8; reason++) begin
        if (drops[port][reason] != 0) begin
          $display("%s: pg %0d.%0d dropped %0d packets with reason %0d", name, port, PRIO,
                   drops[port][reason], reason);
          fail($sformatf("lossless pg %0d.%0d dropped %0d packets", port, PRIO, dropped));
        end
      end
      check(sb.drops(pg) == dropped, $sformatf("pg %0d.%0d: %0d drops seen, %0d in the model", port,
                                               PRIO, dropped, sb.drops(pg)));
    end
    reg_read(CNT_GHDRM_USED_WM, data);
    ghdrm_peak = data[15:0];
    $display("%s: peak global headroom %0d of %0d cells", name, ghdrm_peak, ghdrm_cells);
    reg_read(queue_addr(pg_of(EG_PORT, PRIO), 1), data);
    $display("%s: peak depth of queue %0d.%0d %0d cells", name, EG_PORT, PRIO, data[15:0]);
  endtask

  function void report_mac_wait();
    $display("%s: %0d pfc frames waited for the wire, longest %0d clocks of %0d", name,
             env.mac.waits, env.mac.longest_wait, MAC_WAIT_CLOCKS);
    check(env.mac.waits > 0, "no pfc frame waited for the wire");
    check(env.mac.longest_wait <= MAC_WAIT_CLOCKS,
          $sformatf("a pfc frame waited %0d clocks", env.mac.longest_wait));
  endfunction

  function void report_latency_log();
    int worst = sb.xoff_latency_max();
    int events = sb.xoff_latency_count();
    $display("%s: worst xoff latency %0d clocks over %0d xoff events (%0d by admission, %0d by level), budget %0d",
             name, worst, events, sb.xoff_latency_count(slb_model::XOFF_BY_EVENT),
             sb.xoff_latency_count(slb_model::XOFF_BY_LEVEL), XOFF_BUDGET);
    check(events > 0, "no xoff latency was logged");
    check(worst <= XOFF_BUDGET, $sformatf("xoff latency %0d clocks, budget %0d", worst, XOFF_BUDGET));
  endfunction

  // every counter read back as zero after the drain
  task expect_zero(bit [15:0] addr, string what, inout int nonzero);
    bit [31:0] data;
    reg_read(addr, data);
    if (data[15:0] != 0) begin
      nonzero++;
      $display("%s: %s reads %0d after the drain", name, what, data[15:0]);
    end
  endtask

  task check_counters_zero();
    bit [15:0] fields[4] = '{CNT_PG_MIN, CNT_PG_SHARED, CNT_PG_HDRM, CNT_PG_GHDRM};
    int nonzero = 0;
    int reads = 0;
    for (int pg = 0; pg < num_ports * num_prios; pg++) begin
      foreach (fields[k]) begin
        expect_zero(pg_cnt_addr(pg, fields[k]), $sformatf("pg %0d.%0d counter %0d", pg / num_prios,
                                                            pg % num_prios, k), nonzero);
        reads++;
      end
    end
    for (int q = 0; q < num_ports * num_prios; q++) begin
      expect_zero(queue_addr(q), $sformatf("queue %0d.%0d depth", q / num_prios, q % num_prios), nonzero);
      reads++;
    end
    for (int k = 0; k < 4; k++) begin
      expect_zero(pool_addr(k), $sformatf("pool %0d use", k), nonzero);
      reads++;
    end
    expect_zero(CNT_GHDRM_USED, "global headroom use", nonzero);
    expect_zero(CNT_TOTAL, "buffer total", nonzero);
    reads += 2;
    $display("%s: %0d counters read after the drain, %0d not zero", name, reads, nonzero);
    check(nonzero == 0, $sformatf("%0d counters not zero after the drain", nonzero));
  endtask

  // what this configuration is built to show, beyond no lossless drop
  virtual function void check_claims();
  endfunction

  // runs beside the traffic
  virtual task steer();
  endtask

  virtual task body();
    configure();
    fork
      steer();
    join_none
    traffic();

    // senders stop, what is queued leaves at full release rate
    wait_clocks(8);
    drain();
    release_all();
    for (int port = 0; port < SENDERS; port++) wait_quiet(port, 4000);
    wait_clocks(4);
    capture.close();

    read_peaks();
    report_mac_wait();
    report_latency_log();
    check_claims();
    check_counters_zero();
    $display("%s: capture %0d frames, %0d expected", name, capture.frames_written,
             capture.expected_written);
  endtask
endclass
