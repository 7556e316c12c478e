// grants per clock, queue and port, with the bytes of the packets from the queue manager
class slb_sch_grant_monitor;
  slb_sch_qm_model qm;
  int num_ports;
  int num_prios;
  int num_queues;

  // OVERHEAD as last written, added to every normal grant's bytes
  int overhead = 20;

  // since window_start
  longint start_clock;
  longint last_clock;
  int normal_count[];
  int discard_count[];
  longint byte_count[];

  // grants on the lanes by clock, from the first clock
  byte history[$];

  longint total_grants;
  int lane_use[4];

  function new(slb_sch_qm_model qm, int num_ports, int num_prios);
    this.qm = qm;
    this.num_ports = num_ports;
    this.num_prios = num_prios;
    num_queues = num_ports * num_prios;
    normal_count = new[num_queues];
    discard_count = new[num_queues];
    byte_count = new[num_queues];
  endfunction

  function void window_start();
    start_clock = last_clock;
    foreach (normal_count[q]) begin
      normal_count[q] = 0;
      discard_count[q] = 0;
      byte_count[q] = 0;
    end
  endfunction

  // normal and discard grants of q since window_start
  function int grants(int q);
    return normal_count[q] + discard_count[q];
  endfunction

  function int normal_grants(int q);
    return normal_count[q];
  endfunction

  function int discard_grants(int q);
    return discard_count[q];
  endfunction

  function int port_grants(int p);
    int total = 0;
    for (int c = 0; c < num_prios; c++) total += grants(p * num_prios + c);
    return total;
  endfunction

  // bytes of the normal grants of q plus OVERHEAD each, since window_start
  function longint bytes(int q);
    return byte_count[q];
  endfunction

  function longint port_bytes(int p);
    longint total = 0;
    for (int c = 0; c < num_prios; c++) total += bytes(p * num_prios + c);
    return total;
  endfunction

  // clocks sampled since window_start
  function int clocks();
    return int'(last_clock - start_clock);
  endfunction

  // grants on the lanes at that clock
  function int lane_grants(int clock);
    if (clock < 0 || clock >= history.size()) return 0;
    return history[clock];
  endfunction

  // called at the negedge, after the queue manager has sampled the grants
  function void sample(longint clock);
    while (history.size() < clock) history.push_back(0);
    history.push_back(byte'(qm.last_grants.size()));
    last_clock = clock;
    lane_use[qm.last_grants.size()]++;
    foreach (qm.last_grants[i]) begin
      slb_sch_grant grant = qm.last_grants[i];
      total_grants++;
      if (grant.discard) discard_count[grant.queue]++;
      else begin
        normal_count[grant.queue]++;
        byte_count[grant.queue] += grant.bytes + overhead;
      end
    end
  endfunction
endclass
