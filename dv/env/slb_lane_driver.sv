class slb_lane_beat #(type ITEM_T = slb_adm_item);
  ITEM_T lane[3];
endclass

virtual class slb_lane_driver #(type ITEM_T = slb_adm_item);
  slb_vif vif;
  slb_rand rng;
  int num_ports;
  int num_prios;
  int port_w;
  int prio_w;
  string kind;

  // lanes still to drive, by clock
  slb_lane_beat #(ITEM_T) schedule[longint];

  // idle lanes carry random fields so a valid bit is never inferred from them
  bit noisy_idle = 1;
  longint sent;

  // fields of the clock being driven
  logic [2:0] valid;
  logic [47:0] in_port;
  logic [47:0] prio;
  logic [47:0] eg_port;
  logic [47:0] tc;
  logic [3*8-1:0] cells;

  function new(slb_vif vif, int num_ports, int num_prios, slb_rand rng, string kind);
    this.vif = vif;
    this.num_ports = num_ports;
    this.num_prios = num_prios;
    this.rng = rng;
    this.kind = kind;
    port_w = (num_ports > 1) ? $clog2(num_ports) : 1;
    prio_w = (num_prios > 1) ? $clog2(num_prios) : 1;
  endfunction

  function void put(longint clock, int lane, ITEM_T item);
    if (!schedule.exists(clock)) schedule[clock] = new();
    if (schedule[clock].lane[lane] != null)
      $display("%m: %s lane %0d at clock %0d scheduled twice, the later one is kept", kind, lane,
               clock);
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

  // fields of one kind of lane only, for an item or an idle lane (null)
  virtual function void lane_extra(int lane, ITEM_T item);
  endfunction

  pure virtual function void write_pins();

  // called right after the posedge that starts the clock
  function void drive(longint clock);
    slb_lane_beat #(ITEM_T) beat = null;
    valid = '0;
    in_port = '0;
    prio = '0;
    eg_port = '0;
    tc = '0;
    cells = '0;

    if (schedule.exists(clock)) begin
      beat = schedule[clock];
      schedule.delete(clock);
    end
    for (int k = 0; k < 3; k++) begin
      ITEM_T item = (beat != null) ? beat.lane[k] : null;
      if (item != null) begin
        valid[k] = 1'b1;
        in_port = place(in_port, k, port_w, item.in_port);
        prio = place(prio, k, prio_w, item.prio);
        eg_port = place(eg_port, k, port_w, item.eg_port);
        tc = place(tc, k, prio_w, item.tc);
        cells[k*8+:8] = 8'(item.cells);
        lane_extra(k, item);
        item.req_clock = clock;
        item.lane = k;
        sent++;
      end else if (noisy_idle) begin
        in_port = place(in_port, k, port_w, rng.range(0, num_ports - 1));
        prio = place(prio, k, prio_w, rng.range(0, num_prios - 1));
        eg_port = place(eg_port, k, port_w, rng.range(0, num_ports - 1));
        tc = place(tc, k, prio_w, rng.range(0, num_prios - 1));
        cells[k*8+:8] = 8'(rng.range(0, 255));
        lane_extra(k, null);
      end else begin
        lane_extra(k, null);
      end
    end
    write_pins();
  endfunction
endclass
