import slb_sch_reg_pkg::*;

// eligibility and flush vectors, as the engine's egress stage would drive them
class slb_sch_elig_driver;
  slb_sch_vif vif;
  slb_sch_rand rng;
  int num_queues;

  // levels set by the test
  bit eligible[];
  bit flush[];

  // clocks left of a random pause or flush of each queue
  int pause_left[];
  int flush_left[];

  // chances per queue and clock, in parts per million, of a pause or flush starting
  int pause_ppm;
  int flush_ppm;

  // clocks of random pauses and flushes still to run
  int pause_clocks;
  int flush_clocks;

  // totals
  longint pauses;
  longint drops;
  longint flushes;

  longint clock;

  // bits presented in each clock, by clock
  logic [NUM_QUEUES-1:0] elig_history[$];
  logic [NUM_QUEUES-1:0] flush_history[$];

  function new(slb_sch_vif vif, int num_queues, slb_sch_rand rng);
    this.vif = vif;
    this.num_queues = num_queues;
    this.rng = rng;
    eligible = new[num_queues];
    flush = new[num_queues];
    pause_left = new[num_queues];
    flush_left = new[num_queues];
  endfunction

  // bits presented at a clock
  function bit presented_eligible(longint at, int q);
    if (at < 0 || at >= elig_history.size()) return 0;
    return elig_history[at][q];
  endfunction

  function bit presented_flush(longint at, int q);
    if (at < 0 || at >= flush_history.size()) return 0;
    return flush_history[at][q];
  endfunction

  function void set_eligible(int q, bit v);
    eligible[q] = v;
  endfunction

  function void set_flush(int q, bit v);
    flush[q] = v;
  endfunction

  function void set_all_eligible(bit v);
    foreach (eligible[q]) eligible[q] = v;
  endfunction

  function void set_all_flush(bit v);
    foreach (flush[q]) flush[q] = v;
  endfunction

  // ends every random pause and flush at the next clock
  function void stop_random();
    pause_clocks = 0;
    flush_clocks = 0;
    foreach (pause_left[q]) pause_left[q] = 0;
    foreach (flush_left[q]) flush_left[q] = 0;
  endfunction

  // the bits driven in the next clock
  function bit driven_eligible(int q);
    return eligible[q] && pause_left[q] == 0;
  endfunction

  function bit driven_flush(int q);
    return flush[q] || flush_left[q] > 0;
  endfunction

  // Pauses of 10 to 200 clocks and credit drops of 1 to 3, started at random
  // so that about pct percent of queue clocks are paused, for that many clocks.
  task random_pauses(int clocks, int pct);
    // a pause lasts 53 clocks on average
    pause_ppm = (pct >= 100) ? 1000000 : int'(1.0e6 * pct / (100.0 - pct) / 53.0);
    pause_clocks = clocks;
    while (pause_clocks > 0) @(posedge vif.clk);
  endtask

  // flushes of 5 to 100 clocks on about pct percent of queue clocks
  task random_flushes(int clocks, int pct);
    flush_ppm = (pct >= 100) ? 1000000 : int'(1.0e6 * pct / (100.0 - pct) / 52.0);
    flush_clocks = clocks;
    while (flush_clocks > 0) @(posedge vif.clk);
  endtask

  // called right after the posedge that starts the clock
  function void drive(longint clock);
    logic [NUM_QUEUES-1:0] elig_bits;
    logic [NUM_QUEUES-1:0] flush_bits;
    this.clock = clock;

    for (int q = 0; q < num_queues; q++) begin
      if (pause_left[q] > 0) pause_left[q]--;
      else if (pause_clocks > 0 && rng.range(0, 999999) < pause_ppm) begin
        if (rng.chance(50)) begin
          pause_left[q] = rng.range(1, 3);
          drops++;
        end else begin
          pause_left[q] = rng.range(10, 200);
          pauses++;
        end
      end
      if (flush_left[q] > 0) flush_left[q]--;
      else if (flush_clocks > 0 && rng.range(0, 999999) < flush_ppm) begin
        flush_left[q] = rng.range(5, 100);
        flushes++;
      end
      elig_bits[q] = driven_eligible(q);
      flush_bits[q] = driven_flush(q);
    end
    if (pause_clocks > 0) pause_clocks--;
    if (flush_clocks > 0) flush_clocks--;

    while (elig_history.size() < clock) begin
      elig_history.push_back('0);
      flush_history.push_back('0);
    end
    elig_history.push_back(elig_bits);
    flush_history.push_back(flush_bits);
    vif.egr_eligible <= elig_bits;
    vif.egr_flush <= flush_bits;
  endfunction
endclass
