class slb_apb_errors_test extends slb_base_test;
  int errors_seen;
  int errors_wanted;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 30000;
  endfunction

  // an access that must end with pslverr, followed by a read of the same address
  task bad_access(bit write, bit [15:0] addr);
    slb_apb_item item;
    apb_access(write, addr, 32'(rng.next()), 4'hF, item);
    errors_wanted++;
    if (item.slverr) errors_seen++;
    else fail($sformatf("no pslverr on %s", item.sprint()));
  endtask

  // an access that must end without pslverr
  task good_access(bit write, bit [15:0] addr, bit [31:0] data = 0, bit [3:0] strb = 4'hF);
    slb_apb_item item;
    apb_access(write, addr, data, strb, item);
    if (item.slverr) fail($sformatf("pslverr on %s", item.sprint()));
  endtask

  task read_globals();
    bit [15:0] regs[] = '{REG_ID, REG_PORT_MODE, REG_PORT_ENABLE, REG_COMMIT, REG_GHDRM_SIZE,
                          REG_PAUSE_TIME, REG_MIN_GAP, REG_QPC_50G, REG_QPC_100G, REG_QPC_400G,
                          REG_INT_STATUS, REG_INT_ENABLE, REG_WM_CLEAR};
    foreach (regs[i]) good_access(0, regs[i]);
    for (int k = 0; k < 4; k++) good_access(0, pool_size_addr(k));
    for (int port = 0; port < num_ports; port++) good_access(0, pfc_state_addr(port));
  endtask

  // the pg thresholds and the ecn parameters of the same class
  task read_bank(int port, int prio);
    for (int offset = 0; offset <= 'h10; offset += 4) begin
      good_access(0, shadow_addr(port, prio, 16'(offset)));
      good_access(0, active_addr(port, prio, 16'(offset)));
    end
    for (int offset = 0; offset < 'h10; offset += 4) begin
      good_access(0, shadow_addr(port, 0, 16'('h100 + prio * 'h10 + offset)));
      good_access(0, active_addr(port, 0, 16'('h100 + prio * 'h10 + offset)));
    end
  endtask

  task unmapped();
    bit [15:0] holes[] = '{16'h0004, 16'h003C, 16'h0070, 16'h007C, 16'h0180, 16'h01FC, 16'h0400,
                           16'h0FFC, 16'h1014, 16'h1018, 16'h101C, 16'h1180, 16'h11FC,
                           16'h1FF4, 16'h2014, 16'h2FFC, 16'h3014, 16'h3190, 16'h4E1C, 16'h5000,
                           16'h7FFC, 16'h8018, 16'h801C, 16'h8FF8, 16'h9430, 16'h94FC, 16'h9800,
                           16'hA580, 16'hFFFC};
    foreach (holes[i]) begin
      bad_access(0, holes[i]);
      bad_access(1, holes[i]);
    end
  endtask

  // writes to read-only registers change nothing
  task read_only_writes();
    bit [15:0] regs[] = '{REG_ID, 16'h0083, 16'h00BC, 16'h0100, 16'h017C, 16'h0200, 16'h03FC, 16'h3000, 16'h3010, 16'h30E8, 16'h3100, 16'h317C, 16'h8000,
                          16'h8004, 16'h8014, 16'h8FF0, 16'h9000, 16'h9004, 16'h9400, 16'h9424,
                          16'h9428, 16'h942C};
    foreach (regs[i]) begin
      bad_access(1, regs[i]);
      good_access(0, regs[i]);
    end
  endtask

  task strobes_and_widths();
    good_access(1, REG_PAUSE_TIME, 32'hFFFF_1234, 4'h1);
    good_access(0, REG_PAUSE_TIME);
    good_access(1, REG_PAUSE_TIME, 32'h5678_9ABC, 4'h2);
    good_access(0, REG_PAUSE_TIME);
    good_access(1, REG_PAUSE_TIME, 32'hFFFF_FFFF, 4'hC);
    good_access(0, REG_PAUSE_TIME);
    good_access(1, REG_QPC_100G, 32'hFFFF_FFFF, 4'h8);
    good_access(0, REG_QPC_100G);
    good_access(1, REG_QPC_100G, 32'hFFFF_FFFF, 4'hF);
    good_access(0, REG_QPC_100G);
    good_access(1, REG_QPC_100G, 32'h0068_2AAB, 4'hF);
    good_access(1, REG_GHDRM_SIZE, 32'hFFFF_FFFF, 4'hF);
    good_access(0, REG_GHDRM_SIZE);
    good_access(1, REG_GHDRM_SIZE, 32'h0000_1000, 4'h0);
    good_access(0, REG_GHDRM_SIZE);
    good_access(1, REG_GHDRM_SIZE, 32'h0000_1000, 4'h3);
    good_access(1, REG_PORT_MODE, 32'hFFFF_FFFF);
    good_access(0, REG_PORT_MODE);
    good_access(1, REG_PORT_MODE, 32'h0);
    good_access(1, REG_PORT_ENABLE, 32'h0001_0000, 4'h4);
    good_access(0, REG_PORT_ENABLE);
    good_access(1, REG_PORT_ENABLE, 32'hFFFF_FFFF);
    good_access(0, REG_PORT_ENABLE);
    good_access(1, REG_COMMIT, 32'hFFFF_0000);
    good_access(0, REG_COMMIT);
    good_access(1, REG_MIN_GAP, 32'hABCD_0040, 4'h3);
    good_access(0, REG_MIN_GAP);
    good_access(1, shadow_addr(4, 5, PG_CFG), 32'hFFFF_FFFF);
    good_access(0, shadow_addr(4, 5, PG_CFG));
    good_access(1, shadow_addr(4, 5, PG_CFG), 32'h0000_0000, 4'h2);
    good_access(0, shadow_addr(4, 5, PG_CFG));
    good_access(1, shadow_addr(4, 5, PG_XOFF_THR), 32'h1234_5678, 4'h2);
    good_access(0, shadow_addr(4, 5, PG_XOFF_THR));
    good_access(1, shadow_addr(4, 0, 16'h150), 32'hFFFF_1234, 4'h1);
    good_access(0, shadow_addr(4, 0, 16'h150));
    good_access(1, shadow_addr(4, 0, 16'h15C), 32'hFFFF_FFFF);
    good_access(0, shadow_addr(4, 0, 16'h15C));
    good_access(1, pool_size_addr(3), 32'hFFFF_FFFF, 4'h1);
    good_access(0, pool_size_addr(3));
    good_access(1, pool_size_addr(3), 32'h0);
    // the low address bits are ignored
    good_access(0, 16'h0001);
    good_access(0, 16'h0003);
    good_access(1, 16'h001A, 32'h0000_0100);
    good_access(0, REG_PAUSE_TIME);
  endtask

  task watermarks();
    int queue_index;
    for (int i = 0; i < 12; i++)
      adm_send(adm_item(i % 4, 2, (i + 5) % num_ports, 1, 20 + i), adm_item(i % 4, 3, 6, 6, 63),
               adm_item(7, i % 8, 6, 6, 9));
    release_all();
    for (int port = 0; port < 4; port++)
      good_access(0, pg_cnt_addr(port * num_prios + 2, CNT_PG_HDRM_WM));
    for (int q = 40; q < 56; q++) good_access(0, queue_addr(q, 1));
    read_pool_counters();

    // one kind and index at a time, then all
    good_access(1, REG_WM_CLEAR, {16'd0, 8'd6 * 8'(num_prios) + 8'd6, 5'd0, 3'(WM_QUEUE)});
    good_access(0, queue_addr(6 * num_prios + 6, 1));
    good_access(0, queue_addr(6 * num_prios + 1, 1));
    good_access(1, REG_WM_CLEAR, {16'd0, 8'd0, 5'd0, 3'(WM_POOL)});
    good_access(1, REG_WM_CLEAR, {16'd0, 8'd0, 5'd0, 3'(WM_TOTAL)});
    good_access(1, REG_WM_CLEAR, {16'd0, 8'd0, 5'd0, 3'(WM_GHDRM)});
    read_pool_counters();
    good_access(1, REG_WM_CLEAR, {16'd0, 8'd7 * 8'(num_prios) + 8'd2, 5'd0, 3'(WM_PG_HDRM)});
    good_access(1, REG_WM_CLEAR, {16'd0, 8'd0, 5'd0, 3'(WM_ALL)});
    for (int q = 40; q < 56; q++) good_access(0, queue_addr(q, 1));
    read_pool_counters();

    // selections that restart nothing, and kinds that ignore the index
    for (int i = 0; i < 6; i++)
      adm_send(adm_item(i % 4, 2, (i + 5) % num_ports, 1, 40 + i), adm_item(7, 3, 6, 6, 63));
    release_all();
    good_access(1, REG_WM_CLEAR, {16'd0, 8'd0, 5'd0, 3'd5});
    good_access(1, REG_WM_CLEAR, {16'd0, 8'd0, 5'd0, 3'd6});
    good_access(1, REG_WM_CLEAR, {16'd0, 8'(num_ports * num_prios), 5'd0, 3'(WM_PG_HDRM)});
    good_access(1, REG_WM_CLEAR, {16'd0, 8'd255, 5'd0, 3'(WM_QUEUE)});
    good_access(1, REG_WM_CLEAR, {16'd0, 8'd4, 5'd0, 3'(WM_POOL)});
    good_access(1, REG_WM_CLEAR, {16'd0, 8'd0, 5'd0, 3'(WM_ALL)}, 4'hE);
    for (int port = 0; port < 4; port++)
      good_access(0, pg_cnt_addr(port * num_prios + 2, CNT_PG_HDRM_WM));
    for (int q = 40; q < 56; q++) good_access(0, queue_addr(q, 1));
    read_pool_counters();
    good_access(1, REG_WM_CLEAR, {16'd0, 8'd77, 5'd0, 3'(WM_TOTAL)});
    good_access(1, REG_WM_CLEAR, {16'd0, 8'd200, 5'd0, 3'(WM_GHDRM)});
    read_pool_counters();
    good_access(1, REG_WM_CLEAR, {16'd0, 8'd201, 5'd0, 3'(WM_ALL)});
    for (int q = 40; q < 56; q++) good_access(0, queue_addr(q, 1));
    read_pool_counters();

    // a clear while the queue grows takes the value of the clock after the write
    queue_index = 6 * num_prios + 6;
    fork
      for (int i = 0; i < 20; i++) adm_send(adm_item(8, 1, 6, 6, 30 + i), adm_item(9, 1, 6, 6, 5));
      begin
        wait_clocks(rng.range(2, 10));
        good_access(1, REG_WM_CLEAR, {16'd0, 8'(queue_index), 5'd0, 3'(WM_QUEUE)});
        good_access(0, queue_addr(queue_index, 1));
        good_access(1, REG_WM_CLEAR, {16'd0, 8'd0, 5'd0, 3'(WM_ALL)});
        good_access(0, CNT_TOTAL_WM);
      end
    join
    release_all();
    good_access(0, queue_addr(queue_index, 1));
    good_access(0, CNT_TOTAL_WM);
  endtask

  task interrupts();
    good_access(1, REG_INT_ENABLE, 32'hFFFF_FFFF);
    good_access(0, REG_INT_ENABLE);
    rel_send(rel_item(1, 1, 1, 1, 5));
    wait_clocks(8);
    good_access(0, REG_INT_STATUS);
    good_access(1, REG_INT_STATUS, 32'h0);
    good_access(0, REG_INT_STATUS);
    good_access(1, REG_INT_STATUS, 32'h2, 4'h0);
    good_access(0, REG_INT_STATUS);
    good_access(1, REG_INT_STATUS, 32'h2);
    good_access(0, REG_INT_STATUS);
    good_access(1, REG_INT_ENABLE, 32'h0);
  endtask

  virtual task body();
    read_globals();
    read_bank(0, 0);
    read_bank(num_ports - 1, num_prios - 1);
    read_bank(6, 3);
    read_counters();

    env.apb.max_idle = 4;
    unmapped();
    read_only_writes();
    env.apb.max_idle = 0;
    strobes_and_widths();
    read_globals();
    watermarks();
    interrupts();

    // writes of read-only registers did not reach the banks
    read_bank(0, 0);
    read_globals();
  endtask

  virtual task end_checks();
    check(errors_wanted > 0 && errors_seen == errors_wanted,
          $sformatf("%0d of %0d bad accesses ended with pslverr", errors_seen, errors_wanted));
    check(sb.checks_of("apb") > 1000, "too few register checks");
    check_empty();
  endtask
endclass
