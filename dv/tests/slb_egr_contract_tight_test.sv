class slb_egr_contract_tight_test extends slb_egr_base_test;
  localparam int PORT = 4;
  localparam int BOUND = 378;

  longint error_clocks[$];

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 20000;
  endfunction

  // clocks of the model's credit-error events
  task watch_errors();
    forever begin
      @(env.sb.stepped);
      if (sb.model.side_events.crd_err) error_clocks.push_back(now());
    end
  endtask

  // Six 63-cell releases in the first two clocks in which the queues are eligible, with the
  // credit and its threshold at the same size and no other credit. The second clock's
  // releases go out on a vector that does not yet count the first clock's.
  task two_clocks(bit shared, int size, output int errors, output bit irq_seen);
    int tcs[3];
    longint errors_before = sb.model.egress.credit_errors;
    longint irq_before = irq_high_clocks;
    longint first;
    bit [31:0] data;
    foreach (tcs[k]) tcs[k] = shared ? k : 0;

    set_port_enable(32'h0);
    reg_write(REG_CRD_RSV_SIZE, shared ? 0 : size);
    reg_write(entry_addr(REG_CRD_SHR_SIZE, PORT), shared ? size : 0);
    reg_write(REG_ELIG_RSV_THR, size);
    reg_write(REG_ELIG_SHR_THR, size);
    set_port_enable(32'hFFFF);
    for (int round = 0; round < 2; round++) begin
      adm_send(adm_item(SEND_IN_PORT, tcs[0], PORT, tcs[0], 63), adm_item(SEND_IN_PORT, tcs[1], PORT, tcs[1], 63),
               adm_item(SEND_IN_PORT, tcs[2], PORT, tcs[2], 63));
    end
    drain();

    do @(env.sb.stepped); while (!sb.model.egress.eligible[PORT*num_prios+tcs[0]]);
    first = now() + 1;
    for (int round = 0; round < 2; round++) begin
      foreach (tcs[k]) begin
        check(sb.model.egress.eligible[PORT*num_prios+tcs[k]],
              $sformatf("queue %0d.%0d not eligible for clock %0d", PORT, tcs[k], now() + 1));
        rel_at(now() + 1, k, rel_item(SEND_IN_PORT, tcs[k], PORT, tcs[k], 63));
      end
      @(env.sb.stepped);
    end
    wait_clocks(8);

    errors = int'(sb.model.egress.credit_errors - errors_before);
    irq_seen = irq_high_clocks > irq_before;
    reg_read(REG_INT_STATUS, data);
    check(data[INT_CRD_ERR] == (errors > 0),
          $sformatf("credit-error cause %0d after %0d errors in the model", data[INT_CRD_ERR], errors));
    read_port_credits(PORT);
    foreach (error_clocks[i]) begin
      if (error_clocks[i] >= first)
        $display("%s: credit error event at clock %0d, releases at %0d and %0d", name, error_clocks[i], first,
                 first + 1);
    end
    error_clocks.delete();

    // the mac drops its fifo with the port, and the cause is cleared
    set_port_enable(32'hFFFF & ~(32'd1 << PORT));
    reg_write(REG_INT_STATUS, 32'd1 << INT_CRD_ERR);
    wait_clocks(2);
    set_port_enable(32'hFFFF);
    wait_clocks(4);
  endtask

  virtual task body();
    int errors;
    bit irq_seen;
    reg_write(REG_INT_ENABLE, 32'd1 << INT_CRD_ERR);
    watch_irq();
    fork
      watch_errors();
    join_none
    for (int shared = 0; shared < 2; shared++) begin
      string kind = shared ? "shared" : "reserved";
      two_clocks(bit'(shared), BOUND, errors, irq_seen);
      check(errors == 0 && !irq_seen, $sformatf("%s credit at %0d: %0d credit errors, irq %0d", kind, BOUND, errors,
                                                irq_seen));
      two_clocks(bit'(shared), BOUND - 1, errors, irq_seen);
      check(errors > 0, $sformatf("%s credit at %0d: the model has no credit error", kind, BOUND - 1));
      check(irq_seen, $sformatf("%s credit at %0d: irq stayed low", kind, BOUND - 1));
    end
  endtask

  virtual task end_checks();
    read_egress_state();
    check_empty();
    $display("%s: %0d credit errors in the model, irq high for %0d clocks", name, sb.model.egress.credit_errors,
             irq_high_clocks);
  endtask
endclass
