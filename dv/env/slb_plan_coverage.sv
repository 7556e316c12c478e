// cover points of the test plan, sampled from the pins and the reference model
class slb_plan_coverage;
  localparam int NONE = -1;
  localparam int OPCODE_PFC = 'h0101;
  localparam int OPCODE_PAUSE = 'h0001;
  localparam int MAX_TIME = 65535;
  localparam longint PHASE_ONE = 1 << 24;

  // bins of the multi-bin points
  localparam int WRITE_SETUP = 0;
  localparam int WRITE_FIRST = 1;
  localparam int WRITE_SECOND = 2;
  localparam int READ_SETUP = 3;
  localparam int READ_FIRST = 4;
  localparam int READ_SECOND = 5;
  localparam int AFTER_XON_FRAME = 1;
  localparam int AFTER_XOFF_FRAME = 2;
  localparam int BY_PORT_ENABLE = 0;
  localparam int BY_MODE_100G = 1;
  localparam int BY_MODE_400G = 2;

  slb_model model;
  int num_ports;
  int num_prios;
  int num_queues;

  // points
  typedef enum int {
    ADM_BOUNDARY,
    COMMIT_IN_BURST,
    REL_LATER_UNDERFLOW,
    RESET_IN_TRAFFIC,
    READY_FIRST_CLOCK,
    RESET_IN_APB,
    RX_DISABLED_CLASS_TIME,
    RX_ZERO_TIME,
    RX_NEW_TIME,
    RX_SHORT_PAUSE,
    RX_FULL_PAUSE,
    WD_STORM_HEADROOM,
    EGR_FULL_RELEASES,
    PFC_XOFF_IN_GAP,
    EGR_FLUSH_DISABLED
  } point_e;

  // sampled values, NONE outside the one sample that sets them
  int adm_boundary;
  int commit_in_burst;
  int rel_later_underflow;
  int reset_in_traffic;
  int ready_first_clock;
  int reset_in_apb;
  int rx_disabled_class_time;
  int rx_zero_time;
  int rx_new_time;
  int rx_short_pause;
  int rx_full_pause;
  int wd_storm_headroom;
  int egr_full_releases;
  int pfc_xoff_in_gap;
  int egr_flush_disabled;

  covergroup plan_cg;
    three_admissions_and_release_one_pg: coverpoint adm_boundary {bins min_and_shared = {1};}
    commit_in_burst: coverpoint commit_in_burst {bins full_rate = {1};}
    three_releases_later_lane_underflow: coverpoint rel_later_underflow {bins seen = {1};}
    reset_under_traffic: coverpoint reset_in_traffic {bins seen = {1};}
    first_ready_clock: coverpoint ready_first_clock {bins admission_release_apb = {1};}
    reset_in_apb_transfer: coverpoint reset_in_apb {
      bins write_setup = {WRITE_SETUP};
      bins write_first_access = {WRITE_FIRST};
      bins write_second_access = {WRITE_SECOND};
      bins read_setup = {READ_SETUP};
      bins read_first_access = {READ_FIRST};
      bins read_second_access = {READ_SECOND};
    }
    pfc_time_on_disabled_class: coverpoint rx_disabled_class_time {bins seen = {1};}
    zero_time_before_expiry: coverpoint rx_zero_time {
      bins one_after = {0};
      bins at_expiry = {1};
      bins one_before = {2};
      bins two_before = {3};
    }
    new_time_before_expiry: coverpoint rx_new_time {
      bins at_expiry = {1};
      bins one_before = {2};
    }
    time_1_load_phase: coverpoint rx_short_pause {
      bins at_400g_phase_089_to_092 = {1};
      bins at_50g_phase_0985_up = {2};
    }
    full_pause_to_expiry: coverpoint rx_full_pause {
      bins at_50g = {0};
      bins at_100g = {1};
      bins at_400g = {2};
    }
    storm_with_headroom: coverpoint wd_storm_headroom {
      bins recovery_mode = {0};
      bins drop_mode = {1};
    }
    three_63_cell_releases_at_threshold: coverpoint egr_full_releases {bins seen = {1};}
    xoff_inside_gap: coverpoint pfc_xoff_in_gap {
      bins after_xon_frame = {AFTER_XON_FRAME};
      bins after_xoff_frame = {AFTER_XOFF_FRAME};
    }
    flush_on_disabled_port: coverpoint egr_flush_disabled {
      bins by_port_enable = {BY_PORT_ENABLE};
      bins by_mode_100g = {BY_MODE_100G};
      bins by_mode_400g = {BY_MODE_400G};
    }
  endgroup

  // history of the last clocks
  longint clock;
  bit prev_rst_n;
  bit prev_ready;
  bit prev_adm_any;
  bit prev_rel_any;
  bit [2:0] full_rate_history;
  longint commit_clock;
  longint boundary_clocks[$];
  longint release_clocks[$];

  // pause timer what-ifs: a load on a running timer, followed to the old expiry
  int follow_queue[$];
  int follow_count[$];
  int unsigned follow_phase[$];
  bit follow_zero[$];
  longint follow_start[$];
  longint last_expiry[];
  int full_pause_mode[];

  bit loaded[8];
  bit headroom_in_use;
  bit gap_open[];
  int last_frame[];

  function new(slb_model model, int num_ports, int num_prios);
    this.model = model;
    this.num_ports = num_ports;
    this.num_prios = num_prios;
    num_queues = num_ports * num_prios;
    last_expiry = new[num_queues];
    full_pause_mode = new[num_queues];
    gap_open = new[num_ports];
    last_frame = new[num_ports];
    plan_cg = new();
    clear_values();
    restart();
  endfunction

  function void clear_values();
    adm_boundary = NONE;
    commit_in_burst = NONE;
    rel_later_underflow = NONE;
    reset_in_traffic = NONE;
    ready_first_clock = NONE;
    reset_in_apb = NONE;
    rx_disabled_class_time = NONE;
    rx_zero_time = NONE;
    rx_new_time = NONE;
    rx_short_pause = NONE;
    rx_full_pause = NONE;
    wd_storm_headroom = NONE;
    egr_full_releases = NONE;
    pfc_xoff_in_gap = NONE;
    egr_flush_disabled = NONE;
  endfunction

  // one sample for each hit, so that two hits of one clock both count
  function void hit(point_e point, int bin);
    case (point)
      ADM_BOUNDARY: adm_boundary = bin;
      COMMIT_IN_BURST: commit_in_burst = bin;
      REL_LATER_UNDERFLOW: rel_later_underflow = bin;
      RESET_IN_TRAFFIC: reset_in_traffic = bin;
      READY_FIRST_CLOCK: ready_first_clock = bin;
      RESET_IN_APB: reset_in_apb = bin;
      RX_DISABLED_CLASS_TIME: rx_disabled_class_time = bin;
      RX_ZERO_TIME: rx_zero_time = bin;
      RX_NEW_TIME: rx_new_time = bin;
      RX_SHORT_PAUSE: rx_short_pause = bin;
      RX_FULL_PAUSE: rx_full_pause = bin;
      WD_STORM_HEADROOM: wd_storm_headroom = bin;
      EGR_FULL_RELEASES: egr_full_releases = bin;
      PFC_XOFF_IN_GAP: pfc_xoff_in_gap = bin;
      EGR_FLUSH_DISABLED: egr_flush_disabled = bin;
      default: ;
    endcase
    plan_cg.sample();
    clear_values();
  endfunction

  function void restart();
    full_rate_history = 0;
    commit_clock = -10;
    boundary_clocks.delete();
    release_clocks.delete();
    follow_queue.delete();
    follow_count.delete();
    follow_phase.delete();
    follow_zero.delete();
    follow_start.delete();
    foreach (last_expiry[q]) begin
      last_expiry[q] = -10;
      full_pause_mode[q] = NONE;
    end
    foreach (gap_open[p]) begin
      gap_open[p] = 0;
      last_frame[p] = 0;
    end
  endfunction

  function bit any(bit valid[3]);
    return valid[0] || valid[1] || valid[2];
  endfunction

  function bit expires_at(int count, int unsigned start_phase, int unsigned phase);
    return count < 0 || (count == 0 && phase >= start_phase);
  endfunction

  // start of clock c, with its inputs and the model state before the step
  function void before_step(slb_pins pins, longint clock);
    slb_egress_model egress = model.egress;
    int acting_port = NONE;

    this.clock = clock;

    // reset against traffic and against an apb transfer
    if (!pins.rst_n && prev_rst_n && model.is_ready) begin
      if (prev_adm_any && prev_rel_any) hit(RESET_IN_TRAFFIC, 1);
      if (pins.psel && !pins.penable) hit(RESET_IN_APB, pins.pwrite ? WRITE_SETUP : READ_SETUP);
      else if (pins.psel && !model.apb_wait) hit(RESET_IN_APB, pins.pwrite ? WRITE_FIRST : READ_FIRST);
      else if (pins.psel) hit(RESET_IN_APB, pins.pwrite ? WRITE_SECOND : READ_SECOND);
    end
    if (!pins.rst_n || !model.is_ready) return;

    // frame acting in this clock
    if (egress.act_pending && egress.act_reason == 0) begin
      int unsigned phase = model.phase;
      acting_port = egress.act_port;
      for (int i = 0; i < num_prios && i < 8; i++) begin
        int q = egress.act_port * num_prios + i;
        int load_time = egress.act_times[i];
        note_load(egress, q, load_time, phase, egress.act_vector >> i & 1);
        if (egress.act_opcode == OPCODE_PFC && !(egress.act_vector >> i & 1) && load_time != 0) begin
          hit(RX_DISABLED_CLASS_TIME, 1);
        end
      end
    end

    // timers expiring in this clock
    for (int q = 0; q < num_queues; q++) begin
      if (q / num_prios == acting_port && loaded[q % num_prios]) continue;
      if (!egress.timer_run[q]) continue;
      if (!expires_at(egress.timer_count[q], egress.timer_phase[q], model.phase)) continue;
      last_expiry[q] = clock;
      if (full_pause_mode[q] != NONE) hit(RX_FULL_PAUSE, full_pause_mode[q]);
      full_pause_mode[q] = NONE;
    end

    // three 63-cell transmitted releases on one queue with the reserved credit at its threshold
    if (pins.rel_valid[0] && pins.rel_valid[1] && pins.rel_valid[2]) begin
      int q = pins.rel_eg_port[0] * num_prios + pins.rel_tc[0];
      bit same = 1;
      for (int k = 0; k < 3; k++) begin
        if (pins.rel_eg_port[k] != pins.rel_eg_port[0] || pins.rel_tc[k] != pins.rel_tc[0]) same = 0;
        if (pins.rel_cells[k] != 63 || pins.rel_discard[k]) same = 0;
      end
      if (same && q < num_queues && egress.eligible[q] &&
          egress.crd_rsv_size - egress.used_rsv[q] == egress.elig_rsv_thr) begin
        hit(EGR_FULL_RELEASES, 1);
      end
    end

    // state at the start of the clock for after_step
    headroom_in_use = 0;
    if (egress.wd_enable) begin
      headroom_in_use = model.committed.ghdrm_used != 0;
      foreach (model.committed.pg_hdrm[pg]) if (model.committed.pg_hdrm[pg] != 0) headroom_in_use = 1;
    end
    foreach (gap_open[p]) gap_open[p] = model.gap_count[p] != 0;
  endfunction

  // a timer load of the frame acting at this clock, against the old timer
  function void note_load(slb_egress_model egress, int q, int load_time, int unsigned phase, bit enabled);
    bit running = egress.timer_run[q];
    bit decided = 1;
    int offset = 0;

    loaded[q % num_prios] = egress.act_opcode == OPCODE_PAUSE || enabled;
    if (!loaded[q % num_prios]) return;

    if (running && expires_at(egress.timer_count[q], egress.timer_phase[q], phase)) offset = 0;
    else if (!running && last_expiry[q] == clock - 1) offset = -1;
    else decided = 0;
    if (decided) begin
      if (load_time == 0) hit(RX_ZERO_TIME, offset + 1);
      else if (offset == 0) hit(RX_NEW_TIME, 1);
    end else if (running) begin
      follow_queue.push_back(q);
      follow_count.push_back(egress.timer_count[q]);
      follow_phase.push_back(egress.timer_phase[q]);
      follow_zero.push_back(load_time == 0);
      follow_start.push_back(clock);
    end

    // the design review's phase cases and the full pause
    if (load_time == 1 && model.port_mode == 2 && longint'(phase) * 1000 >= 890 * PHASE_ONE &&
        longint'(phase) * 1000 <= 920 * PHASE_ONE) begin
      hit(RX_SHORT_PAUSE, 1);
    end
    if (load_time == 1 && model.port_mode == 0 && longint'(phase) * 1000 >= 985 * PHASE_ONE) begin
      hit(RX_SHORT_PAUSE, 2);
    end
    full_pause_mode[q] = (load_time == MAX_TIME && model.port_mode < 3) ? model.port_mode : NONE;
  endfunction

  // end of clock c, with the outputs of c in expected and the model stepped
  function void after_step(slb_pins pins, slb_pins expected);
    slb_egress_model egress = model.egress;

    if (!pins.rst_n) begin
      restart();
      prev_rst_n = 0;
      prev_ready = 0;
      prev_adm_any = 0;
      prev_rel_any = 0;
      return;
    end

    // first clock with ready high
    if (expected.ready && !prev_ready && any(pins.adm_valid) && any(pins.rel_valid) && pins.psel) begin
      hit(READY_FIRST_CLOCK, 1);
    end

    if (expected.ready) begin
      bit full_rate = pins.adm_valid[0] && pins.adm_valid[1] && pins.adm_valid[2];
      bit commit_done = pins.psel && pins.penable && pins.pwrite && expected.pready &&
          (pins.paddr & 'hFFFC) == slb_reg_pkg::REG_COMMIT;

      // commit between full-rate clocks
      full_rate_history = {full_rate_history[1:0], full_rate};
      if (commit_done) commit_clock = clock;
      if (commit_clock == clock - 1 && full_rate_history == 3'b111) hit(COMMIT_IN_BURST, 1);

      // three admissions and a release of one pg, answered 4 clocks later
      if (full_rate && same_adm_pg(pins)) begin
        bit released = 0;
        for (int k = 0; k < 3; k++) begin
          if (pins.rel_valid[k] && pins.rel_in_port[k] == pins.adm_in_port[0] &&
              pins.rel_prio[k] == pins.adm_prio[0])
            released = 1;
        end
        if (released) boundary_clocks.push_back(clock);
      end
      while (boundary_clocks.size() > 0 && boundary_clocks[0] < clock - 4) void'(boundary_clocks.pop_front());
      if (boundary_clocks.size() > 0 && boundary_clocks[0] == clock - 4) begin
        bit min_bucket = 0;
        bit shared_bucket = 0;
        for (int k = 0; k < 3; k++) begin
          if (expected.adm_rsp_valid[k] && expected.adm_rsp_admit[k]) begin
            if (expected.adm_rsp_bucket[k] == 0) min_bucket = 1;
            if (expected.adm_rsp_bucket[k] == 1) shared_bucket = 1;
          end
        end
        if (min_bucket && shared_bucket) hit(ADM_BOUNDARY, 1);
      end

      // three releases of one pg, a later lane underflowing 6 clocks later
      if (pins.rel_valid[0] && pins.rel_valid[1] && pins.rel_valid[2] && same_rel_pg(pins)) begin
        release_clocks.push_back(clock);
      end
      while (release_clocks.size() > 0 && release_clocks[0] < clock - 6) void'(release_clocks.pop_front());
      if (release_clocks.size() > 0 && release_clocks[0] == clock - 6 && !expected.rel_rsp_uflow[0] &&
          (expected.rel_rsp_uflow[1] || expected.rel_rsp_uflow[2])) begin
        hit(REL_LATER_UNDERFLOW, 1);
      end

      follow_timers();
      check_storms(egress);
      check_requests(pins, expected);
      check_flush(expected);
    end

    prev_rst_n = 1;
    prev_ready = expected.ready;
    prev_adm_any = any(pins.adm_valid);
    prev_rel_any = any(pins.rel_valid);
  endfunction

  function bit same_adm_pg(slb_pins pins);
    for (int k = 1; k < 3; k++) begin
      if (pins.adm_in_port[k] != pins.adm_in_port[0] || pins.adm_prio[k] != pins.adm_prio[0]) return 0;
    end
    return 1;
  endfunction

  function bit same_rel_pg(slb_pins pins);
    for (int k = 1; k < 3; k++) begin
      if (pins.rel_in_port[k] != pins.rel_in_port[0] || pins.rel_prio[k] != pins.rel_prio[0]) return 0;
    end
    return 1;
  endfunction

  // the old timer of a load, stepped with the yield of c and checked at the phase of c + 1
  function void follow_timers();
    for (int e = follow_queue.size() - 1; e >= 0; e--) begin
      longint offset = clock + 1 - follow_start[e];
      follow_count[e] -= model.tick_yield;
      if (expires_at(follow_count[e], follow_phase[e], model.phase)) begin
        if (follow_zero[e]) hit(RX_ZERO_TIME, int'(offset) + 1);
        else if (offset == 1) hit(RX_NEW_TIME, 2);
      end else if (offset < 2) continue;
      follow_queue.delete(e);
      follow_count.delete(e);
      follow_phase.delete(e);
      follow_zero.delete(e);
      follow_start.delete(e);
    end
  endfunction

  function void check_storms(slb_egress_model egress);
    if (!headroom_in_use) return;
    foreach (egress.storm_next[q]) begin
      if (egress.storm_next[q]) begin
        hit(WD_STORM_HEADROOM, egress.wd_drop);
        return;
      end
    end
  endfunction

  // a request valid while the gap of the port's last frame runs
  function void check_requests(slb_pins pins, slb_pins expected);
    bit [2:0] seen = 0;
    for (int p = 0; p < num_ports; p++) begin
      if (!expected.pfc_valid[p]) continue;
      if (gap_open[p]) seen[last_frame[p]] = 1;
      if (pins.pfc_ready[p]) begin
        last_frame[p] = AFTER_XON_FRAME;
        for (int i = 0; i < num_prios; i++) begin
          if (expected.pfc_cev[p*num_prios+i] && expected.pfc_time[p*num_prios+i] != 0) begin
            last_frame[p] = AFTER_XOFF_FRAME;
          end
        end
      end
    end
    if (seen[AFTER_XON_FRAME]) hit(PFC_XOFF_IN_GAP, AFTER_XON_FRAME);
    if (seen[AFTER_XOFF_FRAME]) hit(PFC_XOFF_IN_GAP, AFTER_XOFF_FRAME);
  endfunction

  // flush of a disabled port, by its enable bit or by the port mode
  function void check_flush(slb_pins expected);
    bit [2:0] seen = 0;
    for (int q = 0; q < num_queues; q++) begin
      int p = q / num_prios;
      if (!expected.egr_flush[q] || model.port_enabled(p)) continue;
      if (model.mode_has_port(p)) seen[BY_PORT_ENABLE] = 1;
      else if (model.port_mode == 1) seen[BY_MODE_100G] = 1;
      else if (model.port_mode == 2) seen[BY_MODE_400G] = 1;
    end
    for (int bin = 0; bin < 3; bin++) if (seen[bin]) hit(EGR_FLUSH_DISABLED, bin);
  endfunction
endclass
