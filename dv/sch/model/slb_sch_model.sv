// values of the scheduler's ports in one clock, as plain integers
class slb_sch_pins;
  localparam int NUM_LANES = 3;
  localparam int MAX_QUEUES = 128;

  // inputs
  bit rst_n;
  bit enq_valid[NUM_LANES];
  int enq_queue[NUM_LANES];
  bit [MAX_QUEUES-1:0] eligible;
  bit [MAX_QUEUES-1:0] flush;
  bit rpt_valid[NUM_LANES];
  int rpt_queue[NUM_LANES];
  int rpt_bytes[NUM_LANES];
  bit rpt_discard[NUM_LANES];
  bit psel;
  bit penable;
  bit pwrite;
  int paddr;
  bit [31:0] pwdata;
  bit [3:0] pstrb;

  // outputs
  bit gnt_valid[NUM_LANES];
  int gnt_queue[NUM_LANES];
  bit gnt_discard[NUM_LANES];
  bit pready;
  bit [31:0] prdata;
  bit pslverr;
  bit ready;
  bit irq;

  function void clear_outputs();
    for (int k = 0; k < NUM_LANES; k++) begin
      gnt_valid[k]   = 0;
      gnt_queue[k]   = 0;
      gnt_discard[k] = 0;
    end
    pready = 0;
    prdata = 0;
    pslverr = 0;
    ready = 0;
    irq = 0;
  endfunction
endclass

// the scheduler, one clock per step
class slb_sch_model;
  localparam int NUM_LANES = slb_sch_pins::NUM_LANES;
  localparam int MAX_QUEUES = slb_sch_pins::MAX_QUEUES;
  localparam int MAX_PRIOS = 8;
  localparam int READY_DELAY = 3;

  localparam int COUNT_MAX = 65535;
  localparam int OUT_LIMIT = 64;
  localparam int DEFICIT_MAX = (1 << 23) - 1;
  localparam int DEFICIT_MIN = -(1 << 23);
  localparam int RATE_FRAC_W = 16;
  localparam longint BUCKET_MIN = -(longint'(1) << 37);

  // reset values
  localparam bit [31:0] ID_VALUE = 32'h534C_5301;
  localparam int OVERHEAD_RESET = 20;
  localparam int QUANTUM_RESET = 2048;
  localparam int QUANTUM_MIN = 256;
  localparam int EST_RESET = 1024;
  localparam int RATE_RESET = 'h682AAB;
  localparam int BURST_RESET = 16384;

  // interrupt causes
  localparam int INT_ENQ_FULL = 0;
  localparam int INT_RPT_UNEXPECTED = 1;
  localparam int INT_RPT_ZERO = 2;

  // pick kinds, numbered as the port unit's pick_kind
  localparam int PICK_NONE = -1;
  localparam int PICK_FLUSH = 0;
  localparam int PICK_STRICT = 1;
  localparam int PICK_CREDIT = 2;
  localparam int PICK_ROUND = 3;

  // register kinds and fields
  localparam int REG_NONE = 0;
  localparam int REG_ID = 1;
  localparam int REG_PARAMS = 2;
  localparam int REG_OVERHEAD = 3;
  localparam int REG_INT_STATUS = 4;
  localparam int REG_INT_ENABLE = 5;
  localparam int REG_STAT_CLEAR = 6;
  localparam int REG_PORT = 7;
  localparam int REG_QUEUE = 8;
  localparam int REG_STAT_NORMAL = 9;
  localparam int REG_STAT_DISCARD = 10;
  localparam int REG_STAT_BYTES = 11;

  localparam int PORT_SHAPER = 0;
  localparam int PORT_RATE = 1;
  localparam int PORT_BURST = 2;
  localparam int PORT_BUCKET = 3;

  localparam int Q_CFG = 0;
  localparam int Q_QUANTUM = 1;
  localparam int Q_ESTIMATE = 2;
  localparam int Q_RATE = 3;
  localparam int Q_BURST = 4;
  localparam int Q_STATE = 5;
  localparam int Q_DEFICIT = 6;
  localparam int Q_BUCKET = 7;

  int num_ports;
  int num_prios;
  int num_queues;

  // clock index of the state held, counted by step
  longint now;

  // reset and ready
  int clocks_out_of_reset;
  bit is_ready;

  // queues
  int count[];
  int outstanding[];
  int deficit[];

  // buckets, queues first and then ports, each with the clock its value belongs to
  longint bucket[];
  longint bucket_clock[];

  // ports
  bit cand_valid[];
  int cand_tc[];
  int cand_pkts[];
  int flush_ptr[];
  int dwrr_ptr[];
  int backlog[];
  int num_candidates;
  int grant_ptr;

  // sampled bits and lanes, used at this clock
  bit [MAX_QUEUES-1:0] elig_s1;
  bit [MAX_QUEUES-1:0] flush_s1;
  bit rpt_valid_s1[NUM_LANES];
  int rpt_queue_s1[NUM_LANES];
  int rpt_bytes_s1[NUM_LANES];
  bit rpt_discard_s1[NUM_LANES];

  // grant lanes on the outputs
  bit gnt_valid_s2[NUM_LANES];
  int gnt_queue_s2[NUM_LANES];
  bit gnt_discard_s2[NUM_LANES];

  // registers, shapers indexed as the buckets
  bit q_dwrr[];
  int quantum[];
  int estimate[];
  bit shaper_enable[];
  int rate[];
  int burst[];
  int overhead;
  bit [2:0] int_status;
  bit [2:0] int_enable;

  // statistics
  bit [31:0] stat_normal[];
  bit [31:0] stat_discard[];
  bit [31:0] stat_bytes[];

  // apb slave
  bit apb_wait;
  bit apb_write;
  int apb_addr;
  bit [31:0] apb_wdata;
  bit [3:0] apb_strb;
  bit [31:0] apb_rdata;
  bit apb_error;

  // events of the clock, per queue, kept for the queues in touched only
  bit is_touched[];
  int touched[$];
  int enq_add[];
  int take[];
  int give_back[];
  bit round[];
  int issue_normal[];
  int issue_discard[];
  int accepted[];
  int corr[];
  int bytes_add[];

  // queues whose rules must run in the next clock without an event
  bit is_settling[];
  int settle[$];

  // events of the clock, per port
  bit port_busy[];
  int busy_ports[$];
  int issued[];
  bit issued_discard[];
  bit cancelled[];
  int pick_tc[];
  int pick_pkts[];
  int pick_kind[];
  int port_corr[];
  bit [2:0] raised;

  // totals for the tests, picks per port and kind
  longint picks_total[];
  longint cancels_total[];
  longint enqueued_total[];
  longint lost_total[];
  longint rounds_total[];
  longint unexpected_reports;
  longint zero_reports;

  function new(int ports, int prios);
    int num_shapers;
    num_ports = ports;
    num_prios = prios;
    num_queues = num_ports * num_prios;
    num_shapers = num_queues + num_ports;

    count = new[num_queues];
    outstanding = new[num_queues];
    deficit = new[num_queues];
    bucket = new[num_shapers];
    bucket_clock = new[num_shapers];
    cand_valid = new[num_ports];
    cand_tc = new[num_ports];
    cand_pkts = new[num_ports];
    flush_ptr = new[num_ports];
    dwrr_ptr = new[num_ports];
    backlog = new[num_ports];
    q_dwrr = new[num_queues];
    quantum = new[num_queues];
    estimate = new[num_queues];
    shaper_enable = new[num_shapers];
    rate = new[num_shapers];
    burst = new[num_shapers];
    stat_normal = new[num_queues];
    stat_discard = new[num_queues];
    stat_bytes = new[num_queues];

    is_touched = new[num_queues];
    enq_add = new[num_queues];
    take = new[num_queues];
    give_back = new[num_queues];
    round = new[num_queues];
    issue_normal = new[num_queues];
    issue_discard = new[num_queues];
    accepted = new[num_queues];
    corr = new[num_queues];
    bytes_add = new[num_queues];
    is_settling = new[num_queues];

    port_busy = new[num_ports];
    issued = new[num_ports];
    issued_discard = new[num_ports];
    cancelled = new[num_ports];
    pick_tc = new[num_ports];
    pick_pkts = new[num_ports];
    pick_kind = new[num_ports];
    port_corr = new[num_ports];
    picks_total = new[num_ports * 4];
    cancels_total = new[num_ports];

    enqueued_total = new[num_queues];
    lost_total = new[num_queues];
    rounds_total = new[num_queues];

    now = 0;
    reset();
  endfunction

  function void reset();
    clocks_out_of_reset = 0;
    is_ready = 0;

    for (int q = 0; q < num_queues; q++) begin
      count[q] = 0;
      outstanding[q] = 0;
      deficit[q] = 0;
      q_dwrr[q] = 1;
      quantum[q] = QUANTUM_RESET;
      estimate[q] = EST_RESET;
      stat_normal[q] = 0;
      stat_discard[q] = 0;
      stat_bytes[q] = 0;
      clear_events(q);
      is_touched[q]  = 0;
      is_settling[q] = 0;
    end
    touched.delete();
    settle.delete();

    foreach (bucket[i]) begin
      shaper_enable[i] = 0;
      rate[i] = RATE_RESET;
      burst[i] = BURST_RESET;
      bucket[i] = full(i);
      bucket_clock[i] = now;
    end

    for (int p = 0; p < num_ports; p++) begin
      cand_valid[p] = 0;
      cand_tc[p] = 0;
      cand_pkts[p] = 0;
      flush_ptr[p] = 0;
      dwrr_ptr[p] = 0;
      backlog[p] = 0;
      clear_port_events(p);
      port_busy[p] = 0;
    end
    busy_ports.delete();
    num_candidates = 0;
    grant_ptr = 0;

    elig_s1 = 0;
    flush_s1 = 0;
    for (int k = 0; k < NUM_LANES; k++) begin
      rpt_valid_s1[k]   = 0;
      rpt_queue_s1[k]   = 0;
      rpt_bytes_s1[k]   = 0;
      rpt_discard_s1[k] = 0;
      gnt_valid_s2[k]   = 0;
      gnt_queue_s2[k]   = 0;
      gnt_discard_s2[k] = 0;
    end

    overhead = OVERHEAD_RESET;
    int_status = 0;
    int_enable = 0;
    raised = 0;

    apb_wait = 0;
    apb_write = 0;
    apb_addr = 0;
    apb_wdata = 0;
    apb_strb = 0;
    apb_rdata = 0;
    apb_error = 0;
  endfunction

  function void clear_events(int q);
    enq_add[q] = 0;
    take[q] = 0;
    give_back[q] = 0;
    round[q] = 0;
    issue_normal[q] = 0;
    issue_discard[q] = 0;
    accepted[q] = 0;
    corr[q] = 0;
    bytes_add[q] = 0;
  endfunction

  function void clear_port_events(int p);
    issued[p] = 0;
    issued_discard[p] = 0;
    cancelled[p] = 0;
    pick_tc[p] = -1;
    pick_pkts[p] = 0;
    pick_kind[p] = PICK_NONE;
    port_corr[p] = 0;
  endfunction

  function void touch(int q);
    if (is_touched[q]) return;
    is_touched[q] = 1;
    touched.push_back(q);
  endfunction

  function void touch_port(int p);
    if (port_busy[p]) return;
    port_busy[p] = 1;
    busy_ports.push_back(p);
  endfunction

  function void settle_later(int q);
    if (is_settling[q]) return;
    is_settling[q] = 1;
    settle.push_back(q);
  endfunction

  function int port_of(int q);
    return q / num_prios;
  endfunction

  function int packets_in_candidate(int q);
    int p = q / num_prios;
    if (!cand_valid[p] || cand_tc[p] != q % num_prios) return 0;
    return cand_pkts[p];
  endfunction

  // buckets

  function longint full(int shaper);
    return longint'(burst[shaper]) << RATE_FRAC_W;
  endfunction

  // An idle enabled bucket is brought forward only when it is read. Adding k
  // rates and capping once equals k capped refills, because the rate is never
  // negative and the settings are brought forward before every change.
  function void bucket_sync(int shaper, longint clock);
    longint clocks = clock - bucket_clock[shaper];
    longint value;
    if (clocks <= 0) return;
    if (!shaper_enable[shaper]) value = full(shaper);
    else begin
      value = bucket[shaper] + clocks * longint'(rate[shaper]);
      if (value > full(shaper)) value = full(shaper);
    end
    bucket[shaper] = value;
    bucket_clock[shaper] = clock;
  endfunction

  function bit conforms(int shaper);
    if (!shaper_enable[shaper]) return 1;
    bucket_sync(shaper, now);
    return bucket[shaper] > 0;
  endfunction

  // next value of a bucket charged in this clock, in bytes
  function void bucket_charge(int shaper, longint bytes);
    longint value;
    bucket_sync(shaper, now);
    if (!shaper_enable[shaper]) value = full(shaper);
    else begin
      value = bucket[shaper] + longint'(rate[shaper]) - (bytes <<< RATE_FRAC_W);
      if (value > full(shaper)) value = full(shaper);
      if (value < BUCKET_MIN) value = BUCKET_MIN;
    end
    bucket[shaper] = value;
    bucket_clock[shaper] = now + 1;
  endfunction

  function int saturate_deficit(longint value);
    if (value > longint'(DEFICIT_MAX)) return DEFICIT_MAX;
    if (value < longint'(DEFICIT_MIN)) return DEFICIT_MIN;
    return int'(value);
  endfunction

  // outputs of the current clock
  function void predict_outputs(slb_sch_pins out);
    out.clear_outputs();
    out.ready = 1;
    out.irq   = |(int_status & int_enable);
    for (int k = 0; k < NUM_LANES; k++) begin
      out.gnt_valid[k]   = gnt_valid_s2[k];
      out.gnt_queue[k]   = gnt_queue_s2[k];
      out.gnt_discard[k] = gnt_discard_s2[k];
    end
    out.pready = apb_wait;
    if (apb_wait) begin
      out.prdata  = apb_write ? 0 : apb_rdata;
      out.pslverr = apb_error;
    end
  endfunction

  // one clock: the outputs of the clock into out, then the state of the next clock
  function void step(slb_sch_pins pins, slb_sch_pins out);
    int kind;
    int index;
    int field;
    bit read_only;
    bit write_only;
    bit writing = 0;
    bit [2:0] cleared = 0;

    // reset and the synchronizer clocks after it
    if (!pins.rst_n) begin
      reset();
      out.clear_outputs();
      now++;
      return;
    end
    if (!is_ready) begin
      clocks_out_of_reset++;
      if (clocks_out_of_reset <= READY_DELAY) begin
        elig_s1  = pins.eligible;
        flush_s1 = pins.flush;
        out.clear_outputs();
        now++;
        return;
      end
      is_ready = 1;
    end

    predict_outputs(out);
    raised = 0;

    // apb, read value of the first access clock
    if (apb_wait) begin
      apb_wait = 0;
      if (!apb_error && apb_write) begin
        writing = 1;
        kind = decode(apb_addr, index, field, read_only, write_only);
      end
    end else if (pins.psel && pins.penable) begin
      int access_kind;
      apb_wait = 1;
      apb_write = pins.pwrite;
      apb_addr = pins.paddr;
      apb_wdata = pins.pwdata;
      apb_strb = pins.pstrb;
      access_kind = decode(apb_addr, index, field, read_only, write_only);
      apb_error = access_kind == REG_NONE || (apb_write && read_only);
      apb_rdata = (apb_write || write_only || access_kind == REG_NONE) ? 0 :
          read_reg(access_kind, index, field);
    end

    // the rules, all on the state of this clock
    issue();
    for (int p = 0; p < num_ports; p++) begin
      if (backlog[p] != 0 && port_free(p)) pick(p);
    end
    apply_reports();
    take_enqueues(pins);

    // statistic writes land under the events of the same clock
    if (writing && kind == REG_STAT_CLEAR && apb_wdata[0] && apb_strb[0]) clear_statistics();
    if (writing && kind >= REG_STAT_NORMAL) write_reg(kind, index, field, apb_wdata, apb_strb);

    update_queues();
    update_ports();

    // interrupt causes
    if (writing && kind == REG_INT_STATUS) cleared = apb_wdata[2:0] & {3{apb_strb[0]}};
    int_status = (int_status & ~cleared) | raised;

    // settings, used from the next clock
    if (writing && kind < REG_STAT_NORMAL && kind != REG_INT_STATUS && kind != REG_STAT_CLEAR)
      write_reg(kind, index, field, apb_wdata, apb_strb);

    // input stage
    elig_s1  = pins.eligible;
    flush_s1 = pins.flush;
    for (int k = 0; k < NUM_LANES; k++) begin
      rpt_valid_s1[k]   = pins.rpt_valid[k];
      rpt_queue_s1[k]   = pins.rpt_queue[k];
      rpt_bytes_s1[k]   = pins.rpt_bytes[k];
      rpt_discard_s1[k] = pins.rpt_discard[k];
    end

    now++;
  endfunction

  function bit port_free(int p);
    return !cand_valid[p] || cancelled[p] || issued[p] == cand_pkts[p];
  endfunction

  // the walk of the grant pointer over the candidates
  function void issue();
    int lane = 0;
    int last_port = -1;
    bit last_kept = 0;

    for (int k = 0; k < NUM_LANES; k++) begin
      gnt_valid_s2[k]   = 0;
      gnt_queue_s2[k]   = 0;
      gnt_discard_s2[k] = 0;
    end
    if (num_candidates == 0) return;

    for (int j = 0; j < num_ports; j++) begin
      int p = grant_ptr + j;
      int q;
      int packets;
      bit discard;
      if (p >= num_ports) p -= num_ports;
      if (!cand_valid[p]) continue;
      q = p * num_prios + cand_tc[p];
      touch_port(p);
      if (flush_s1[q]) discard = 1;
      else if (elig_s1[q]) discard = 0;
      else begin
        cancelled[p] = 1;
        give_back[q] = cand_pkts[p];
        touch(q);
        continue;
      end
      if (lane == NUM_LANES) continue;

      packets = cand_pkts[p];
      if (packets > NUM_LANES - lane) packets = NUM_LANES - lane;
      for (int i = 0; i < packets; i++) begin
        gnt_valid_s2[lane]   = 1;
        gnt_queue_s2[lane]   = q;
        gnt_discard_s2[lane] = discard;
        lane++;
      end
      issued[p] = packets;
      issued_discard[p] = discard;
      if (discard) issue_discard[q] = packets;
      else issue_normal[q] = packets;
      touch(q);
      last_port = p;
      last_kept = packets < cand_pkts[p];
    end

    if (last_port >= 0) grant_ptr = last_kept ? last_port : (last_port + 1) % num_ports;
  endfunction

  // the pick of a free port
  function void pick(int p);
    int base = p * num_prios;
    int found = -1;
    int kind = PICK_NONE;
    bit port_conform;
    bit ready_tc[MAX_PRIOS];
    bit any_dwrr = 0;

    touch_port(p);

    // flushed queues, round robin
    for (int i = 0; i < num_prios; i++) begin
      int tc = flush_ptr[p] + i;
      int q;
      if (tc >= num_prios) tc -= num_prios;
      q = base + tc;
      if (flush_s1[q] && count[q] > 0 && outstanding[q] < OUT_LIMIT) begin
        found = tc;
        kind  = PICK_FLUSH;
        break;
      end
    end
    if (found >= 0) flush_ptr[p] = (found + 1) % num_prios;

    // ready queues
    if (found < 0) begin
      port_conform = conforms(num_queues + p);
      if (!port_conform) begin
        pick_kind[p] = PICK_NONE;
        return;
      end
      for (int tc = 0; tc < num_prios; tc++) begin
        int q = base + tc;
        ready_tc[tc] = count[q] > 0 && outstanding[q] < OUT_LIMIT && elig_s1[q] && !flush_s1[q]
            && conforms(q);
        if (ready_tc[tc] && q_dwrr[q]) any_dwrr = 1;
      end

      // strict priority, highest class
      for (int tc = num_prios - 1; tc >= 0; tc--) begin
        if (ready_tc[tc] && !q_dwrr[base+tc]) begin
          found = tc;
          kind  = PICK_STRICT;
          break;
        end
      end

      // dwrr in credit
      if (found < 0 && any_dwrr) begin
        for (int i = 0; i < num_prios; i++) begin
          int tc = dwrr_ptr[p] + i;
          if (tc >= num_prios) tc -= num_prios;
          if (ready_tc[tc] && q_dwrr[base+tc] && deficit[base+tc] > 0) begin
            found = tc;
            kind  = PICK_CREDIT;
            break;
          end
        end
      end

      // a round, then the pick on the deficits after it
      if (found < 0 && any_dwrr) begin
        for (int tc = 0; tc < num_prios; tc++) begin
          if (ready_tc[tc] && q_dwrr[base+tc]) begin
            round[base+tc] = 1;
            touch(base + tc);
          end
        end
        for (int i = 0; i < num_prios; i++) begin
          int tc = dwrr_ptr[p] + i;
          int q;
          if (tc >= num_prios) tc -= num_prios;
          q = base + tc;
          if (ready_tc[tc] && q_dwrr[q] && deficit[q] + quantum[q] > 0) begin
            found = tc;
            kind  = PICK_ROUND;
            break;
          end
        end
      end
      if (found >= 0 && (kind == PICK_CREDIT || kind == PICK_ROUND)) dwrr_ptr[p] = found;
    end

    pick_kind[p] = (found >= 0) ? kind : PICK_NONE;
    if (found < 0) return;
    pick_tc[p] = found;
    pick_pkts[p] = (count[base+found] >= 2) ? 2 : 1;
    take[base+found] = pick_pkts[p];
    touch(base + found);
  endfunction

  // report lanes applied at this clock, in lane order against the outstanding count
  function void apply_reports();
    for (int k = 0; k < NUM_LANES; k++) begin
      int q = rpt_queue_s1[k];
      if (!rpt_valid_s1[k] || q >= num_queues) continue;
      if (rpt_bytes_s1[k] == 0) begin
        raised[INT_RPT_ZERO] = 1;
        zero_reports++;
      end
      if (accepted[q] >= outstanding[q]) begin
        raised[INT_RPT_UNEXPECTED] = 1;
        unexpected_reports++;
        continue;
      end
      accepted[q]++;
      touch(q);
      if (!rpt_discard_s1[k]) begin
        int correction = rpt_bytes_s1[k] + overhead - estimate[q];
        corr[q] += correction;
        port_corr[port_of(q)] += correction;
        touch_port(port_of(q));
        bytes_add[q] += rpt_bytes_s1[k];
      end
    end
  endfunction

  function void take_enqueues(slb_sch_pins pins);
    for (int k = 0; k < NUM_LANES; k++) begin
      int q = pins.enq_queue[k];
      if (!pins.enq_valid[k] || q >= num_queues) continue;
      enq_add[q]++;
      touch(q);
    end
  endfunction

  // counts, deficits, queue buckets and statistics of the queues with events
  function void update_queues();
    int work[$] = touched;

    foreach (settle[i]) begin
      is_settling[settle[i]] = 0;
      if (!is_touched[settle[i]]) work.push_back(settle[i]);
    end
    settle.delete();

    foreach (work[i]) begin
      int q = work[i];
      int p = port_of(q);
      int next_count;
      int next_outstanding;
      int next_deficit;
      bit idle;

      next_count = count[q] - take[q] + give_back[q] + enq_add[q];
      enqueued_total[q] += longint'(enq_add[q]);
      if (next_count > COUNT_MAX) begin
        lost_total[q] += longint'(next_count) - longint'(COUNT_MAX);
        next_count = COUNT_MAX;
        raised[INT_ENQ_FULL] = 1;
      end

      next_outstanding = outstanding[q] + issue_normal[q] + issue_discard[q] - accepted[q];

      idle = count[q] == 0 && outstanding[q] == 0 && packets_in_candidate(q) == 0;
      if (!q_dwrr[q]) next_deficit = 0;
      else if (idle) next_deficit = (deficit[q] > 0) ? 0 : deficit[q];
      else begin
        next_deficit = saturate_deficit(longint'(deficit[q]) + (round[q] ? quantum[q] : 0)
            - longint'(issue_normal[q]) * estimate[q] - corr[q]);
      end
      if (round[q]) rounds_total[q]++;

      if (issue_normal[q] != 0 || corr[q] != 0)
        bucket_charge(q, longint'(issue_normal[q]) * estimate[q] + corr[q]);

      stat_normal[q] += issue_normal[q];
      stat_discard[q] += issue_discard[q];
      stat_bytes[q] += bytes_add[q];

      backlog[p] += next_count - count[q];
      if (is_touched[q] || next_count != count[q] || next_outstanding != outstanding[q]
          || next_deficit != deficit[q])
        settle_later(q);
      count[q] = next_count;
      outstanding[q] = next_outstanding;
      deficit[q] = next_deficit;
    end

    foreach (touched[i]) begin
      clear_events(touched[i]);
      is_touched[touched[i]] = 0;
    end
    touched.delete();
  endfunction

  // candidates and port buckets
  function void update_ports();
    foreach (busy_ports[i]) begin
      int p = busy_ports[i];
      int base = p * num_prios;
      int charge = port_corr[p];

      if (issued[p] != 0 && !issued_discard[p]) charge += issued[p] * estimate[base+cand_tc[p]];
      if ((issued[p] != 0 && !issued_discard[p]) || port_corr[p] != 0)
        bucket_charge(num_queues + p, longint'(charge));

      if (pick_kind[p] != PICK_NONE) picks_total[p*4+pick_kind[p]]++;
      if (cancelled[p]) cancels_total[p]++;

      if (port_free(p)) begin
        if (cand_valid[p]) num_candidates--;
        cand_valid[p] = pick_tc[p] >= 0;
        if (cand_valid[p]) begin
          num_candidates++;
          cand_tc[p]   = pick_tc[p];
          cand_pkts[p] = pick_pkts[p];
        end else begin
          cand_tc[p]   = 0;
          cand_pkts[p] = 0;
        end
      end else cand_pkts[p] -= issued[p];

      clear_port_events(p);
      port_busy[p] = 0;
    end
    busy_ports.delete();
  endfunction

  function void clear_statistics();
    for (int q = 0; q < num_queues; q++) begin
      stat_normal[q]  = 0;
      stat_discard[q] = 0;
      stat_bytes[q]   = 0;
    end
  endfunction

  // register decoder: kind, index, field, read-only and write-only flags
  function int decode(int addr, output int index, output int field, output bit read_only,
                      output bit write_only);
    int word = addr & 'hFFFC;
    index = 0;
    field = 0;
    read_only = 0;
    write_only = 0;

    if (word >= 'h0100 && word < 'h0100 + 'h10 * num_ports) begin
      index = (word - 'h0100) / 'h10;
      field = ((word - 'h0100) % 'h10) / 4;
      read_only = field == PORT_BUCKET;
      return REG_PORT;
    end
    if (word >= 'h1000 && word < 'h1000 + 'h20 * num_queues) begin
      index = (word - 'h1000) / 'h20;
      field = ((word - 'h1000) % 'h20) / 4;
      read_only = field >= Q_STATE;
      return REG_QUEUE;
    end
    if (word >= 'h4000 && word < 'h4000 + 4 * num_queues) begin
      index = (word - 'h4000) / 4;
      return REG_STAT_NORMAL;
    end
    if (word >= 'h4200 && word < 'h4200 + 4 * num_queues) begin
      index = (word - 'h4200) / 4;
      return REG_STAT_DISCARD;
    end
    if (word >= 'h4400 && word < 'h4400 + 4 * num_queues) begin
      index = (word - 'h4400) / 4;
      return REG_STAT_BYTES;
    end

    case (word)
      'h0000: begin
        read_only = 1;
        return REG_ID;
      end
      'h0004: begin
        read_only = 1;
        return REG_PARAMS;
      end
      'h0010:  return REG_OVERHEAD;
      'h0040:  return REG_INT_STATUS;
      'h0044:  return REG_INT_ENABLE;
      'h004C: begin
        write_only = 1;
        return REG_STAT_CLEAR;
      end
      default: return REG_NONE;
    endcase
  endfunction

  function bit [31:0] field_mask(int kind, int field);
    case (kind)
      REG_OVERHEAD: return 32'hFF;
      REG_INT_STATUS, REG_INT_ENABLE: return 32'h7;
      REG_PORT:
      case (field)
        PORT_SHAPER: return 32'h1;
        PORT_RATE: return 32'hFF_FFFF;
        default: return 32'hF_FFFF;
      endcase
      REG_QUEUE:
      case (field)
        Q_CFG: return 32'h3;
        Q_QUANTUM: return 32'hFFFF;
        Q_ESTIMATE: return 32'h3FFF;
        Q_RATE: return 32'hFF_FFFF;
        default: return 32'hF_FFFF;
      endcase
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  // register value during the current clock
  function bit [31:0] read_reg(int kind, int index, int field);
    case (kind)
      REG_ID: return ID_VALUE;
      REG_PARAMS: return {8'd0, 8'(OUT_LIMIT), 8'(num_prios), 8'(num_ports)};
      REG_OVERHEAD: return 32'(overhead);
      REG_INT_STATUS: return 32'(int_status);
      REG_INT_ENABLE: return 32'(int_enable);
      REG_PORT: begin
        int shaper = num_queues + index;
        case (field)
          PORT_SHAPER: return 32'(shaper_enable[shaper]);
          PORT_RATE: return 32'(rate[shaper]);
          PORT_BURST: return 32'(burst[shaper]);
          default: return bucket_bytes(shaper);
        endcase
      end
      REG_QUEUE:
      case (field)
        Q_CFG: return {30'd0, shaper_enable[index], q_dwrr[index]};
        Q_QUANTUM: return 32'(quantum[index]);
        Q_ESTIMATE: return 32'(estimate[index]);
        Q_RATE: return 32'(rate[index]);
        Q_BURST: return 32'(burst[index]);
        Q_STATE:
        return {
          6'd0, 2'(packets_in_candidate(index)), 1'b0, 7'(outstanding[index]), 16'(count[index])
        };
        Q_DEFICIT: return 32'(deficit[index]);
        default: return bucket_bytes(index);
      endcase
      REG_STAT_NORMAL: return stat_normal[index];
      REG_STAT_DISCARD: return stat_discard[index];
      REG_STAT_BYTES: return stat_bytes[index];
      default: return 0;
    endcase
  endfunction

  // write at the end of the completing clock, used by the rules from the next
  function void write_reg(int kind, int index, int field, bit [31:0] data, bit [3:0] strb);
    bit [31:0] bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    bit [31:0] mask = bytes & field_mask(kind, field);
    bit [31:0] value = (read_reg(kind, index, field) & ~mask) | (data & mask);

    case (kind)
      REG_OVERHEAD: overhead = int'(value);
      REG_INT_ENABLE: int_enable = value[2:0];
      REG_PORT: write_shaper(num_queues + index, field, value);
      REG_QUEUE:
      case (field)
        Q_CFG: begin
          write_shaper(index, PORT_SHAPER, {31'd0, value[1]});
          if (q_dwrr[index] != value[0]) settle_later(index);
          q_dwrr[index] = value[0];
        end
        Q_QUANTUM: quantum[index] = (value < QUANTUM_MIN) ? QUANTUM_MIN : int'(value);
        Q_ESTIMATE: estimate[index] = (value == 0) ? 1 : int'(value);
        Q_RATE: write_shaper(index, PORT_RATE, value);
        Q_BURST: write_shaper(index, PORT_BURST, value);
        default: ;
      endcase
      REG_STAT_NORMAL: stat_normal[index] = value;
      REG_STAT_DISCARD: stat_discard[index] = value;
      REG_STAT_BYTES: stat_bytes[index] = value;
      default: ;
    endcase
  endfunction

  // the bucket is brought to the next clock on the old settings first
  function void write_shaper(int shaper, int field, bit [31:0] value);
    bucket_sync(shaper, now + 1);
    case (field)
      PORT_SHAPER: shaper_enable[shaper] = value[0];
      PORT_RATE: rate[shaper] = int'(value);
      default: burst[shaper] = int'(value);
    endcase
  endfunction

  function bit [31:0] bucket_bytes(int shaper);
    bucket_sync(shaper, now);
    return 32'(bucket[shaper] >>> RATE_FRAC_W);
  endfunction

  // state for the tests, as it stands after the last step
  function int queue_count(int q);
    return count[q];
  endfunction

  function int queue_outstanding(int q);
    return outstanding[q];
  endfunction

  function int queue_deficit(int q);
    return deficit[q];
  endfunction

  // bucket with its 16 fraction bits
  function longint queue_bucket(int q);
    bucket_sync(q, now);
    return bucket[q];
  endfunction

  function longint port_bucket(int p);
    bucket_sync(num_queues + p, now);
    return bucket[num_queues+p];
  endfunction

  function bit candidate_valid(int p);
    return cand_valid[p];
  endfunction

  function int candidate_queue(int p);
    return cand_valid[p] ? p * num_prios + cand_tc[p] : -1;
  endfunction

  function int candidate_pkts(int p);
    return cand_valid[p] ? cand_pkts[p] : 0;
  endfunction

  function int candidate_of_queue(int q);
    return packets_in_candidate(q);
  endfunction

  function int queue_quantum(int q);
    return quantum[q];
  endfunction

  function int queue_estimate(int q);
    return estimate[q];
  endfunction

  function bit [31:0] grants_normal(int q);
    return stat_normal[q];
  endfunction

  function bit [31:0] grants_discard(int q);
    return stat_discard[q];
  endfunction

  function bit [31:0] report_bytes(int q);
    return stat_bytes[q];
  endfunction

  function bit [2:0] interrupt_status();
    return int_status;
  endfunction

  // packets the scheduler knows of, per queue, to check conservation
  function int queue_known(int q);
    return count[q] + packets_in_candidate(q) + outstanding[q];
  endfunction
endclass
