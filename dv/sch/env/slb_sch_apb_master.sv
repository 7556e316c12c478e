// one APB transfer
class slb_sch_apb_item;
  bit write;
  bit [15:0] addr;
  bit [31:0] wdata;
  bit [3:0] strb = 4'hF;
  bit [31:0] rdata;
  bit slverr;
  bit done;
  int restarts;
  longint start_clock = -1;
  longint end_clock = -1;

  function string sprint();
    if (write)
      return $sformatf("write 0x%04h = 0x%08h strb %b%s", addr, wdata, strb, slverr ? " pslverr" : "");
    return $sformatf("read 0x%04h = 0x%08h%s", addr, rdata, slverr ? " pslverr" : "");
  endfunction
endclass

class slb_sch_apb_master;
  slb_sch_vif vif;
  slb_sch_rand rng;

  typedef enum {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } phase_e;

  phase_e phase = APB_IDLE;
  slb_sch_apb_item current;
  slb_sch_apb_item pending[$];

  // idle clocks drawn between transfers, at most this many
  int max_idle = 0;
  int idle_left;

  // A transfer cut by a reset changes nothing, so it is set up again, this
  // many clocks at most after the reset is seen.
  int restart_delay_max = 8;

  // clock in which the last transfer ended
  longint last_end_clock = -1;

  longint transfers;
  longint errors;
  longint restarted;
  bit trace;
  event completed;

  function new(slb_sch_vif vif, slb_sch_rand rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  function void post(slb_sch_apb_item item);
    pending.push_back(item);
  endfunction

  function bit idle();
    return phase == APB_IDLE && pending.size() == 0;
  endfunction

  task transfer(slb_sch_apb_item item);
    post(item);
    while (!item.done) @(completed);
  endtask

  // both return after the negedge of the clock in which pready is high
  task write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, output bit err);
    slb_sch_apb_item item = new();
    item.write = 1;
    item.addr = addr;
    item.wdata = data;
    item.strb = strb;
    transfer(item);
    err = item.slverr;
  endtask

  task read(bit [15:0] addr, output bit [31:0] data, output bit err);
    slb_sch_apb_item item = new();
    item.addr = addr;
    transfer(item);
    data = item.rdata;
    err = item.slverr;
  endtask

  // a reset cuts the transfer, which is started again
  function void reset();
    if (current != null) begin
      current.restarts++;
      restarted++;
      pending.push_front(current);
      current = null;
    end
    if (pending.size() > 0) idle_left = rng.range(0, restart_delay_max);
    phase = APB_IDLE;
  endfunction

  // called right after the posedge that starts the clock
  function void drive(longint clock);
    if (phase == APB_ACCESS && current.done) begin
      current = null;
      phase = APB_IDLE;
      idle_left = (max_idle > 0) ? rng.range(0, max_idle) : 0;
    end

    case (phase)
      APB_IDLE: begin
        if (idle_left > 0) idle_left--;
        else if (pending.size() > 0) begin
          current = pending.pop_front();
          current.start_clock = clock;
          phase = APB_SETUP;
        end
      end
      APB_SETUP: phase = APB_ACCESS;
      default: ;
    endcase

    if (phase == APB_IDLE) begin
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'(rng.next());
      vif.paddr <= 16'(rng.next());
      vif.pwdata <= 32'(rng.next());
      vif.pstrb <= 4'(rng.next());
    end else begin
      vif.psel <= 1'b1;
      vif.penable <= phase == APB_ACCESS;
      vif.pwrite <= current.write;
      vif.paddr <= current.addr;
      if (phase == APB_SETUP) begin
        vif.pwdata <= current.write ? current.wdata : 32'(rng.next());
        vif.pstrb <= current.write ? current.strb : 4'h0;
      end
    end
    vif.pprot <= 3'(rng.next());
  endfunction

  // called at the negedge, where the end of a transfer is seen
  function void sample(longint clock);
    if (vif.rst_n !== 1'b1) begin
      reset();
      return;
    end
    if (phase == APB_ACCESS && vif.pready === 1'b1) begin
      current.rdata = vif.prdata;
      current.slverr = vif.pslverr;
      current.end_clock = clock;
      current.done = 1;
      last_end_clock = clock;
      transfers++;
      if (current.slverr) errors++;
      if (trace) $display("[%0d] apb %s", clock, current.sprint());
      ->completed;
    end
  endfunction
endclass
