// a token bucket by the Shapers rules, followed from the lanes
class slb_sch_bucket_tracker;
  longint bucket;

  // corrections of the reports presented at this clock and the two before
  longint corr_now;
  longint corr_last;
  longint corr_before;

  function void start(int burst);
    bucket = longint'(burst) <<< 16;
    corr_now = 0;
    corr_last = 0;
    corr_before = 0;
  endfunction

  function void report(longint correction);
    corr_now += correction;
  endfunction

  // One update, from the estimates of the grants on the lanes at this clock,
  // which were issued at the clock before, and the reports presented two
  // clocks ago, which were applied then. Returns what the cap cut.
  function longint step(bit [23:0] rate, longint estimates, int burst);
    longint cap = longint'(burst) <<< 16;
    longint cut = 0;
    bucket += longint'(rate) - ((corr_before + estimates) <<< 16);
    if (bucket > cap) begin
      cut = bucket - cap;
      bucket = cap;
    end
    corr_before = corr_last;
    corr_last = corr_now;
    corr_now = 0;
    return cut;
  endfunction
endclass
