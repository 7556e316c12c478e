class slb_adm_bad_len_port_off_test extends slb_base_test;
  slb_traffic traffic;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 20000;
    min_ports = 2;
    min_prios = 2;
    traffic = new(env, rng.fork_child());
  endfunction

  // one admission on every ingress port, three a clock, with the given length
  task every_port(int cells);
    for (int port = 0; port < num_ports; port += 3) begin
      slb_adm_item lanes[3];
      foreach (lanes[k]) lanes[k] = null;
      for (int k = 0; k < 3; k++)
        if (port + k < num_ports)
          lanes[k] = adm_item(port + k, rng.range(0, num_prios - 1), rng.range(0, num_ports - 1),
                              rng.range(0, num_prios - 1), cells);
      adm_send(lanes[0], lanes[1], lanes[2]);
    end
  endtask

  function slb_adm_item one_pg_adm(int cells);
    return adm_item(port_at(2), prio_at(2), port_at(3), prio_at(3), cells);
  endfunction

  function slb_rel_item one_pg_rel(int cells);
    return rel_item(port_at(2), prio_at(2), port_at(3), prio_at(3), cells);
  endfunction

  task lengths();
    int sizes[] = '{0, 1, 63, 64, 255, 128, 65, 2};
    foreach (sizes[i]) every_port(sizes[i]);
    // bad lengths between good lanes of one clock on one pg
    adm_send(one_pg_adm(10), one_pg_adm(0), one_pg_adm(20));
    adm_send(one_pg_adm(64), one_pg_adm(63), one_pg_adm(255));
    // a release with a bad length changes nothing
    rel_send(one_pg_rel(0), one_pg_rel(64), one_pg_rel(255));
  endtask

  task port_config(int mode, bit [31:0] enable);
    set_port_mode(mode);
    set_port_enable(enable);
    every_port(rng.range(1, 63));
    every_port(0);
    every_port(rng.range(64, 255));
    lengths();
  endtask

  virtual task body();
    bit [31:0] data;
    env.mac.set_backpressure_all(20);
    // lossless pgs so that disabled ports hold XOFF state too
    for (int port = 0; port < num_ports; port++) program_pg(port, prio_at(3), 8, 32, 40, 20, 7, 0, 1);
    commit_all();

    lengths();

    port_config(0, 32'h0000_A5A5);
    port_config(0, 32'h0000_0001);
    port_config(0, 32'h0000_FFFE);
    port_config(0, 32'h0000_0000);
    port_config(1, 32'h0000_FFFF);
    port_config(1, 32'h0000_0F0F);
    port_config(2, 32'h0000_FFFF);
    port_config(2, 32'h0000_FEFF);
    port_config(3, 32'h0000_FFFF);
    port_config(0, 32'h0000_FFFF);

    // mode and enable changes under full-rate traffic, taking effect at the write's clock
    traffic.bad_len_percent = 10;
    traffic.hold_cells = 3000;
    fork
      traffic.run(1500);
      begin
        int modes[] = '{1, 2, 0, 3, 1, 0};
        foreach (modes[i]) begin
          wait_clocks(rng.range(20, 150));
          set_port_mode(modes[i]);
          wait_clocks(rng.range(5, 80));
          set_port_enable(32'(rng.next()));
          reg_read(REG_PORT_ENABLE, data);
        end
        set_port_enable(32'h0000_FFFF);
        set_port_mode(0);
      end
    join

    // releases of disabled ports are still processed
    set_port_enable(all_ports() >> (num_ports / 2));
    release_all();
    set_port_enable(32'h0000_FFFF);
  endtask

  virtual task end_checks();
    check(env.adm_mon.by_reason[REASON_BAD_LEN] > 0, "no bad-length drop");
    check(env.adm_mon.by_reason[REASON_PORT_OFF] > 0, "no disabled-port drop");
    check(env.rel_mon.underflows > 0, "no bad-length release");
    read_pool_counters();
    check_empty();
  endtask
endclass
