// random admissions at a set rate, with releases of the packets that were admitted
class slb_traffic;
  slb_env env;
  slb_rand rng;

  int adm_percent = 100;
  int rel_percent = 100;
  int max_cells = 63;
  int bad_len_percent = 0;
  int ect_percent = 50;
  int discard_percent = 10;

  // releases start once this many cells are held
  int hold_cells = 4000;

  // releases follow the scheduler's contract: transmitted only while the queue is eligible,
  // discarded while it is flushed
  bit obey_egress;
  bit scheduler_running;
  int candidates = 12;
  longint flushed_releases;
  longint blocked_picks;

  // ingress and egress ports drawn from, all when empty
  int in_ports[$];
  int eg_ports[$];
  int prios[$];

  slb_adm_item held[$];
  int held_cells;
  int seen_done;

  // admissions presented before this clock were wiped by a reset
  longint from_clock;
  longint adm_sent;
  longint rel_sent;

  function new(slb_env env, slb_rand rng);
    this.env = env;
    this.rng = rng;
  endfunction

  function int pick(int choices[$], int count);
    if (choices.size() == 0) return rng.range(0, count - 1);
    return choices[rng.range(0, choices.size() - 1)];
  endfunction

  function slb_adm_item make_adm();
    slb_adm_item item = new();
    item.num_ports = env.num_ports;
    item.num_prios = env.num_prios;
    item.fill(rng, max_cells);
    item.in_port = pick(in_ports, env.num_ports);
    item.eg_port = pick(eg_ports, env.num_ports);
    item.prio = pick(prios, env.num_prios);
    if (rng.chance(bad_len_percent)) begin
      case (rng.range(0, 2))
        0: item.cells = 0;
        1: item.cells = 64;
        default: item.cells = rng.range(65, 255);
      endcase
    end
    return item;
  endfunction

  // packets admitted since the last call become releasable
  function void collect();
    while (seen_done < env.adm_mon.done.size()) begin
      slb_adm_item item = env.adm_mon.done[seen_done];
      seen_done++;
      if (item.admit && item.req_clock >= from_clock) begin
        held.push_back(item);
        held_cells += item.cells;
      end
    end
  endfunction

  function slb_rel_item take_release();
    int index = rng.range(0, held.size() - 1);
    slb_adm_item item = held[index];
    slb_rel_item rel = slb_rel_item::of_admission(item);
    held.delete(index);
    held_cells -= item.cells;
    rel.ect = rng.chance(ect_percent);
    rel.discard = rng.chance(discard_percent);
    return rel;
  endfunction

  // fills the lanes of one clock
  function void put(longint clock, bit admissions = 1, bit releases = 1);
    collect();
    for (int k = 0; k < 3; k++) begin
      if (admissions && rng.chance(adm_percent)) begin
        env.adm.put(clock, k, make_adm());
        adm_sent++;
      end
      if (releases && !obey_egress && held.size() > 0 && held_cells > hold_cells &&
          rng.chance(rel_percent)) begin
        env.rel.put(clock, k, take_release());
        rel_sent++;
      end
    end
  endfunction

  // The vector of the next clock is known once the model has stepped this one, so the
  // releases of the next clock are chosen right after the scoreboard's step.
  task start_scheduler();
    obey_egress = 1;
    if (scheduler_running) return;
    scheduler_running = 1;
    fork
      scheduler();
    join_none
  endtask

  task scheduler();
    forever begin
      @(env.sb.stepped);
      if (obey_egress) schedule_releases(env.clock + 1);
    end
  endtask

  function void schedule_releases(longint clock);
    slb_egress_model egress = env.sb.model.egress;
    int lane = 0;
    collect();
    for (int tries = 0; tries < candidates && lane < 3 && held.size() > 0; tries++) begin
      int index = rng.range(0, held.size() - 1);
      slb_adm_item item = held[index];
      int q = item.eg_port * env.num_prios + item.tc;
      slb_rel_item rel;
      bit discard;
      if (held_cells <= hold_cells || !rng.chance(rel_percent)) break;
      if (egress.flush[q]) discard = 1;
      else if (rng.chance(discard_percent)) discard = 1;
      else if (egress.eligible[q]) discard = 0;
      else begin
        blocked_picks++;
        continue;
      end
      rel = slb_rel_item::of_admission(item);
      held.delete(index);
      held_cells -= item.cells;
      rel.ect = rng.chance(ect_percent);
      rel.discard = discard;
      if (egress.flush[q]) flushed_releases++;
      env.rel.put(clock, lane, rel);
      rel_sent++;
      lane++;
    end
  endfunction

  task run(int clocks);
    repeat (clocks) begin
      put(env.clock + 1);
      @(env.clock_started);
    end
  endtask

  // releases every held packet, three a clock, after the last admission has been answered
  task drain();
    int saved = hold_cells;
    int saved_percent = rel_percent;
    hold_cells = 0;
    if (obey_egress) rel_percent = 100;
    repeat (6) @(env.clock_started);
    collect();
    while (held.size() > 0) begin
      if (!obey_egress) put(env.clock + 1, 0, 1);
      @(env.clock_started);
      collect();
    end
    hold_cells = saved;
    rel_percent = saved_percent;
  endtask

  // a reset left nothing to release from admissions before first_clock
  function void forget(longint first_clock = -1);
    held.delete();
    held_cells = 0;
    from_clock = (first_clock < 0) ? env.clock + 1 : first_clock;
  endfunction
endclass
