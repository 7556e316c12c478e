// each mac's tx fifo, filled by the transmitted releases the block took and drained at the
// port speed, returning its credits on the three lanes after a random delay
class slb_credit_driver;
  // cells per clock at 50G, 100G and 400G, in units of 1 / RATE_DEN cells
  localparam int RATE_DEN = 12288;
  localparam int RATE_50G = 625;
  localparam int MAX_LANE_CELLS = 255;

  slb_vif vif;
  slb_rand rng;
  slb_model model;
  int num_ports;
  int num_prios;
  int port_w;
  int prio_w;

  bit enabled;

  // drain rate as a multiple of the port speed, and the return delay range in clocks
  int speedup = 1;
  int min_delay = 0;
  int max_delay = 20;

  // extra cells on a return, to provoke a return underflow
  int overreturn_percent = 0;

  // Started direct, the mac returns what the test's scheduler tells it through return_at(),
  // down to the clock of the release itself, which the model's log cannot give because it
  // has a consumption only once the block applies it.
  longint late_lanes;

  // cells in each fifo, by queue, and the port's drain credit
  int fifo[];
  longint drain_credit[];
  int next_tc[];

  // returns waiting for their clock
  longint due_clock[$];
  int due_queue[$];
  int due_cells[$];

  // one-off returns that a test presents on a lane at a clock
  longint forced_clock[$];
  int forced_lane[$];
  int forced_queue[$];
  int forced_cells[$];

  longint cells_taken;
  longint cells_returned;
  longint lanes_used;
  longint cells_discarded;

  function new(slb_vif vif, int num_ports, int num_prios, slb_rand rng, slb_model model);
    this.vif = vif;
    this.num_ports = num_ports;
    this.num_prios = num_prios;
    this.rng = rng;
    this.model = model;
    port_w = (num_ports > 1) ? $clog2(num_ports) : 1;
    prio_w = (num_prios > 1) ? $clog2(num_prios) : 1;
    fifo = new[num_ports * num_prios];
    drain_credit = new[num_ports];
    next_tc = new[num_ports];
  endfunction

  // the model's consumption log feeds the fifos
  function void start();
    enabled = 1;
    model.egress.keep_consumed = 1;
  endfunction

  function void start_direct();
    enabled = 1;
    model.egress.keep_consumed = 0;
  endfunction

  function void stop();
    enabled = 0;
    model.egress.keep_consumed = 0;
    clear();
  endfunction

  // cells of the queue that the mac took, returned at the clock or as soon after as a lane is free
  function void return_at(longint clock, int q, int cells);
    due_clock.push_back(clock);
    due_queue.push_back(q);
    due_cells.push_back(cells);
    cells_taken += cells;
  endfunction

  function void clear();
    foreach (fifo[q]) fifo[q] = 0;
    foreach (drain_credit[p]) drain_credit[p] = 0;
    due_clock.delete();
    due_queue.delete();
    due_cells.delete();
    model.egress.consumed_clock.delete();
    model.egress.consumed_queue.delete();
    model.egress.consumed_cells.delete();
  endfunction

  function int port_rate();
    case (model.port_mode)
      1: return 2 * RATE_50G;
      2: return 8 * RATE_50G;
      default: return RATE_50G;
    endcase
  endfunction

  // cells still owed to the block, in fifos and on their way back
  function int outstanding();
    int total = 0;
    foreach (fifo[q]) total += fifo[q];
    foreach (due_cells[i]) total += due_cells[i];
    return total;
  endfunction

  function void force_return(longint clock, int lane, int port, int tc, int cells);
    forced_clock.push_back(clock);
    forced_lane.push_back(lane);
    forced_queue.push_back(port * num_prios + tc);
    forced_cells.push_back(cells);
  endfunction

  function void transmit(longint clock);
    for (int p = 0; p < num_ports; p++) begin
      int cells;
      int held = 0;
      for (int i = 0; i < num_prios; i++) held += fifo[p*num_prios+i];
      if (held == 0) begin
        drain_credit[p] = 0;
        continue;
      end
      drain_credit[p] += longint'(port_rate()) * speedup;
      cells = int'(drain_credit[p] / RATE_DEN);
      drain_credit[p] -= longint'(cells) * RATE_DEN;
      while (cells > 0 && held > 0) begin
        int q = p * num_prios + next_tc[p];
        int chunk = (fifo[q] < cells) ? fifo[q] : cells;
        next_tc[p] = (next_tc[p] + 1) % num_prios;
        if (chunk == 0) continue;
        fifo[q] -= chunk;
        held -= chunk;
        cells -= chunk;
        due_clock.push_back(clock + longint'(rng.range(min_delay, max_delay)));
        due_queue.push_back(q);
        due_cells.push_back(chunk);
      end
    end
  endfunction

  // called right after the posedge that starts the clock, when the model has stepped the clock
  // before, so port_enabled() tells the state of this clock
  function void drive(longint clock);
    logic [2:0] valid = '0;
    logic [47:0] port = '0;
    logic [47:0] tc = '0;
    logic [23:0] cells = '0;
    int lane = 0;

    if (enabled) begin
      if (!model.is_ready) clear();

      while (model.egress.consumed_clock.size() > 0) begin
        int q = model.egress.consumed_queue.pop_front();
        int taken = model.egress.consumed_cells.pop_front();
        void'(model.egress.consumed_clock.pop_front());
        fifo[q] += taken;
        cells_taken += taken;
      end

      // a disabled port's mac discards its fifo and owes nothing
      for (int p = 0; p < num_ports; p++) begin
        if (model.port_enabled(p)) continue;
        for (int i = 0; i < num_prios; i++) begin
          cells_discarded += fifo[p*num_prios+i];
          fifo[p*num_prios+i] = 0;
        end
        for (int d = due_queue.size() - 1; d >= 0; d--) begin
          if (due_queue[d] / num_prios != p) continue;
          cells_discarded += due_cells[d];
          due_clock.delete(d);
          due_queue.delete(d);
          due_cells.delete(d);
        end
      end

      transmit(clock);

      for (int d = 0; d < due_clock.size() && lane < 3; d++) begin
        int amount;
        if (due_clock[d] > clock) continue;
        amount = (due_cells[d] > MAX_LANE_CELLS) ? MAX_LANE_CELLS : due_cells[d];
        if (due_clock[d] < clock) late_lanes++;
        valid[lane] = 1'b1;
        port = slb_adm_driver::place(port, lane, port_w, due_queue[d] / num_prios);
        tc = slb_adm_driver::place(tc, lane, prio_w, due_queue[d] % num_prios);
        if (rng.chance(overreturn_percent)) amount += (amount < MAX_LANE_CELLS) ? 1 : 0;
        cells[lane*8+:8] = 8'(amount);
        cells_returned += amount;
        lanes_used++;
        due_cells[d] -= (amount > due_cells[d]) ? due_cells[d] : amount;
        if (due_cells[d] == 0) begin
          due_clock.delete(d);
          due_queue.delete(d);
          due_cells.delete(d);
          d--;
        end
        lane++;
      end
    end

    for (int f = forced_clock.size() - 1; f >= 0; f--) begin
      int k = forced_lane[f];
      if (forced_clock[f] > clock) continue;
      if (forced_clock[f] == clock) begin
        valid[k] = 1'b1;
        port = slb_adm_driver::place(port, k, port_w, forced_queue[f] / num_prios);
        tc = slb_adm_driver::place(tc, k, prio_w, forced_queue[f] % num_prios);
        cells[k*8+:8] = 8'(forced_cells[f]);
      end
      forced_clock.delete(f);
      forced_lane.delete(f);
      forced_queue.delete(f);
      forced_cells.delete(f);
    end

    // idle lanes carry random fields
    for (int k = 0; k < 3; k++) begin
      if (valid[k]) continue;
      port = slb_adm_driver::place(port, k, port_w, rng.range(0, num_ports - 1));
      tc = slb_adm_driver::place(tc, k, prio_w, rng.range(0, num_prios - 1));
      cells[k*8+:8] = 8'(rng.range(0, 255));
    end
    vif.crd_ret_valid <= valid;
    vif.crd_ret_port <= $bits(vif.crd_ret_port)'(port);
    vif.crd_ret_tc <= $bits(vif.crd_ret_tc)'(tc);
    vif.crd_ret_cells <= cells;
  endfunction
endclass
