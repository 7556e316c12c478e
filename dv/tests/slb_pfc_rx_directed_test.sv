class slb_pfc_rx_directed_test extends slb_egr_base_test;
  localparam int QPC_50G = 'h0341556;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 60000;
    min_ports = 2;
    min_prios = 2;
  endfunction

  function int queue(int port, int prio);
    return port * num_prios + prio;
  endfunction

  // a nonzero time on a class whose enable bit is clear is ignored, and so are
  // the enable bits of priorities the block does not have
  task disabled_class();
    int times[8];
    longint last;
    int port = port_at(1);
    int prio = prio_at(2);
    bit [7:0] vector = 8'(1 << prio);
    if (num_prios < 8) vector |= ~8'((1 << num_prios) - 1);
    foreach (times[i]) times[i] = 500;
    send_timed(pfc_frame(port, vector, times), last);
    expect_eligible(queue(port, prio), last + 2, 1, "enabled class before the frame acts");
    expect_eligible(queue(port, prio), last + 3, 0, "enabled class");
    for (int i = 0; i < num_prios; i++) if (i != prio) expect_eligible(queue(port, i), last + 4, 1, "disabled class");
    expect_eligible(queue(port, prio_at(3)), last + 400, prio_at(3) != prio, "disabled class later");
  endtask

  // a load of time 0, or a new time, lands next to the clock in which the running timer expires
  task load_near_expiry(int prio, int offset, int second_time);
    int pause = rng.range(20, 200);
    longint first_last;
    longint expiry;
    longint second_last;
    int port = port_at(2);
    int q;
    prio = prio_at(prio);
    q = queue(port, prio);
    send_timed(pfc_one(port, prio, pause), first_last);
    expiry = first_last + 1 + expiry_clocks(pause, QPC_50G);
    second_last = expiry - 2 + offset;
    send_ending_at(pfc_one(port, prio, second_time), second_last);
    expect_eligible(q, first_last + 3, 0, "paused by the first frame");
    expect_eligible(q, expiry - 1, 0, "paused until the expiry");
    if (second_time == 0 || offset >= 2) begin
      // the timer has expired or is released by the time-zero frame
      longint free = (second_time == 0 && offset < 1) ? second_last + 3 : expiry + 1;
      expect_eligible(q, free, 1, $sformatf("released, offset %0d time %0d", offset, second_time));
    end else begin
      // a load in the expiry clock wins over it, after one eligible clock
      if (offset == 1) expect_eligible(q, expiry + 1, 1, "the expiry clock of a reload");
      expect_eligible(q, second_last + 3, 0, $sformatf("reloaded, offset %0d", offset));
    end
    wait_clocks(int'(expiry_clocks(second_time, QPC_50G)) + 10);
    expect_eligible(q, now() + 1, 1, "free at the end");
  endtask

  // pause and pfc frames in each receive mode
  task receive_modes();
    int port = port_at(3);
    int prio = prio_at(5);
    for (int mode = 0; mode < 4; mode++) begin
      longint last;
      set_rx_mode_all(mode);
      send_timed(slb_rx_frame::pause(port, 300), last);
      reasons_sent[(mode == RX_MODE_PAUSE) ? 0 : REJECT_MODE]++;
      for (int i = 0; i < num_prios; i++)
        expect_eligible(queue(port, i), last + 3, mode != RX_MODE_PAUSE, $sformatf("pause frame, mode %0d", mode));
      if (mode == RX_MODE_PAUSE) begin
        send_timed(slb_rx_frame::pause(port, 0), last);
        for (int i = 0; i < num_prios; i++) expect_eligible(queue(port, i), last + 3, 1, "pause time 0");
      end
      send_timed(pfc_one(port, prio, 300), last);
      reasons_sent[(mode == RX_MODE_PFC) ? 0 : REJECT_MODE]++;
      expect_eligible(queue(port, prio), last + 3, mode != RX_MODE_PFC, $sformatf("pfc frame, mode %0d", mode));
      wait_clocks(1600);
    end
    set_rx_mode_all(RX_MODE_PFC);
  endtask

  // every reject reason on a frame that would pause every class, and the same frame good
  task rejects();
    int times[8];
    foreach (times[i]) times[i] = 40;
    for (int round = 0; round < 4; round++) begin
      for (int reason = REJECT_BAD; reason <= REJECT_MODE; reason++) begin
        int port = port_at(4 + round);
        slb_rx_frame frame = pfc_frame(port, 8'hFF, times);
        longint last;
        if (reason == REJECT_MODE) begin
          case (round)
            0: set_rx_mode(32'hAAAA_AAAA & ~(32'h3 << (2 * port)));
            1: set_rx_mode(32'hAAAA_AAAA ^ (32'h3 << (2 * port)));
            2: begin
              set_port_enable(32'hFFFF & ~(32'd1 << port));
              tracked_port_enable = 32'hFFFF & ~(32'd1 << port);
            end
            default: frame = slb_rx_frame::pause(port, 40);
          endcase
        end else frame.spoil(reason, rng);
        if (rng.chance(30)) frame.keep_mode = slb_rx_frame::KEEP_SCATTERED;
        send_timed(frame, last);
        reasons_sent[reason]++;
        for (int i = 0; i < num_prios; i++) begin
          // a disabled port is never eligible
          bit want = reason != REJECT_MODE || round != 2;
          expect_eligible(queue(port, i), last + 3, want, $sformatf("reason %0d", reason));
        end
        check(frames_taken() > 0 && reason_of(env.rx_mon.frames[$]) == reason,
              $sformatf("frame meant for reason %0d reads otherwise", reason));
        if (reason == REJECT_MODE) begin
          set_rx_mode_all(RX_MODE_PFC);
          set_port_enable(32'hFFFF);
          tracked_port_enable = 32'hFFFF_FFFF;
        end
      end
    end

    // the good frame on a scattered keep and with an extra beat still pauses
    foreach (times[i]) times[i] = 40;
    for (int shape = 1; shape <= 2; shape++) begin
      slb_rx_frame frame = pfc_frame(port_at(9), 8'hFF, times);
      longint last;
      frame.keep_mode = shape;
      send_timed(frame, last);
      reasons_sent[0]++;
      for (int i = 0; i < num_prios; i++) expect_eligible(queue(port_at(9), i), last + 3, 0, "good frame, odd keep");
      wait_clocks(300);
    end
  endtask

  virtual task body();
    fork
      pause_tracker();
    join_none
    track_pauses = 1;
    disabled_class();
    wait_clocks(3000);
    for (int offset = -1; offset <= 2; offset++) load_near_expiry(offset + 1, offset, 0);
    load_near_expiry(5, 0, 90);
    load_near_expiry(6, 1, 90);
    wait_pauses_settled(3000);
    track_pauses = 0;
    receive_modes();
    rejects();
    wait_clocks(500);
  endtask

  virtual task end_checks();
    read_rx_stats();
    for (int reason = REJECT_BAD; reason <= REJECT_MODE; reason++) begin
      check(reasons_sent[reason] > 0, $sformatf("no frame sent for reason %0d", reason));
      check(sb.model.egress.frames_by_reason[reason] >= reasons_sent[reason],
            $sformatf("the model saw %0d frames of reason %0d, %0d were sent", sb.model.egress.frames_by_reason[reason],
                      reason, reasons_sent[reason]));
    end
    check(measured.size() > 0, "no pause end measured");
    $display("%s: reasons sent %p, pause ends measured %p", name, reasons_sent, measured);
  endtask
endclass
