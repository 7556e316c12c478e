import slb_sch_reg_pkg::*;

// queue manager of the packet buffer: holds the packets, presents the enqueue
// lanes, dequeues on every grant and answers it with one report
class slb_sch_qm_model;
  slb_sch_vif vif;
  slb_sch_rand rng;
  int num_queues;
  int queue_w;

  // report latency in clocks from the grant on the lanes
  int lat_min = 1;
  int lat_max = 29;

  // chance that a grant takes the latency of the grant before it in the same
  // clock, so that several reports of one queue meet in one clock
  int lat_repeat_pct = 30;

  // chance that an enqueue lane is left idle in a clock with packets waiting
  int enq_idle_pct = 0;

  bit allow_bad_reports;
  bit trace;

  // a taken packet beyond this many held in its queue is lost, as the
  // scheduler's count saturates; exact only while the queue has no candidate
  int count_limit = 65535;

  // packets taken by the scheduler and not yet granted, per queue
  int held[][$];

  // enqueues waiting for a lane, and the lanes presented in this clock
  slb_sch_packet waiting[$];
  int enq_presented;

  // reports by due clock, and the lanes presented in this clock
  slb_sch_report reports[$];
  int rpt_presented;
  longint report_order;

  // grants of the last sampled clock, and the lengths of every granted packet per queue
  slb_sch_grant last_grants[$];
  slb_sch_report last_reports[$];
  int granted_bytes[][$];
  bit granted_discard[][$];

  // totals
  longint enqueued;
  longint taken;
  longint overflow_lost;
  longint grants;
  longint discards;
  longint reports_sent;
  longint injected;
  longint phantom_grants;
  longint lost_at_reset;
  int resets;

  // reports owed for grants issued before the last reset, dropped by that reset
  slb_sch_report stale_reports[$];

  longint clock;
  bit in_reset;

  function new(slb_sch_vif vif, int num_queues, int queue_w, slb_sch_rand rng);
    this.vif = vif;
    this.num_queues = num_queues;
    this.queue_w = queue_w;
    this.rng = rng;
    held = new[num_queues];
    granted_bytes = new[num_queues];
    granted_discard = new[num_queues];
  endfunction

  // appends a packet to queue q, presented on the next free enqueue lane
  function void enqueue(int q, int bytes);
    slb_sch_packet packet = new(q, bytes);
    if (q < 0 || q >= num_queues) $error("qm: enqueue to queue %0d of %0d", q, num_queues);
    waiting.push_back(packet);
    enqueued++;
  endfunction

  // packets of q not yet granted, presented or waiting for a lane
  function int backlog(int q);
    int total = held[q].size();
    foreach (waiting[i]) if (waiting[i].queue == q) total++;
    return total;
  endfunction

  function int total_backlog();
    int total = waiting.size();
    foreach (held[q]) total += held[q].size();
    return total;
  endfunction

  function int reports_owed();
    return reports.size();
  endfunction

  function bit idle();
    return waiting.size() == 0 && reports.size() == 0 && total_backlog() == 0;
  endfunction

  // a report that answers no grant of this model, presented at the clock
  // given or as soon as a lane is free
  function void inject_report(int q, int bytes, bit discard, longint at = -1);
    slb_sch_report report = new();
    if (!allow_bad_reports) $error("qm: injected report on queue %0d without allow_bad_reports", q);
    report.due = (at < 0) ? clock + 1 : at;
    report.grant_clock = -1;
    report.queue = q;
    report.bytes = bytes;
    report.discard = discard;
    report.injected = 1;
    add_report(report);
    injected++;
  endfunction

  local function void add_report(slb_sch_report report);
    int at = reports.size();
    report.order = report_order++;
    while (at > 0 && reports[at - 1].due > report.due) at--;
    reports.insert(at, report);
  endfunction

  // drops the last packets of a queue, which the scheduler has lost in an
  // overflow that this model cannot see, such as one by a cancel
  function void drop_tail(int q, int packets);
    repeat (packets) begin
      if (held[q].size() == 0) break;
      void'(held[q].pop_back());
      overflow_lost++;
    end
  endfunction

  // the queue manager is reset with the scheduler
  function void reset();
    if (!in_reset) begin
      foreach (held[q]) begin
        lost_at_reset += held[q].size();
        held[q].delete();
      end
      foreach (reports[i]) if (!reports[i].injected) stale_reports.push_back(reports[i]);
      reports.delete();
      resets++;
    end
    waiting.delete();
    in_reset = 1;
    enq_presented = 0;
    rpt_presented = 0;
  endfunction

  // called right after the posedge that starts the clock
  function void drive(longint clock);
    logic [2:0] enq_valid = '0;
    logic [2:0] rpt_valid = '0;
    logic [2:0] rpt_discard;
    logic [3*QUEUE_W-1:0] enq_queue;
    logic [3*QUEUE_W-1:0] rpt_queue;
    logic [3*14-1:0] rpt_bytes;

    this.clock = clock;
    enq_queue = (3*QUEUE_W)'(rng.next());
    rpt_queue = (3*QUEUE_W)'(rng.next());
    rpt_bytes = 42'(rng.next());
    rpt_discard = 3'(rng.next());

    // enqueues in fifo order on a random choice of lanes
    enq_presented = 0;
    for (int lane = 0; lane < 3; lane++) begin
      if (enq_presented < waiting.size() && !rng.chance(enq_idle_pct)) begin
        enq_valid[lane] = 1'b1;
        for (int b = 0; b < queue_w; b++) enq_queue[lane*queue_w+b] = waiting[enq_presented].queue[b];
        enq_presented++;
      end
    end

    // due reports, in due order
    rpt_presented = 0;
    for (int lane = 0; lane < 3; lane++) begin
      if (rpt_presented < reports.size() && reports[rpt_presented].due <= clock) begin
        slb_sch_report report = reports[rpt_presented];
        rpt_valid[lane] = 1'b1;
        for (int b = 0; b < queue_w; b++) rpt_queue[lane*queue_w+b] = report.queue[b];
        rpt_bytes[lane*14+:14] = 14'(report.bytes);
        rpt_discard[lane] = report.discard;
        rpt_presented++;
      end
    end

    vif.enq_valid <= enq_valid;
    vif.enq_queue <= enq_queue;
    vif.rpt_valid <= rpt_valid;
    vif.rpt_queue <= rpt_queue;
    vif.rpt_bytes <= rpt_bytes;
    vif.rpt_discard <= rpt_discard;
  endfunction

  // called at the negedge: lanes taken, grants answered
  function void sample(longint clock);
    int latency;
    last_grants.delete();
    last_reports.delete();
    if (vif.rst_n !== 1'b1) begin
      reset();
      return;
    end
    in_reset = 0;

    // lanes are taken only while ready is high
    if (vif.ready === 1'b1) begin
      repeat (enq_presented) begin
        slb_sch_packet packet = waiting.pop_front();
        taken++;
        if (held[packet.queue].size() >= count_limit) overflow_lost++;
        else held[packet.queue].push_back(packet.bytes);
      end
      repeat (rpt_presented) begin
        slb_sch_report report = reports.pop_front();
        reports_sent++;
        last_reports.push_back(report);
        if (trace) $display("[%0d] qm report %s", clock, report.sprint());
      end
    end
    enq_presented = 0;
    rpt_presented = 0;

    latency = rng.range(lat_min, lat_max);
    for (int lane = 0; lane < 3; lane++) begin
      if (vif.gnt_valid[lane] === 1'b1) begin
        slb_sch_grant grant = new();
        slb_sch_report report = new();
        grant.clock = clock;
        grant.lane = lane;
        grant.queue = 0;
        for (int b = 0; b < queue_w; b++) grant.queue[b] = vif.gnt_queue[lane*queue_w+b];
        grant.discard = vif.gnt_discard[lane];
        if (grant.queue >= num_queues || held[grant.queue].size() == 0) begin
          phantom_grants++;
          $error("qm: grant at clock %0d lane %0d for queue %0d, which holds no packet", clock, lane, grant.queue);
          continue;
        end
        grant.bytes = held[grant.queue].pop_front();
        last_grants.push_back(grant);
        granted_bytes[grant.queue].push_back(grant.bytes);
        granted_discard[grant.queue].push_back(grant.discard);
        grants++;
        if (grant.discard) discards++;
        if (trace) $display("[%0d] qm grant %s", clock, grant.sprint());

        if (!rng.chance(lat_repeat_pct)) latency = rng.range(lat_min, lat_max);
        report.due = clock + latency;
        report.queue = grant.queue;
        report.bytes = grant.bytes;
        report.discard = grant.discard;
        report.grant_clock = clock;
        add_report(report);
      end
    end
  endfunction
endclass
