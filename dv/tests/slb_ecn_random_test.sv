class slb_ecn_random_test extends slb_base_test;
  // parameter sets drawn per queue
  localparam int SET_RAMP = 0;
  localparam int SET_KMAX_BELOW = 1;
  localparam int SET_ALWAYS = 2;
  localparam int SET_RESET = 3;
  localparam int SET_WILD = 4;
  localparam int SET_STEP = 5;
  localparam int SETS = 6;

  slb_traffic traffic;
  bit stop;
  bit firmware_paused;
  int epochs = 6;
  int epoch_clocks = 1500;
  int commits;
  int reset_epoch;
  bit reset_done;

  // set kind of every shadow queue, and of the active queue from a clock on
  int shadow_set[];
  longint active_from[][$];
  int active_set[][$];

  // design responses by set kind: eligible releases, their marks, and marks of ineligible ones
  longint eligible[SETS];
  longint eligible_marked[SETS];
  longint ineligible;
  longint ineligible_marked;
  longint bad_len;
  longint bad_len_marked;
  longint same_queue;
  longint boundary_checked;
  int rel_seen;
  longint last_clock = -1;
  int last_queues[$];

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 40000;
    traffic = new(env, rng.fork_child());
    shadow_set = new[num_ports * num_prios];
    active_from = new[num_ports * num_prios];
    active_set = new[num_ports * num_prios];
    if ($value$plusargs("EPOCHS=%d", epochs))
      max_clocks = 12000 + longint'(epochs) * 2 * epoch_clocks;
    reset_epoch = epochs / 2;
    forget_sets(0);
  endfunction

  function bit [15:0] ecn_addr(int port, int tc, int field, bit active = 0);
    bit [15:0] offset = 16'('h100 + tc * 'h10 + field * 4);
    return active ? active_addr(port, 0, offset) : shadow_addr(port, 0, offset);
  endfunction

  // after reset every bank holds the reset values
  function void forget_sets(longint clock);
    foreach (shadow_set[q]) begin
      shadow_set[q] = SET_RESET;
      active_from[q].push_back(clock);
      active_set[q].push_back(SET_RESET);
    end
  endfunction

  function int set_at(int q_index, longint clock);
    int kind = SET_RESET;
    for (int i = 0; i < active_from[q_index].size(); i++) begin
      if (active_from[q_index][i] < clock) kind = active_set[q_index][i];
    end
    return kind;
  endfunction

  task program_queue(int port, int tc);
    int values[4];
    int kind = rng.range(0, SETS - 1);
    int pmax = rng.chance(30) ? 'hFFFF : rng.range(0, 'hFFFF);
    int slope = rng.chance(50) ? rng.range(1, 3000) : rng.range(0, 'hFFFF);
    case (kind)
      SET_RAMP: begin
        values[0] = rng.range(0, 300);
        values[1] = values[0] + rng.range(1, 500);
      end
      SET_KMAX_BELOW: begin
        values[1] = rng.range(0, 300);
        values[0] = values[1] + rng.range(1, 400);
      end
      SET_ALWAYS: begin
        values[0] = rng.range(0, 'hFFFF);
        values[1] = 0;
      end
      SET_RESET: begin
        values[0] = 'hFFFF;
        values[1] = 'hFFFF;
        pmax = 0;
        slope = 0;
      end
      SET_WILD: begin
        values[0] = rng.range(0, 'hFFFF);
        values[1] = rng.range(0, 'hFFFF);
      end
      default: begin
        values[0] = rng.range(0, 400);
        values[1] = values[0];
      end
    endcase
    values[2] = pmax;
    values[3] = slope;
    foreach (values[field]) reg_write(ecn_addr(port, tc, field), 32'(values[field]));
    shadow_set[port * num_prios + tc] = kind;
  endtask

  task program_ports(bit [31:0] mask);
    for (int port = 0; port < num_ports; port++)
      if (mask[port]) for (int tc = 0; tc < num_prios; tc++) program_queue(port, tc);
  endtask

  task commit_ports(bit [31:0] mask);
    longint clock;
    commit(mask, clock);
    commits++;
    for (int port = 0; port < num_ports; port++) begin
      if (!mask[port]) continue;
      for (int tc = 0; tc < num_prios; tc++) begin
        int q_index = port * num_prios + tc;
        active_from[q_index].push_back(clock);
        active_set[q_index].push_back(shadow_set[q_index]);
      end
    end
  endtask

  // rewrites and commits under traffic, with reads of both banks and of the queue depths
  task firmware();
    bit [31:0] data;
    while (!stop) begin
      if (firmware_paused) begin
        wait_clocks(1);
        continue;
      end
      case (rng.range(0, 7))
        0, 1: begin
          bit [31:0] mask = 0;
          repeat (rng.range(1, 3)) begin
            int port = (traffic.eg_ports.size() > 0 && rng.chance(70)) ?
                traffic.eg_ports[rng.range(0, traffic.eg_ports.size() - 1)] :
                rng.range(0, num_ports - 1);
            repeat (rng.range(1, 4)) program_queue(port, rng.range(0, num_prios - 1));
            mask[port] = 1;
          end
          if (rng.chance(85)) commit_ports(mask);
        end
        2: begin
          int port = rng.range(0, num_ports - 1);
          int tc = rng.range(0, num_prios - 1);
          int field = rng.range(0, 3);
          reg_read(ecn_addr(port, tc, field), data);
          reg_read(ecn_addr(port, tc, field, 1), data);
        end
        3: reg_read(queue_addr(rng.range(0, num_ports * num_prios - 1)), data);
        default: wait_clocks(rng.range(1, 40));
      endcase
    end
  endtask

  task epoch();
    traffic.adm_percent = rng.chance(70) ? 100 : rng.range(50, 100);
    traffic.rel_percent = rng.chance(70) ? 100 : rng.range(60, 100);
    traffic.max_cells = rng.chance(30) ? rng.range(1, 16) : 63;
    traffic.hold_cells = rng.range(300, 5000);
    traffic.ect_percent = rng.chance(20) ? rng.range(0, 100) : rng.range(60, 100);
    traffic.discard_percent = rng.range(0, 30);
    traffic.eg_ports.delete();
    repeat (rng.range(1, 4)) traffic.eg_ports.push_back(rng.range(0, num_ports - 1));
    traffic.run(epoch_clocks);
  endtask

  // reset in mid-traffic with the firmware held off, then every bank programmed again
  task reset_under_traffic();
    longint at;
    firmware_paused = 1;
    while (!env.apb.idle()) wait_clocks(1);
    at = later(rng.range(30, 150));
    void'(reset(rng.range(1, 5), at));
    fork
      traffic.run(int'(at - now()) + 300);
      begin
        wait_until(at);
        traffic.forget(env.rst.release_at + 1);
        ledger_forget(env.rst.release_at + 1);
        forget_sets(at);
      end
    join
    fork
      traffic.run(1600);
      begin
        program_ports(32'hFFFF_FFFF);
        commit_ports(32'hFFFF_FFFF);
      end
    join
    reset_done = 1;
    firmware_paused = 0;
  endtask

  // eligible releases of every set kind, marks of ineligible ones
  function void tally();
    while (rel_seen < env.rel_mon.done.size()) begin
      slb_rel_item item = env.rel_mon.done[rel_seen];
      int q_index = item.eg_port * num_prios + item.tc;
      rel_seen++;
      if (item.req_clock != last_clock) last_queues.delete();
      foreach (last_queues[i]) if (last_queues[i] == q_index) same_queue++;
      last_queues.push_back(q_index);
      last_clock = item.req_clock;
      if (item.cells < 1 || item.cells > 63) begin
        bad_len++;
        if (item.ce) bad_len_marked++;
      end else if (!item.ect || item.discard) begin
        ineligible++;
        if (item.ce) ineligible_marked++;
      end else begin
        int kind = set_at(q_index, item.req_clock);
        eligible[kind]++;
        if (item.ce) eligible_marked[kind]++;
      end
    end
  endfunction

  // bad lengths on a queue that marks every eligible release
  task bad_lengths();
    int port = 9;
    int tc = 4;
    write_set(port, tc, SET_ALWAYS);
    commit_ports(32'd1 << port);
    adm_send(adm_item(3, tc, port, tc, 40));
    wait_clocks(2);
    rel_send(rel_item(3, tc, port, tc, 0, 1), rel_item(3, tc, port, tc, 64, 1),
             rel_item(3, tc, port, tc, 200, 1));
    rel_send(rel_item(3, tc, port, tc, 40, 1));
  endtask

  task write_set(int port, int tc, int kind);
    int q_index = port * num_prios + tc;
    bit marks_all = kind == SET_ALWAYS;
    reg_write(ecn_addr(port, tc, 0), marks_all ? 0 : 'hFFFF);
    reg_write(ecn_addr(port, tc, 1), marks_all ? 0 : 'hFFFF);
    reg_write(ecn_addr(port, tc, 2), 0);
    reg_write(ecn_addr(port, tc, 3), 0);
    shadow_set[q_index] = kind;
  endtask

  // a commit between marking everything and marking nothing, with ECT releases of the queue on
  // every lane of every clock around it; the commit clock itself still uses the old set
  task commit_boundary(int kind);
    int port = 11;
    int tc = 6;
    longint first;
    longint commit_clock;
    bit [31:0] mask = 32'd1 << port;
    adm_send(adm_item(4, tc, port, tc, 60), adm_item(4, tc, port, tc, 60));
    write_set(port, tc, kind);
    first = now() + 2;
    for (int c = 0; c < 30; c++) begin
      for (int k = 0; k < 3; k++)
        rel_at(first + longint'(c), k, rel_item(4, tc, port, tc, 1, 1));
    end
    wait_clocks(rng.range(0, 10));
    commit_ports(mask);
    commit_clock = active_from[port * num_prios + tc][$];
    drain();
    for (int i = env.rel_mon.done.size() - 1; i >= 0; i--) begin
      slb_rel_item item = env.rel_mon.done[i];
      bit want;
      if (item.req_clock < first) break;
      if (item.eg_port != port || item.tc != tc) continue;
      want = (item.req_clock > commit_clock) == (kind == SET_ALWAYS);
      boundary_checked++;
      check(item.ce == want, $sformatf("release at clock %0d, commit at %0d: ce %0d",
                                       item.req_clock, commit_clock, item.ce));
    end
    check(commit_clock > first && commit_clock < first + 29, "commit outside the release window");
  endtask

  virtual task body();
    program_ports(32'hFFFF_FFFF);
    commit_ports(32'hFFFF_FFFF);
    env.apb.max_idle = 2;
    fork
      begin
        for (int i = 0; i < epochs; i++) begin
          epoch();
          if (i == reset_epoch) reset_under_traffic();
          tally();
        end
        stop = 1;
      end
      firmware();
    join
    traffic.drain();
    bad_lengths();
    write_set(11, 6, SET_RESET);
    commit_ports(32'd1 << 11);
    commit_boundary(SET_ALWAYS);
    commit_boundary(SET_RESET);
    release_all(1);
    tally();
  endtask

  virtual task end_checks();
    string names[SETS] = '{"ramp", "kmax<kmin", "always", "reset", "wild", "step"};
    tally();
    for (int kind = 0; kind < SETS; kind++) begin
      $display("%s: %10s %7d eligible releases, %7d marked", name, names[kind], eligible[kind],
               eligible_marked[kind]);
    end
    $display("%s: %0d non-ECT or discard releases, %0d marked", name, ineligible,
             ineligible_marked);
    $display("%s: %0d bad lengths, %0d marked, %0d commits", name, bad_len, bad_len_marked,
             commits);
    $display("%s: %0d releases behind an earlier lane of their queue, %0d at commit boundaries",
             name, same_queue, boundary_checked);

    check(sb.model.marks >= 1000, $sformatf("the model predicted only %0d marks", sb.model.marks));
    check(env.rel_mon.marks >= 1000, $sformatf("only %0d marks seen", env.rel_mon.marks));
    check(eligible_marked[SET_RAMP] > 0 && eligible_marked[SET_RAMP] < eligible[SET_RAMP],
          "the ramp sets were not met part way");
    check(eligible_marked[SET_KMAX_BELOW] > 0, "no mark under Kmax below Kmin");
    check(eligible_marked[SET_ALWAYS] == eligible[SET_ALWAYS] && eligible[SET_ALWAYS] > 0,
          "a release under Kmax 0 was not marked");
    check(eligible_marked[SET_RESET] == 0 && eligible[SET_RESET] > 0,
          "a release marked under the reset values");
    check(ineligible > 0 && ineligible_marked == 0, "a non-ECT or discard release was marked");
    check(bad_len >= 3 && bad_len_marked == 0, "a release with a bad length was marked");
    check(commits >= 10, $sformatf("only %0d commits", commits));
    check(same_queue >= 1000,
          $sformatf("only %0d releases behind an earlier lane of their queue", same_queue));
    check(boundary_checked >= 180, "the commit boundary was not checked");
    check(reset_done, "no reset under traffic");
    check_empty();
  endtask
endclass
