class slb_rel_driver;
  virtual slb_if vif;
  slb_rand rng;
  int num_ports;
  int num_prios;
  int port_w;
  int prio_w;

  // lanes still to drive, by clock
  slb_rel_beat schedule[longint];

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

  function void put(longint clock, int lane, slb_rel_item item);
    if (!schedule.exists(clock)) schedule[clock] = new();
    if (schedule[clock].lane[lane] != null)
      $display("%m: release lane %0d at clock %0d scheduled twice, the later one is kept",
               lane, clock);
    schedule[clock].lane[lane] = item;
  endfunction

  function longint last_clock();
    longint last = -1;
    foreach (schedule[c]) if (c > last) last = c;
    return last;
  endfunction

  function void drive(longint clock);
    logic [2:0] valid = '0;
    logic [47:0] in_port = '0;
    logic [47:0] prio = '0;
    logic [47:0] eg_port = '0;
    logic [47:0] tc = '0;
    logic [3*8-1:0] cells = '0;
    logic [2:0] ect = '0;
    logic [2:0] discard = '0;
    slb_rel_beat beat = null;

    if (schedule.exists(clock)) begin
      beat = schedule[clock];
      schedule.delete(clock);
    end
    for (int k = 0; k < 3; k++) begin
      slb_rel_item item = (beat != null) ? beat.lane[k] : null;
      if (item != null) begin
        valid[k] = 1'b1;
        in_port = slb_adm_driver::place(in_port, k, port_w, item.in_port);
        prio = slb_adm_driver::place(prio, k, prio_w, item.prio);
        eg_port = slb_adm_driver::place(eg_port, k, port_w, item.eg_port);
        tc = slb_adm_driver::place(tc, k, prio_w, item.tc);
        cells[k*8+:8] = 8'(item.cells);
        ect[k] = item.ect;
        discard[k] = item.discard;
        item.req_clock = clock;
        item.lane = k;
        sent++;
      end else if (noisy_idle) begin
        in_port = slb_adm_driver::place(in_port, k, port_w, rng.range(0, num_ports - 1));
        prio = slb_adm_driver::place(prio, k, prio_w, rng.range(0, num_prios - 1));
        eg_port = slb_adm_driver::place(eg_port, k, port_w, rng.range(0, num_ports - 1));
        tc = slb_adm_driver::place(tc, k, prio_w, rng.range(0, num_prios - 1));
        cells[k*8+:8] = 8'(rng.range(0, 255));
        ect[k] = rng.chance(50);
        discard[k] = rng.chance(50);
      end
    end

    vif.rel_req_valid <= valid;
    vif.rel_req_in_port <= $bits(vif.rel_req_in_port)'(in_port);
    vif.rel_req_prio <= $bits(vif.rel_req_prio)'(prio);
    vif.rel_req_eg_port <= $bits(vif.rel_req_eg_port)'(eg_port);
    vif.rel_req_tc <= $bits(vif.rel_req_tc)'(tc);
    vif.rel_req_cells <= cells;
    vif.rel_req_ect <= ect;
    vif.rel_req_discard <= discard;
  endfunction
endclass
