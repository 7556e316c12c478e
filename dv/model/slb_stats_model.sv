// statistics counters, their address map and the two-clock count delay
class slb_stats_model;
  // kinds, in address order
  localparam int STAT_DROP_PG = 0;
  localparam int STAT_ECN_MARK = 1;
  localparam int STAT_PFC_TX = 2;
  localparam int STAT_PFC_RX = 3;
  localparam int STAT_PAUSE_RX = 4;
  localparam int STAT_RX_REJECT = 5;
  localparam int STAT_WD_STORM = 6;
  localparam int STAT_DROP_REASON = 7;
  localparam int STAT_REJECT_REASON = 8;
  localparam int STAT_KINDS = 9;

  localparam int STAT_BASE = 'hA000;
  localparam int STAT_END = 'hA580;
  localparam int DROP_REASONS = 5;
  localparam int REJECT_REASONS = 6;

  int num_ports;
  int num_prios;
  int num_pgs;
  int num_queues;

  // entries per kind, first flat index of each kind
  int size_of[STAT_KINDS];
  int first_of[STAT_KINDS];
  int num_stats;

  // counter values, the events of the clock before, and those of this clock
  bit [31:0] value[];
  int delayed[];
  int current[];

  // entries with events in this clock and in the clock before, the only ones an update moves
  int counted[$];
  int landing[$];

  // times each counter passed 0xFFFFFFFF, for the tests
  int wraps[];
  int clears;

  function new(int num_ports, int num_prios);
    this.num_ports = num_ports;
    this.num_prios = num_prios;
    num_pgs = num_ports * num_prios;
    num_queues = num_pgs;

    size_of[STAT_DROP_PG] = num_pgs;
    size_of[STAT_ECN_MARK] = num_queues;
    for (int kind = STAT_PFC_TX; kind <= STAT_WD_STORM; kind++) size_of[kind] = num_ports;
    size_of[STAT_DROP_REASON] = DROP_REASONS;
    size_of[STAT_REJECT_REASON] = REJECT_REASONS;
    num_stats = 0;
    for (int kind = 0; kind < STAT_KINDS; kind++) begin
      first_of[kind] = num_stats;
      num_stats += size_of[kind];
    end

    value = new[num_stats];
    delayed = new[num_stats];
    current = new[num_stats];
    wraps = new[num_stats];
    reset();
  endfunction

  function void reset();
    foreach (value[i]) begin
      value[i] = 0;
      delayed[i] = 0;
      current[i] = 0;
      wraps[i] = 0;
    end
    counted.delete();
    landing.delete();
    clears = 0;
  endfunction

  // flat index of an entry, reasons counting from 1
  function int index_of(int kind, int entry);
    if (kind == STAT_DROP_REASON || kind == STAT_REJECT_REASON) entry--;
    if (entry < 0 || entry >= size_of[kind]) return -1;
    return first_of[kind] + entry;
  endfunction

  function int kind_of(int index);
    for (int kind = STAT_KINDS - 1; kind >= 0; kind--) if (index >= first_of[kind]) return kind;
    return 0;
  endfunction

  // byte address of an entry, for the tests
  function int address_of(int kind, int entry);
    case (kind)
      STAT_DROP_PG: return 'hA000 + 4 * entry;
      STAT_ECN_MARK: return 'hA200 + 4 * entry;
      STAT_PFC_TX: return 'hA400 + 4 * entry;
      STAT_PFC_RX: return 'hA440 + 4 * entry;
      STAT_PAUSE_RX: return 'hA480 + 4 * entry;
      STAT_RX_REJECT: return 'hA4C0 + 4 * entry;
      STAT_WD_STORM: return 'hA500 + 4 * entry;
      STAT_DROP_REASON: return 'hA540 + 4 * entry;
      default: return 'hA560 + 4 * entry;
    endcase
  endfunction

  // flat index of a word address in 0xA000 to 0xA57C, -1 when not mapped
  function int decode(int word);
    int offset = word - STAT_BASE;
    if (word < STAT_BASE || word >= STAT_END) return -1;
    if (offset < 'h200) return index_of(STAT_DROP_PG, offset / 4);
    if (offset < 'h400) return index_of(STAT_ECN_MARK, (offset - 'h200) / 4);
    if (offset < 'h540) return index_of(STAT_PFC_TX + (offset - 'h400) / 'h40, (offset % 'h40) / 4);
    if (offset < 'h560) return index_of(STAT_DROP_REASON, (offset - 'h540) / 4);
    return index_of(STAT_REJECT_REASON, (offset - 'h560) / 4);
  endfunction

  function bit [31:0] read(int index);
    return value[index];
  endfunction

  // events

  function void count(int kind, int entry, int events = 1);
    int index = index_of(kind, entry);
    if (index < 0 || events == 0) return;
    if (current[index] == 0) counted.push_back(index);
    current[index] += events;
  endfunction

  // writes complete before the clock's update, so the written value takes the events of the
  // clock before the write and every later one
  function void load(int index, bit [31:0] data);
    value[index] = data;
  endfunction

  function void clear_all();
    foreach (value[i]) value[i] = 0;
    clears++;
  endfunction

  // the events of the clock before are counted, and this clock's wait one clock
  function void advance();
    foreach (landing[n]) begin
      int i = landing[n];
      longint sum = longint'(value[i]) + longint'(delayed[i]);
      if (sum > 64'hFFFF_FFFF) wraps[i]++;
      value[i] = sum[31:0];
      delayed[i] = 0;
    end
    foreach (counted[n]) begin
      delayed[counted[n]] = current[counted[n]];
      current[counted[n]] = 0;
    end
    landing = counted;
    counted.delete();
  endfunction

  // for the tests
  function bit [31:0] get(int kind, int entry);
    int index = index_of(kind, entry);
    return (index < 0) ? 0 : value[index];
  endfunction

  function int wraps_of(int kind, int entry);
    int index = index_of(kind, entry);
    return (index < 0) ? 0 : wraps[index];
  endfunction
endclass
