class slb_pfc_rx_storm_test extends slb_egr_base_test;
  localparam string CASE_FILE = "dv/tests/cases/pfc_rx_storm_frames.hex";
  localparam int FULL_PAUSE = 65535;
  localparam int PHASE_ONE = 1 << 24;

  slb_rx_frame case_frames[$];
  int next_case;
  string special_keys[$];
  int storm_frames = 200;

  // speeds run, one bit each for 400G, 100G and 50G
  // The regression runs each speed as its own test, side by side, because the
  // full pause at 50G alone is 322,000 clocks.
  bit [2:0] speeds = 3'b111;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    case (name)
      "pfc_rx_storm_400g": speeds = 3'b001;
      "pfc_rx_storm_100g": speeds = 3'b010;
      "pfc_rx_storm_50g": speeds = 3'b100;
      default: speeds = 3'b111;
    endcase
    max_clocks = 700000;
  endfunction

  function bit read_case();
    int fd = $fopen(CASE_FILE, "r");
    string line;
    if (fd == 0) return 0;
    while ($fgets(line, fd)) begin
      int port;
      string hex;
      byte unsigned bytes[$];
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%d %s", port, hex) != 2 || hex.len() % 2 != 0) begin
        fail($sformatf("cannot parse '%s' in %s", line, CASE_FILE));
        continue;
      end
      for (int i = 0; i < hex.len(); i += 2) begin
        int value;
        void'($sscanf(hex.substr(i, i + 1), "%h", value));
        bytes.push_back(8'(value));
      end
      case_frames.push_back(slb_rx_frame::of_bytes(port, bytes));
    end
    $fclose(fd);
    return case_frames.size() > 0;
  endfunction

  // the next frame of the file on a port of this speed; one in five keeps its own port
  function slb_rx_frame next_storm_frame(int avoid_port);
    slb_rx_frame original = case_frames[next_case % case_frames.size()];
    slb_rx_frame frame = slb_rx_frame::of_bytes(original.port, original.data);
    next_case++;
    if (!rng.chance(20) || frame.port == avoid_port) begin
      case (tracked_port_mode)
        MODE_8X100G: frame.port = frame.port & ~1;
        MODE_2X400G: frame.port = 0;
        default: ;
      endcase
      if (frame.port == avoid_port) frame.port = (avoid_port + 2) % num_ports;
    end
    case (rng.range(0, 9))
      0, 1: frame.keep_mode = slb_rx_frame::KEEP_SCATTERED;
      2: frame.keep_mode = slb_rx_frame::KEEP_EXTRA_BEAT;
      default: frame.keep_mode = slb_rx_frame::KEEP_PACKED;
    endcase
    return frame;
  endfunction

  // sends a one-class frame that acts at a clock whose phase lies in [low, high), in units of
  // 2^-24, and remembers it so the end checks can find its measurement
  task send_at_phase(int port, int prio, int pause, int low, int high);
    int unsigned start_phase;
    longint qpc;
    int best = -1;
    slb_rx_frame frame = pfc_one(port, prio, pause);
    wait_stream_idle();
    @(env.sb.stepped);
    start_phase = sb.model.phase;
    qpc = longint'(sb.model.port_qpc());
    for (int gap = 0; gap < 2000 && best < 0; gap++) begin
      longint at = (longint'(start_phase) + longint'(gap + 8) * qpc) % PHASE_ONE;
      if (at >= low && at < high) best = gap;
    end
    if (best < 0) begin
      fail($sformatf("no arrival gap gives a load phase in [%0d, %0d)", low, high));
      return;
    end
    frame.gap_before = best;
    send(frame);
    special_keys.push_back($sformatf("%0d@%0d", port * num_prios + prio, now() + best + 8));
    wait_stream_idle();
  endtask

  task one_speed(int mode, int long_port);
    int settle;
    set_speed_mode(mode);
    wait_clocks(4);
    track_pauses = 1;

    send(pfc_one(long_port, 7, FULL_PAUSE));
    special_keys.push_back($sformatf("%0d@%0d", long_port * num_prios + 7, now() + 8));
    wait_stream_idle();

    // arrival phases the review found, and a few at random
    case (mode)
      MODE_2X400G: send_at_phase(0, 3, 1, PHASE_ONE / 100 * 89, PHASE_ONE / 100 * 92);
      MODE_16X50G: send_at_phase(5, 2, 1, PHASE_ONE / 1000 * 985, PHASE_ONE);
      default: send_at_phase(2, 6, 1, PHASE_ONE / 100 * 90, PHASE_ONE);
    endcase
    repeat (4) begin
      int low = rng.range(0, PHASE_ONE - PHASE_ONE / 16);
      send_at_phase(0, rng.range(0, 6), rng.range(1, 4), low, low + PHASE_ONE / 16);
    end

    // the storm, back to back
    for (int i = 0; i < storm_frames; i++) send(next_storm_frame(long_port));
    wait_stream_idle();

    settle = FULL_PAUSE * QUANTUM_NUM / speed_den + 100;
    wait_pauses_settled(settle);
    track_pauses = 0;
  endtask

  virtual task body();
    if (!read_case()) begin
      fail($sformatf("cannot read the frames of %s", CASE_FILE));
      return;
    end
    env.rx.gap_percent = 0;
    fork
      pause_tracker();
    join_none
    if (speeds[0]) one_speed(MODE_2X400G, 8);
    if (speeds[1]) one_speed(MODE_8X100G, 4);
    if (speeds[2]) one_speed(MODE_16X50G, 9);
    set_speed_mode(MODE_16X50G);
  endtask

  function void write_capture();
    string path;
    int dump;
    int listed;
    if (!$value$plusargs("PFC_CAPTURE=%s", path)) return;
    dump = $fopen(path, "w");
    listed = $fopen({path, ".expected"}, "w");
    if (dump == 0 || listed == 0) begin
      fail($sformatf("cannot open the capture %s", path));
      return;
    end
    $fdisplay(listed, "# clock port opcode cev time0 time1 time2 time3 time4 time5 time6 time7");
    foreach (env.rx_mon.frames[n]) begin
      slb_rx_frame frame = env.rx_mon.frames[n];
      string line;
      longint clock = frame.last_clock;
      if (frame.length() != 60) continue;
      $fdisplay(dump, "1970-01-01T%02d:%02d:%02d.%06dZ", clock / 3600000000, (clock / 60000000) % 60,
                (clock / 1000000) % 60, clock % 1000000);
      for (int offset = 0; offset < 60; offset += 16) begin
        line = $sformatf("%06x", offset);
        for (int i = offset; i < offset + 16 && i < 60; i++) line = {line, $sformatf(" %02x", frame.data[i])};
        $fdisplay(dump, "%s", line);
      end
      $fdisplay(dump, "");
      line = $sformatf("%0d %0d 0x%04h 0x%02h", clock, frame.port, frame.opcode(), frame.vector());
      for (int i = 0; i < 8; i++) line = {line, $sformatf(" %0d", frame.pause_time(i))};
      $fdisplay(listed, "%s", line);
    end
    $fclose(dump);
    $fclose(listed);
  endfunction

  virtual task end_checks();
    int rejected = 0;
    foreach (env.rx_mon.frames[n]) if (reason_of(env.rx_mon.frames[n]) != 0) rejected++;
    read_rx_stats();
    write_capture();
    $display("%s: %0d frames taken, %0d accepted, %0d rejected, pause ends measured %p, worst %0d/%0d clock",
             name, frames_taken(), frames_tracked, rejected, measured, worst_error_num, worst_error_den);
    check(frames_taken() >= $countones(speeds) * storm_frames, "too few frames taken");
    check(3 * rejected > 20 * $countones(speeds), "too few frames rejected");
    foreach (special_keys[i])
      check(measured_loads.exists(special_keys[i]), $sformatf("no pause end measured for load %s", special_keys[i]));
    if (speeds[2]) check(measured.exists("den 625") && measured["den 625"] > 100, "too few pause ends measured at 50G");
    if (speeds[1]) check(measured.exists("den 1250") && measured["den 1250"] > 100, "too few pause ends measured at 100G");
    if (speeds[0]) check(measured.exists("den 5000") && measured["den 5000"] > 50, "too few pause ends measured at 400G");
    check(sb.checks_of("egr") > 0 && sb.errors_of("egr") == 0, "eligibility not checked every clock");
  endtask
endclass
