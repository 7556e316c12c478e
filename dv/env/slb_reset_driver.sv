class slb_reset_driver;
  slb_vif vif;

  // clocks at whose start rst_n falls and rises
  longint assert_at = -1;
  longint release_at = -1;
  int resets;

  function new(slb_vif vif);
    this.vif = vif;
  endfunction

  function void put(longint clock, int hold);
    assert_at = clock;
    release_at = clock + longint'(hold);
  endfunction

  // first clock with ready high after the scheduled release
  function longint ready_clock();
    return release_at + 3;
  endfunction

  function bit in_reset(longint clock);
    return clock >= assert_at && clock < ready_clock();
  endfunction

  function void drive(longint clock);
    if (clock == assert_at) begin
      vif.rst_n <= 1'b0;
      resets++;
    end
    if (clock == release_at) vif.rst_n <= 1'b1;
  endfunction
endclass
