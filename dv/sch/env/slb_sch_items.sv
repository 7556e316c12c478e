// one packet of the queue manager
class slb_sch_packet;
  int queue;
  int bytes;

  function new(int queue = 0, int bytes = 64);
    this.queue = queue;
    this.bytes = bytes;
  endfunction
endclass

// one grant as seen on the lanes, with the length of the packet it dequeued
class slb_sch_grant;
  longint clock;
  int lane;
  int queue;
  bit discard;
  int bytes;

  function string sprint();
    return $sformatf("clock %0d lane %0d queue %0d%s bytes %0d", clock, lane, queue, discard ? " discard" : "",
                     bytes);
  endfunction
endclass

// one report, due at a clock, kept in due order
class slb_sch_report;
  longint due;
  longint order;
  int queue;
  int bytes;
  bit discard;
  bit injected;
  longint grant_clock = -1;

  function string sprint();
    return $sformatf("queue %0d bytes %0d%s%s due %0d", queue, bytes, discard ? " discard" : "",
                     injected ? " injected" : "", due);
  endfunction
endclass

// settings of one queue, drawn under the register rules
class slb_sch_queue_cfg;
  bit dwrr = 1;
  bit shaper;
  int quantum = 2048;
  int estimate = 1024;
  bit [23:0] rate = 24'h682AAB;
  int burst = 16384;

  // dwrr_pct and shaper_pct are the chances of a DWRR queue and of an enabled shaper
  function void fill(slb_sch_rand rng, int dwrr_pct = 70, int shaper_pct = 30);
    dwrr = rng.chance(dwrr_pct);
    shaper = rng.chance(shaper_pct);
    case (rng.range(0, 3))
      0: quantum = 256;
      1: quantum = rng.range(256, 2048);
      2: quantum = rng.range(1, 255);
      default: quantum = rng.range(2048, 65535);
    endcase
    case (rng.range(0, 3))
      0: estimate = 64;
      1: estimate = rng.range(1, 1518);
      2: estimate = 0;
      default: estimate = rng.range(1, 16383);
    endcase
    // rates from a few bytes a clock to above 400G, so shaped queues still drain
    rate = 24'(rng.range(24'h01_0000, 24'h80_0000));
    case (rng.range(0, 3))
      0: burst = rng.range(0, 64);
      1: burst = rng.range(64, 4096);
      default: burst = rng.range(4096, 20'hFFFFF);
    endcase
  endfunction

  // values the registers hold after a write of these fields
  function int quantum_held();
    return (quantum < 256) ? 256 : quantum;
  endfunction

  function int estimate_held();
    return (estimate == 0) ? 1 : estimate;
  endfunction
endclass
