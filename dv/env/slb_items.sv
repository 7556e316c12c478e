class slb_adm_item;
  rand int in_port;
  rand int prio;
  rand int eg_port;
  rand int tc;
  rand int cells;
  int num_ports = 16;
  int num_prios = 8;

  // response as seen by the monitor
  longint req_clock = -1;
  longint rsp_clock = -1;
  int lane = -1;
  bit admit;
  int bucket;
  int reason;

  constraint c_range {
    in_port inside {[0 : num_ports - 1]};
    eg_port inside {[0 : num_ports - 1]};
    prio inside {[0 : num_prios - 1]};
    tc inside {[0 : num_prios - 1]};
  }
  constraint c_cells {
    cells dist {[1 : 4] :/ 40, [5 : 31] :/ 30, [32 : 63] :/ 30};
  }

  function new(int in_port = 0, int prio = 0, int eg_port = 0, int tc = 0, int cells = 1);
    this.in_port = in_port;
    this.prio = prio;
    this.eg_port = eg_port;
    this.tc = tc;
    this.cells = cells;
  endfunction

  // quick fill for per-clock traffic, where randomize() is too slow
  function void fill(slb_rand rng, int max_cells = 63);
    in_port = rng.range(0, num_ports - 1);
    prio = rng.range(0, num_prios - 1);
    eg_port = rng.range(0, num_ports - 1);
    tc = rng.range(0, num_prios - 1);
    case (rng.range(0, 2))
      0: cells = rng.range(1, (max_cells < 4) ? max_cells : 4);
      1: cells = rng.range(1, (max_cells < 31) ? max_cells : 31);
      default: cells = rng.range(1, max_cells);
    endcase
  endfunction

  function int pg();
    return in_port * num_prios + prio;
  endfunction

  function string sprint();
    string text;
    text = $sformatf("pg %0d.%0d queue %0d.%0d cells %0d", in_port, prio, eg_port, tc, cells);
    if (rsp_clock >= 0)
      text = {text, $sformatf(" -> admit %0d bucket %0d reason %0d", admit, bucket, reason)};
    return text;
  endfunction
endclass

class slb_rel_item;
  rand int in_port;
  rand int prio;
  rand int eg_port;
  rand int tc;
  rand int cells;
  rand bit ect;
  rand bit discard;
  int num_ports = 16;
  int num_prios = 8;

  // response as seen by the monitor
  longint req_clock = -1;
  longint rsp_clock = -1;
  int lane = -1;
  bit ce;
  bit uflow;

  constraint c_range {
    in_port inside {[0 : num_ports - 1]};
    eg_port inside {[0 : num_ports - 1]};
    prio inside {[0 : num_prios - 1]};
    tc inside {[0 : num_prios - 1]};
    cells inside {[1 : 63]};
  }

  function new(int in_port = 0, int prio = 0, int eg_port = 0, int tc = 0, int cells = 1,
               bit ect = 0, bit discard = 0);
    this.in_port = in_port;
    this.prio = prio;
    this.eg_port = eg_port;
    this.tc = tc;
    this.cells = cells;
    this.ect = ect;
    this.discard = discard;
  endfunction

  // release of a packet that the admission item charged
  static function slb_rel_item of_admission(slb_adm_item item);
    slb_rel_item rel = new(item.in_port, item.prio, item.eg_port, item.tc, item.cells);
    rel.num_ports = item.num_ports;
    rel.num_prios = item.num_prios;
    return rel;
  endfunction

  function string sprint();
    string text;
    text = $sformatf("pg %0d.%0d queue %0d.%0d cells %0d ect %0d discard %0d",
                     in_port, prio, eg_port, tc, cells, ect, discard);
    if (rsp_clock >= 0) text = {text, $sformatf(" -> ce %0d uflow %0d", ce, uflow)};
    return text;
  endfunction
endclass

// three lanes of one clock
class slb_apb_item;
  bit write;
  bit [15:0] addr;
  bit [31:0] wdata;
  bit [3:0] strb = 4'hF;
  bit [31:0] rdata;
  bit slverr;
  bit done;
  bit aborted;
  longint start_clock = -1;
  longint end_clock = -1;

  function string sprint();
    if (write)
      return $sformatf("write 0x%04h = 0x%08h strb %b -> slverr %0d", addr, wdata, strb, slverr);
    return $sformatf("read 0x%04h -> 0x%08h slverr %0d", addr, rdata, slverr);
  endfunction
endclass

// one frame taken by a MAC
class slb_pfc_frame;
  longint clock;
  int port;
  bit [7:0] cev;
  bit [15:0] times[8];

  function string sprint();
    string text = $sformatf("clock %0d port %0d cev %08b times", clock, port, cev);
    foreach (times[i]) text = {text, $sformatf(" %0d", times[i])};
    return text;
  endfunction
endclass

// one pg's threshold set, drawn with randomize() a few times per test
class slb_pg_cfg;
  rand int min_limit;
  rand int hdrm_limit;
  rand int xoff_thr;
  rand int xon_thr;
  rand int alpha;
  rand int pool;
  rand bit lossless;

  constraint c_limits {
    min_limit dist {0 :/ 10, [1 : 64] :/ 60, [65 : 600] :/ 30};
    hdrm_limit dist {0 :/ 10, [1 : 128] :/ 70, [129 : 1000] :/ 20};
    xoff_thr inside {[1 : 2000]};
    xon_thr inside {[0 : 2000]};
    xon_thr < xoff_thr;
    alpha inside {[0 : 15]};
    pool inside {[0 : 3]};
    lossless dist {0 :/ 40, 1 :/ 60};
  }
endclass
