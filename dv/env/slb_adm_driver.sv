class slb_adm_driver;
  virtual slb_if vif;
  slb_rand rng;
  int num_ports;
  int num_prios;
  int port_w;
  int prio_w;

  // lanes still to drive, by clock
  slb_adm_beat schedule[longint];

  // idle lanes carry random fields so a valid bit is never inferred from them
  bit noisy_idle = 1;
  longint sent;

  function new(virtual slb_if vif, int num_ports, int num_prios, slb_rand rng);
    this.vif = vif;
    this.num_ports = num_ports;
    this.num_prios = num_prios;
    this.rng = rng;
    port_w = (num_ports > 1) ? $clog2(num_ports) : 1;
    prio_w = (num_prios > 1) ? $clog2(num_prios) : 1;
  endfunction

  function void put(longint clock, int lane, slb_adm_item item);
    if (!schedule.exists(clock)) schedule[clock] = new();
    if (schedule[clock].lane[lane] != null)
      $display("%m: admission lane %0d at clock %0d scheduled twice, the later one is kept",
               lane, clock);
    schedule[clock].lane[lane] = item;
  endfunction

  function longint last_clock();
    longint last = -1;
    foreach (schedule[c]) if (c > last) last = c;
    return last;
  endfunction

  static function logic [47:0] place(logic [47:0] vector, int lane, int width, int value);
    logic [47:0] mask = (48'd1 << width) - 1;
    vector &= ~(mask << (lane * width));
    vector |= (48'(value) & mask) << (lane * width);
    return vector;
  endfunction

  // called right after the posedge that starts the clock
  function void drive(longint clock);
    logic [2:0] valid = '0;
    logic [47:0] in_port = '0;
    logic [47:0] prio = '0;
    logic [47:0] eg_port = '0;
    logic [47:0] tc = '0;
    logic [3*8-1:0] cells = '0;
    slb_adm_beat beat = null;

    if (schedule.exists(clock)) begin
      beat = schedule[clock];
      schedule.delete(clock);
    end
    for (int k = 0; k < 3; k++) begin
      slb_adm_item item = (beat != null) ? beat.lane[k] : null;
      if (item != null) begin
        valid[k] = 1'b1;
        in_port = place(in_port, k, port_w, item.in_port);
        prio = place(prio, k, prio_w, item.prio);
        eg_port = place(eg_port, k, port_w, item.eg_port);
        tc = place(tc, k, prio_w, item.tc);
        cells[k*8+:8] = 8'(item.cells);
        item.req_clock = clock;
        item.lane = k;
        sent++;
      end else if (noisy_idle) begin
        in_port = place(in_port, k, port_w, rng.range(0, num_ports - 1));
        prio = place(prio, k, prio_w, rng.range(0, num_prios - 1));
        eg_port = place(eg_port, k, port_w, rng.range(0, num_ports - 1));
        tc = place(tc, k, prio_w, rng.range(0, num_prios - 1));
        cells[k*8+:8] = 8'(rng.range(0, 255));
      end
    end

    vif.adm_req_valid <= valid;
    vif.adm_req_in_port <= $bits(vif.adm_req_in_port)'(in_port);
    vif.adm_req_prio <= $bits(vif.adm_req_prio)'(prio);
    vif.adm_req_eg_port <= $bits(vif.adm_req_eg_port)'(eg_port);
    vif.adm_req_tc <= $bits(vif.adm_req_tc)'(tc);
    vif.adm_req_cells <= cells;
  endfunction
endclass
