class slb_sch_reset_driver;
  slb_sch_vif vif;
  slb_sch_rand rng;

  // clock in which rst_n falls, and clock at whose start it rises
  longint assert_clock = -1;
  longint release_at = -1;
  int resets;
  longint clock;

  function new(slb_sch_vif vif, slb_sch_rand rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  // first clock with ready high after the release
  function longint ready_clock();
    return release_at + 3;
  endfunction

  function bit in_reset();
    return release_at < 0 || clock < ready_clock();
  endfunction

  // rst_n is low from time zero; it rises at the start of that clock
  function void release_at_clock(longint at);
    release_at = at;
  endfunction

  // Asserts rst_n between two edges, at a random time within the clock,
  // holds it for that many clocks and releases it right after a posedge.
  // Returns after the release.
  task apply(int clocks);
    bit late;
    @(posedge vif.clk);
    // Never at the negedge, where the sample would race the reset. A reset
    // asserted after the negedge counts its clocks from the next one, so that
    // the monitors see it low at least once.
    late = rng.chance(50);
    #(late ? rng.range(6, 9) : rng.range(1, 4));
    vif.rst_n = 1'b0;
    assert_clock = late ? clock + 1 : clock;
    release_at = assert_clock + longint'((clocks < 1) ? 1 : clocks);
    resets++;
    wait (vif.rst_n === 1'b1);
  endtask

  // returns in the clock before the first clock with ready high, after its
  // drive, so that anything queued then is presented in the first ready clock
  task wait_ready();
    while (release_at < 0 || clock < ready_clock() - 1) begin
      @(posedge vif.clk);
      #1;
    end
  endtask

  // called right after the posedge that starts the clock
  function void drive(longint clock);
    this.clock = clock;
    if (clock == release_at) vif.rst_n <= 1'b1;
  endfunction
endclass
