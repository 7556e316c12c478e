class slb_incast_8to1_ghdrm_test extends slb_incast_8to1_lossless_test;
  // The burst starts under a set with an XOFF threshold that no pg reaches and alpha 8.
  // Once every pg holds XOFF_LOW cells, one commit lowers the threshold below their levels
  // and alpha to 1/16. An admission that crosses the threshold raises its own event in the
  // same clock, so only such a commit lets the level compare raise XOFF first.
  localparam int XOFF_START = 4000;
  localparam int ALPHA_START = 10;
  localparam int XOFF_LOW = 24;
  localparam int XON_LOW = 12;
  localparam int ALPHA_LOW = 3;

  // private headroom of each pg, the global pool covers the rest of the burst
  localparam int PG_HDRM = 16;

  longint commit_clock = -1;
  int commit_level[SENDERS];

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    xoff_thr = XOFF_START;
    xon_thr = XON_LOW;
    alpha_code = ALPHA_START;
    hdrm_limit = PG_HDRM;
    ghdrm_cells = SENDERS * (hdrm_needed - PG_HDRM);
  endfunction

  function int level_of(int port);
    int pg = pg_of(port, PRIO);
    return sb.pg_count(pg, slb_model::CNT_SHARED) + sb.pg_count(pg, slb_model::CNT_HDRM) +
           sb.pg_count(pg, slb_model::CNT_GHDRM);
  endfunction

  function int headroom_of(int port);
    int pg = pg_of(port, PRIO);
    return sb.pg_count(pg, slb_model::CNT_HDRM) + sb.pg_count(pg, slb_model::CNT_GHDRM);
  endfunction

  // the new set waits in the shadow bank for the commit
  virtual task steer();
    longint clock;
    bit ready = 0;
    for (int port = 0; port < SENDERS; port++)
      program_pg(port, PRIO, MIN_LIMIT, PG_HDRM, XOFF_LOW, XON_LOW, ALPHA_LOW, 0, 1);
    while (!ready) begin
      wait_clocks(1);
      ready = 1;
      for (int port = 0; port < SENDERS; port++) begin
        if (headroom_of(port) != 0) begin
          fail($sformatf("pg %0d.%0d entered headroom before the commit", port, PRIO));
          return;
        end
        if (level_of(port) < XOFF_LOW) ready = 0;
      end
    end
    commit((32'd1 << SENDERS) - 1, clock);
    commit_clock = clock;
    for (int port = 0; port < SENDERS; port++) commit_level[port] = level_of(port);
    $display("%s: commit at clock %0d lowers xoff to %0d and alpha to code %0d", name, clock,
             XOFF_LOW, ALPHA_LOW);
  endtask

  virtual function void check_claims();
    check(commit_clock >= 0, "the commit of the lower xoff threshold never happened");
    for (int port = 0; port < SENDERS; port++) begin
      int pg = pg_of(port, PRIO);
      int first = -1;
      foreach (sb.xoff_latency_pg[i]) begin
        if (sb.xoff_latency_pg[i] == pg) begin
          first = i;
          break;
        end
      end
      if (first < 0) begin
        fail($sformatf("pg %0d.%0d logged no xoff", port, PRIO));
        continue;
      end
      $display("%s: pg %0d.%0d level %0d at the commit, first xoff at clock %0d by %s, %0d clocks",
               name, port, PRIO, commit_level[port], sb.xoff_latency_start[first],
               sb.xoff_latency_source[first] == slb_model::XOFF_BY_LEVEL ? "level" : "admission",
               sb.xoff_latency[first]);
      check(sb.xoff_latency_source[first] == slb_model::XOFF_BY_LEVEL,
            $sformatf("the first xoff of pg %0d.%0d was not raised by the level compare", port,
                      PRIO));
    end
    $display("%s: %0d admissions charged to global headroom, peak %0d of %0d cells", name,
             ghdrm_charges, ghdrm_peak, ghdrm_cells);
    check(ghdrm_charges > 0, "no admission was charged to global headroom");
    check(ghdrm_peak > 0, "the global headroom watermark stayed at zero");
  endfunction
endclass
