typedef class slb_model;
typedef class slb_pins;

// pfc receive, pause timers, tx fifo credits, eligibility and the pfc watchdog
class slb_egress_model;
  // register ids of this side
  localparam int EREG_RX_MODE = 0;
  localparam int EREG_CRD_RSV_SIZE = 1;
  localparam int EREG_ELIG_RSV_THR = 2;
  localparam int EREG_ELIG_SHR_THR = 3;
  localparam int EREG_WD_CFG = 4;
  localparam int EREG_WD_TICK = 5;
  localparam int EREG_WD_LIMIT = 6;
  localparam int EREG_WD_RESTORE = 7;
  localparam int EREG_CRD_SHR_SIZE = 8;
  localparam int EREG_PAUSE_STATE = 9;
  localparam int EREG_CRD_SHR_USED = 10;
  localparam int EREG_CRD_USED = 11;

  // frame checks
  localparam int FRAME_BYTES = 60;
  localparam int KEPT_BYTES = 64;
  localparam int OPCODE_PFC = 'h0101;
  localparam int OPCODE_PAUSE = 'h0001;
  localparam int MODE_PAUSE = 1;
  localparam int MODE_PFC = 2;
  localparam int MAX_RETURN_CELLS = 255;

  slb_model model;
  int num_ports;
  int num_prios;
  int num_queues;
  int port_w;

  // registers
  bit [31:0] rx_mode;
  int crd_rsv_size;
  int elig_rsv_thr;
  int elig_shr_thr;
  bit wd_enable;
  bit wd_drop;
  int wd_tick;
  int wd_limit;
  int wd_restore;
  int crd_shr_size[];

  // frame being received
  bit in_frame;
  int rx_port;
  bit rx_bad;
  int rx_length;
  int rx_beats;
  byte unsigned rx_bytes[KEPT_BYTES];

  // frame checked at its last beat, acting in the next clock
  bit act_pending;
  int act_port;
  int act_reason;
  int act_opcode;
  int act_vector;
  int act_times[8];

  // pause timers, one per queue
  bit timer_run[];
  int timer_count[];
  int unsigned timer_phase[];

  // tx fifo credits
  int used_rsv[];
  int borrow[];
  int used_shr[];
  bit crd_err_next;

  // lanes in the register stage: consumptions of the clock before, returns of the two before
  int consumed_due[];
  int returns_next[];
  int returns_due[];

  // watchdog
  int tick_count;
  int watch[];
  int recover[];
  bit storm_next[];

  // outputs of the next clock
  bit eligible[];
  bit flush[];

  // totals for the tests
  longint frames_acted;
  longint frames_by_reason[7];
  longint pfc_accepted;
  longint pause_accepted;
  longint timer_loads;
  longint storms;
  longint storms_of_queue[];
  longint credit_errors;
  longint returns_applied;
  longint consumptions;

  // what the block took, for the mac models: clock, queue, cells
  bit keep_consumed;
  longint consumed_clock[$];
  int consumed_queue[$];
  int consumed_cells[$];

  function new(slb_model model);
    this.model = model;
    num_ports = model.num_ports;
    num_prios = model.num_prios;
    num_queues = model.num_queues;
    port_w = (num_ports > 1) ? $clog2(num_ports) : 1;
    crd_shr_size = new[num_ports];
    timer_run = new[num_queues];
    timer_count = new[num_queues];
    timer_phase = new[num_queues];
    used_rsv = new[num_queues];
    borrow = new[num_queues];
    used_shr = new[num_ports];
    consumed_due = new[num_queues];
    returns_next = new[num_queues];
    returns_due = new[num_queues];
    watch = new[num_queues];
    recover = new[num_queues];
    storm_next = new[num_queues];
    eligible = new[num_queues];
    flush = new[num_queues];
    storms_of_queue = new[num_queues];
    reset();
  endfunction

  function bit [31:0] port_bits(int width);
    int bits = num_ports * width;
    return (bits >= 32) ? '1 : ((32'd1 << bits) - 1);
  endfunction

  function void reset();
    rx_mode = 32'hAAAA_AAAA & port_bits(2);
    crd_rsv_size = 384;
    elig_rsv_thr = 378;
    elig_shr_thr = 378;
    wd_enable = 0;
    wd_drop = 0;
    wd_tick = 480;
    wd_limit = 200;
    wd_restore = 200;
    foreach (crd_shr_size[p]) begin
      crd_shr_size[p] = 1024;
      used_shr[p] = 0;
    end

    in_frame = 0;
    act_pending = 0;
    crd_err_next = 0;
    tick_count = 0;
    for (int q = 0; q < num_queues; q++) begin
      timer_run[q] = 0;
      timer_count[q] = 0;
      timer_phase[q] = 0;
      used_rsv[q] = 0;
      borrow[q] = 0;
      consumed_due[q] = 0;
      returns_next[q] = 0;
      returns_due[q] = 0;
      watch[q] = 0;
      recover[q] = 0;
      storm_next[q] = 0;
      eligible[q] = 0;
      flush[q] = 0;
    end
    consumed_clock.delete();
    consumed_queue.delete();
    consumed_cells.delete();
  endfunction

  // registers

  function bit decode(int word, output int index, output int field, output bit read_only);
    index = 0;
    field = 0;
    read_only = 0;
    if (word >= 'h0050 && word <= 'h006C) begin
      field = (word - 'h0050) / 4;
      return 1;
    end
    if (word >= 'h00C0 && word < 'h00C0 + 4 * num_ports) begin
      field = EREG_CRD_SHR_SIZE;
      index = (word - 'h00C0) / 4;
      return 1;
    end
    if (word >= 'h0100 && word < 'h0100 + 4 * num_ports) begin
      field = EREG_PAUSE_STATE;
      index = (word - 'h0100) / 4;
      read_only = 1;
      return 1;
    end
    if (word >= 'h0140 && word < 'h0140 + 4 * num_ports) begin
      field = EREG_CRD_SHR_USED;
      index = (word - 'h0140) / 4;
      read_only = 1;
      return 1;
    end
    if (word >= 'h0200 && word < 'h0200 + 4 * num_queues) begin
      field = EREG_CRD_USED;
      index = (word - 'h0200) / 4;
      read_only = 1;
      return 1;
    end
    return 0;
  endfunction

  function bit [31:0] field_mask(int field);
    case (field)
      EREG_RX_MODE: return port_bits(2);
      EREG_WD_CFG: return 32'h3;
      EREG_WD_TICK, EREG_WD_LIMIT, EREG_WD_RESTORE: return 32'hFFFF;
      default: return 32'hFFF;
    endcase
  endfunction

  function bit [31:0] read_reg(int field, int index);
    bit [31:0] word = 0;
    case (field)
      EREG_RX_MODE: return rx_mode;
      EREG_CRD_RSV_SIZE: return crd_rsv_size;
      EREG_ELIG_RSV_THR: return elig_rsv_thr;
      EREG_ELIG_SHR_THR: return elig_shr_thr;
      EREG_WD_CFG: return {30'd0, wd_drop, wd_enable};
      EREG_WD_TICK: return wd_tick;
      EREG_WD_LIMIT: return wd_limit;
      EREG_WD_RESTORE: return wd_restore;
      EREG_CRD_SHR_SIZE: return crd_shr_size[index];
      EREG_PAUSE_STATE: begin
        for (int i = 0; i < num_prios && i < 8; i++) begin
          word[i] = paused(index * num_prios + i);
          word[8+i] = recover[index*num_prios+i] > 0;
        end
        return word;
      end
      EREG_CRD_SHR_USED: return used_shr[index] & 'hFFF;
      EREG_CRD_USED: return {4'd0, 12'(borrow[index]), 4'd0, 12'(used_rsv[index])};
      default: return 0;
    endcase
  endfunction

  function void write_reg(int field, int index, bit [31:0] value);
    case (field)
      EREG_RX_MODE: rx_mode = value;
      EREG_CRD_RSV_SIZE: crd_rsv_size = value;
      EREG_ELIG_RSV_THR: elig_rsv_thr = value;
      EREG_ELIG_SHR_THR: elig_shr_thr = value;
      EREG_WD_CFG: begin
        wd_enable = value[0];
        wd_drop = value[1];
      end
      EREG_WD_TICK: wd_tick = value;
      EREG_WD_LIMIT: wd_limit = value;
      EREG_WD_RESTORE: wd_restore = value;
      EREG_CRD_SHR_SIZE: crd_shr_size[index] = value;
      default: ;
    endcase
  endfunction

  // state of the current clock

  // a running timer at the phase of this clock
  function bit expires(int q);
    return timer_count[q] < 0 || (timer_count[q] == 0 && model.tick_phase >= timer_phase[q]);
  endfunction

  function bit paused(int q);
    return timer_run[q] && !expires(q);
  endfunction

  function bit recovering(int q);
    return recover[q] > 0;
  endfunction

  function int rx_mode_of(int port);
    return int'((rx_mode >> (2 * port)) & 3);
  endfunction

  function void predict_outputs(slb_pins out);
    out.rx_tready = 1;
    for (int q = 0; q < num_queues; q++) begin
      out.egr_eligible[q] = eligible[q];
      out.egr_flush[q] = flush[q];
    end
  endfunction

  // events of this clock, decided by earlier clocks
  function void report_events(slb_side_events events);
    if (act_pending) begin
      events.frame_act = 1;
      events.frame_port = act_port;
      events.frame_reason = act_reason;
      events.frame_pause = act_reason == 0 && act_opcode == OPCODE_PAUSE;
    end
    events.crd_err = crd_err_next;
    for (int q = 0; q < num_queues; q++) events.storm[q] = storm_next[q];
  endfunction

  // frame parser

  function int frame_reason();
    int opcode = {rx_bytes[14], rx_bytes[15]};
    int mode = rx_mode_of(rx_port);
    if (rx_bad) return 1;
    if (rx_length != FRAME_BYTES) return 2;
    if ({rx_bytes[0], rx_bytes[1], rx_bytes[2], rx_bytes[3], rx_bytes[4], rx_bytes[5]} !=
        48'h0180_C200_0001)
      return 3;
    if ({rx_bytes[12], rx_bytes[13]} != 16'h8808) return 4;
    if (opcode != OPCODE_PFC && opcode != OPCODE_PAUSE) return 5;
    if (!model.port_enabled(rx_port)) return 6;
    if (!(mode == MODE_PFC && opcode == OPCODE_PFC) && !(mode == MODE_PAUSE && opcode == OPCODE_PAUSE))
      return 6;
    return 0;
  endfunction

  function void take_beat(slb_pins pins);
    if (!in_frame) begin
      in_frame = 1;
      rx_port = pins.rx_tuser & ((1 << port_w) - 1);
      rx_bad = 0;
      rx_length = 0;
      rx_beats = 0;
      foreach (rx_bytes[i]) rx_bytes[i] = 0;
    end
    if (pins.rx_tuser >> port_w & 1) rx_bad = 1;
    rx_length += $countones(pins.rx_tkeep);
    for (int i = 0; i < 8; i++) begin
      if (rx_beats * 8 + i < KEPT_BYTES) rx_bytes[rx_beats*8+i] = pins.rx_tdata[8*i+:8];
    end
    rx_beats++;
    if (!pins.rx_tlast) return;

    in_frame = 0;
    act_pending = 1;
    act_port = rx_port;
    act_reason = frame_reason();
    act_opcode = {rx_bytes[14], rx_bytes[15]};
    if (act_opcode == OPCODE_PAUSE) begin
      act_vector = 'hFF;
      foreach (act_times[i]) act_times[i] = {rx_bytes[16], rx_bytes[17]};
    end else begin
      act_vector = rx_bytes[17];
      foreach (act_times[i]) act_times[i] = {rx_bytes[18+2*i], rx_bytes[19+2*i]};
    end
  endfunction

  // one clock with ready high, before the register writes of the clock
  function void update(slb_pins pins, longint clock);
    bit load[] = new[num_queues];
    int load_time[] = new[num_queues];
    bit tick = tick_count == 0;
    int consumed[] = new[num_queues];
    int returned_now[] = new[num_queues];
    bit stalled;
    bit crd_err = 0;

    // frame acting in this clock
    if (act_pending) begin
      frames_acted++;
      frames_by_reason[act_reason]++;
      if (act_reason == 0) begin
        if (act_opcode == OPCODE_PAUSE) pause_accepted++;
        else pfc_accepted++;
        for (int i = 0; i < num_prios && i < 8; i++) begin
          if (act_vector >> i & 1) begin
            load[act_port*num_prios+i] = 1;
            load_time[act_port*num_prios+i] = act_times[i];
          end
        end
      end
      act_pending = 0;
    end

    // stream beat of this clock
    if (pins.rx_tvalid) take_beat(pins);

    // the update takes the consumptions of the clock before and the returns of the clock
    // before that, and the lanes of this clock enter the register stage
    foreach (consumed_due[q]) begin
      consumed[q] = consumed_due[q];
      returned_now[q] = returns_due[q];
      returns_due[q] = returns_next[q];
      consumed_due[q] = 0;
      returns_next[q] = 0;
    end
    for (int k = 0; k < 3; k++) begin
      int q = pins.rel_eg_port[k] * num_prios + pins.rel_tc[k];
      if (!pins.rel_valid[k] || pins.rel_discard[k]) continue;
      if (pins.rel_cells[k] < 1 || pins.rel_cells[k] > 63 || q >= num_queues) continue;
      consumed_due[q] += pins.rel_cells[k];
    end
    for (int k = 0; k < 3; k++) begin
      int q = pins.crd_port[k] * num_prios + pins.crd_tc[k];
      if (pins.crd_valid[k] && q < num_queues) returns_next[q] += pins.crd_cells[k];
    end

    // credits, then the outputs of the next clock
    for (int p = 0; p < num_ports; p++) begin
      bit enabled = model.port_enabled(p);
      int repaid = 0;
      int wanted = 0;
      int shared_left;
      for (int i = 0; i < num_prios; i++) begin
        int q = p * num_prios + i;
        int x;
        int y;
        int r;
        int w;
        if (!enabled) begin
          used_rsv[q] = 0;
          borrow[q] = 0;
          continue;
        end
        x = (returned_now[q] < borrow[q]) ? returned_now[q] : borrow[q];
        y = returned_now[q] - x;
        if (y > used_rsv[q]) begin
          y = used_rsv[q];
          crd_err = 1;
        end
        used_rsv[q] -= y;
        r = crd_rsv_size - used_rsv[q];
        if (r < 0) r = 0;
        if (consumed[q] < r) r = consumed[q];
        w = consumed[q] - r;
        used_rsv[q] += r;
        borrow[q] = borrow[q] - x + w;
        if (borrow[q] > crd_shr_size[p]) borrow[q] = crd_shr_size[p];
        repaid += x;
        wanted += w;
        returns_applied += returned_now[q];
        consumptions += consumed[q];
        if (keep_consumed && consumed[q] > 0) begin
          consumed_clock.push_back(clock);
          consumed_queue.push_back(q);
          consumed_cells.push_back(consumed[q]);
        end
      end
      if (!enabled) begin
        used_shr[p] = 0;
        continue;
      end
      shared_left = used_shr[p] - repaid;
      if (shared_left < 0) shared_left = 0;
      used_shr[p] = shared_left + wanted;
      if (used_shr[p] > crd_shr_size[p]) begin
        used_shr[p] = crd_shr_size[p];
        crd_err = 1;
      end
    end
    crd_err_next = crd_err;
    if (crd_err) credit_errors++;

    for (int q = 0; q < num_queues; q++) begin
      int p = q / num_prios;
      bit enabled = model.port_enabled(p);
      bit is_paused = paused(q);
      bit is_recovering = recovering(q);
      bit has_credit = crd_rsv_size - used_rsv[q] >= elig_rsv_thr ||
          crd_shr_size[p] - used_shr[p] >= elig_shr_thr;
      bit queued = model.committed.q_depth[q] != 0;

      eligible[q] = enabled && (!is_paused || is_recovering) && has_credit;
      flush[q] = queued && (!enabled || (is_recovering && wd_drop));

      // watchdog
      stalled = enabled && wd_enable && is_paused && queued;
      storm_next[q] = 0;
      if (!enabled || !wd_enable) begin
        watch[q] = 0;
        recover[q] = 0;
      end else if (is_recovering) begin
        watch[q] = 0;
        if (tick) recover[q]--;
      end else if (!stalled) begin
        watch[q] = 0;
      end else if (tick) begin
        if (watch[q] + 1 >= wd_limit) begin
          storm_next[q] = 1;
          storms++;
          storms_of_queue[q]++;
          watch[q] = 0;
          recover[q] = wd_restore;
        end else watch[q]++;
      end

      // pause timer
      if (load[q]) begin
        timer_loads++;
        timer_run[q] = load_time[q] != 0;
        timer_count[q] = load_time[q] - model.tick_yield;
        timer_phase[q] = model.tick_phase;
      end else if (timer_run[q]) begin
        if (expires(q)) timer_run[q] = 0;
        else timer_count[q] -= model.tick_yield;
      end
    end

    tick_count = tick ? ((wd_tick > 1) ? wd_tick - 1 : 0) : tick_count - 1;
  endfunction

  // accessors for the tests
  function int credit_used(int q);
    return used_rsv[q];
  endfunction

  function int credit_borrow(int q);
    return borrow[q];
  endfunction

  function int shared_used(int port);
    return used_shr[port];
  endfunction
endclass
