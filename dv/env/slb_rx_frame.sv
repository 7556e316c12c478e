// one mac control frame on the receive stream
class slb_rx_frame;
  localparam bit [47:0] PFC_DESTINATION = 48'h0180_C200_0001;
  localparam bit [15:0] MAC_CONTROL_TYPE = 16'h8808;
  localparam bit [15:0] PFC_OPCODE = 16'h0101;
  localparam bit [15:0] PAUSE_OPCODE = 16'h0001;
  localparam int FRAME_BYTES = 60;

  // keep patterns
  localparam int KEEP_PACKED = 0;
  localparam int KEEP_SCATTERED = 1;
  localparam int KEEP_EXTRA_BEAT = 2;

  int port;
  byte unsigned data[$];
  bit bad;
  int bad_beat;
  int keep_mode;
  int gap_before;

  // what the builder meant: reject reason, 0 for a good frame of the opcode
  int intended_reason;

  // beats as driven
  bit [63:0] beat_data[$];
  bit [7:0] beat_keep[$];

  // seen by the monitor or the driver
  longint first_clock = -1;
  longint last_clock = -1;
  bit aborted;

  function int opcode();
    if (data.size() < 16) return -1;
    return {data[14], data[15]};
  endfunction

  function bit [7:0] vector();
    if (opcode() == PAUSE_OPCODE) return 8'hFF;
    return (data.size() > 17) ? data[17] : 0;
  endfunction

  function int pause_time(int prio);
    if (opcode() == PAUSE_OPCODE) return (data.size() > 17) ? {data[16], data[17]} : 0;
    return (data.size() > 19 + 2 * prio) ? {data[18+2*prio], data[19+2*prio]} : 0;
  endfunction

  function int length();
    int total = 0;
    foreach (beat_keep[i]) total += $countones(beat_keep[i]);
    return total;
  endfunction

  function void header(bit [47:0] destination, bit [15:0] ether_type, bit [15:0] code);
    bit [47:0] source = 48'h0200_0000_0000 | 48'(port);
    data.delete();
    for (int i = 0; i < 6; i++) data.push_back(destination[(5-i)*8+:8]);
    for (int i = 0; i < 6; i++) data.push_back(source[(5-i)*8+:8]);
    data.push_back(ether_type[15:8]);
    data.push_back(ether_type[7:0]);
    data.push_back(code[15:8]);
    data.push_back(code[7:0]);
  endfunction

  function void pad(int bytes = FRAME_BYTES);
    while (data.size() < bytes) data.push_back(0);
    while (data.size() > bytes) void'(data.pop_back());
  endfunction

  static function slb_rx_frame pfc(int port, bit [7:0] cev, int times[8]);
    slb_rx_frame frame = new();
    frame.port = port;
    frame.header(PFC_DESTINATION, MAC_CONTROL_TYPE, PFC_OPCODE);
    frame.data.push_back(0);
    frame.data.push_back(cev);
    for (int i = 0; i < 8; i++) begin
      frame.data.push_back(8'(times[i] >> 8));
      frame.data.push_back(8'(times[i]));
    end
    frame.pad();
    return frame;
  endfunction

  static function slb_rx_frame pause(int port, int time_quanta);
    slb_rx_frame frame = new();
    frame.port = port;
    frame.header(PFC_DESTINATION, MAC_CONTROL_TYPE, PAUSE_OPCODE);
    frame.data.push_back(8'(time_quanta >> 8));
    frame.data.push_back(8'(time_quanta));
    frame.pad();
    return frame;
  endfunction

  // a frame from its bytes, as a test file gives them
  static function slb_rx_frame of_bytes(int port, byte unsigned bytes[$]);
    slb_rx_frame frame = new();
    frame.port = port;
    frame.data = bytes;
    return frame;
  endfunction

  // spoils a good pfc frame so that the given check rejects it, and no earlier one
  function void spoil(int reason, slb_rand rng);
    intended_reason = reason;
    case (reason)
      1: begin
        bad = 1;
        bad_beat = rng.range(0, (FRAME_BYTES + 7) / 8 - 1);
      end
      2: begin
        case (rng.range(0, 3))
          0: pad(FRAME_BYTES - rng.range(1, 20));
          1: pad(FRAME_BYTES + rng.range(1, 3));
          2: pad(FRAME_BYTES + 4);
          default: pad(rng.range(64, 100));
        endcase
      end
      3: begin
        int index = rng.range(0, 5);
        data[index] = data[index] ^ 8'(1 << rng.range(0, 7));
      end
      4: begin
        int value = rng.chance(50) ? 'h0800 : ('h8808 ^ (1 << rng.range(0, 15)));
        data[12] = 8'(value >> 8);
        data[13] = 8'(value);
      end
      5: begin
        int value;
        case (rng.range(0, 3))
          0: value = 0;
          1: value = 'h0102;
          2: value = 'h0002;
          default: value = 'h0101 ^ (1 << rng.range(9, 15));
        endcase
        data[14] = 8'(value >> 8);
        data[15] = 8'(value);
      end
      default: ;
    endcase
  endfunction

  // beats with their keep bits; byte i always travels in beat i / 8
  function void make_beats(slb_rand rng);
    int beats = (data.size() + 7) / 8;
    int total = data.size();
    if (beats == 0) beats = 1;
    if (keep_mode == KEEP_EXTRA_BEAT) beats++;
    beat_data.delete();
    beat_keep.delete();
    for (int b = 0; b < beats; b++) begin
      bit [63:0] word = 64'(rng.next());
      for (int i = 0; i < 8; i++) if (b * 8 + i < data.size()) word[8*i+:8] = data[b*8+i];
      beat_data.push_back(word);
      beat_keep.push_back(8'h00);
    end
    if (keep_mode == KEEP_PACKED) begin
      for (int i = 0; i < total; i++) beat_keep[i/8][i%8] = 1'b1;
    end else begin
      // the same number of keep bits, spread at random over every beat
      int left = total;
      while (left > 0) begin
        int position = rng.range(0, beats * 8 - 1);
        if (beat_keep[position/8][position%8]) continue;
        beat_keep[position/8][position%8] = 1'b1;
        left--;
      end
    end
  endfunction

  function string sprint();
    string text = $sformatf("port %0d opcode 0x%04h cev %08b len %0d", port, opcode(), vector(),
                            length());
    if (opcode() == PFC_OPCODE) for (int i = 0; i < 8; i++) text = {text, $sformatf(" %0d", pause_time(i))};
    else if (opcode() == PAUSE_OPCODE) text = {text, $sformatf(" time %0d", pause_time(0))};
    if (bad) text = {text, " bad"};
    return text;
  endfunction
endclass
