class slb_rel_drain_underflow_test extends slb_base_test;
  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 30000;
  endfunction

  task look(int port, int prio, int queue_index);
    bit [31:0] data;
    wait_clocks(7);
    read_pg_counters(port, prio);
    reg_read(queue_addr(queue_index), data);
    reg_read(pool_addr(2), data);
    reg_read(CNT_GHDRM_USED, data);
    reg_read(CNT_TOTAL, data);
  endtask

  // a lossless pg with cells in every part, minimum 20, shared 30, headroom 30, global 40
  task fill_parts(int port, int prio, int eg_port);
    int sizes[] = '{20, 30, 10, 20, 25, 15};
    foreach (sizes[i]) adm_send(adm_item(port, prio, eg_port, prio, sizes[i]));
    wait_clocks(6);
  endtask

  virtual task body();
    int port = 3;
    int prio = 5;
    int eg_port = 6;
    int queue_index = eg_port * num_prios + prio;
    bit [31:0] data;

    env.mac.set_backpressure_all(30);
    reg_write(REG_INT_ENABLE, 32'h2);
    set_pool_size(2, 60);
    for (int i = 5; i < 8; i++) program_pg(port, i, 20, 30, 1000, 500, 7, 2, 1);
    commit_all();
    wait_clocks(2);

    // reverse order: global, headroom, shared, minimum, with a read after each step
    fill_parts(port, prio, eg_port);
    look(port, prio, queue_index);
    begin
      int steps[] = '{15, 25, 10, 25, 28, 17};
      foreach (steps[i]) begin
        rel_send(rel_item(port, prio, eg_port, prio, steps[i], bit'(i % 2), i == 3));
        look(port, prio, queue_index);
      end
    end

    // three lanes of one clock drain across the parts in lane order
    fill_parts(port, prio, eg_port);
    rel_send(rel_item(port, prio, eg_port, prio, 50), rel_item(port, prio, eg_port, prio, 35),
             rel_item(port, prio, eg_port, prio, 33));
    look(port, prio, queue_index);
    rel_send(rel_item(port, prio, eg_port, prio, 2));
    look(port, prio, queue_index);

    // a release meets the admission of its pg in one clock, then drains it a clock later
    adm_at(now() + 1, 0, adm_item(port, prio, eg_port, prio, 12));
    rel_at(now() + 1, 0, rel_item(port, prio, eg_port, prio, 12));
    rel_at(now() + 2, 1, rel_item(port, prio, eg_port, prio, 12));
    wait_clocks(2);
    look(port, prio, queue_index);

    // the pg holds less than the release
    adm_send(adm_item(port, prio, eg_port, prio, 10));
    rel_send(rel_item(port, prio, eg_port, prio, 20));
    look(port, prio, queue_index);

    // the queue holds less than the release, then the pg does
    adm_send(adm_item(port, 6, 7, 1, 10));
    rel_send(rel_item(port, 6, 8, 0, 10));
    look(port, 6, 8 * num_prios);
    rel_send(rel_item(port, 6, 7, 1, 10));
    look(port, 6, 7 * num_prios + 1);

    // the last of three lanes underflows
    adm_send(adm_item(port, 7, 7, 7, 25));
    wait_clocks(4);
    rel_send(rel_item(port, 7, 7, 7, 10), rel_item(port, 7, 7, 7, 10), rel_item(port, 7, 7, 7, 10));
    look(port, 7, 7 * num_prios + 7);

    // bad lengths change nothing
    adm_send(adm_item(port, 7, 7, 7, 30));
    rel_send(rel_item(port, 7, 7, 7, 0), rel_item(port, 7, 7, 7, 64), rel_item(port, 7, 7, 7, 255));
    look(port, 7, 7 * num_prios + 7);
    rel_send(rel_item(port, 7, 7, 7, 30));

    // releases of a disabled port
    adm_send(adm_item(9, 1, 2, 2, 40), adm_item(10, 1, 2, 2, 40));
    wait_clocks(4);
    set_port_enable(32'h0000_F9FF);
    rel_send(rel_item(9, 1, 2, 2, 40), rel_item(10, 1, 2, 2, 41));
    look(9, 1, 2 * num_prios + 2);
    set_port_enable(32'h0000_FFFF);

    // the underflow interrupt, cleared by writing one
    reg_read(REG_INT_STATUS, data);
    reg_write(REG_INT_STATUS, 32'h2);
    reg_read(REG_INT_STATUS, data);
    rel_send(rel_item(0, 0, 0, 0, 1));
    wait_clocks(8);
    reg_read(REG_INT_STATUS, data);
    reg_write(REG_INT_STATUS, 32'h3);

    release_all();
    read_counters();
  endtask

  virtual task end_checks();
    check(env.rel_mon.underflows >= 6, $sformatf("only %0d underflows seen", env.rel_mon.underflows));
    check(env.rel_mon.count(-1, -1, 0) > 10, "too few clean releases");
    check(sb.checks_of("irq") > 0, "irq never checked");
    check_empty();
  endtask
endclass
