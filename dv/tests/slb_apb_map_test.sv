class slb_apb_map_test extends slb_stat_base_test;
  slb_traffic traffic;
  int errors_wanted;
  int errors_seen;
  int read_only_writes;
  int holes;

  // ports whose banks are read back
  int bank_ports[$];

  // per-port statistics, 16 entries each
  bit [15:0] port_stats[] = '{STAT_PFC_TX, STAT_PFC_RX, STAT_PAUSE_RX, STAT_RX_REJECT, STAT_WD_STORM};

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 40000;
    min_ports = 2;
    min_prios = 2;
    traffic = new(env, rng.fork_child());
  endfunction

  task expect_error(bit write, bit [15:0] addr, bit [3:0] strb = 4'hF);
    slb_apb_item item;
    apb_access(write, addr, 32'(rng.next()), strb, item);
    errors_wanted++;
    if (item.slverr) errors_seen++;
    else fail($sformatf("no pslverr on %s", item.sprint()));
    if (!write && item.rdata != 0) fail($sformatf("read with pslverr returned data: %s",
                                                  item.sprint()));
  endtask

  task expect_ok(bit write, bit [15:0] addr, bit [31:0] data = 0, bit [3:0] strb = 4'hF);
    slb_apb_item item;
    apb_access(write, addr, data, strb, item);
    if (item.slverr) fail($sformatf("pslverr on %s", item.sprint()));
  endtask

  // a hole is written and read, and a few of its low address bits are set
  task hole(bit [15:0] addr);
    holes++;
    expect_error(1, addr, 4'(rng.range(0, 15)));
    expect_error(0, addr);
    expect_error(0, addr | 16'(rng.range(1, 3)));
  endtask

  // a byte address in [first, last], word aligned
  function bit [15:0] inside_range(int first, int last);
    return 16'(rng.range(first / 4, last / 4) * 4);
  endfunction

  task hole_range(int first, int last);
    hole(16'(first));
    hole(16'(last));
    hole(inside_range(first, last));
  endtask

  // every class of address outside the map
  task unmapped();
    int last_pg = num_ports * num_prios - 1;

    // global block
    hole('h0004);
    hole('h003C);
    hole_range('h0070, 'h007C);
    if (num_ports < 16) hole_range('h0080 + 4 * num_ports, 'h00BC);
    hole_range('h0180, 'h01FC);
    hole_range('h0400, 'h0FFC);

    // threshold banks: offsets past PG_CFG, past the ECN block, ports past the configured size
    for (int bank = 0; bank < 2; bank++) begin
      int base = bank ? 'h3000 : 'h1000;
      for (int offset = 'h14; offset <= 'h1C; offset += 4) begin
        hole(16'(base + offset));
        hole(16'(base + (num_ports - 1) * 'h200 + (num_prios - 1) * 'h20 + offset));
        hole(16'(base + rng.range(0, num_ports - 1) * 'h200 + rng.range(0, num_prios - 1) * 'h20 +
                 offset));
      end
      hole_range(base + 'h180, base + 'h1FC);
      hole_range(base + (num_ports - 1) * 'h200 + 'h180, base + (num_ports - 1) * 'h200 + 'h1FC);
      if (num_ports < 16) hole_range(base + num_ports * 'h200, base + 'h1FFC);
      if (num_prios < 8) begin
        int port = rng.range(0, num_ports - 1) * 'h200;
        hole_range(base + port + num_prios * 'h20, base + port + 'hFC);
        hole_range(base + port + 'h100 + num_prios * 'h10, base + port + 'h17C);
      end
    end
    hole_range('h5000, 'h7FFC);

    // counters and watermarks
    hole('h8018);
    hole('h801C);
    hole(16'('h8000 + last_pg * 'h20 + 'h18));
    hole(16'('h8000 + last_pg * 'h20 + 'h1C));
    hole_range('h9430, 'h9FFC);
    if (last_pg < 127) begin
      hole_range('h8000 + (last_pg + 1) * 'h20, 'h8FFC);
      hole_range('h9000 + (last_pg + 1) * 8, 'h93FC);
    end

    // egress registers of ports and queues past the configured size
    if (num_ports < 16) begin
      hole_range('h00C0 + 4 * num_ports, 'h00FC);
      hole_range('h0100 + 4 * num_ports, 'h013C);
      hole_range('h0140 + 4 * num_ports, 'h017C);
    end
    if (last_pg < 127) hole_range('h0200 + 4 * (last_pg + 1), 'h03FC);

    // statistics: reason 0, reasons past the last, and the space after the map
    hole(STAT_DROP_REASON);
    hole(entry_addr(STAT_DROP_REASON, 6));
    hole(entry_addr(STAT_DROP_REASON, 7));
    hole(STAT_REJECT_REASON);
    hole(entry_addr(STAT_REJECT_REASON, 7));
    hole_range('hA580, 'hFFFC);

    // statistics of pgs, queues and ports past the configured size
    if (last_pg < 127) begin
      hole_range(STAT_DROP_PG + 4 * (last_pg + 1), STAT_DROP_PG + 'h1FC);
      hole_range(STAT_ECN_MARK + 4 * (last_pg + 1), STAT_ECN_MARK + 'h1FC);
    end
    if (num_ports < 16)
      foreach (port_stats[i]) hole_range(port_stats[i] + 4 * num_ports, port_stats[i] + 'h3C);
  endtask

  // the per-port bits of ports past the configured size read zero and ignore writes
  task port_bits();
    bit [31:0] data;
    bit [31:0] modes = 0;
    for (int p = 0; p < num_ports && p < 16; p++) modes[2*p+:2] = 2'b11;
    reg_write(REG_PORT_ENABLE, 32'hFFFF_FFFF);
    reg_read(REG_PORT_ENABLE, data);
    check(data == all_ports(), $sformatf("PORT_ENABLE reads 0x%0h after a write of ones", data));
    reg_write(REG_RX_MODE, 32'hFFFF_FFFF);
    reg_read(REG_RX_MODE, data);
    check(data == modes, $sformatf("RX_MODE reads 0x%0h after a write of ones", data));
    reg_write(REG_RX_MODE, 32'hAAAA_AAAA);
    reg_read(REG_RX_MODE, data);
    check(data == (modes & 32'hAAAA_AAAA), $sformatf("RX_MODE reads 0x%0h after its reset value", data));
  endtask

  // a write of a read-only register ends with pslverr, and the read after it shows the old value
  task read_only(bit [15:0] addr, bit readable = 1);
    read_only_writes++;
    expect_error(1, addr, 4'(rng.range(0, 15)));
    if (readable) expect_ok(0, addr);
  endtask

  task read_only_registers();
    int pg = rng.range(0, num_ports * num_prios - 1);
    int port = rng.range(0, num_ports - 1);
    int prio = rng.range(0, num_prios - 1);

    read_only(REG_ID);
    for (int p = 0; p < num_ports; p++) read_only(pfc_state_addr(p));
    for (int offset = 0; offset <= 'h10; offset += 4)
      read_only(active_addr(port, prio, 16'(offset)));
    for (int offset = 0; offset < 'h10; offset += 4)
      read_only(active_addr(port, 0, 16'('h100 + prio * 'h10 + offset)));
    for (int offset = 0; offset <= 'h14; offset += 4) read_only(pg_cnt_addr(pg, 16'(offset)));
    read_only(queue_addr(pg));
    read_only(queue_addr(pg, 1));
    for (int k = 0; k < 4; k++) begin
      read_only(pool_addr(k));
      read_only(pool_addr(k, 1));
    end
    read_only(CNT_GHDRM_USED);
    read_only(CNT_GHDRM_USED_WM);
    read_only(CNT_TOTAL);
    read_only(CNT_TOTAL_WM);

    // egress status registers, written only
    read_only(16'('h0100 + 4 * port), 0);
    read_only(16'('h0140 + 4 * port), 0);
    read_only(16'('h0200 + 4 * pg), 0);
  endtask

  // write-only registers read as zero without an error
  task write_only_reads();
    expect_ok(0, REG_COMMIT);
    expect_ok(0, REG_WM_CLEAR);
    expect_ok(0, REG_STAT_CLEAR);
  endtask

  // state away from reset in registers, banks, counters and statistics
  task set_state();
    bit [31:0] data;
    program_pg(port_at(2), prio_at(3), 17, 33, 401, 123, 5, 1, 1);
    program_pg(num_ports - 1, num_prios - 1, 9, 11, 300, 200, 3, 0, 0);
    reg_write(shadow_addr(port_at(2), 0, 16'h100 + 16'(16 * prio_at(3))), 32'h0000_0BEE);
    commit_all();
    program_pg(port_at(2), prio_at(3), 18, 34, 402, 124, 6, 2, 0);
    set_pool_size(1, 777);
    reg_write(REG_PAUSE_TIME, 32'h0000_4321);
    reg_write(REG_MIN_GAP, 32'h0000_0021);
    reg_write(REG_INT_ENABLE, 32'h0000_0003);
    reg_write(REG_GHDRM_SIZE, 32'h0000_0555);
    for (int kind = 0; kind < stats_t::STAT_KINDS; kind++)
      stat_write(kind, rng.range(first_entry(kind), last_entry(kind)), 32'(rng.next()));

    traffic.hold_cells = 1500;
    traffic.bad_len_percent = 5;
    traffic.run(600);
    release_all();
  endtask

  // everything that a stray write could have reached
  task read_back();
    bit [31:0] data;
    bit [15:0] globals[] = '{REG_ID, REG_PORT_MODE, REG_PORT_ENABLE, REG_GHDRM_SIZE,
                             REG_PAUSE_TIME, REG_MIN_GAP, REG_QPC_50G, REG_QPC_100G, REG_QPC_400G,
                             REG_INT_STATUS, REG_INT_ENABLE};
    foreach (globals[i]) reg_read(globals[i], data);
    for (int k = 0; k < 4; k++) reg_read(pool_size_addr(k), data);
    for (int p = 0; p < num_ports; p++) reg_read(pfc_state_addr(p), data);
    foreach (bank_ports[i]) begin
      for (int prio = 0; prio < num_prios; prio++) begin
        for (int offset = 0; offset <= 'h10; offset += 4) begin
          reg_read(shadow_addr(bank_ports[i], prio, 16'(offset)), data);
          reg_read(active_addr(bank_ports[i], prio, 16'(offset)), data);
        end
        for (int offset = 0; offset < 'h10; offset += 4) begin
          reg_read(shadow_addr(bank_ports[i], 0, 16'('h100 + prio * 'h10 + offset)), data);
          reg_read(active_addr(bank_ports[i], 0, 16'('h100 + prio * 'h10 + offset)), data);
        end
      end
    end
    read_counters();
    read_all_stats();
  endtask

  virtual task body();
    bank_ports = '{0, port_at(2), num_ports - 1};
    set_state();
    read_back();

    // transfers back to back and with idle clocks between them
    env.apb.max_idle = 0;
    unmapped();
    env.apb.max_idle = 5;
    read_only_registers();
    write_only_reads();
    port_bits();
    env.apb.max_idle = 2;
    read_back();
  endtask

  virtual task end_checks();
    check(errors_wanted > 0 && errors_seen == errors_wanted,
          $sformatf("%0d of %0d bad accesses ended with pslverr", errors_seen, errors_wanted));
    check(holes >= 50 && read_only_writes >= 24 + num_ports,
          $sformatf("%0d holes and %0d read-only registers written", holes, read_only_writes));
    check(sb.checks_of("apb") > 2000, "too few register checks");
    check_empty();
  endtask
endclass
