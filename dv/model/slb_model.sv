// values of every top-level port in one clock, as plain integers
class slb_pins;
  int num_ports;
  int num_prios;

  // inputs
  bit rst_n;
  bit adm_valid[3];
  int adm_in_port[3];
  int adm_prio[3];
  int adm_eg_port[3];
  int adm_tc[3];
  int adm_cells[3];
  bit rel_valid[3];
  int rel_in_port[3];
  int rel_prio[3];
  int rel_eg_port[3];
  int rel_tc[3];
  int rel_cells[3];
  bit rel_ect[3];
  bit rel_discard[3];
  bit pfc_ready[];
  bit crd_valid[3];
  int crd_port[3];
  int crd_tc[3];
  int crd_cells[3];
  bit rx_tvalid;
  bit [63:0] rx_tdata;
  bit [7:0] rx_tkeep;
  bit rx_tlast;
  int rx_tuser;
  bit psel;
  bit penable;
  bit pwrite;
  int paddr;
  bit [31:0] pwdata;
  bit [3:0] pstrb;

  // outputs
  bit adm_rsp_valid[3];
  bit adm_rsp_admit[3];
  int adm_rsp_bucket[3];
  int adm_rsp_reason[3];
  bit rel_rsp_valid[3];
  bit rel_rsp_ce[3];
  bit rel_rsp_uflow[3];
  bit pfc_valid[];
  bit pfc_cev[];
  int pfc_time[];
  bit rx_tready;
  bit egr_eligible[];
  bit egr_flush[];
  bit pready;
  bit [31:0] prdata;
  bit pslverr;
  bit ready;
  bit irq;

  function new(int num_ports, int num_prios);
    this.num_ports = num_ports;
    this.num_prios = num_prios;
    pfc_ready = new[num_ports];
    pfc_valid = new[num_ports];
    pfc_cev = new[num_ports * num_prios];
    pfc_time = new[num_ports * num_prios];
    egr_eligible = new[num_ports * num_prios];
    egr_flush = new[num_ports * num_prios];
  endfunction

  function void clear_outputs();
    for (int k = 0; k < 3; k++) begin
      adm_rsp_valid[k] = 0;
      adm_rsp_admit[k] = 0;
      adm_rsp_bucket[k] = 0;
      adm_rsp_reason[k] = 0;
      rel_rsp_valid[k] = 0;
      rel_rsp_ce[k] = 0;
      rel_rsp_uflow[k] = 0;
    end
    foreach (pfc_valid[p]) pfc_valid[p] = 0;
    foreach (pfc_cev[i]) begin
      pfc_cev[i] = 0;
      pfc_time[i] = 0;
      egr_eligible[i] = 0;
      egr_flush[i] = 0;
    end
    rx_tready = 0;
    pready = 0;
    prdata = 0;
    pslverr = 0;
    ready = 0;
    irq = 0;
  endfunction
endclass

// buffer counters, either as seen by the lanes or as committed
class slb_counts;
  localparam int CNT_MIN = 0;
  localparam int CNT_SHARED = 1;
  localparam int CNT_HDRM = 2;
  localparam int CNT_GHDRM = 3;
  localparam int CNT_QUEUE = 4;
  localparam int CNT_POOL = 5;
  localparam int CNT_GHDRM_USED = 6;
  localparam int CNT_TOTAL = 7;

  int pg_min[];
  int pg_shared[];
  int pg_hdrm[];
  int pg_ghdrm[];
  int q_depth[];
  int pool_used[4];
  int ghdrm_used;
  int total;

  function new(int num_pgs);
    pg_min = new[num_pgs];
    pg_shared = new[num_pgs];
    pg_hdrm = new[num_pgs];
    pg_ghdrm = new[num_pgs];
    q_depth = new[num_pgs];
    clear();
  endfunction

  function void clear();
    foreach (pg_min[i]) begin
      pg_min[i] = 0;
      pg_shared[i] = 0;
      pg_hdrm[i] = 0;
      pg_ghdrm[i] = 0;
      q_depth[i] = 0;
    end
    foreach (pool_used[k]) pool_used[k] = 0;
    ghdrm_used = 0;
    total = 0;
  endfunction

  function void copy_from(slb_counts other);
    foreach (pg_min[i]) begin
      pg_min[i] = other.pg_min[i];
      pg_shared[i] = other.pg_shared[i];
      pg_hdrm[i] = other.pg_hdrm[i];
      pg_ghdrm[i] = other.pg_ghdrm[i];
      q_depth[i] = other.q_depth[i];
    end
    foreach (pool_used[k]) pool_used[k] = other.pool_used[k];
    ghdrm_used = other.ghdrm_used;
    total = other.total;
  endfunction

  function void add(int kind, int index, int amount);
    case (kind)
      CNT_MIN: pg_min[index] += amount;
      CNT_SHARED: pg_shared[index] += amount;
      CNT_HDRM: pg_hdrm[index] += amount;
      CNT_GHDRM: pg_ghdrm[index] += amount;
      CNT_QUEUE: q_depth[index] += amount;
      CNT_POOL: pool_used[index] += amount;
      CNT_GHDRM_USED: ghdrm_used += amount;
      default: total += amount;
    endcase
  endfunction
endclass

// what the lanes of one clock did, kept until its responses are out
class slb_clock_record;
  longint clock;
  bit adm_valid[3];
  int adm_pg[3];
  bit adm_admit[3];
  int adm_bucket[3];
  int adm_reason[3];
  bit adm_lossless[3];
  bit adm_event[3];
  bit rel_valid[3];
  bit rel_uflow[3];
  bit rel_ce[3];
  int rel_queue[3];
  int delta_kind[$];
  int delta_index[$];
  int delta_amount[$];

  function void add_delta(int kind, int index, int amount);
    if (amount == 0) return;
    delta_kind.push_back(kind);
    delta_index.push_back(index);
    delta_amount.push_back(amount);
  endfunction

  function void apply(slb_counts counts);
    foreach (delta_kind[i]) counts.add(delta_kind[i], delta_index[i], delta_amount[i]);
  endfunction
endclass

// a PG newly set to XOFF, reported to the scoreboard for latency tracking
class slb_xoff_start;
  int pg;
  int source;
  longint start_clock;
endclass

class slb_model;
  // counter kinds
  localparam int CNT_MIN = slb_counts::CNT_MIN;
  localparam int CNT_SHARED = slb_counts::CNT_SHARED;
  localparam int CNT_HDRM = slb_counts::CNT_HDRM;
  localparam int CNT_GHDRM = slb_counts::CNT_GHDRM;
  localparam int CNT_QUEUE = slb_counts::CNT_QUEUE;
  localparam int CNT_POOL = slb_counts::CNT_POOL;
  localparam int CNT_GHDRM_USED = slb_counts::CNT_GHDRM_USED;
  localparam int CNT_TOTAL = slb_counts::CNT_TOTAL;

  // sizes and latencies
  localparam int NUM_LANES = 3;
  localparam int NUM_POOLS = 4;
  localparam int BUFFER_CELLS = 32768;
  localparam int MAX_CELLS = 63;
  localparam int MAX_QUEUES = 1024;
  localparam longint ADM_LATENCY = 4;
  localparam longint REL_LATENCY = 6;
  localparam longint COMMIT_DELAY = 4;
  localparam longint EVENT_DELAY = 3;
  localparam int FRAC_BITS = 24;
  localparam int MAX_YIELD = 3;
  localparam int READY_DELAY = 3;
  localparam bit [31:0] ID_VALUE = 32'h534C4201;

  // xoff sources
  localparam int XOFF_BY_EVENT = 0;
  localparam int XOFF_BY_LEVEL = 1;

  // threshold fields in a bank
  localparam int THR_MIN = 0;
  localparam int THR_HDRM = 1;
  localparam int THR_XOFF = 2;
  localparam int THR_XON = 3;
  localparam int THR_CFG = 4;
  localparam int THR_FIELDS = 5;

  // register kinds of the decoder
  localparam int REG_NONE = 0;
  localparam int REG_ID = 1;
  localparam int REG_PORT_MODE = 2;
  localparam int REG_PORT_ENABLE = 3;
  localparam int REG_COMMIT = 4;
  localparam int REG_GHDRM_SIZE = 5;
  localparam int REG_PAUSE_TIME = 6;
  localparam int REG_MIN_GAP = 7;
  localparam int REG_POOL_SIZE = 8;
  localparam int REG_QPC = 9;
  localparam int REG_INT_STATUS = 10;
  localparam int REG_INT_ENABLE = 11;
  localparam int REG_WM_CLEAR = 12;
  localparam int REG_PFC_STATE = 13;
  localparam int REG_SHADOW = 14;
  localparam int REG_ACTIVE = 15;
  localparam int REG_PG_COUNT = 16;
  localparam int REG_QUEUE = 17;
  localparam int REG_POOL = 18;
  localparam int REG_GLOBAL_COUNT = 19;
  localparam int REG_ECN_SHADOW = 20;
  localparam int REG_ECN_ACTIVE = 21;
  localparam int REG_STAT_CLEAR = 40;
  localparam int REG_STAT = 41;
  localparam int REG_EGRESS = 42;

  // ecn parameters of a queue
  localparam int ECN_KMIN = 0;
  localparam int ECN_KMAX = 1;
  localparam int ECN_PMAX = 2;
  localparam int ECN_SLOPE = 3;
  localparam int ECN_FIELDS = 4;
  localparam bit [31:0] LFSR_TAPS = 32'h80200003;
  localparam int LFSR_STEPS = 16;

  // quanta rate of port mode 3, QPC_50G in the specification
  int mode3_qpc_index = 0;

  // accumulator clocks before ready rises, none in the specification
  int tick_lead = 0;

  int num_ports;
  int num_prios;
  int num_pgs;
  int num_queues;

  // reset and ready
  int clocks_out_of_reset;
  bit is_ready;

  // global registers
  int port_mode;
  bit [31:0] port_enable;
  int ghdrm_size;
  int pause_time;
  int min_gap;
  int pool_size[4];
  int unsigned qpc[3];
  bit [4:0] int_status;
  bit [4:0] int_enable;

  // threshold banks, pg * THR_FIELDS + field, and ecn banks, queue * ECN_FIELDS + field
  int shadow[];
  int active[];
  int ecn_shadow[];
  int ecn_active[];
  bit [31:0] lfsr[3];

  // counters
  slb_counts view;
  slb_counts committed;
  slb_counts release_view;
  int service_pool[];
  slb_clock_record history[$];

  // watermarks
  int wm_pg_hdrm[];
  int wm_queue[];
  int wm_pool[4];
  int wm_ghdrm;
  int wm_total;
  bit wm_clear_pending;
  int wm_clear_kind;
  int wm_clear_index;

  // pfc transmit
  bit pg_xoff[];
  bit send_xoff[];
  bit xon_owed[];
  int gap_count[];
  int refresh_count[];
  int unsigned phase;
  bit req_valid[];
  int req_kind[];
  int req_time;
  slb_xoff_start xoff_starts[$];

  // quantum tick of the current clock, phase at its start and quanta yielded
  int unsigned tick_phase;
  int tick_yield;

  // receive and egress side, and its events of the clock
  slb_egress_model egress;
  slb_side_events side_events;

  // apb slave
  bit apb_wait;
  bit apb_write;
  int apb_addr;
  bit [31:0] apb_wdata;
  bit [3:0] apb_strb;
  bit [31:0] apb_rdata;
  bit apb_error;

  // statistics registers
  slb_stats_model stats;

  // statistics for the tests
  longint admit_by_bucket[];
  longint drop_by_reason[];
  longint underflows;
  longint marks;
  int internal_errors;

  function new(int num_ports, int num_prios);
    this.num_ports = num_ports;
    this.num_prios = num_prios;
    num_pgs = num_ports * num_prios;
    num_queues = num_pgs;
    shadow = new[num_pgs * THR_FIELDS];
    active = new[num_pgs * THR_FIELDS];
    ecn_shadow = new[num_queues * ECN_FIELDS];
    ecn_active = new[num_queues * ECN_FIELDS];
    view = new(num_pgs);
    committed = new(num_pgs);
    release_view = new(num_pgs);
    service_pool = new[num_pgs];
    wm_pg_hdrm = new[num_pgs];
    wm_queue = new[num_queues];
    pg_xoff = new[num_pgs];
    send_xoff = new[num_pgs];
    xon_owed = new[num_pgs];
    gap_count = new[num_ports];
    refresh_count = new[num_ports];
    req_valid = new[num_ports];
    req_kind = new[num_pgs];
    admit_by_bucket = new[num_pgs * 4];
    drop_by_reason = new[num_pgs * 8];
    stats = new(num_ports, num_prios);
    side_events = new(num_queues);
    egress = new(this);
    reset();
  endfunction

  function void reset();
    clocks_out_of_reset = 0;
    is_ready = 0;

    port_mode = 0;
    port_enable = (num_ports >= 32) ? '1 : ((32'd1 << num_ports) - 1);
    ghdrm_size = 4096;
    pause_time = 'hFFFF;
    min_gap = 64;
    pool_size[0] = 20480;
    pool_size[1] = 0;
    pool_size[2] = 0;
    pool_size[3] = 0;
    qpc[0] = 32'h0341556;
    qpc[1] = 32'h0682AAB;
    qpc[2] = 32'h1A0AAAB;
    int_status = 0;
    int_enable = 0;

    for (int pg = 0; pg < num_pgs; pg++) begin
      shadow[pg*THR_FIELDS+THR_MIN]  = 32;
      shadow[pg*THR_FIELDS+THR_HDRM] = 32;
      shadow[pg*THR_FIELDS+THR_XOFF] = 512;
      shadow[pg*THR_FIELDS+THR_XON]  = 256;
      shadow[pg*THR_FIELDS+THR_CFG]  = 'h007;
    end
    foreach (shadow[i]) active[i] = shadow[i];
    for (int q = 0; q < num_queues; q++) begin
      ecn_shadow[q*ECN_FIELDS+ECN_KMIN]  = 'hFFFF;
      ecn_shadow[q*ECN_FIELDS+ECN_KMAX]  = 'hFFFF;
      ecn_shadow[q*ECN_FIELDS+ECN_PMAX]  = 0;
      ecn_shadow[q*ECN_FIELDS+ECN_SLOPE] = 0;
    end
    foreach (ecn_shadow[i]) ecn_active[i] = ecn_shadow[i];
    lfsr[0] = 32'hACE12461;
    lfsr[1] = 32'h13579BDF;
    lfsr[2] = 32'h2468ACE0;

    view.clear();
    committed.clear();
    history.delete();
    for (int pg = 0; pg < num_pgs; pg++) begin
      service_pool[pg] = pg_pool_cfg(pg);
      wm_pg_hdrm[pg] = 0;
      wm_queue[pg] = 0;
      pg_xoff[pg] = 0;
      send_xoff[pg] = 0;
      xon_owed[pg] = 0;
      req_kind[pg] = 0;
    end
    foreach (wm_pool[k]) wm_pool[k] = 0;
    wm_ghdrm = 0;
    wm_total = 0;
    wm_clear_pending = 0;

    for (int p = 0; p < num_ports; p++) begin
      gap_count[p] = 0;
      refresh_count[p] = 0;
      req_valid[p] = 0;
    end
    xoff_starts.delete();
    req_time  = 0;
    phase = 0;
    tick_phase = 0;
    tick_yield = 0;
    egress.reset();
    side_events.clear();

    apb_wait  = 0;
    apb_rdata = 0;
    apb_error = 0;

    stats.reset();
  endfunction

  // configuration views
  function int thr(int pg, int field);
    return active[pg*THR_FIELDS+field];
  endfunction

  function bit pg_lossless(int pg);
    return bit'(thr(pg, THR_CFG) >> 8);
  endfunction

  function int pg_pool_cfg(int pg);
    return thr(pg, THR_CFG) >> 4 & 3;
  endfunction

  function int pg_alpha_exp(int pg);
    int code = thr(pg, THR_CFG) & 'hF;
    if (code > 10) code = 10;
    return code - 7;
  endfunction

  function bit mode_has_port(int port);
    case (port_mode)
      0: return 1;
      1: return port % 2 == 0;
      2: return port == 0 || port == 8;
      default: return 0;
    endcase
  endfunction

  function bit port_enabled(int port);
    if (port < 0 || port >= num_ports) return 0;
    return port_enable[port] && mode_has_port(port);
  endfunction

  function int unsigned port_qpc();
    if (port_mode < 3) return qpc[port_mode];
    return qpc[mode3_qpc_index];
  endfunction

  function slb_clock_record record_of(longint clock);
    foreach (history[i]) if (history[i].clock == clock) return history[i];
    return null;
  endfunction

  // exact shared test for alpha = 2^e
  function bit shared_fits(int pg, int n, slb_counts counts);
    int pool = service_pool[pg];
    longint free_cells = longint'(pool_size[pool]) - longint'(counts.pool_used[pool]);
    longint need = longint'(counts.pg_shared[pg]) + longint'(n);
    int e = pg_alpha_exp(pg);
    if (longint'(n) > free_cells) return 0;
    if (e >= 0) return need <= (free_cells << e);
    return (need << (-e)) <= free_cells;
  endfunction

  // one admission lane, charged to the view and the record
  function void admit_lane(slb_pins pins, int lane, slb_clock_record rec);
    int n = pins.adm_cells[lane];
    int in_port = pins.adm_in_port[lane];
    int pg = in_port * num_prios + pins.adm_prio[lane];
    int q_index = pins.adm_eg_port[lane] * num_prios + pins.adm_tc[lane];
    bit lossless;
    int bucket = 0;
    int reason = 0;
    int level;

    if (pg >= num_pgs || q_index >= num_queues) begin
      internal_errors++;
      $display("slb_model: admission on lane %0d outside %0d ports, ignored", lane, num_ports);
      return;
    end
    lossless = pg_lossless(pg);

    if (n == 0 || n > MAX_CELLS) reason = 1;
    else if (!port_enabled(in_port)) reason = 2;
    else if (view.total + n > BUFFER_CELLS) reason = 3;
    else if (view.pg_min[pg] + n <= thr(pg, THR_MIN)) bucket = 0;
    else if (shared_fits(pg, n, view)) bucket = 1;
    else if (lossless && view.pg_hdrm[pg] + n <= thr(pg, THR_HDRM)) bucket = 2;
    else if (lossless && view.ghdrm_used + n <= ghdrm_size) bucket = 3;
    else reason = lossless ? 5 : 4;

    rec.adm_valid[lane] = 1;
    rec.adm_pg[lane] = pg;
    rec.adm_admit[lane] = reason == 0;
    rec.adm_bucket[lane] = (reason == 0) ? bucket : 0;
    rec.adm_reason[lane] = reason;
    rec.adm_lossless[lane] = lossless;
    rec.adm_event[lane] = 0;

    if (reason != 0) begin
      drop_by_reason[pg*8+reason]++;
      return;
    end
    admit_by_bucket[pg*4+bucket]++;

    level = view.pg_shared[pg] + view.pg_hdrm[pg] + view.pg_ghdrm[pg];
    if (lossless && (bucket >= 2 || (bucket == 1 && level + n >= thr(pg, THR_XOFF)))) begin
      rec.adm_event[lane] = 1;
    end

    rec.add_delta(CNT_QUEUE, q_index, n);
    rec.add_delta(CNT_TOTAL, 0, n);
    view.add(CNT_QUEUE, q_index, n);
    view.add(CNT_TOTAL, 0, n);
    case (bucket)
      0: begin
        rec.add_delta(CNT_MIN, pg, n);
        view.add(CNT_MIN, pg, n);
      end
      1: begin
        rec.add_delta(CNT_SHARED, pg, n);
        rec.add_delta(CNT_POOL, service_pool[pg], n);
        view.add(CNT_SHARED, pg, n);
        view.add(CNT_POOL, service_pool[pg], n);
      end
      2: begin
        rec.add_delta(CNT_HDRM, pg, n);
        view.add(CNT_HDRM, pg, n);
      end
      default: begin
        rec.add_delta(CNT_GHDRM, pg, n);
        rec.add_delta(CNT_GHDRM_USED, 0, n);
        view.add(CNT_GHDRM, pg, n);
        view.add(CNT_GHDRM_USED, 0, n);
      end
    endcase
  endfunction

  function int smaller(int a, int b);
    return (a < b) ? a : b;
  endfunction

  // marking draw of a release lane on the depth it sees, its own cells included
  function bit ecn_mark(int lane, int q_index, int depth);
    int kmin = ecn_active[q_index*ECN_FIELDS+ECN_KMIN];
    int kmax = ecn_active[q_index*ECN_FIELDS+ECN_KMAX];
    longint pmax = longint'(ecn_active[q_index*ECN_FIELDS+ECN_PMAX]);
    longint slope = longint'(ecn_active[q_index*ECN_FIELDS+ECN_SLOPE]);
    longint draw = longint'(lfsr[lane][15:0]);
    longint probability = 0;
    if (depth >= kmax) return 1;
    if (depth >= kmin) begin
      probability = (longint'(depth) - longint'(kmin)) * slope >>> 8;
      if (probability > pmax) probability = pmax;
    end
    return draw < probability;
  endfunction

  function bit [31:0] lfsr_advance(bit [31:0] value);
    for (int i = 0; i < LFSR_STEPS; i++) begin
      value = value[0] ? ((value >> 1) ^ LFSR_TAPS) : (value >> 1);
    end
    return value;
  endfunction

  // one release lane on the release view of its clock
  function void release_lane(slb_pins pins, int lane, slb_counts counts, slb_clock_record rec);
    int n = pins.rel_cells[lane];
    int pg = pins.rel_in_port[lane] * num_prios + pins.rel_prio[lane];
    int q_index = pins.rel_eg_port[lane] * num_prios + pins.rel_tc[lane];
    int pool;
    int need;
    int part_ghdrm;
    int part_hdrm;
    int part_shared;
    int part_min;
    int part_queue;
    int drained;

    if (pg >= num_pgs || q_index >= num_queues) begin
      internal_errors++;
      $display("slb_model: release on lane %0d outside %0d ports, ignored", lane, num_ports);
      return;
    end
    rec.rel_valid[lane] = 1;
    rec.rel_queue[lane] = q_index;
    if (n == 0 || n > MAX_CELLS) begin
      rec.rel_uflow[lane] = 1;
      underflows++;
      return;
    end

    rec.rel_ce[lane] = ecn_mark(lane, q_index, counts.q_depth[q_index]) && pins.rel_ect[lane] &&
        !pins.rel_discard[lane];
    if (rec.rel_ce[lane]) marks++;

    pool = service_pool[pg];
    need = n;
    part_ghdrm = smaller(need, counts.pg_ghdrm[pg]);
    need -= part_ghdrm;
    part_hdrm = smaller(need, counts.pg_hdrm[pg]);
    need -= part_hdrm;
    part_shared = smaller(need, counts.pg_shared[pg]);
    need -= part_shared;
    part_min = smaller(need, counts.pg_min[pg]);
    need -= part_min;
    drained = n - need;
    part_queue = smaller(n, counts.q_depth[q_index]);
    rec.rel_uflow[lane] = need > 0 || part_queue < n;
    if (rec.rel_uflow[lane]) underflows++;

    if (part_shared > counts.pool_used[pool] || part_ghdrm > counts.ghdrm_used ||
        drained > counts.total) begin
      internal_errors++;
      $display("slb_model: release of pg %0d drains more than its pool or total holds", pg);
    end

    rec.add_delta(CNT_GHDRM, pg, -part_ghdrm);
    rec.add_delta(CNT_GHDRM_USED, 0, -part_ghdrm);
    rec.add_delta(CNT_HDRM, pg, -part_hdrm);
    rec.add_delta(CNT_SHARED, pg, -part_shared);
    rec.add_delta(CNT_POOL, pool, -part_shared);
    rec.add_delta(CNT_MIN, pg, -part_min);
    rec.add_delta(CNT_QUEUE, q_index, -part_queue);
    rec.add_delta(CNT_TOTAL, 0, -drained);

    counts.add(CNT_GHDRM, pg, -part_ghdrm);
    counts.add(CNT_GHDRM_USED, 0, -part_ghdrm);
    counts.add(CNT_HDRM, pg, -part_hdrm);
    counts.add(CNT_SHARED, pg, -part_shared);
    counts.add(CNT_POOL, pool, -part_shared);
    counts.add(CNT_MIN, pg, -part_min);
    counts.add(CNT_QUEUE, q_index, -part_queue);
    counts.add(CNT_TOTAL, 0, -drained);
  endfunction

  // register decoder: kind, index, field, read-only and write-only flags
  function int decode(int addr, output int index, output int field, output bit read_only,
                      output bit write_only);
    int word = addr & 'hFFFC;
    index = 0;
    field = 0;
    read_only = 0;
    write_only = 0;

    if (egress.decode(word, index, field, read_only)) return REG_EGRESS;

    if (word >= 'h1000 && word < 'h5000) begin
      int base = (word < 'h3000) ? 'h1000 : 'h3000;
      int port = (word - base) / 'h200;
      int offset = (word - base) % 'h200;
      read_only = base == 'h3000;
      if (port >= num_ports) return REG_NONE;
      if (offset < 'h100) begin
        if (offset / 'h20 >= num_prios || offset % 'h20 > 'h10) return REG_NONE;
        index = port * num_prios + offset / 'h20;
        field = (offset % 'h20) / 4;
        return read_only ? REG_ACTIVE : REG_SHADOW;
      end
      if ((offset - 'h100) / 'h10 >= num_prios) return REG_NONE;
      index = port * num_prios + (offset - 'h100) / 'h10;
      field = (offset % 'h10) / 4;
      return read_only ? REG_ECN_ACTIVE : REG_ECN_SHADOW;
    end

    if (word >= 'h8000 && word < 'h9000) begin
      index = (word - 'h8000) / 'h20;
      field = ((word - 'h8000) % 'h20) / 4;
      read_only = 1;
      if (index >= num_pgs || field > 5) return REG_NONE;
      return REG_PG_COUNT;
    end

    if (word >= 'h9000 && word < 'h9400) begin
      index = (word - 'h9000) / 8;
      field = ((word - 'h9000) % 8) / 4;
      read_only = 1;
      if (index >= num_queues) return REG_NONE;
      return REG_QUEUE;
    end

    if (word >= 'h9400 && word < 'h9420) begin
      index = (word - 'h9400) / 8;
      field = ((word - 'h9400) % 8) / 4;
      read_only = 1;
      return REG_POOL;
    end

    if (word >= 'h9420 && word <= 'h942C) begin
      field = (word - 'h9420) / 4;
      read_only = 1;
      return REG_GLOBAL_COUNT;
    end

    if (word >= slb_stats_model::STAT_BASE && word < slb_stats_model::STAT_END) begin
      index = stats.decode(word);
      if (index < 0) return REG_NONE;
      return REG_STAT;
    end

    if (word >= 'h0080 && word < 'h0080 + 4 * num_ports) begin
      index = (word - 'h0080) / 4;
      read_only = 1;
      return REG_PFC_STATE;
    end

    if (word >= 'h0020 && word <= 'h002C) begin
      index = (word - 'h0020) / 4;
      return REG_POOL_SIZE;
    end

    if (word >= 'h0030 && word <= 'h0038) begin
      index = (word - 'h0030) / 4;
      return REG_QPC;
    end

    case (word)
      'h0000: begin
        read_only = 1;
        return REG_ID;
      end
      'h0008:  return REG_PORT_MODE;
      'h000C:  return REG_PORT_ENABLE;
      'h0010: begin
        write_only = 1;
        return REG_COMMIT;
      end
      'h0014:  return REG_GHDRM_SIZE;
      'h0018:  return REG_PAUSE_TIME;
      'h001C:  return REG_MIN_GAP;
      'h0040:  return REG_INT_STATUS;
      'h0044:  return REG_INT_ENABLE;
      'h0048: begin
        write_only = 1;
        return REG_WM_CLEAR;
      end
      'h004C: begin
        write_only = 1;
        return REG_STAT_CLEAR;
      end
      default: return REG_NONE;
    endcase
  endfunction

  function bit [31:0] field_mask(int kind, int field);
    case (kind)
      REG_PORT_MODE: return 32'h3;
      REG_PORT_ENABLE: return (num_ports >= 32) ? '1 : ((32'd1 << num_ports) - 1);
      REG_QPC: return 32'h3FF_FFFF;
      REG_INT_STATUS, REG_INT_ENABLE: return 32'h1F;
      REG_SHADOW: return (field == THR_CFG) ? 32'h13F : 32'hFFFF;
      REG_STAT: return 32'hFFFF_FFFF;
      REG_STAT_CLEAR: return 32'h1;
      REG_EGRESS: return egress.field_mask(field);
      default: return 32'hFFFF;
    endcase
  endfunction

  function bit [31:0] pfc_state_word(int port);
    bit [31:0] word = 0;
    for (int i = 0; i < num_prios && i < 8; i++) begin
      word[i]   = pg_xoff[port*num_prios+i];
      word[8+i] = xon_owed[port*num_prios+i];
    end
    return word;
  endfunction

  // register value during the current clock
  function bit [31:0] read_reg(int kind, int index, int field);
    case (kind)
      REG_ID: return ID_VALUE;
      REG_PORT_MODE: return port_mode;
      REG_PORT_ENABLE: return port_enable;
      REG_GHDRM_SIZE: return ghdrm_size;
      REG_PAUSE_TIME: return pause_time;
      REG_MIN_GAP: return min_gap;
      REG_POOL_SIZE: return pool_size[index];
      REG_QPC: return qpc[index];
      REG_INT_STATUS: return 32'(int_status);
      REG_INT_ENABLE: return 32'(int_enable);
      REG_PFC_STATE: return pfc_state_word(index);
      REG_SHADOW: return shadow[index*THR_FIELDS+field];
      REG_ACTIVE: return active[index*THR_FIELDS+field];
      REG_ECN_SHADOW: return ecn_shadow[index*ECN_FIELDS+field];
      REG_ECN_ACTIVE: return ecn_active[index*ECN_FIELDS+field];
      REG_STAT: return stats.read(index);
      REG_EGRESS: return egress.read_reg(field, index);
      REG_PG_COUNT:
      case (field)
        0: return committed.pg_min[index] & 'hFFFF;
        1: return committed.pg_shared[index] & 'hFFFF;
        2: return committed.pg_hdrm[index] & 'hFFFF;
        3: return committed.pg_ghdrm[index] & 'hFFFF;
        4: return service_pool[index];
        default: return wm_pg_hdrm[index] & 'hFFFF;
      endcase
      REG_QUEUE: return ((field == 0) ? committed.q_depth[index] : wm_queue[index]) & 'hFFFF;
      REG_POOL: return ((field == 0) ? committed.pool_used[index] : wm_pool[index]) & 'hFFFF;
      REG_GLOBAL_COUNT:
      case (field)
        0: return committed.ghdrm_used & 'hFFFF;
        1: return wm_ghdrm & 'hFFFF;
        2: return committed.total & 'hFFFF;
        default: return wm_total & 'hFFFF;
      endcase
      default: return 0;
    endcase
  endfunction

  // write at the end of the completing clock
  function void write_reg(int kind, int index, int field, bit [31:0] data, bit [3:0] strb);
    bit [31:0] bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    bit [31:0] mask = bytes & field_mask(kind, field);
    bit [31:0] old_value = read_reg(kind, index, field);
    bit [31:0] value = (old_value & ~mask) | (data & mask);

    case (kind)
      REG_PORT_MODE: port_mode = value;
      REG_PORT_ENABLE: port_enable = value;
      REG_GHDRM_SIZE: ghdrm_size = value;
      REG_PAUSE_TIME: pause_time = value;
      REG_MIN_GAP: min_gap = value;
      REG_POOL_SIZE: pool_size[index] = value;
      REG_QPC: qpc[index] = value;
      REG_INT_ENABLE: int_enable = value[4:0];
      REG_SHADOW: shadow[index*THR_FIELDS+field] = value;
      REG_ECN_SHADOW: ecn_shadow[index*ECN_FIELDS+field] = value;
      REG_STAT: stats.load(index, value);
      REG_STAT_CLEAR: if (value[0]) stats.clear_all();
      REG_EGRESS: egress.write_reg(field, index, value);
      REG_COMMIT: begin
        bit [31:0] ports = data & bytes;
        for (int p = 0; p < num_ports; p++) begin
          if (!ports[p]) continue;
          for (int i = 0; i < num_prios * THR_FIELDS; i++) begin
            active[p*num_prios*THR_FIELDS+i] = shadow[p*num_prios*THR_FIELDS+i];
          end
          for (int i = 0; i < num_prios * ECN_FIELDS; i++) begin
            ecn_active[p*num_prios*ECN_FIELDS+i] = ecn_shadow[p*num_prios*ECN_FIELDS+i];
          end
        end
      end
      // the restart lands one clock after the write
      REG_WM_CLEAR: begin
        if (strb[0]) begin
          wm_clear_pending = 1;
          wm_clear_kind = int'(data[2:0]);
          wm_clear_index = strb[1] ? int'(data[15:8]) : 0;
        end
      end
      default: ;
    endcase
  endfunction

  function bit wm_selected(int kind, int index);
    if (!wm_clear_pending) return 0;
    if (wm_clear_kind == 7) return 1;
    return wm_clear_kind == kind && (kind >= 3 || wm_clear_index == index);
  endfunction

  function int peak(int mark, int value, bit restart);
    if (restart) return value;
    return (value > mark) ? value : mark;
  endfunction

  function void update_watermarks();
    for (int pg = 0; pg < num_pgs; pg++) begin
      wm_pg_hdrm[pg] =
          peak(wm_pg_hdrm[pg], committed.pg_hdrm[pg] + committed.pg_ghdrm[pg], wm_selected(0, pg));
    end
    for (int q = 0; q < num_queues; q++) begin
      wm_queue[q] = peak(wm_queue[q], committed.q_depth[q], wm_selected(1, q));
    end
    for (int k = 0; k < NUM_POOLS; k++) begin
      wm_pool[k] = peak(wm_pool[k], committed.pool_used[k], wm_selected(2, k));
    end
    wm_ghdrm = peak(wm_ghdrm, committed.ghdrm_used, wm_selected(3, 0));
    wm_total = peak(wm_total, committed.total, wm_selected(4, 0));
    wm_clear_pending = 0;
  endfunction

  // hysteresis, flags, gap, refresh and the request of the next clock
  function void update_pfc(slb_pins pins, longint clock);
    slb_clock_record event_rec = record_of(clock - EVENT_DELAY);
    bit event_now[] = new[num_pgs];
    bit commit_now[] = new[num_pgs];
    int quanta;

    if (event_rec != null) begin
      for (int k = 0; k < NUM_LANES; k++) begin
        if (!event_rec.adm_valid[k] || !event_rec.adm_admit[k]) continue;
        if (event_rec.adm_event[k]) event_now[event_rec.adm_pg[k]] = 1;
        if (event_rec.adm_bucket[k] != 0) commit_now[event_rec.adm_pg[k]] = 1;
      end
    end

    req_time = pause_time;
    for (int p = 0; p < num_ports; p++) begin
      bit enabled = port_enabled(p);
      bit taken = req_valid[p] && pins.pfc_ready[p];
      bit carried_xoff_any = 0;
      bit urgent = 0;
      bit offer_xon_any = 0;
      bit offer_xoff_any = 0;
      bit due;
      int next_kind[] = new[num_prios];

      quanta = tick_yield;

      for (int i = 0; i < num_prios; i++) begin
        int pg = p * num_prios + i;
        bit lossless = pg_lossless(pg);
        int level = committed.pg_shared[pg] + committed.pg_hdrm[pg] + committed.pg_ghdrm[pg];
        int hdrm = committed.pg_hdrm[pg] + committed.pg_ghdrm[pg];
        bit carried_xoff = taken && req_kind[pg] == 1;
        bit carried_xon = taken && req_kind[pg] == 2;
        bit next_xoff;
        bit next_send;
        bit next_owed;

        if (carried_xoff) carried_xoff_any = 1;

        if (!lossless) next_xoff = 0;
        else if (event_now[pg] || level >= thr(pg, THR_XOFF)) next_xoff = 1;
        else if (pg_xoff[pg] && level <= thr(pg, THR_XON) && hdrm == 0) next_xoff = 0;
        else next_xoff = pg_xoff[pg];

        next_send = next_xoff && (!pg_xoff[pg] || !enabled || (send_xoff[pg] && !carried_xoff));
        next_owed = lossless && !next_xoff && (pg_xoff[pg] || (xon_owed[pg] && !carried_xon));

        next_kind[i] = 0;
        if (lossless && pg_xoff[pg]) begin
          next_kind[i]   = 1;
          offer_xoff_any = 1;
        end else if (lossless && next_owed && level <= thr(pg, THR_XON) && !commit_now[pg]) begin
          next_kind[i]  = 2;
          offer_xon_any = 1;
        end
        if (next_send && next_kind[i] == 1) urgent = 1;

        if (next_xoff && !pg_xoff[pg]) begin
          slb_xoff_start start = new();
          start.pg = pg;
          start.source = event_now[pg] ? XOFF_BY_EVENT : XOFF_BY_LEVEL;
          start.start_clock = event_now[pg] ? clock - EVENT_DELAY : clock;
          xoff_starts.push_back(start);
        end

        pg_xoff[pg]   = next_xoff;
        send_xoff[pg] = next_send;
        xon_owed[pg]  = next_owed;
      end

      if (taken) gap_count[p] = min_gap;
      else if (gap_count[p] > 0) gap_count[p]--;
      if (taken && carried_xoff_any) refresh_count[p] = pause_time / 2;
      else refresh_count[p] = (refresh_count[p] > quanta) ? refresh_count[p] - quanta : 0;

      due = gap_count[p] == 0 && (offer_xon_any || (offer_xoff_any && refresh_count[p] == 0));
      req_valid[p] = enabled && (urgent || due);
      for (int i = 0; i < num_prios; i++) req_kind[p*num_prios+i] = req_valid[p] ? next_kind[i] : 0;
    end
  endfunction

  // one phase accumulator for every port, returns the whole quanta of the clock
  function int advance_tick();
    int unsigned sum = phase + port_qpc();
    phase = sum & ((1 << FRAC_BITS) - 1);
    return (int'(sum >> FRAC_BITS) > MAX_YIELD) ? MAX_YIELD : int'(sum >> FRAC_BITS);
  endfunction

  // a pg follows its new pool once its shared count and shared traffic are gone
  function void update_service_pools(longint clock);
    bit busy[] = new[num_pgs];
    foreach (history[r]) begin
      if (history[r].clock < clock - EVENT_DELAY) continue;
      for (int k = 0; k < NUM_LANES; k++) begin
        if (history[r].adm_valid[k]) busy[history[r].adm_pg[k]] = 1;
      end
    end
    for (int pg = 0; pg < num_pgs; pg++) begin
      if (committed.pg_shared[pg] == 0 && !busy[pg]) service_pool[pg] = pg_pool_cfg(pg);
    end
  endfunction

  function void predict_outputs(slb_pins out, longint clock);
    slb_clock_record adm_rec = record_of(clock - ADM_LATENCY);
    slb_clock_record rel_rec = record_of(clock - REL_LATENCY);

    out.clear_outputs();
    out.ready = 1;
    out.irq   = |(int_status & int_enable);

    if (adm_rec != null) begin
      for (int k = 0; k < NUM_LANES; k++) begin
        out.adm_rsp_valid[k]  = adm_rec.adm_valid[k];
        out.adm_rsp_admit[k]  = adm_rec.adm_admit[k];
        out.adm_rsp_bucket[k] = adm_rec.adm_bucket[k];
        out.adm_rsp_reason[k] = adm_rec.adm_reason[k];
      end
    end
    if (rel_rec != null) begin
      for (int k = 0; k < NUM_LANES; k++) begin
        out.rel_rsp_valid[k] = rel_rec.rel_valid[k];
        out.rel_rsp_uflow[k] = rel_rec.rel_uflow[k];
        out.rel_rsp_ce[k] = rel_rec.rel_ce[k];
      end
    end

    for (int p = 0; p < num_ports; p++) begin
      out.pfc_valid[p] = req_valid[p];
      for (int i = 0; i < num_prios; i++) begin
        int pg = p * num_prios + i;
        out.pfc_cev[pg]  = req_kind[pg] != 0;
        out.pfc_time[pg] = (req_kind[pg] == 1) ? req_time : 0;
      end
    end

    egress.predict_outputs(out);

    out.pready = apb_wait;
    if (apb_wait) begin
      out.prdata  = apb_write ? 0 : apb_rdata;
      out.pslverr = apb_error;
    end
  endfunction

  // one clock: outputs of the clock into out, then the inputs of the clock
  function void step(slb_pins pins, slb_pins out, longint clock);
    slb_clock_record rec;
    slb_clock_record done_rec;
    bit [4:0] raised = 0;
    bit [4:0] cleared = 0;
    bit apb_complete;
    int kind;
    int index;
    int field;
    bit read_only;
    bit write_only;

    // reset and the synchronizer clocks after it
    if (!pins.rst_n) begin
      reset();
      out.clear_outputs();
      return;
    end
    if (!is_ready) begin
      clocks_out_of_reset++;
      if (clocks_out_of_reset <= READY_DELAY) begin
        if (clocks_out_of_reset > READY_DELAY - tick_lead) begin
          void'(advance_tick());
        end
        out.clear_outputs();
        return;
      end
      is_ready = 1;
    end

    predict_outputs(out, clock);
    side_events.clear();
    egress.report_events(side_events);
    tick_phase = phase;
    tick_yield = advance_tick();

    // apb, read value of the first access clock
    apb_complete = apb_wait;
    if (apb_wait) apb_wait = 0;
    else if (pins.psel && pins.penable) begin
      apb_wait = 1;
      apb_write = pins.pwrite;
      apb_addr = pins.paddr;
      apb_wdata = pins.pwdata;
      apb_strb = pins.pstrb;
      kind = decode(apb_addr, index, field, read_only, write_only);
      apb_error = kind == REG_NONE || (apb_write && read_only);
      apb_rdata = (apb_write || write_only || kind == REG_NONE) ? 0 : read_reg(kind, index, field);
    end

    // lanes of this clock
    rec = new();
    rec.clock = clock;
    // the release view is copied only in a clock with a release
    if (pins.rel_valid[0] || pins.rel_valid[1] || pins.rel_valid[2]) release_view.copy_from(view);
    for (int k = 0; k < NUM_LANES; k++) begin
      if (pins.rel_valid[k]) release_lane(pins, k, release_view, rec);
    end
    for (int k = 0; k < NUM_LANES; k++) if (pins.adm_valid[k]) admit_lane(pins, k, rec);
    apply_releases(rec);
    history.push_back(rec);

    // end of the clock, all on the committed state of this clock
    foreach (lfsr[k]) lfsr[k] = lfsr_advance(lfsr[k]);
    update_pfc(pins, clock);
    egress.update(pins, clock);
    update_watermarks();
    update_service_pools(clock);

    done_rec = record_of(clock - (COMMIT_DELAY - 1));
    if (done_rec != null) done_rec.apply(committed);

    for (int k = 0; k < NUM_LANES; k++) begin
      if (out.adm_rsp_valid[k] && !out.adm_rsp_admit[k] &&
          (out.adm_rsp_reason[k] == 3 || out.adm_rsp_reason[k] == 5)) begin
        slb_clock_record adm_rec = record_of(clock - ADM_LATENCY);
        if (adm_rec.adm_lossless[k]) raised[0] = 1;
      end
      if (out.rel_rsp_valid[k] && out.rel_rsp_uflow[k]) raised[1] = 1;
    end

    count_events(pins, out, clock);
    raised |= side_causes();

    if (apb_complete && !apb_error && apb_write) begin
      kind = decode(apb_addr, index, field, read_only, write_only);
      if (kind == REG_INT_STATUS) cleared = apb_wdata[4:0] & {5{apb_strb[0]}};
      else write_reg(kind, index, field, apb_wdata, apb_strb);
    end
    int_status = (int_status & ~cleared) | raised;
    stats.advance();

    while (history.size() > 0 && history[0].clock <= clock - REL_LATENCY) begin
      void'(history.pop_front());
    end
  endfunction

  // statistic events of this clock, from the responses, the frames taken and the side events
  function void count_events(slb_pins pins, slb_pins out, longint clock);
    slb_clock_record adm_rec = record_of(clock - ADM_LATENCY);
    slb_clock_record rel_rec = record_of(clock - REL_LATENCY);

    for (int k = 0; k < NUM_LANES; k++) begin
      if (adm_rec != null && out.adm_rsp_valid[k] && !out.adm_rsp_admit[k]) begin
        stats.count(slb_stats_model::STAT_DROP_PG, adm_rec.adm_pg[k]);
        stats.count(slb_stats_model::STAT_DROP_REASON, out.adm_rsp_reason[k]);
      end
      if (rel_rec != null && out.rel_rsp_valid[k] && out.rel_rsp_ce[k])
        stats.count(slb_stats_model::STAT_ECN_MARK, rel_rec.rel_queue[k]);
    end

    for (int p = 0; p < num_ports; p++) begin
      if (out.pfc_valid[p] && pins.pfc_ready[p]) stats.count(slb_stats_model::STAT_PFC_TX, p);
    end

    if (side_events.frame_act) begin
      if (side_events.frame_reason != 0) begin
        stats.count(slb_stats_model::STAT_RX_REJECT, side_events.frame_port);
        stats.count(slb_stats_model::STAT_REJECT_REASON, side_events.frame_reason);
      end else if (side_events.frame_pause) begin
        stats.count(slb_stats_model::STAT_PAUSE_RX, side_events.frame_port);
      end else stats.count(slb_stats_model::STAT_PFC_RX, side_events.frame_port);
    end
    foreach (side_events.storm[q]) begin
      if (side_events.storm[q]) stats.count(slb_stats_model::STAT_WD_STORM, q / num_prios);
    end
  endfunction

  // interrupt causes 2 to 4, raised by the side events of this clock
  function bit [4:0] side_causes();
    bit [4:0] causes = 0;
    causes[2] = side_events.crd_err;
    foreach (side_events.storm[q]) if (side_events.storm[q]) causes[3] = 1;
    causes[4] = side_events.frame_act && side_events.frame_reason != 0;
    return causes;
  endfunction

  // release deltas of the clock join the view after the admissions
  function void apply_releases(slb_clock_record rec);
    foreach (rec.delta_kind[i]) begin
      if (rec.delta_amount[i] < 0)
        view.add(rec.delta_kind[i], rec.delta_index[i], rec.delta_amount[i]);
    end
  endfunction

  // accessors for the tests, committed state
  function int pg_count(int pg, int kind);
    case (kind)
      CNT_MIN: return committed.pg_min[pg];
      CNT_SHARED: return committed.pg_shared[pg];
      CNT_HDRM: return committed.pg_hdrm[pg];
      default: return committed.pg_ghdrm[pg];
    endcase
  endfunction

  function int queue_depth(int q_index);
    return committed.q_depth[q_index];
  endfunction

  function int pool_used(int pool);
    return committed.pool_used[pool];
  endfunction

  function int ghdrm_used();
    return committed.ghdrm_used;
  endfunction

  function int total();
    return committed.total;
  endfunction

  function int pg_hdrm_peak(int pg);
    return wm_pg_hdrm[pg];
  endfunction

  function bit xoff(int pg);
    return pg_xoff[pg];
  endfunction

  function longint drops(int pg, int reason = -1);
    longint count = 0;
    for (int r = 1; r < 8; r++) if (reason < 0 || reason == r) count += drop_by_reason[pg*8+r];
    return count;
  endfunction

  function longint admits(int pg, int bucket = -1);
    longint count = 0;
    for (int b = 0; b < 4; b++) if (bucket < 0 || bucket == b) count += admit_by_bucket[pg*4+b];
    return count;
  endfunction

  // broken conservation rules in the committed state
  function int check_conservation();
    int pg_sum = 0;
    int pool_sum = committed.ghdrm_used;
    int ghdrm_sum = 0;
    int broken = 0;
    for (int pg = 0; pg < num_pgs; pg++) begin
      pg_sum += committed.pg_min[pg] + committed.pg_shared[pg];
      pg_sum += committed.pg_hdrm[pg] + committed.pg_ghdrm[pg];
      pool_sum += committed.pg_min[pg] + committed.pg_hdrm[pg];
      ghdrm_sum += committed.pg_ghdrm[pg];
    end
    foreach (committed.pool_used[k]) pool_sum += committed.pool_used[k];
    if (pg_sum != committed.total) broken++;
    if (pool_sum != committed.total) broken++;
    if (ghdrm_sum != committed.ghdrm_used) broken++;
    return broken;
  endfunction
endclass
