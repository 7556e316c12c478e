class slb_apb_strobes_test extends slb_base_test;
  int writes;
  int reads;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
    max_clocks = 60000;
    min_ports = 2;
    min_prios = 2;
  endfunction

  // a random field of the shadow bank: pg thresholds, or the ecn parameters of a class
  function bit [15:0] random_shadow_offset(output int prio);
    prio = rng.range(0, num_prios - 1);
    if (rng.chance(70)) return 16'(4 * rng.range(0, 4));
    return 16'h100 + 16'(16 * prio) + 16'(4 * rng.range(0, 3));
  endfunction

  task strobed_write(bit [15:0] addr);
    bit [31:0] data;
    reg_write(addr, 32'(rng.next()), 4'(rng.range(0, 15)));
    reg_read(addr, data);
    writes++;
    reads++;
  endtask

  virtual task body();
    bit [31:0] data;
    bit [15:0] globals[] = '{REG_GHDRM_SIZE, REG_PAUSE_TIME, REG_MIN_GAP, REG_POOL_SIZE,
                            REG_POOL_SIZE + 4, REG_POOL_SIZE + 8, REG_POOL_SIZE + 12,
                            REG_INT_ENABLE};

    // shadow fields written with random byte strobes and read back, with commits between
    for (int i = 0; i < 600; i++) begin
      int port = rng.range(0, num_ports - 1);
      int prio;
      bit [15:0] offset = random_shadow_offset(prio);
      bit [15:0] addr = (offset >= 16'h100) ? shadow_addr(port, 0, offset) :
                                              shadow_addr(port, prio, offset);
      strobed_write(addr);
      if (rng.chance(10)) begin
        reg_write(REG_COMMIT, 32'(rng.next()), 4'(rng.range(0, 15)));
        reg_read(addr - SHADOW_BASE + ACTIVE_BASE, data);
        reads++;
      end
    end

    // global settings, never letting the pause time fall below its supported minimum
    foreach (globals[i]) begin
      repeat (6) strobed_write(globals[i]);
    end
    reg_write(REG_PAUSE_TIME, 32'hFFFF);
  endtask

  virtual task end_checks();
    check(sb.checks_of("apb") >= reads, "fewer register checks than reads");
    check(writes > 600, "too few strobed writes");
  endtask
endclass
