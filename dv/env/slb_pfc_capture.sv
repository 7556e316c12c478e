// frames taken by the mac models as a text2pcap hex dump, and the frames the model expected
class slb_pfc_capture;
  localparam bit [47:0] PFC_DESTINATION = 48'h0180_C200_0001;
  localparam bit [47:0] SOURCE_BASE = 48'h0200_0000_0000;
  localparam bit [15:0] MAC_CONTROL_TYPE = 16'h8808;
  localparam bit [15:0] PFC_OPCODE = 16'h0101;
  localparam int FRAME_BYTES = 60;

  slb_env env;
  int num_ports;
  int num_prios;

  string dump_path;
  string expected_path;
  int dump_fd;
  int expected_fd;
  bit active;

  int next_frame;
  longint last_clock = -1;
  int frames_written;
  int expected_written;

  function new(slb_env env);
    this.env = env;
    num_ports = env.num_ports;
    num_prios = env.num_prios;
  endfunction

  static function bit [47:0] source_mac(int port);
    return SOURCE_BASE | 48'(port);
  endfunction

  // the expected list goes next to the dump, with .expected appended
  function bit open(string path);
    dump_path = path;
    expected_path = {path, ".expected"};
    dump_fd = $fopen(dump_path, "w");
    expected_fd = $fopen(expected_path, "w");
    if (dump_fd == 0 || expected_fd == 0) return 0;
    $fdisplay(expected_fd, "# clock port cev time0 time1 time2 time3 time4 time5 time6 time7");
    next_frame = env.mac.frames.size();
    while (next_frame > 0 && env.mac.frames[next_frame-1].clock >= env.clock) next_frame--;
    last_clock = env.clock - 1;
    active = 1;
    return 1;
  endfunction

  task run();
    while (active) begin
      @(env.clock_started);
      if (active) collect(env.clock - 1);
    end
  endtask

  function void close();
    if (!active) return;
    collect(env.clock - 1);
    active = 0;
    $fclose(dump_fd);
    $fclose(expected_fd);
  endfunction

  // one microsecond of capture time per clock, so the pcap's microsecond stamp keeps the clock number
  function string timestamp(longint clock);
    longint seconds = clock / 1000000;
    longint micros = clock % 1000000;
    return $sformatf("1970-01-01T%02d:%02d:%02d.%06dZ", seconds / 3600, (seconds / 60) % 60,
                     seconds % 60, micros);
  endfunction

  function void write_frame(slb_pfc_frame frame);
    byte unsigned bytes[FRAME_BYTES];
    bit [47:0] source = source_mac(frame.port);
    string line;

    foreach (bytes[i]) bytes[i] = 0;
    for (int i = 0; i < 6; i++) begin
      bytes[i] = PFC_DESTINATION[(5-i)*8+:8];
      bytes[6+i] = source[(5-i)*8+:8];
    end
    bytes[12] = MAC_CONTROL_TYPE[15:8];
    bytes[13] = MAC_CONTROL_TYPE[7:0];
    bytes[14] = PFC_OPCODE[15:8];
    bytes[15] = PFC_OPCODE[7:0];
    bytes[17] = frame.cev;
    for (int i = 0; i < 8; i++) begin
      bytes[18+2*i] = frame.times[i][15:8];
      bytes[19+2*i] = frame.times[i][7:0];
    end

    $fdisplay(dump_fd, "%s", timestamp(frame.clock));
    for (int offset = 0; offset < FRAME_BYTES; offset += 16) begin
      line = $sformatf("%06x", offset);
      for (int i = offset; i < offset + 16 && i < FRAME_BYTES; i++)
        line = {line, $sformatf(" %02x", bytes[i])};
      $fdisplay(dump_fd, "%s", line);
    end
    $fdisplay(dump_fd, "");
    frames_written++;
  endfunction

  // a frame is expected where the model predicted a valid request and the mac drove ready
  function void write_expected(longint clock);
    for (int p = 0; p < num_ports; p++) begin
      string line;
      bit [7:0] cev = '0;
      if (!env.sb.expected.pfc_valid[p] || !env.sb.seen.pfc_ready[p]) continue;
      for (int i = 0; i < num_prios && i < 8; i++) cev[i] = env.sb.expected.pfc_cev[p*num_prios+i];
      line = $sformatf("%0d %0d 0x%02x", clock, p, cev);
      for (int i = 0; i < 8; i++)
        line = {line, $sformatf(" %0d", (i < num_prios) ? env.sb.expected.pfc_time[p*num_prios+i] : 0)};
      $fdisplay(expected_fd, "%s", line);
      expected_written++;
    end
  endfunction

  // called once the sample of the clock is complete in both the mac model and the scoreboard
  function void collect(longint clock);
    if (clock <= last_clock) return;
    last_clock = clock;
    while (next_frame < env.mac.frames.size() && env.mac.frames[next_frame].clock <= clock) begin
      write_frame(env.mac.frames[next_frame]);
      next_frame++;
    end
    write_expected(clock);
  endfunction
endclass
