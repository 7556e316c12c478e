class slb_adm_fill_buckets_test extends slb_base_test;
  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 30000;
  endfunction

  // one packet per clock on the pg, queue port + 1 and the same class
  task send(int port, int prio, int cells);
    adm_send(adm_item(port, prio, (port + 1) % num_ports, prio, cells));
  endtask

  task fill_minimum(int port, int prio, int cells);
    while (cells > 0) begin
      slb_adm_item lanes[3];
      foreach (lanes[k]) lanes[k] = null;
      for (int k = 0; k < 3 && cells > 0; k++) begin
        int size = (cells > 63) ? 63 : cells;
        lanes[k] = adm_item(port, prio, (port + 1) % num_ports, prio, size);
        cells -= size;
      end
      adm_send(lanes[0], lanes[1], lanes[2]);
    end
  endtask

  task read_state(int port, int prio);
    bit [31:0] data;
    wait_clocks(8);
    read_pg_counters(port, prio);
    reg_read(pg_cnt_addr(port * num_prios + prio, CNT_PG_HDRM_WM), data);
    reg_read(queue_addr(((port + 1) % num_ports) * num_prios + prio), data);
  endtask

  virtual task body();
    bit [31:0] data;
    int room;

    env.mac.set_backpressure_all(15);
    reg_write(REG_INT_ENABLE, 32'h3);
    set_ghdrm_size(100);
    set_pool_size(2, 100);
    set_pool_size(3, 40);
    program_pg(1, 3, 32, 40, 2000, 1000, 7, 2, 1);
    program_pg(4, 3, 32, 40, 2000, 1000, 7, 2, 1);
    program_pg(5, 0, 16, 40, 2000, 1000, 7, 3, 0);
    program_pg(6, 0, 20000, 32, 512, 256, 7, 0, 0);
    program_pg(7, 0, 32, 32, 30000, 20000, 7, 0, 1);
    commit_all();
    wait_clocks(2);

    // lossless pg: minimum to 32, shared to the dynamic threshold, headroom to 40, global to 100
    send(1, 3, 30);
    send(1, 3, 2);
    send(1, 3, 1);
    send(1, 3, 48);
    send(1, 3, 3);
    send(1, 3, 2);
    send(1, 3, 1);
    send(1, 3, 36);
    send(1, 3, 1);
    send(1, 3, 63);
    send(1, 3, 36);
    send(1, 3, 1);
    send(1, 3, 63);
    read_state(1, 3);

    // a second lossless pg finds the global headroom pool full
    send(4, 3, 32);
    send(4, 3, 40);
    send(4, 3, 1);
    send(4, 3, 39);
    send(4, 3, 1);
    read_state(4, 3);

    // lossy pg: minimum to 16, shared to 20 of a 40-cell pool, then drops
    send(5, 0, 16);
    send(5, 0, 20);
    send(5, 0, 1);
    send(5, 0, 63);
    read_state(5, 0);

    // a large minimum, then moved by a commit to another pg past the buffer size
    fill_minimum(6, 0, 20000);
    read_state(6, 0);
    program_pg(6, 0, 32, 32, 512, 256, 7, 0, 0);
    program_pg(7, 0, 20000, 32, 30000, 20000, 7, 0, 1);
    commit_all();
    wait_clocks(2);
    while (sb.total() + 3 * 63 + 63 < BUFFER_CELLS) begin
      fill_minimum(7, 0, 3 * 63);
      wait_clocks(8);
    end

    // exactly to the buffer size, then over it
    room = BUFFER_CELLS - sb.total();
    while (room > 62) begin
      send(7, 0, (room - 30 > 63) ? 63 : room - 30);
      wait_clocks(8);
      room = BUFFER_CELLS - sb.total();
    end
    if (room < 1) fail($sformatf("buffer overfilled by %0d cells before the boundary", -room));
    send(7, 0, room + 1);
    send(7, 0, room);
    send(7, 0, 1);
    send(6, 0, 1);
    send(1, 3, 1);
    read_state(7, 0);
    read_pool_counters();
    reg_read(REG_INT_STATUS, data);
    reg_write(REG_INT_STATUS, 32'h1);
    reg_read(REG_INT_STATUS, data);

    release_all();
  endtask

  virtual task end_checks();
    for (int bucket = 0; bucket < 4; bucket++)
      check(env.adm_mon.by_bucket[bucket] > 0, $sformatf("no charge to bucket %0d", bucket));
    check(env.adm_mon.by_reason[REASON_BUF_FULL] > 0, "no buffer-full drop");
    check(env.adm_mon.by_reason[REASON_LOSSY] > 0, "no lossy drop");
    check(env.adm_mon.by_reason[REASON_LOSSLESS] > 0, "no lossless drop");
    check(sb.checks_of("irq") > 0, "irq never checked");
    read_pool_counters();
    check_empty();
  endtask
endclass
