class slb_pfc_xon_owed_test extends slb_pfc_base_test;
  int min_gap = 300;
  int owed = 3;
  int other = 4;
  int xoff_thr = 200;
  int xon_thr = 100;
  int trials_done;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 30000;
    min_ports = 2;
    min_prios = 2;
    owed = prio_at(owed);
    other = prio_at(other);
  endfunction

  task trial(int port);
    int pg = pg_of(port, owed);
    longint mark;
    longint xon_at;
    bit [31:0] state;
    slb_pfc_frame first;
    slb_pfc_frame frame;

    shared_pg(port, owed, xoff_thr, xon_thr);
    headroom_pg(port, other);
    commit_port(port);
    wait_quiet(port);

    // xoff by the shared threshold starts the gap
    mark = now();
    admit_cells(port, owed, xoff_thr + 10);
    wait_frame(port, owed, 1, mark, 100, first);

    // drained to the xon level inside the gap, so its xon waits
    release_cells(port, owed, xoff_thr + 10 - (xon_thr - 10));
    wait_xon(port, owed, 100);
    xon_at = now();
    check(sb.model.xon_owed[pg], "no xon owed after the drain");
    check(!requests_xon(port, owed), "xon requested inside the gap");

    // the level rises again, above xon and below xoff, and the xon is withheld
    admit_cells(port, owed, 60);
    check(!sb.pg_xoff(pg), "the rise above the xon level set xoff");

    // a frame for the other priority is taken without the withheld xon
    mark = now();
    admit_cells(port, other, 30);
    wait_frame(port, other, 1, mark, 100, frame);
    check(!frame.cev[owed], $sformatf("withheld xon carried by %s", frame.sprint()));
    check(frame.clock - first.clock < longint'(min_gap) && xon_at - first.clock < longint'(min_gap),
          "the scenario left the gap of the first frame");
    reg_read(pfc_state_addr(port), state);
    check(state[8+owed] && !state[owed], $sformatf("PFC_STATE 0x%04h does not show the owed xon",
                                                   state[15:0]));

    // drained again: the owed xon is sent once the gap of the other frame is over
    mark = now();
    release_cells(port, owed, 60);
    wait_frame(port, owed, 0, mark, min_gap + 200, frame);
    if (frame != null) begin
      check(frame.times[other] != 0, $sformatf("xon frame %s lost the xoff of priority %0d",
                                               frame.sprint(), other));
      $display("%s: port %0d owed xon taken at clock %0d, %0d clocks after the drain", name, port,
               frame.clock, frame.clock - mark);
    end

    release_pg(port, other);
    release_pg(port, owed);
    wait_quiet(port);
    lossy_pg(port, owed);
    lossy_pg(port, other);
    commit_port(port);
    trials_done++;
  endtask

  virtual task body();
    set_pool_size(1, 0);
    reg_write(REG_MIN_GAP, 32'(min_gap));
    repeat (3) trial(rng.range(0, num_ports - 1));
  endtask

  virtual task end_checks();
    super.end_checks();
    check(trials_done == 3, "not every trial ran to its end");
  endtask
endclass
