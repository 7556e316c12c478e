class slb_mac_model;
  slb_vif vif;
  slb_rand rng;
  int num_ports;
  int num_prios;

  // percent of clocks with pfc_req_ready low, per port
  int backpressure[];

  // clocks left with ready forced low, per port
  int stall_left[];

  // Longest data frame on the wire in clocks, per port, 0 for none. A request waits
  // for the rest of the frame in progress, 1 to frame_clocks clocks, before ready.
  int frame_clocks[];

  // clocks of that wait still to come, -1 while no request waits
  int frame_left[];
  longint wait_start[];
  int waits;
  int longest_wait;

  // frames taken, per port and in clock order
  slb_pfc_frame frames[$];
  int frames_of_port[];
  bit keep_frames = 1;

  logic [63:0] ready_now;

  // prints every clock with a request valid
  bit trace;

  function new(slb_vif vif, int num_ports, int num_prios, slb_rand rng);
    this.vif = vif;
    this.num_ports = num_ports;
    this.num_prios = num_prios;
    this.rng = rng;
    backpressure = new[num_ports];
    stall_left = new[num_ports];
    frame_clocks = new[num_ports];
    frame_left = new[num_ports];
    wait_start = new[num_ports];
    foreach (frame_left[p]) frame_left[p] = -1;
    frames_of_port = new[num_ports];
  endfunction

  function void set_backpressure(int port, int percent);
    backpressure[port] = percent;
  endfunction

  function void set_backpressure_all(int percent);
    foreach (backpressure[p]) backpressure[p] = percent;
  endfunction

  // hold ready low on the port for the next clocks
  function void stall(int port, int clocks);
    stall_left[port] = clocks;
  endfunction

  function void set_frame_clocks_all(int clocks);
    foreach (frame_clocks[p]) begin
      frame_clocks[p] = clocks;
      frame_left[p] = -1;
    end
  endfunction

  function void drive(longint clock);
    ready_now = '0;
    for (int p = 0; p < num_ports; p++) begin
      bit on_wire = frame_clocks[p] > 0 && frame_left[p] != 0;
      if (frame_left[p] > 0) frame_left[p]--;
      if (stall_left[p] > 0) stall_left[p]--;
      else if (!on_wire) ready_now[p] = !rng.chance(backpressure[p]);
    end
    vif.pfc_req_ready <= $bits(vif.pfc_req_ready)'(ready_now);
  endfunction

  function void sample(longint clock);
    for (int p = 0; p < num_ports; p++) begin
      if (trace && vif.pfc_req_valid[p] === 1'b1) begin
        string times = "";
        string vector = "";
        for (int i = 0; i < num_prios; i++) begin
          times = {times, $sformatf(" %0d", vif.pfc_req_time[(p*num_prios+i)*16+:16])};
          vector = {$sformatf("%b", vif.pfc_req_cev[p*num_prios+i]), vector};
        end
        $display("[%0d] pfc port %0d valid ready %b cev %s times%s", clock, p, vif.pfc_req_ready[p], vector,
                 times);
      end
      if (frame_clocks[p] > 0) frame_wait(p, clock);
      if (vif.pfc_req_valid[p] === 1'b1 && vif.pfc_req_ready[p] === 1'b1) begin
        frames_of_port[p]++;
        if (keep_frames) begin
          slb_pfc_frame frame = new();
          frame.clock = clock;
          frame.port = p;
          for (int i = 0; i < num_prios; i++) begin
            frame.cev[i] = vif.pfc_req_cev[p*num_prios+i];
            frame.times[i] = vif.pfc_req_time[(p*num_prios+i)*16+:16];
          end
          frames.push_back(frame);
        end
      end
    end
  endfunction

  // the wait starts in the first clock of a request and ends with the frame taken
  function void frame_wait(int p, longint clock);
    bit valid = vif.pfc_req_valid[p] === 1'b1;
    if (valid && vif.pfc_req_ready[p] === 1'b1) begin
      int waited = int'(clock - wait_start[p]);
      waits++;
      if (waited > longest_wait) longest_wait = waited;
      frame_left[p] = -1;
    end else if (valid && frame_left[p] < 0) begin
      int clocks = rng.chance(25) ? frame_clocks[p] : rng.range(1, frame_clocks[p]);
      wait_start[p] = clock;
      frame_left[p] = clocks - 1;
    end else if (!valid && frame_left[p] == 0) begin
      frame_left[p] = -1;
    end
  endfunction

  function int frame_count();
    int total = 0;
    foreach (frames_of_port[p]) total += frames_of_port[p];
    return total;
  endfunction
endclass
