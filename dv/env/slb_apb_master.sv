import slb_reg_pkg::*;

class slb_apb_master;
  slb_vif vif;
  slb_rand rng;

  typedef enum {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_phase_e;

  apb_phase_e phase = APB_IDLE;
  slb_apb_item current;
  slb_apb_item pending[$];

  // clocks to wait between transfers, drawn per transfer
  int max_idle = 0;
  int idle_left = 0;

  // a reset of the block also resets this master, which drops its transfer
  bit abort_on_reset = 1;

  longint transfers;
  longint errors;
  bit trace;
  event completed;

  function new(slb_vif vif, slb_rand rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  function void post(slb_apb_item item);
    pending.push_back(item);
  endfunction

  function bit idle();
    return phase == APB_IDLE && pending.size() == 0;
  endfunction

  function void abort();
    if (current != null) begin
      current.aborted = 1;
      current.done = 1;
      current = null;
    end
    foreach (pending[i]) begin
      pending[i].aborted = 1;
      pending[i].done = 1;
    end
    pending.delete();
    phase = APB_IDLE;
    ->completed;
  endfunction

  // blocking transfers, returning after the negedge of the completing clock

  task transfer(slb_apb_item item);
    post(item);
    while (!item.done) @(completed);
  endtask

  task write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb, output slb_apb_item item);
    item = new();
    item.write = 1;
    item.addr = addr;
    item.wdata = data;
    item.strb = strb;
    transfer(item);
  endtask

  task read(bit [15:0] addr, output slb_apb_item item);
    item = new();
    item.addr = addr;
    item.strb = 4'h0;
    transfer(item);
  endtask

  // firmware: one pg's shadow thresholds, then a commit of a port mask

  task program_pg(int port, int prio, int min_limit, int hdrm_limit, int xoff_thr, int xon_thr,
                  int alpha, int pool, bit lossless, output int slverrs);
    slb_apb_item item;
    bit [15:0] offsets[5] = '{PG_MIN_LIMIT, PG_HDRM_LIMIT, PG_XOFF_THR, PG_XON_THR, PG_CFG};
    bit [31:0] values[5];
    values = '{32'(min_limit), 32'(hdrm_limit), 32'(xoff_thr), 32'(xon_thr),
               pg_cfg_value(alpha, pool, lossless)};
    slverrs = 0;
    foreach (offsets[i]) begin
      write(shadow_addr(port, prio, offsets[i]), values[i], 4'hF, item);
      if (item.slverr) slverrs++;
    end
  endtask

  task commit(bit [31:0] mask, output slb_apb_item item);
    write(REG_COMMIT, mask, 4'hF, item);
  endtask

  // called right after the posedge that starts the clock
  function void drive(longint clock);
    if (phase == APB_ACCESS && current.done) begin
      current = null;
      phase = APB_IDLE;
      idle_left = (max_idle > 0) ? rng.range(0, max_idle) : 0;
    end

    if (phase == APB_IDLE && idle_left > 0) idle_left--;
    else if (phase == APB_IDLE && pending.size() > 0) begin
      begin
        current = pending.pop_front();
        current.start_clock = clock;
        phase = APB_SETUP;
        vif.psel <= 1'b1;
        vif.penable <= 1'b0;
        vif.pwrite <= current.write;
        vif.paddr <= current.addr;
        vif.pwdata <= current.write ? current.wdata : 32'(rng.next());
        vif.pstrb <= current.write ? current.strb : 4'(rng.next());
        vif.pprot <= 3'(rng.next());
        return;
      end
    end

    case (phase)
      APB_SETUP: begin
        vif.penable <= 1'b1;
        phase = APB_ACCESS;
      end
      APB_ACCESS: ;
      default: begin
        vif.psel <= 1'b0;
        vif.penable <= 1'b0;
        vif.pwrite <= 1'(rng.next());
        vif.paddr <= 16'(rng.next());
        vif.pwdata <= 32'(rng.next());
        vif.pstrb <= 4'(rng.next());
        vif.pprot <= 3'(rng.next());
      end
    endcase
  endfunction

  // called at the negedge, where the completion of the clock is seen
  function void sample(longint clock);
    if (phase == APB_ACCESS && vif.pready === 1'b1) begin
      current.rdata = vif.prdata;
      current.slverr = vif.pslverr;
      current.end_clock = clock;
      current.done = 1;
      transfers++;
      if (current.slverr) errors++;
      if (trace) $display("[%0d] apb %s", clock, current.sprint());
      ->completed;
    end
  endfunction
endclass
