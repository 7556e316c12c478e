// random enqueues to a set of queues, a few a clock, bounded per queue
class slb_sch_traffic;
  slb_sch_env env;
  slb_sch_rand rng;

  bit active[];
  // chance in percent of each of the three lanes carrying a packet in a clock
  int lane_pct = 60;
  int len_min = 64;
  int len_max = 1518;
  // a queue with this many packets held or waiting gets no more
  int max_backlog = 40;
  // chance in percent that a clock sends its packets to one queue
  int same_queue_pct = 20;
  bit stop;
  int generation;
  longint sent;

  function new(slb_sch_env env, slb_sch_rand rng);
    this.env = env;
    this.rng = rng;
    active = new[env.num_queues];
    foreach (active[q]) active[q] = 1;
  endfunction

  function void only(int q);
    foreach (active[i]) active[i] = i == q;
  endfunction

  function int pick_queue();
    int tries = 0;
    int q;
    do begin
      q = rng.range(0, env.num_queues - 1);
      tries++;
    end while (!active[q] && tries < 64);
    if (!active[q]) foreach (active[i]) if (active[i]) return i;
    return active[q] ? q : -1;
  endfunction

  // enqueues for that many clocks, or until stop is set or another run starts
  task run(int clocks);
    int mine = ++generation;
    stop = 0;
    repeat (clocks) begin
      int q = pick_queue();
      bit same = rng.chance(same_queue_pct);
      if (stop || generation != mine) break;
      for (int lane = 0; lane < 3; lane++) begin
        if (!same) q = pick_queue();
        if (q >= 0 && rng.chance(lane_pct) && env.qm.backlog(q) < max_backlog)
          begin
            env.qm.enqueue(q, rng.packet_bytes(len_min, len_max));
            sent++;
          end
      end
      @(env.clock_started);
    end
  endtask
endclass
