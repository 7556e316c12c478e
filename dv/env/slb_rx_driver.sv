// mac control frames on the receive stream, one beat a clock while the block is ready
class slb_rx_driver;
  slb_vif vif;
  slb_rand rng;
  int num_ports;
  int port_w;

  slb_rx_frame pending[$];
  slb_rx_frame current;
  int beat;
  int gap_left;

  // percent of clocks with a random gap between beats
  int gap_percent = 0;

  // the frame cut by a reset is dropped, and the next one starts from its first beat
  bit drop_on_reset = 1;

  longint frames_sent;
  longint frames_cut;
  slb_rx_frame sent[$];

  function new(slb_vif vif, int num_ports, slb_rand rng);
    this.vif = vif;
    this.num_ports = num_ports;
    this.rng = rng;
    port_w = (num_ports > 1) ? $clog2(num_ports) : 1;
  endfunction

  function void put(slb_rx_frame frame);
    if (frame.beat_data.size() == 0) frame.make_beats(rng);
    pending.push_back(frame);
  endfunction

  function void drop_all();
    pending.delete();
    current = null;
  endfunction

  function bit idle();
    return current == null && pending.size() == 0;
  endfunction

  // called right after the posedge that starts the clock
  function void drive(longint clock);
    bit valid = 0;
    if (current == null && pending.size() > 0) begin
      current = pending.pop_front();
      beat = 0;
      gap_left = current.gap_before;
    end
    if (current != null) begin
      if (gap_left > 0) gap_left--;
      else if (beat > 0 && rng.chance(gap_percent)) valid = 0;
      else valid = 1;
    end

    if (valid) begin
      bit last = beat == current.beat_data.size() - 1;
      bit flag = current.bad && beat == current.bad_beat;
      vif.rx_tvalid <= 1'b1;
      vif.rx_tdata <= current.beat_data[beat];
      vif.rx_tkeep <= current.beat_keep[beat];
      vif.rx_tlast <= last;
      // every beat names the port, only the first one counts
      vif.rx_tuser <= $bits(vif.rx_tuser)'((int'(flag) << port_w) | current.port);
    end else begin
      vif.rx_tvalid <= 1'b0;
      vif.rx_tdata <= {rng.next()};
      vif.rx_tkeep <= 8'(rng.next());
      vif.rx_tlast <= 1'(rng.next());
      vif.rx_tuser <= $bits(vif.rx_tuser)'(rng.next());
    end
  endfunction

  // called at the negedge, where a taken beat is seen
  function void sample(longint clock);
    if (vif.rst_n !== 1'b1) begin
      if (current != null && beat > 0 && drop_on_reset) begin
        current.aborted = 1;
        frames_cut++;
        current = null;
      end
      return;
    end
    if (current == null || vif.rx_tvalid !== 1'b1 || vif.rx_tready !== 1'b1) return;
    if (beat == 0) current.first_clock = clock;
    beat++;
    if (beat == current.beat_data.size()) begin
      current.last_clock = clock;
      sent.push_back(current);
      frames_sent++;
      current = null;
    end
  endfunction
endclass

// frames taken by the block, rebuilt from the stream as the specification reads it
class slb_rx_monitor;
  slb_vif vif;
  int num_ports;
  int port_w;

  bit in_frame;
  slb_rx_frame building;
  slb_rx_frame frames[$];
  longint beats;
  longint dropped;

  function new(slb_vif vif, int num_ports);
    this.vif = vif;
    this.num_ports = num_ports;
    port_w = (num_ports > 1) ? $clog2(num_ports) : 1;
  endfunction

  function void sample(longint clock);
    logic [63:0] word;
    if (vif.rst_n !== 1'b1 || vif.ready !== 1'b1) begin
      if (in_frame) dropped++;
      in_frame = 0;
      return;
    end
    if (vif.rx_tvalid !== 1'b1 || vif.rx_tready !== 1'b1) return;
    beats++;
    if (!in_frame) begin
      building = new();
      building.port = int'(vif.rx_tuser) & ((1 << port_w) - 1);
      building.first_clock = clock;
      in_frame = 1;
    end
    if (vif.rx_tuser[port_w] === 1'b1) building.bad = 1;
    word = vif.rx_tdata;
    building.beat_data.push_back(word);
    building.beat_keep.push_back(vif.rx_tkeep);
    for (int i = 0; i < 8; i++) building.data.push_back(word[8*i+:8]);
    if (vif.rx_tlast === 1'b1) begin
      building.last_clock = clock;
      frames.push_back(building);
      in_frame = 0;
    end
  endfunction
endclass
