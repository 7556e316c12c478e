class slb_pfc_qpc_speeds_test extends slb_egr_base_test;
  localparam int ONE_QUANTUM = 1 << 24;
  localparam int SPEEDS = 3;

  // two settings of each quanta-per-clock register, none of them a reset value
  // 0x1000000 holds the phase still, and 0x2C0FFEE yields 2 or 3 quanta a clock.
  int unsigned settings[SPEEDS][2] = '{'{'h0123457, 'h0800001}, '{'h1000000, 'h0A5A5A5},
                                       '{'h2C0FFEE, 'h1FFFFFF}};
  int unsigned qpc[SPEEDS];
  int ends_checked;
  int ends_bounded;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 40000;
  endfunction

  function bit [15:0] qpc_addr(int mode);
    case (mode)
      MODE_8X100G: return REG_QPC_100G;
      MODE_2X400G: return REG_QPC_400G;
      default: return REG_QPC_50G;
    endcase
  endfunction

  // the quanta-per-clock register that a port mode runs on, mode 3 on QPC_50G
  function int speed_of(int mode);
    return (mode == MODE_8X100G || mode == MODE_2X400G) ? mode : MODE_16X50G;
  endfunction

  task set_qpc(int speed, int unsigned value);
    bit [31:0] data;
    reg_write(qpc_addr(speed), value);
    reg_read(qpc_addr(speed), data);
    qpc[speed] = value;
  endtask

  function int queue(int port, int prio);
    return port * num_prios + prio;
  endfunction

  function int random_port();
    case (tracked_port_mode)
      MODE_8X100G: return 2 * rng.range(0, num_ports / 2 - 1);
      MODE_2X400G: return rng.chance(50) ? 0 : 8;
      default: return rng.range(0, num_ports - 1);
    endcase
  endfunction

  // a time of about the given clocks at the current quanta per clock, at least one quantum
  function int time_for(int clocks);
    longint quanta = longint'(clocks) * qpc[speed_of(tracked_port_mode)] / ONE_QUANTUM;
    return (quanta < 1) ? 1 : int'(quanta);
  endfunction

  // first clock from the given one at which the queue is eligible, -1 past the limit
  task first_eligible(int q, longint from, int limit, output longint clock);
    clock = -1;
    wait_until(from);
    for (int i = 0; i < limit; i++) begin
      wait_sampled();
      if (vif.egr_eligible[q] === 1'b1) begin
        clock = now();
        return;
      end
      wait_clocks(1);
    end
  endtask

  // With Q constant a load at a expires at the first clock c with (c - a) x Q >= T, so the
  // queue is eligible again at f + 2 + ceil(T / Q), whatever the phase of the load. A time
  // of at most Q quanta expires before it shows, at f + 3.
  task exact_pause(int port, int prio, int pause);
    longint last;
    longint free;
    int q = queue(port, prio);
    int unsigned rate = qpc[speed_of(tracked_port_mode)];
    send_timed(pfc_one(port, prio, pause), last);
    free = last + 2 + expiry_clocks(pause, int'(rate));
    if (free > last + 3) begin
      expect_eligible(q, last + 3, 0, $sformatf("time %0d at 0x%07h, first paused clock", pause, rate));
      expect_eligible(q, free - 1, 0, $sformatf("time %0d at 0x%07h, last paused clock", pause, rate));
    end
    expect_eligible(q, free, 1, $sformatf("time %0d at 0x%07h, first free clock", pause, rate));
    ends_checked++;
  endtask

  // pauses at both settings of the speed of a port mode
  task one_speed(int mode);
    set_speed_mode(mode);
    wait_clocks(4);
    for (int v = 0; v < 2; v++) begin
      set_qpc(mode, settings[mode][v]);
      exact_pause(random_port(), rng.range(0, num_prios - 1), 1);
      repeat (2) exact_pause(random_port(), rng.range(0, num_prios - 1), time_for(rng.range(40, 300)));
    end
  endtask

  // a register write in the middle of a pause, the end checked by the model and bounded here
  task rate_change_in_pause(int mode);
    longint last;
    longint clock;
    int port = random_port();
    int q = queue(port, 2);
    int unsigned rate_from = qpc[mode];
    int unsigned rate_to = settings[mode][0];
    int pause = time_for(400);
    int unsigned fast;
    int unsigned slow;
    longint low;
    longint high;
    send_timed(pfc_one(port, 2, pause), last);
    wait_until(last + 100);
    set_qpc(mode, rate_to);
    fast = (rate_from > rate_to) ? rate_from : rate_to;
    slow = (rate_from > rate_to) ? rate_to : rate_from;
    low = last + 2 + expiry_clocks(pause, int'(fast));
    high = last + 3 + expiry_clocks(pause, int'(slow));
    first_eligible(q, last + 3, int'(high - last) + 10, clock);
    check(clock >= low && clock <= high,
          $sformatf("queue %0d.2: time %0d with the rate changed from 0x%07h to 0x%07h, free at %0d, expected %0d to %0d",
                    port, pause, rate_from, rate_to, clock, low, high));
    ends_bounded++;
  endtask

  // timers run on through port mode changes, on ports that the mode turns off too
  task mode_changes_in_pause();
    int ports[4] = '{0, 1, 2, 8};
    int modes[4] = '{MODE_16X50G, MODE_8X100G, MODE_2X400G, MODE_NONE};
    int pause = 350;
    bit [31:0] data;
    longint clock;
    set_speed_mode(MODE_16X50G);
    wait_clocks(4);
    foreach (ports[i]) send(pfc_one(ports[i], 4, pause));
    wait_stream_idle();

    // each mode for a while, with the pause state read on every port
    foreach (modes[m]) begin
      set_speed_mode(modes[m]);
      wait_clocks(60);
      foreach (ports[i]) reg_read(entry_addr(REG_PAUSE_STATE, ports[i]), data);
    end

    // back at 50G every queue comes free
    set_speed_mode(MODE_16X50G);
    foreach (ports[i]) begin
      first_eligible(queue(ports[i], 4), now() + 1, int'(expiry_clocks(pause, int'(qpc[MODE_16X50G]))) + 10,
                     clock);
      check(clock >= 0, $sformatf("queue %0d.4 still paused after the mode changes", ports[i]));
    end
  endtask

  virtual task body();
    for (int speed = 0; speed < SPEEDS; speed++) qpc[speed] = sb.model.qpc[speed];
    for (int speed = 0; speed < SPEEDS; speed++) set_qpc(speed, settings[speed][1]);
    one_speed(MODE_2X400G);
    one_speed(MODE_8X100G);
    one_speed(MODE_16X50G);
    rate_change_in_pause(MODE_16X50G);
    set_speed_mode(MODE_2X400G);
    wait_clocks(4);
    rate_change_in_pause(MODE_2X400G);
    mode_changes_in_pause();
    wait_clocks(20);
  endtask

  virtual task end_checks();
    read_egress_state();
    read_rx_stats();
    check(ends_checked == 18 && ends_bounded == 2, $sformatf("%0d exact and %0d bounded pause ends", ends_checked,
                                                             ends_bounded));
    check(sb.checks_of("egr") > 0 && sb.errors_of("egr") == 0, "eligibility differs from the model");
    check(sb.model.egress.frames_by_reason[0] >= 24, "fewer frames accepted than sent");
    $display("%s: %0d exact pause ends, %0d with a rate change, QPC 0x%07h 0x%07h 0x%07h", name, ends_checked,
             ends_bounded, qpc[0], qpc[1], qpc[2]);
  endtask
endclass
