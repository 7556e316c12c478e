class slb_random_regression_test extends slb_base_test;
  slb_traffic traffic;
  slb_pg_cfg cfg;
  bit stop;
  int epochs = 8;
  int epoch_clocks = 700;
  int commits;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 60000;
    traffic = new(env, rng.fork_child());
    cfg = new();
    cfg.srandom(seed);
    min_ports = 2;
    min_prios = 2;
    if ($value$plusargs("EPOCHS=%d", epochs)) max_clocks = 2000 + longint'(epochs) * 2 * epoch_clocks;
  endfunction

  task random_port_set(int port);
    for (int prio = 0; prio < num_prios; prio++) begin
      if (cfg.randomize() == 0) fail("pg threshold set did not randomize");
      program_pg(port, prio, cfg.min_limit, cfg.hdrm_limit, cfg.xoff_thr, cfg.xon_thr, cfg.alpha,
                 cfg.pool, cfg.lossless);
    end
  endtask

  // the receive, credit and watchdog side
  task random_egress();
    bit [31:0] modes = 0;
    for (int p = 0; p < 16; p++) modes[2*p+:2] = rng.chance(85) ? 2'(RX_MODE_PFC) : 2'(rng.range(0, 3));
    reg_write(REG_RX_MODE, modes);
    reg_write(REG_WD_TICK, 32'(rng.range(0, 24)));
    reg_write(REG_WD_LIMIT, 32'(rng.range(1, 60)));
    reg_write(REG_WD_RESTORE, 32'(rng.range(0, 120)));
    reg_write(REG_WD_CFG, 32'(rng.chance(50) ? WD_ENABLE : WD_ENABLE | WD_DROP));
    if (rng.chance(30)) begin
      reg_write(REG_ELIG_RSV_THR, 32'(rng.range(378, 500)));
      reg_write(REG_ELIG_SHR_THR, 32'(rng.range(378, 800)));
    end
  endtask

  function slb_rx_frame random_frame();
    int times[8];
    slb_rx_frame frame;
    foreach (times[i]) times[i] = rng.chance(20) ? 0 : rng.range(1, rng.chance(90) ? 300 : 2000);
    if (rng.chance(10)) frame = slb_rx_frame::pause(rng.range(0, num_ports - 1), times[0]);
    else frame = slb_rx_frame::pfc(rng.range(0, num_ports - 1), 8'(rng.next()), times);
    if (rng.chance(5)) frame.spoil(rng.range(REJECT_BAD, REJECT_OPCODE), rng);
    if (rng.chance(20)) frame.keep_mode = rng.range(1, 2);
    frame.gap_before = rng.chance(50) ? 0 : rng.range(1, 200);
    return frame;
  endfunction

  // mac control frames from the link partners, back to back or spaced
  task frames();
    while (!stop) begin
      if (env.rx.pending.size() < 2) env.rx.put(random_frame());
      wait_clocks(1);
    end
    env.rx.drop_all();
  endtask

  task random_globals();
    int left = 24000;
    for (int k = 0; k < 4; k++) begin
      int size = rng.range(0, left);
      set_pool_size(k, size);
      left -= size;
    end
    set_ghdrm_size(rng.range(0, 6000));
    reg_write(REG_PAUSE_TIME, 32'(rng.range(2, 4000)));
    reg_write(REG_MIN_GAP, 32'(rng.range(0, 200)));
  endtask

  function bit near_reset();
    return now() + 12 >= env.rst.assert_at && now() <= env.rst.ready_clock() + 1;
  endfunction

  // firmware under traffic: counter reads, commits, enables and pool sizes
  task firmware();
    bit [31:0] data;
    while (!stop) begin
      if (near_reset()) begin
        wait_clocks(1);
        continue;
      end
      case (rng.range(0, 9))
        0: begin
          int port = rng.range(0, num_ports - 1);
          if (cfg.randomize() == 0) fail("pg threshold set did not randomize");
          program_pg(port, rng.range(0, num_prios - 1), cfg.min_limit, cfg.hdrm_limit, cfg.xoff_thr,
                     cfg.xon_thr, cfg.alpha, cfg.pool, cfg.lossless);
          if (!near_reset()) begin
            commit_all();
            commits++;
          end
        end
        1: if (rng.chance(30)) set_port_enable(32'(rng.next()) | upper_ports());
           else set_port_enable(all_ports());
        2: set_pool_size(rng.range(0, 3), rng.range(0, 12000));
        3: reg_read(CNT_TOTAL, data);
        4: reg_read(pool_addr(rng.range(0, 3)), data);
        5: reg_read(pg_cnt_addr(rng.range(0, num_ports * num_prios - 1), 16'(4 * rng.range(0, 5))), data);
        6: reg_read(queue_addr(rng.range(0, num_ports * num_prios - 1), rng.chance(50)), data);
        7: begin
          case (rng.range(0, 4))
            0: reg_read(pfc_state_addr(rng.range(0, num_ports - 1)), data);
            1: reg_read(entry_addr(REG_PAUSE_STATE, rng.range(0, num_ports - 1)), data);
            2: reg_read(entry_addr(REG_CRD_SHR_USED, rng.range(0, num_ports - 1)), data);
            3: reg_read(crd_used_addr(rng.range(0, num_ports * num_prios - 1)), data);
            default: begin
              bit [31:0] modes = 0;
              for (int p = 0; p < 16; p++) modes[2*p+:2] = rng.chance(80) ? 2'(RX_MODE_PFC) : 2'(rng.range(0, 3));
              reg_write(REG_RX_MODE, modes);
            end
          endcase
        end
        8: reg_read(REG_INT_STATUS, data);
        default: wait_clocks(rng.range(1, 20));
      endcase
    end
  endtask

  // the upper half of the ports stays enabled
  function bit [31:0] upper_ports();
    return all_ports() & ~(all_ports() >> (num_ports / 2));
  endfunction

  task epoch(int index);
    traffic.adm_percent = rng.range(40, 100);
    traffic.rel_percent = rng.range(60, 100);
    traffic.max_cells = rng.chance(30) ? rng.range(1, 16) : 63;
    traffic.hold_cells = rng.range(200, 9000);
    traffic.bad_len_percent = rng.chance(20) ? 3 : 0;
    traffic.in_ports.delete();
    traffic.prios.delete();
    if (rng.chance(30)) begin
      // incast onto a few pgs
      repeat (rng.range(1, 3)) traffic.in_ports.push_back(rng.range(0, num_ports - 1));
      repeat (rng.range(1, 2)) traffic.prios.push_back(rng.range(0, num_prios - 1));
    end
    for (int port = 0; port < num_ports; port++)
      env.mac.set_backpressure(port, rng.chance(50) ? rng.range(0, 95) : 0);
    if (rng.chance(20)) env.mac.stall(rng.range(0, num_ports - 1), rng.range(10, 300));

    if (index > 0 && rng.chance(25)) begin
      longint at = later(rng.range(20, epoch_clocks - 50));
      void'(reset(rng.range(1, 5), at));
      fork
        begin
          wait_until(at);
          traffic.forget(env.rst.release_at + 1);
          ledger_forget(env.rst.release_at + 1);
        end
      join_none
    end
    traffic.run(epoch_clocks);
  endtask

  virtual task body();
    for (int port = 0; port < num_ports; port++) random_port_set(port);
    commit_all();
    random_globals();
    random_egress();
    env.apb.max_idle = 2;
    traffic.start_scheduler();
    env.crd.speedup = rng.range(16, 64);
    env.crd.max_delay = rng.range(0, 40);
    env.crd.start();
    fork
      begin
        for (int i = 0; i < epochs; i++) epoch(i);
        stop = 1;
      end
      firmware();
      frames();
    join
    set_port_enable(all_ports());
    traffic.drain();
    release_all();
    reg_write(REG_WD_CFG, 0);
  endtask

  virtual task end_checks();
    check(env.adm_mon.admitted > 1000, "too few admissions admitted");
    check(env.rel_mon.requests > 1000, "too few releases");
    read_pool_counters();
    for (int pg = 0; pg < num_ports * num_prios; pg += 7) read_pg_counters(pg / num_prios, pg % num_prios);
    read_rx_stats();
    check_empty();
    check(sb.model.egress.frames_acted > 50, "too few receive frames acted");
    check(sb.model.egress.consumptions > 0 && env.crd.lanes_used > 0, "no credit consumed and returned");
    $display("%s: %0d frames acted, %0d storms, %0d credit errors, %0d discard releases of flushed queues",
             name, sb.model.egress.frames_acted, sb.model.egress.storms, sb.model.egress.credit_errors,
             traffic.flushed_releases);
  endtask
endclass
