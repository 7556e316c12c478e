// pairs every admission request with the response on its lane 4 clocks later
class slb_adm_monitor;
  slb_vif vif;
  int num_ports;
  int num_prios;
  int port_w;
  int prio_w;

  slb_adm_item in_flight[$];
  slb_adm_item done[$];
  bit keep_done = 1;
  bit trace;

  longint requests;
  longint responses;
  longint admitted;
  longint by_bucket[4];
  longint by_reason[8];
  longint unmatched;
  longint lost;

  function new(slb_vif vif, int num_ports, int num_prios);
    this.vif = vif;
    this.num_ports = num_ports;
    this.num_prios = num_prios;
    port_w = (num_ports > 1) ? $clog2(num_ports) : 1;
    prio_w = (num_prios > 1) ? $clog2(num_prios) : 1;
  endfunction

  static function int field(logic [63:0] vector, int lane, int width);
    return int'((vector >> (lane * width)) & ((64'd1 << width) - 1));
  endfunction

  function void reset();
    in_flight.delete();
  endfunction

  function void sample(longint clock);
    // responses first, then this clock's requests
    for (int k = 0; k < 3; k++) begin
      if (vif.adm_rsp_valid[k] === 1'b1) begin
        slb_adm_item item = null;
        foreach (in_flight[i]) begin
          if (in_flight[i].lane == k && in_flight[i].req_clock == clock - 4) begin
            item = in_flight[i];
            in_flight.delete(i);
            break;
          end
        end
        responses++;
        if (item == null) begin
          unmatched++;
          continue;
        end
        item.rsp_clock = clock;
        item.admit = vif.adm_rsp_admit[k];
        item.bucket = int'(vif.adm_rsp_bucket[k*2+:2]);
        item.reason = int'(vif.adm_rsp_reason[k*3+:3]);
        if (trace) $display("[%0d] adm lane %0d from clock %0d: %s", clock, k, item.req_clock, item.sprint());
        if (item.admit) begin
          admitted++;
          by_bucket[item.bucket]++;
        end else by_reason[item.reason]++;
        if (keep_done) done.push_back(item);
      end
    end

    // a request without its response in its slot is lost
    while (in_flight.size() > 0 && in_flight[0].req_clock < clock - 4) begin
      void'(in_flight.pop_front());
      lost++;
    end

    if (vif.rst_n === 1'b1 && vif.ready === 1'b1) begin
      for (int k = 0; k < 3; k++) begin
        if (vif.adm_req_valid[k] === 1'b1) begin
          slb_adm_item item = new();
          item.num_ports = num_ports;
          item.num_prios = num_prios;
          item.lane = k;
          item.req_clock = clock;
          item.in_port = field(64'(vif.adm_req_in_port), k, port_w);
          item.prio = field(64'(vif.adm_req_prio), k, prio_w);
          item.eg_port = field(64'(vif.adm_req_eg_port), k, port_w);
          item.tc = field(64'(vif.adm_req_tc), k, prio_w);
          item.cells = int'(vif.adm_req_cells[k*8+:8]);
          in_flight.push_back(item);
          requests++;
        end
      end
    end
  endfunction

  // admissions seen so far that match a pg, -1 for any
  function int count(int in_port = -1, int prio = -1, int admit = -1, int bucket = -1,
                     int reason = -1);
    int total = 0;
    foreach (done[i]) begin
      if (in_port >= 0 && done[i].in_port != in_port) continue;
      if (prio >= 0 && done[i].prio != prio) continue;
      if (admit >= 0 && int'(done[i].admit) != admit) continue;
      if (bucket >= 0 && (!done[i].admit || done[i].bucket != bucket)) continue;
      if (reason >= 0 && (done[i].admit || done[i].reason != reason)) continue;
      total++;
    end
    return total;
  endfunction
endclass

// pairs every release request with the response on its lane 6 clocks later
class slb_rel_monitor;
  slb_vif vif;
  int num_ports;
  int num_prios;
  int port_w;
  int prio_w;

  slb_rel_item in_flight[$];
  slb_rel_item done[$];
  bit keep_done = 1;
  bit trace;

  longint requests;
  longint responses;
  longint underflows;
  longint marks;
  longint unmatched;
  longint lost;

  function new(slb_vif vif, int num_ports, int num_prios);
    this.vif = vif;
    this.num_ports = num_ports;
    this.num_prios = num_prios;
    port_w = (num_ports > 1) ? $clog2(num_ports) : 1;
    prio_w = (num_prios > 1) ? $clog2(num_prios) : 1;
  endfunction

  function void reset();
    in_flight.delete();
  endfunction

  function void sample(longint clock);
    for (int k = 0; k < 3; k++) begin
      if (vif.rel_rsp_valid[k] === 1'b1) begin
        slb_rel_item item = null;
        foreach (in_flight[i]) begin
          if (in_flight[i].lane == k && in_flight[i].req_clock == clock - 6) begin
            item = in_flight[i];
            in_flight.delete(i);
            break;
          end
        end
        responses++;
        if (item == null) begin
          unmatched++;
          continue;
        end
        item.rsp_clock = clock;
        item.ce = vif.rel_rsp_ce[k];
        item.uflow = vif.rel_rsp_uflow[k];
        if (trace) $display("[%0d] rel lane %0d from clock %0d: %s", clock, k, item.req_clock, item.sprint());
        if (item.uflow) underflows++;
        if (item.ce) marks++;
        if (keep_done) done.push_back(item);
      end
    end

    while (in_flight.size() > 0 && in_flight[0].req_clock < clock - 6) begin
      void'(in_flight.pop_front());
      lost++;
    end

    if (vif.rst_n === 1'b1 && vif.ready === 1'b1) begin
      for (int k = 0; k < 3; k++) begin
        if (vif.rel_req_valid[k] === 1'b1) begin
          slb_rel_item item = new();
          item.num_ports = num_ports;
          item.num_prios = num_prios;
          item.lane = k;
          item.req_clock = clock;
          item.in_port = slb_adm_monitor::field(64'(vif.rel_req_in_port), k, port_w);
          item.prio = slb_adm_monitor::field(64'(vif.rel_req_prio), k, prio_w);
          item.eg_port = slb_adm_monitor::field(64'(vif.rel_req_eg_port), k, port_w);
          item.tc = slb_adm_monitor::field(64'(vif.rel_req_tc), k, prio_w);
          item.cells = int'(vif.rel_req_cells[k*8+:8]);
          item.ect = vif.rel_req_ect[k];
          item.discard = vif.rel_req_discard[k];
          in_flight.push_back(item);
          requests++;
        end
      end
    end
  endfunction

  function int count(int in_port = -1, int prio = -1, int uflow = -1);
    int total = 0;
    foreach (done[i]) begin
      if (in_port >= 0 && done[i].in_port != in_port) continue;
      if (prio >= 0 && done[i].prio != prio) continue;
      if (uflow >= 0 && int'(done[i].uflow) != uflow) continue;
      total++;
    end
    return total;
  endfunction
endclass
