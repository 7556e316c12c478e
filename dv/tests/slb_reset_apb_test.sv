// one class for reset_apb_write and reset_apb_read
class slb_reset_apb_test extends slb_base_test;
  localparam int RESETS = 12;

  slb_traffic traffic;
  bit write_in_flight;
  bit stop;
  slb_apb_item cut[$];
  int cut_phase[$];
  slb_apb_item resumed[$];
  longint resumed_end[$];
  int phases_cut[3];
  int kinds_resumed[3];

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 30000;
    min_ports = 2;
    min_prios = 2;
    traffic = new(env, rng.fork_child());
    write_in_flight = name == "reset_apb_write";
  endfunction

  // registers with a reset value, and a write that differs from it
  function bit [15:0] target(int index);
    case (index % 4)
      0: return REG_PAUSE_TIME;
      1: return shadow_addr(index % num_ports, index % num_prios, PG_XOFF_THR);
      2: return REG_INT_ENABLE;
      default: return REG_MIN_GAP;
    endcase
  endfunction

  function bit [31:0] reset_value(int index);
    case (index % 4)
      0: return 32'hFFFF;
      1: return RST_XOFF_THR;
      2: return 0;
      default: return 64;
    endcase
  endfunction

  function bit [15:0] read_target(int index);
    case (index % 3)
      0: return CNT_TOTAL;
      1: return pg_cnt_addr(index % (num_ports * num_prios), CNT_PG_SHARED);
      default: return REG_ID;
    endcase
  endfunction

  function slb_apb_item post(int index);
    if (write_in_flight) return apb_post(1, target(index), 32'h0000_1234 + 32'(index));
    return apb_post(0, read_target(index));
  endfunction

  // Phase 0 asserts rst_n in the setup clock, 1 in the first and 2 in the second access clock.
  // Kind 0 sets the next transfer up two clocks before ready rises, 1 one clock before and 2 in
  // the first ready clock.
  task one_reset(int index);
    int phase = index % 3;
    int kind = (index + index / 3) % 3;
    longint at = later(rng.range(60, 200));
    int hold = rng.range(1, 6);
    longint ready_clock = reset(hold, at);
    longint release_clock = env.rst.release_at;
    slb_apb_item item;
    bit [31:0] data;

    wait_until(at - phase - 1);
    item = post(index);
    cut.push_back(item);
    cut_phase.push_back(phase);
    wait_until(at);
    traffic.forget(release_clock + 1);
    ledger_forget(release_clock + 1);
    check(item.start_clock == at - phase,
          $sformatf("transfer cut by reset %0d set up at clock %0d, not %0d", index,
                    item.start_clock, at - phase));

    wait_until(ready_clock - 3 + kind);
    item = post(index + 1);
    resumed.push_back(item);
    resumed_end.push_back((kind == 2) ? ready_clock + 2 : ready_clock + 1);
    apb_wait(item);
    if (cut[index].aborted) phases_cut[phase]++;
    if (item.start_clock == ready_clock - 2 + kind) kinds_resumed[kind]++;

    // the cut write left the reset value behind
    if (write_in_flight) begin
      reg_read(target(index), data);
      check(data == reset_value(index), $sformatf("0x%04h reads 0x%0h after a write cut by reset",
                                                  target(index), data));
    end
  endtask

  virtual task body();
    env.mac.set_backpressure_all(20);
    traffic.hold_cells = 3000;
    fork
      while (!stop) traffic.run(1);
      begin
        for (int i = 0; i < RESETS; i++) one_reset(i);
        stop = 1;
      end
    join
    release_all();
  endtask

  virtual task end_checks();
    check(env.rst.resets == RESETS + 1, $sformatf("%0d resets", env.rst.resets));
    foreach (cut[i]) begin
      check(cut[i].aborted, $sformatf("transfer %0d in phase %0d was not cut by the reset", i,
                                      cut_phase[i]));
    end
    foreach (resumed[i]) begin
      check(resumed[i].done && !resumed[i].aborted && !resumed[i].slverr &&
            resumed[i].end_clock == resumed_end[i],
            $sformatf("transfer %0d around ready ended at clock %0d, expected %0d: %s", i,
                      resumed[i].end_clock, resumed_end[i], resumed[i].sprint()));
    end
    foreach (phases_cut[p]) check(phases_cut[p] >= 3, $sformatf("phase %0d cut only %0d times", p,
                                                                 phases_cut[p]));
    foreach (kinds_resumed[k]) check(kinds_resumed[k] >= 3, $sformatf("kind %0d run %0d times", k,
                                                                       kinds_resumed[k]));
    check_empty();
  endtask
endclass
