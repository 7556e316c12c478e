class slb_int_causes_test extends slb_stat_base_test;
  // a lossless pg that drops every admission with reason 5, and an empty pg to underflow
  int drop_port = 3;
  int drop_prio = 5;
  int empty_port = 1;
  int empty_prio = 1;

  int races;
  longint irq_clocks;
  longint masked_clocks;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 30000;
  endfunction

  // an event of a cause at a clock, from the response to a request placed before it
  function void drop_event_at(longint clock, int lane = 0);
    adm_at(clock - 4, lane, adm_item(drop_port, drop_prio, 2, 2, rng.range(1, 63)));
  endfunction

  function void uflow_event_at(longint clock, int lane = 0);
    rel_at(clock - 6, lane, rel_item(empty_port, empty_prio, 5, 5, rng.range(1, 63)));
  endfunction

  function void event_at(int cause, longint clock, int lane = 0);
    if (cause == INT_LOSSLESS_DROP) drop_event_at(clock, lane);
    else uflow_event_at(clock, lane);
  endfunction

  // a transfer whose first access clock is the given one, posted to an idle master
  task access_at(bit write, bit [15:0] addr, bit [31:0] data, bit [3:0] strb, longint first,
                 output slb_apb_item item);
    wait_until(first - 2);
    check(env.apb.idle(), $sformatf("register master busy before clock %0d", first - 1));
    item = apb_post(write, addr, data, strb);
    apb_wait(item);
    check(item.start_clock == first - 1, $sformatf("transfer at 0x%04h set up at clock %0d, not %0d",
                                                   addr, item.start_clock, first - 1));
  endtask

  task status(output bit [4:0] bits);
    bit [31:0] data;
    reg_read(REG_INT_STATUS, data);
    bits = data[4:0];
  endtask

  task clear_all_causes();
    bit [4:0] bits;
    reg_write(REG_INT_STATUS, 32'h1F);
    status(bits);
    check(bits == 0, $sformatf("INT_STATUS 0x%0h after clearing every cause", bits));
  endtask

  // a cause reads as set from the clock after its event
  task latch(int cause);
    longint event_clock;
    slb_apb_item item;
    clear_all_causes();
    event_clock = later(12);
    event_at(cause, event_clock);
    access_at(0, REG_INT_STATUS, 0, 4'h0, event_clock, item);
    check(item.rdata[cause] == 0, $sformatf("cause %0d set in the clock of its event", cause));
    clear_all_causes();
    event_clock = later(12);
    event_at(cause, event_clock);
    access_at(0, REG_INT_STATUS, 0, 4'h0, event_clock + 1, item);
    check(item.rdata[cause] == 1, $sformatf("cause %0d not set in the clock after its event",
                                            cause));
  endtask

  // a write of one to a cause at w with an event at w + offset
  task race(int cause, int offset, int other_cause = -1);
    longint write_clock;
    slb_apb_item item;
    bit [4:0] bits;
    bit [31:0] mask = 32'd1 << cause;

    // the cause is set before the race
    clear_all_causes();
    event_at(cause, later(8));
    wait_clocks(10);
    write_clock = later(12);
    event_at(cause, write_clock + offset);
    if (other_cause >= 0) event_at(other_cause, write_clock, 1);
    access_at(1, REG_INT_STATUS, mask, 4'h1, write_clock - 1, item);
    check(item.end_clock == write_clock, $sformatf("INT_STATUS write completed at clock %0d, not %0d",
                                                   item.end_clock, write_clock));
    wait_clocks(3);
    status(bits);
    races++;
    check(bits[cause] == (offset >= 0), $sformatf(
          "cause %0d is %0d after a clear with its event %0d clocks after the write", cause,
          bits[cause], offset));
    if (other_cause >= 0)
      check(bits[other_cause], $sformatf("cause %0d raised in the clearing clock of cause %0d lost",
                                         other_cause, cause));
  endtask

  task write_one_clear();
    bit [4:0] bits;
    event_at(INT_LOSSLESS_DROP, later(8));
    event_at(INT_REL_UFLOW, later(8));
    wait_clocks(10);

    // zeros, and a byte not written, clear nothing
    reg_write(REG_INT_STATUS, 32'h0);
    status(bits);
    check(bits[1:0] == 2'b11, "a write of zero cleared a cause");
    reg_write(REG_INT_STATUS, 32'h1F, 4'h0);
    status(bits);
    check(bits[1:0] == 2'b11, "a write without its byte strobe cleared a cause");
    reg_write(REG_INT_STATUS, 32'hFFFF_FF02, 4'hE);
    status(bits);
    check(bits[1:0] == 2'b11, "a write of the upper bytes cleared a cause");

    // one cause at a time
    reg_write(REG_INT_STATUS, 32'h2);
    status(bits);
    check(bits[1:0] == 2'b01, "clearing the underflow cause did not leave the drop cause alone");
    reg_write(REG_INT_STATUS, 32'h1);
    status(bits);
    check(bits[1:0] == 2'b00, "the drop cause was not cleared");
  endtask

  // irq under each INT_ENABLE mask, checked by the scoreboard every clock
  task mask();
    bit [31:0] data;
    clear_all_causes();
    reg_write(REG_INT_ENABLE, 32'h0);
    event_at(INT_LOSSLESS_DROP, later(8));
    wait_clocks(12);
    reg_write(REG_INT_ENABLE, 32'h2);
    wait_clocks(5);
    reg_write(REG_INT_ENABLE, 32'h1C);
    wait_clocks(5);
    reg_write(REG_INT_ENABLE, 32'h1);
    wait_clocks(5);
    reg_write(REG_INT_ENABLE, 32'h0, 4'h0);
    reg_read(REG_INT_ENABLE, data);
    check(data == 32'h1, $sformatf("INT_ENABLE 0x%0h after a write without strobes", data));
    event_at(INT_REL_UFLOW, later(8));
    wait_clocks(12);
    reg_write(REG_INT_STATUS, 32'h1);
    wait_clocks(5);
    reg_write(REG_INT_ENABLE, 32'hFFFF_FFFF);
    reg_read(REG_INT_ENABLE, data);
    wait_clocks(5);
    reg_write(REG_INT_STATUS, 32'h2);
    wait_clocks(5);
  endtask

  // several events of one cause in one clock, and both causes in one clock
  task same_clock();
    bit [4:0] bits;
    longint at;
    clear_all_causes();
    at = later(10);
    for (int k = 0; k < 3; k++) drop_event_at(at, k);
    for (int k = 0; k < 3; k++) uflow_event_at(at, k);
    wait_until(at + 2);
    status(bits);
    check(bits[1:0] == 2'b11, "events of one clock did not latch both causes");
  endtask

  // random register traffic over the causes while underflows and lossless drops arrive
  task under_traffic();
    bit [31:0] data;
    bit stop;
    fork
      while (!stop) begin
        longint at = later(1);
        if (rng.chance(30)) adm_at(at, 0, adm_item(drop_port, drop_prio, 2, 2, rng.range(1, 63)));
        if (rng.chance(60)) adm_at(at, 1, adm_item(6, 5, 2, 5, rng.range(1, 20)));
        if (rng.chance(4)) rel_at(at, 2, rel_item(empty_port, empty_prio, 5, 5, rng.range(1, 63)));
        wait_clocks(1);
      end
      begin
        repeat (200) begin
          case (rng.range(0, 2))
            0: reg_read(REG_INT_STATUS, data);
            1: reg_write(REG_INT_STATUS, 32'(rng.range(0, 31)), 4'(rng.range(0, 15)));
            default: reg_write(REG_INT_ENABLE, 32'(rng.range(0, 31)));
          endcase
          wait_clocks(rng.range(0, 6));
        end
        stop = 1;
      end
    join
    release_all();
  endtask

  virtual task body();
    fork
      forever begin
        @(env.clock_sampled);
        if (sb.expected.irq) irq_clocks++;
        else if (sb.model.int_status != 0) masked_clocks++;
      end
    join_none

    set_ghdrm_size(0);
    program_pg(drop_port, drop_prio, 0, 0, 512, 256, 0, 3, 1);
    commit_all();

    latch(INT_LOSSLESS_DROP);
    latch(INT_REL_UFLOW);
    write_one_clear();
    for (int offset = -1; offset <= 1; offset++) begin
      race(INT_LOSSLESS_DROP, offset);
      race(INT_REL_UFLOW, offset);
    end
    race(INT_LOSSLESS_DROP, 0, INT_REL_UFLOW);
    race(INT_REL_UFLOW, -1, INT_LOSSLESS_DROP);
    mask();
    same_clock();
    under_traffic();
    clear_all_causes();
  endtask

  virtual task end_checks();
    $display("%s: irq high in %0d clocks, a latched cause masked in %0d", name, irq_clocks,
             masked_clocks);
    check(races == 8, $sformatf("%0d races run, 8 planned", races));
    check(irq_clocks > 20 && masked_clocks > 20,
          $sformatf("irq high in %0d clocks, a cause masked in %0d", irq_clocks, masked_clocks));
    check(sb.checks_of("irq") > 0 && sb.errors_of("irq") == 0, "irq mismatches");
    check(sb.drops(drop_port * num_prios + drop_prio, REASON_LOSSLESS) > 10,
          "too few lossless drops");
    check_empty();
  endtask
endclass
