class slb_egr_lane_boundaries_test extends slb_egr_base_test;
  localparam int PORT = 9;
  localparam bit [31:0] ALL_PORTS = 32'hFFFF;
  localparam bit [31:0] PORT_OFF = ALL_PORTS & ~(32'd1 << PORT);

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 20000;
  endfunction

  // An idle master with no gap completes a transfer posted at n in n + 3, so the lanes around
  // the completion can be scheduled before it.
  task post_enable(bit [31:0] mask, output slb_apb_item item, output longint planned);
    check(env.apb.idle(), "the master is busy before the enable write");
    planned = now() + 3;
    item = apb_post(1, REG_PORT_ENABLE, mask);
  endtask

  task wait_planned(slb_apb_item item, longint planned);
    apb_wait(item);
    check(item.end_clock == planned,
          $sformatf("the enable write completed at %0d, not at %0d as planned", item.end_clock, planned));
  endtask

  task expect_used(int tc, int used);
    bit [31:0] data;
    reg_read(crd_used_addr(PORT * num_prios + tc), data);
    check(data[11:0] == used && data[27:16] == 0,
          $sformatf("queue %0d.%0d credit reads used %0d borrow %0d, expected %0d and 0", PORT, tc, data[11:0],
                    data[27:16], used));
  endtask

  task expect_credit_error(bit want, string what);
    bit [31:0] data;
    reg_read(REG_INT_STATUS, data);
    check(data[INT_CRD_ERR] == want, $sformatf("%s: credit-error cause %0d, expected %0d", what, data[INT_CRD_ERR], want));
    if (data[INT_CRD_ERR]) reg_write(REG_INT_STATUS, 32'd1 << INT_CRD_ERR);
  endtask

  // a consumption counts when the update after it finds the port enabled, so a release in
  // the clock before the enable write completes is ignored and one in the completing clock
  // counts
  task consumptions_at_enable();
    slb_apb_item item;
    longint done;
    set_port_enable(PORT_OFF);
    adm_send(adm_item(SEND_IN_PORT, 0, PORT, 0, 63), adm_item(SEND_IN_PORT, 1, PORT, 1, 40),
             adm_item(SEND_IN_PORT, 2, PORT, 2, 10));
    drain();
    post_enable(ALL_PORTS, item, done);
    rel_at(done - 1, 0, rel_item(SEND_IN_PORT, 0, PORT, 0, 63));
    rel_at(done, 0, rel_item(SEND_IN_PORT, 1, PORT, 1, 40));
    rel_at(done + 1, 0, rel_item(SEND_IN_PORT, 2, PORT, 2, 10));
    wait_planned(item, done);
    wait_until(done + 4);
    expect_used(0, 0);
    expect_used(1, 40);
    expect_used(2, 10);
    env.crd.force_return(now() + 1, 0, PORT, 1, 40);
    env.crd.force_return(now() + 1, 1, PORT, 2, 10);
    wait_clocks(4);
    expect_used(1, 0);
    expect_used(2, 0);
    expect_credit_error(0, "releases around an enable");
  endtask

  // a return counts when the update two clocks after it finds the port enabled; with nothing
  // to repay, one that counts is a return underflow
  task return_at_enable(int offset);
    slb_apb_item item;
    longint done;
    longint errors_before;
    bit counted = offset >= -1;
    set_port_enable(PORT_OFF);
    wait_clocks(2);
    errors_before = sb.model.egress.credit_errors;
    post_enable(ALL_PORTS, item, done);
    env.crd.force_return(done + offset, 0, PORT, 3, 20);
    wait_planned(item, done);
    wait_until(done + offset + 6);
    check((sb.model.egress.credit_errors > errors_before) == counted,
          $sformatf("return at %0d of the enable write: %0d credit errors in the model", offset,
                    sb.model.egress.credit_errors - errors_before));
    expect_credit_error(counted, $sformatf("return at %0d of the enable write", offset));
    expect_used(3, 0);
  endtask

  // lanes presented while ready is low are not taken, and none is applied after ready rises
  task lanes_before_ready();
    longint ready_clock = reset(2);
    longint errors_before;
    rel_at(ready_clock - 1, 0, rel_item(SEND_IN_PORT, 4, PORT, 4, 63));
    env.crd.force_return(ready_clock - 2, 0, PORT, 5, 30);
    env.crd.force_return(ready_clock - 1, 1, PORT, 5, 30);
    env.crd.force_return(ready_clock - 1, 2, PORT, 4, 63);
    wait_ready(ready_clock);
    errors_before = sb.model.egress.credit_errors;
    wait_clocks(6);
    check(sb.model.egress.credit_errors == errors_before, "a lane presented before ready was applied in the model");
    expect_credit_error(0, "lanes before ready");
    expect_used(4, 0);
    expect_used(5, 0);
  endtask

  virtual task body();
    consumptions_at_enable();
    for (int offset = -2; offset <= 1; offset++) return_at_enable(offset);
    lanes_before_ready();
  endtask

  virtual task end_checks();
    read_egress_state();
    check_empty();
    $display("%s: %0d credit errors in the model", name, sb.model.egress.credit_errors);
  endtask
endclass
