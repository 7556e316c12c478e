class slb_egr_base_test extends slb_base_test;
  // a quantum in clocks is QUANTUM_NUM / speed_den at each port speed
  localparam int QUANTUM_NUM = 3072;
  localparam int DEN_50G = 625;
  localparam int DEN_100G = 1250;
  localparam int DEN_400G = 5000;

  // pause tracking on the design's eligibility, one entry per queue
  bit track_pauses;
  int speed_den = DEN_50G;
  bit [31:0] tracked_rx_mode = 32'hAAAA_AAAA;
  int tracked_port_mode;
  bit [31:0] tracked_port_enable = 32'hFFFF_FFFF;
  longint load_f[];
  int load_time[];
  bit load_live[];
  longint next_f[];
  int next_time[];
  bit next_live[];
  int frames_tracked;
  int measured[string];
  bit measured_loads[string];
  int worst_error_num;
  int worst_error_den = 1;
  int special_loads[$];

  // the last clock whose outputs expect_eligible sampled
  longint sampled_clock = -1;

  // frames sent, by the reason the test gives them
  int reasons_sent[7];

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    load_f = new[num_ports * num_prios];
    load_time = new[num_ports * num_prios];
    load_live = new[num_ports * num_prios];
    next_f = new[num_ports * num_prios];
    next_time = new[num_ports * num_prios];
    next_live = new[num_ports * num_prios];
  endfunction

  // registers

  task set_rx_mode_all(int mode);
    bit [31:0] value = 0;
    for (int p = 0; p < 16; p++) value[2*p+:2] = 2'(mode);
    reg_write(REG_RX_MODE, value);
    tracked_rx_mode = value;
  endtask

  task set_rx_mode(bit [31:0] value);
    reg_write(REG_RX_MODE, value);
    tracked_rx_mode = value;
  endtask

  task set_speed_mode(int mode);
    set_port_mode(mode);
    tracked_port_mode = mode;
    case (mode)
      MODE_8X100G: speed_den = DEN_100G;
      MODE_2X400G: speed_den = DEN_400G;
      default: speed_den = DEN_50G;
    endcase
  endtask

  task set_watchdog(bit enable, bit drop, int tick, int limit, int restore);
    reg_write(REG_WD_TICK, 32'(tick));
    reg_write(REG_WD_LIMIT, 32'(limit));
    reg_write(REG_WD_RESTORE, 32'(restore));
    reg_write(REG_WD_CFG, {30'd0, drop, enable});
  endtask

  task set_credits(int rsv_size, int shr_size, int rsv_thr = RST_ELIG_THR, int shr_thr = RST_ELIG_THR);
    reg_write(REG_CRD_RSV_SIZE, 32'(rsv_size));
    for (int p = 0; p < num_ports; p++) reg_write(entry_addr(REG_CRD_SHR_SIZE, p), 32'(shr_size));
    reg_write(REG_ELIG_RSV_THR, 32'(rsv_thr));
    reg_write(REG_ELIG_SHR_THR, 32'(shr_thr));
  endtask

  // reads every credit and pause status register, compared by the scoreboard
  task read_egress_state();
    bit [31:0] data;
    for (int p = 0; p < num_ports; p++) begin
      reg_read(entry_addr(REG_PAUSE_STATE, p), data);
      reg_read(entry_addr(REG_CRD_SHR_USED, p), data);
    end
    for (int q = 0; q < num_ports * num_prios; q++) reg_read(crd_used_addr(q), data);
  endtask

  // waits until the credit driver has returned every cell the block took; the releases of
  // the last clocks reach its fifos a few clocks after they are scheduled
  task wait_credits_home(int limit = 200000);
    int waited = 0;
    wait_clocks(8);
    while (env.crd.outstanding() > 0 && waited++ < limit) wait_clocks(1);
    check(env.crd.outstanding() == 0, $sformatf("%0d cells not returned after %0d clocks", env.crd.outstanding(), limit));
    wait_clocks(10);
  endtask

  // frames

  function slb_rx_frame pfc_frame(int port, bit [7:0] cev, int times[8]);
    return slb_rx_frame::pfc(port, cev, times);
  endfunction

  function slb_rx_frame pfc_one(int port, int prio, int pause);
    int times[8];
    foreach (times[i]) times[i] = 0;
    times[prio] = pause;
    return slb_rx_frame::pfc(port, 8'(1 << prio), times);
  endfunction

  task send(slb_rx_frame frame);
    env.rx.put(frame);
  endtask

  // a stream that takes no beat for stall_limit clocks fails the test and drops its frames
  task wait_stream_idle(int stall_limit = 2000);
    longint taken = env.rx_mon.beats;
    int still = 0;
    while (!env.rx.idle()) begin
      wait_clocks(1);
      if (env.rx_mon.beats != taken) begin
        taken = env.rx_mon.beats;
        still = 0;
      end else if (++still >= stall_limit) begin
        fail($sformatf("receive stream took no beat for %0d clocks", stall_limit));
        env.rx.drop_all();
      end
    end
    wait_clocks(2);
  endtask

  // sends a frame on an idle stream and returns the clock of its last beat
  task send_timed(slb_rx_frame frame, output longint last);
    wait_stream_idle();
    send(frame);
    last = now() + frame.gap_before + frame.beat_data.size();
  endtask

  // sends a frame whose last beat lands at the given clock
  task send_ending_at(slb_rx_frame frame, longint last);
    wait_stream_idle();
    if (frame.beat_data.size() == 0) frame.make_beats(rng);
    if (last - now() - frame.beat_data.size() < 0) begin
      fail($sformatf("frame cannot end at clock %0d, already too late", last));
      return;
    end
    frame.gap_before = int'(last - now() - frame.beat_data.size());
    send(frame);
  endtask

  // the design's eligibility of a queue at a clock, sampled at its falling edge
  task expect_eligible(int q, longint clock, bit want, string what);
    if (clock < now() || (clock == now() && sampled_clock > clock)) begin
      fail($sformatf("%s: clock %0d already past", what, clock));
      return;
    end
    if (sampled_clock != clock) begin
      wait_until(clock);
      wait_sampled();
      sampled_clock = clock;
    end
    check(vif.egr_eligible[q] === want, $sformatf("%s: queue %0d.%0d eligible %b at clock %0d, expected %0d",
                                                  what, q / num_prios, q % num_prios, vif.egr_eligible[q],
                                                  clock, want));
  endtask

  // clocks of a pause of t quanta at the quanta rate of the register value, phase-free
  function longint expiry_clocks(int pause, int qpc);
    return (longint'(pause) * (longint'(1) << 24) + longint'(qpc) - 1) / longint'(qpc);
  endfunction

  // frames the block took, read from the monitor
  function int frames_taken();
    return env.rx_mon.frames.size();
  endfunction

  // the port mode's ports, independent of the model
  function bit port_on(int port);
    if (!tracked_port_enable[port]) return 0;
    case (tracked_port_mode)
      MODE_16X50G: return 1;
      MODE_8X100G: return port % 2 == 0;
      MODE_2X400G: return port == 0 || port == 8;
      default: return 0;
    endcase
  endfunction

  // reject reason of a frame as taken, from the registers this test wrote
  function int reason_of(slb_rx_frame frame);
    int code = frame.opcode();
    int mode = int'(tracked_rx_mode[2*frame.port+:2]);
    if (frame.bad) return REJECT_BAD;
    if (frame.length() != 60) return REJECT_LENGTH;
    for (int i = 0; i < 6; i++)
      if (frame.data[i] != slb_rx_frame::PFC_DESTINATION[(5-i)*8+:8]) return REJECT_DA;
    if (frame.data[12] != 8'h88 || frame.data[13] != 8'h08) return REJECT_ETHERTYPE;
    if (code != 'h0101 && code != 'h0001) return REJECT_OPCODE;
    if (!port_on(frame.port)) return REJECT_MODE;
    if (code == 'h0101 && mode != RX_MODE_PFC) return REJECT_MODE;
    if (code == 'h0001 && mode != RX_MODE_PAUSE) return REJECT_MODE;
    return 0;
  endfunction

  // pause tracking: the first eligible clock after a load of time T by a frame whose last beat
  // was taken at f must be within one clock of f + 2 + T x 3072 / den, and f + 3 for T = 0

  task pause_tracker();
    int next_frame = 0;
    forever begin
      @(env.clock_sampled);
      if (vif.rst_n !== 1'b1) begin
        foreach (load_live[q]) begin
          load_live[q] = 0;
          next_live[q] = 0;
        end
        next_frame = env.rx_mon.frames.size();
        continue;
      end
      while (next_frame < env.rx_mon.frames.size()) begin
        slb_rx_frame frame = env.rx_mon.frames[next_frame];
        next_frame++;
        if (track_pauses && reason_of(frame) == 0) begin
          frames_tracked++;
          for (int i = 0; i < num_prios && i < 8; i++) begin
            int q = frame.port * num_prios + i;
            bit [7:0] vector = frame.vector();
            if (!vector[i]) continue;
            next_f[q] = frame.last_clock;
            next_time[q] = frame.pause_time(i);
            next_live[q] = 1;
          end
        end
      end
      if (!track_pauses) continue;
      for (int q = 0; q < num_ports * num_prios; q++) begin
        if (next_live[q] && now() >= next_f[q] + 3) begin
          load_f[q] = next_f[q];
          load_time[q] = next_time[q];
          load_live[q] = 1;
          next_live[q] = 0;
        end
        if (load_live[q] && vif.egr_eligible[q] === 1'b1) begin
          measure(q, now());
          load_live[q] = 0;
        end
      end
    end
  endtask

  function void measure(int q, longint first_eligible);
    longint clocks = first_eligible - load_f[q] - 2;
    longint error_num = clocks * speed_den - longint'(load_time[q]) * QUANTUM_NUM;
    string key = $sformatf("den %0d", speed_den);
    measured_loads[$sformatf("%0d@%0d", q, load_f[q])] = 1;
    if (load_time[q] == 0) begin
      check(first_eligible == load_f[q] + 3,
            $sformatf("queue %0d.%0d: time 0 of the frame at %0d, eligible only at %0d", q / num_prios,
                      q % num_prios, load_f[q], first_eligible));
      return;
    end
    if (error_num < 0) error_num = -error_num;
    if (error_num * worst_error_den > longint'(worst_error_num) * speed_den) begin
      worst_error_num = int'(error_num);
      worst_error_den = speed_den;
    end
    if (measured.exists(key)) measured[key]++;
    else measured[key] = 1;
    if (load_time[q] == 65535) special_loads.push_back(speed_den);
    check(error_num < speed_den,
          $sformatf("queue %0d.%0d: time %0d of the frame at %0d ends at %0d, ideal %0.2f", q / num_prios,
                    q % num_prios, load_time[q], load_f[q], first_eligible,
                    real'(load_f[q] + 2) + real'(load_time[q]) * QUANTUM_NUM / speed_den));
  endfunction

  function bit pauses_settled();
    foreach (load_live[q]) if (load_live[q] || next_live[q]) return 0;
    return 1;
  endfunction

  task wait_pauses_settled(int limit);
    for (int i = 0; i < limit && !pauses_settled(); i++) wait_clocks(1);
    check(pauses_settled(), $sformatf("pauses still running after %0d clocks", limit));
  endtask
  // scheduler that keeps the contract

  // packets of queue (port, tc) are charged to pg (SEND_IN_PORT, tc)
  localparam int SEND_IN_PORT = 1;
  localparam int SEND_CELLS = 63;
  localparam int FEED_DELAY = 5;

  // queues served, cells each may still admit, and cells admitted and not yet released
  int send_queues[$];
  int feed_budget[int];
  int feed_target = 1200;
  int ready_cells[int];
  int pending_cells[int];
  longint arrive_clock[$];
  int arrive_queue[$];
  int feed_next;
  int send_next;
  bit sending;
  bit scheduler_running;

  // Where the mac is told directly, each release comes back after return_min to return_max
  // clocks, and the cells of a held queue stay in the mac until the test returns them.
  bit direct_returns;
  int return_min;
  int return_max;
  bit hold_queue[int];
  int held_by_mac[int];

  longint sent_cells[int];
  int peak_queues[$];
  longint full_clocks;
  longint blocked_lanes;
  int peak_rsv_used;
  int peak_borrow;
  int peak_shr_used;

  // the clocks after the scoreboard's step decide the lanes of the next clock
  task start_contract_scheduler();
    if (scheduler_running) return;
    scheduler_running = 1;
    fork
      contract_scheduler();
    join_none
  endtask

  task contract_scheduler();
    forever begin
      @(env.sb.stepped);
      if (vif.rst_n !== 1'b1) continue;
      track_peaks();
      while (arrive_clock.size() > 0 && arrive_clock[0] <= now()) begin
        int q = arrive_queue.pop_front();
        void'(arrive_clock.pop_front());
        pending_cells[q] -= SEND_CELLS;
        ready_cells[q] += SEND_CELLS;
      end
      feed_admissions(now() + 1);
      if (sending) send_releases(now() + 1);
    end
  endtask

  function void track_peaks();
    foreach (peak_queues[i]) begin
      int q = peak_queues[i];
      int p = q / num_prios;
      if (sb.model.egress.credit_used(q) > peak_rsv_used) peak_rsv_used = sb.model.egress.credit_used(q);
      if (sb.model.egress.credit_borrow(q) > peak_borrow) peak_borrow = sb.model.egress.credit_borrow(q);
      if (sb.model.egress.shared_used(p) > peak_shr_used) peak_shr_used = sb.model.egress.shared_used(p);
    end
  endfunction

  // 63-cell admissions, round robin over the queues that have budget and room
  function void feed_admissions(longint clock);
    int lanes = 0;
    for (int k = 0; k < 3; k++) begin
      for (int tries = 0; tries < send_queues.size(); tries++) begin
        int q = send_queues[feed_next % send_queues.size()];
        int tc = q % num_prios;
        feed_next++;
        if (feed_budget[q] < SEND_CELLS || ready_cells[q] + pending_cells[q] >= feed_target) continue;
        env.adm.put(clock, lanes, adm_item(SEND_IN_PORT, tc, q / num_prios, tc, SEND_CELLS));
        feed_budget[q] -= SEND_CELLS;
        pending_cells[q] += SEND_CELLS;
        arrive_clock.push_back(clock + FEED_DELAY);
        arrive_queue.push_back(q);
        lanes++;
        break;
      end
    end
  endfunction

  // up to three 63-cell transmitted releases, each to a queue that is eligible in the clock
  function void send_releases(longint clock);
    slb_egress_model egress = sb.model.egress;
    int lanes = 0;
    for (int k = 0; k < 3; k++) begin
      bit waiting = 0;
      for (int tries = 0; tries < send_queues.size(); tries++) begin
        int q = send_queues[send_next % send_queues.size()];
        int tc = q % num_prios;
        send_next++;
        if (ready_cells[q] < SEND_CELLS) continue;
        if (!egress.eligible[q]) begin
          waiting = 1;
          continue;
        end
        env.rel.put(clock, lanes, rel_item(SEND_IN_PORT, tc, q / num_prios, tc, SEND_CELLS));
        ready_cells[q] -= SEND_CELLS;
        sent_cells[q] += SEND_CELLS;
        if (direct_returns && hold_queue[q]) held_by_mac[q] += SEND_CELLS;
        else if (direct_returns) env.crd.return_at(clock + rng.range(return_min, return_max), q, SEND_CELLS);
        lanes++;
        waiting = 0;
        break;
      end
      if (waiting) blocked_lanes++;
    end
    if (lanes == 3) full_clocks++;
  endfunction

  // serves the queues until each has admitted and released its budget
  task serve(int queues[$], int cells_each, int limit = 40000);
    int waited = 0;
    send_queues = queues;
    foreach (queues[i]) begin
      peak_queues.push_back(queues[i]);
      feed_budget[queues[i]] = cells_each - cells_each % SEND_CELLS;
      if (!ready_cells.exists(queues[i])) ready_cells[queues[i]] = 0;
      if (!pending_cells.exists(queues[i])) pending_cells[queues[i]] = 0;
      if (!sent_cells.exists(queues[i])) sent_cells[queues[i]] = 0;
      if (!hold_queue.exists(queues[i])) hold_queue[queues[i]] = 0;
      if (!held_by_mac.exists(queues[i])) held_by_mac[queues[i]] = 0;
    end
    start_contract_scheduler();
    sending = 1;
    while (!served() && waited++ < limit) wait_clocks(1);
    check(served(), $sformatf("queues not served after %0d clocks", limit));
    sending = 0;
    send_queues.delete();
    wait_until(env.rel.last_clock());
    wait_clocks(8);
  endtask

  function bit served();
    foreach (send_queues[i]) begin
      int q = send_queues[i];
      if (feed_budget[q] >= SEND_CELLS || pending_cells[q] > 0 || ready_cells[q] >= SEND_CELLS) return 0;
    end
    return 1;
  endfunction

  function void clear_peaks();
    peak_queues.delete();
    peak_rsv_used = 0;
    peak_borrow = 0;
    peak_shr_used = 0;
  endfunction

  // the mac sends what it held of the queue, up to 255 cells a lane
  task release_held(int q);
    int left = held_by_mac[q];
    hold_queue[q] = 0;
    held_by_mac[q] = 0;
    while (left > 0) begin
      int cells = (left > 255) ? 255 : left;
      env.crd.return_at(now() + 1, q, cells);
      left -= cells;
      wait_clocks(1);
    end
  endtask

  // The reserved term of the eligibility rule, kept from the ports alone. The vector at c + 1
  // counts the consumptions up to c - 1 and the returns up to c - 2, so a queue of an enabled
  // port that is not paused, whose own cells outstanding by that count leave at least
  // RsvThreshold of R, must be eligible, whatever the shared credit of its port.
  int reserved_watch[$];
  int watch_rsv_size;
  int watch_rsv_thr;
  int outstanding[int];
  int consumed_last[int];
  int returned_last[int];
  int returned_before[int];
  longint reserved_checks;
  bit watching_reserved;

  task watch_reserved(int queues[$], int rsv_size, int rsv_thr);
    reserved_watch = queues;
    watch_rsv_size = rsv_size;
    watch_rsv_thr = rsv_thr;
    foreach (queues[i]) begin
      outstanding[queues[i]] = 0;
      consumed_last[queues[i]] = 0;
      returned_last[queues[i]] = 0;
      returned_before[queues[i]] = 0;
    end
    if (watching_reserved) return;
    watching_reserved = 1;
    fork
      reserved_watcher();
    join_none
  endtask

  task reserved_watcher();
    int consumed_now[int];
    int returned_now[int];
    forever begin
      @(env.clock_sampled);
      if (reserved_watch.size() == 0 || vif.ready !== 1'b1) continue;
      consumed_now.delete();
      returned_now.delete();
      foreach (reserved_watch[i]) begin
        int q = reserved_watch[i];
        consumed_now[q] = 0;
        returned_now[q] = 0;
        if (watch_rsv_size - outstanding[q] >= watch_rsv_thr) begin
          reserved_checks++;
          check(vif.egr_eligible[q] === 1'b1,
                $sformatf("queue %0d.%0d not eligible at clock %0d with %0d cells outstanding of %0d", q / num_prios,
                          q % num_prios, now(), outstanding[q], watch_rsv_size));
        end
      end
      for (int k = 0; k < 3; k++) begin
        int q = sb.field(32'(vif.rel_req_eg_port), k, sb.port_w) * num_prios + sb.field(32'(vif.rel_req_tc), k, sb.prio_w);
        int cells = sb.field(32'(vif.rel_req_cells), k, 8);
        if (vif.rel_req_valid[k] === 1'b1 && vif.rel_req_discard[k] === 1'b0 && cells >= 1 && cells <= 63 &&
            consumed_now.exists(q))
          consumed_now[q] += cells;
        q = sb.field(32'(vif.crd_ret_port), k, sb.port_w) * num_prios + sb.field(32'(vif.crd_ret_tc), k, sb.prio_w);
        if (vif.crd_ret_valid[k] === 1'b1 && returned_now.exists(q)) returned_now[q] += sb.field(32'(vif.crd_ret_cells), k, 8);
      end
      foreach (reserved_watch[i]) begin
        int q = reserved_watch[i];
        outstanding[q] += consumed_last[q] - returned_before[q];
        consumed_last[q] = consumed_now[q];
        returned_before[q] = returned_last[q];
        returned_last[q] = returned_now[q];
      end
    end
  endtask

  // irq with only the credit-error cause enabled must stay low
  bit watching_irq;
  longint irq_high_clocks;
  longint first_irq_clock = -1;

  task watch_irq();
    if (watching_irq) return;
    watching_irq = 1;
    fork
      forever begin
        @(env.clock_sampled);
        if (vif.irq === 1'b1) begin
          irq_high_clocks++;
          if (first_irq_clock < 0) first_irq_clock = now();
        end
      end
    join_none
  endtask

  // every credit register of the port, each compared with the model by the scoreboard and
  // with the value the test expects when it gives one
  task read_port_credits(int port, int want = -1);
    bit [31:0] data;
    reg_read(entry_addr(REG_CRD_SHR_USED, port), data);
    if (want >= 0) check(data[11:0] == want, $sformatf("port %0d shared use reads %0d, expected %0d", port, data[11:0], want));
    for (int i = 0; i < num_prios; i++) begin
      reg_read(crd_used_addr(port * num_prios + i), data);
      if (want >= 0)
        check(data[11:0] == want && data[27:16] == want,
              $sformatf("queue %0d.%0d credit reads used %0d borrow %0d, expected %0d", port, i, data[11:0],
                        data[27:16], want));
    end
  endtask
endclass
