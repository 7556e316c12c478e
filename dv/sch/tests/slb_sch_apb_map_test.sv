class slb_sch_apb_map_test extends slb_sch_base_test;
  typedef enum {
    UNMAPPED,
    READ_ONLY,
    READ_WRITE,
    WRITE_ONE_CLEAR,
    WRITE_ONLY
  } access_e;

  // register values expected, by word address, for every mapped register
  bit [31:0] expected[bit [15:0]];
  int reads_checked;
  int writes_checked;
  int errors_checked;

  function new(string name, slb_sch_env env, int unsigned seed);
    super.new(name, env, seed);
    watchdog_clocks = 100000;
  endfunction

  // the map at the built size; bits 1:0 of the address are ignored
  function access_e access(bit [15:0] addr, output bit [31:0] mask);
    bit [15:0] word = {addr[15:2], 2'b00};
    mask = 32'hFFFF_FFFF;
    case (word)
      ADDR_ID, ADDR_PARAMS: return READ_ONLY;
      ADDR_OVERHEAD: begin
        mask = 32'hFF;
        return READ_WRITE;
      end
      ADDR_INT_STATUS: begin
        mask = 32'h7;
        return WRITE_ONE_CLEAR;
      end
      ADDR_INT_ENABLE: begin
        mask = 32'h7;
        return READ_WRITE;
      end
      ADDR_STAT_CLEAR: return WRITE_ONLY;
      default: ;
    endcase
    if (word >= ADDR_PORT_BASE && word < ADDR_PORT_BASE + 16'(num_ports) * PORT_STRIDE) begin
      case ((word - ADDR_PORT_BASE) % PORT_STRIDE)
        PORT_SHAPER: mask = 32'h1;
        PORT_RATE: mask = 32'hFF_FFFF;
        PORT_BURST: mask = 32'hF_FFFF;
        default: return READ_ONLY;
      endcase
      return READ_WRITE;
    end
    if (word >= ADDR_QUEUE_BASE && word < ADDR_QUEUE_BASE + 16'(num_queues) * QUEUE_STRIDE) begin
      case ((word - ADDR_QUEUE_BASE) % QUEUE_STRIDE)
        Q_CFG: mask = 32'h3;
        Q_QUANTUM: mask = 32'hFFFF;
        Q_ESTIMATE: mask = 32'h3FFF;
        Q_RATE: mask = 32'hFF_FFFF;
        Q_BURST: mask = 32'hF_FFFF;
        default: return READ_ONLY;
      endcase
      return READ_WRITE;
    end
    for (int kind = 0; kind < 3; kind++) begin
      if (word >= stat_reg(kind, 0) && word < stat_reg(kind, num_queues)) return READ_WRITE;
    end
    return UNMAPPED;
  endfunction

  function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strb);
    bit [31:0] value = old;
    for (int b = 0; b < 4; b++) if (strb[b]) value[b*8+:8] = data[b*8+:8];
    return value;
  endfunction

  // the value a register holds after a write, with the minimum rules
  function bit [31:0] written(bit [15:0] word, bit [31:0] data, bit [3:0] strb);
    bit [31:0] mask;
    bit [31:0] value;
    void'(access(word, mask));
    value = merge(expected[word], data, strb) & mask;
    if (word >= ADDR_QUEUE_BASE && word < ADDR_QUEUE_BASE + 16'(num_queues) * QUEUE_STRIDE) begin
      case ((word - ADDR_QUEUE_BASE) % QUEUE_STRIDE)
        Q_QUANTUM: if (value < 256) value = 256;
        Q_ESTIMATE: if (value == 0) value = 1;
        default: ;
      endcase
    end
    return value;
  endfunction

  function void reset_values();
    expected.delete();
    expected[ADDR_ID] = SCH_ID;
    expected[ADDR_PARAMS] = {8'd0, 8'(OUT_LIMIT), 8'(num_prios), 8'(num_ports)};
    expected[ADDR_OVERHEAD] = 20;
    expected[ADDR_INT_STATUS] = 0;
    expected[ADDR_INT_ENABLE] = 0;
    expected[ADDR_STAT_CLEAR] = 0;
    for (int p = 0; p < num_ports; p++) begin
      expected[port_reg(p, PORT_SHAPER)] = 0;
      expected[port_reg(p, PORT_RATE)] = 32'h682AAB;
      expected[port_reg(p, PORT_BURST)] = 16384;
      expected[port_reg(p, PORT_BUCKET)] = 16384;
    end
    for (int q = 0; q < num_queues; q++) begin
      expected[queue_reg(q, Q_CFG)] = 1;
      expected[queue_reg(q, Q_QUANTUM)] = 2048;
      expected[queue_reg(q, Q_ESTIMATE)] = 1024;
      expected[queue_reg(q, Q_RATE)] = 32'h682AAB;
      expected[queue_reg(q, Q_BURST)] = 16384;
      expected[queue_reg(q, Q_STATE)] = 0;
      expected[queue_reg(q, Q_DEFICIT)] = 0;
      expected[queue_reg(q, Q_BUCKET)] = 16384;
      for (int kind = 0; kind < 3; kind++) expected[stat_reg(kind, q)] = 0;
    end
  endfunction

  // An enabled bucket refills at its rate up to a burst written higher, so its
  // value is left to the scoreboard; a disabled one is full.
  function bit bucket_known(bit [15:0] word);
    if (word >= ADDR_PORT_BASE && word < ADDR_PORT_BASE + 16'(num_ports) * PORT_STRIDE &&
        (word - ADDR_PORT_BASE) % PORT_STRIDE == PORT_BUCKET)
      return !expected[word - PORT_BUCKET + PORT_SHAPER][0];
    if (word >= ADDR_QUEUE_BASE && word < ADDR_QUEUE_BASE + 16'(num_queues) * QUEUE_STRIDE &&
        (word - ADDR_QUEUE_BASE) % QUEUE_STRIDE == Q_BUCKET)
      return !expected[word - Q_BUCKET + Q_CFG][Q_CFG_SHAPER];
    return 1;
  endfunction

  // With no traffic a disabled bucket is full, its burst in whole bytes.
  function void follow_buckets();
    for (int p = 0; p < num_ports; p++) expected[port_reg(p, PORT_BUCKET)] = expected[port_reg(p, PORT_BURST)];
    for (int q = 0; q < num_queues; q++) expected[queue_reg(q, Q_BUCKET)] = expected[queue_reg(q, Q_BURST)];
  endfunction

  task check_read(bit [15:0] addr, string what);
    bit [31:0] data;
    bit err;
    bit [31:0] mask;
    access_e kind = access(addr, mask);
    bit [15:0] word = {addr[15:2], 2'b00};
    env.apb.read(addr, data, err);
    reads_checked++;
    if (kind == UNMAPPED) begin
      errors_checked++;
      check(err && data == 0, $sformatf("%s: read of unmapped 0x%04h gave 0x%08h, pslverr %b", what, addr, data, err));
    end else if (!bucket_known(word)) begin
      check(!err, $sformatf("%s: read of 0x%04h ended with pslverr", what, addr));
    end else begin
      check(!err && data == expected[word],
            $sformatf("%s: read of 0x%04h gave 0x%08h, pslverr %b, 0x%08h expected", what, addr, data, err,
                      expected[word]));
    end
  endtask

  task check_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb, string what);
    bit err;
    bit [31:0] mask;
    access_e kind = access(addr, mask);
    bit [15:0] word = {addr[15:2], 2'b00};
    env.apb.write(addr, data, strb, err);
    writes_checked++;
    case (kind)
      UNMAPPED, READ_ONLY: begin
        errors_checked++;
        check(err, $sformatf("%s: write to %s 0x%04h ended without pslverr", what,
                             (kind == UNMAPPED) ? "unmapped" : "read-only", addr));
      end
      default: begin
        check(!err, $sformatf("%s: write to 0x%04h ended with pslverr", what, addr));
        if (kind == READ_WRITE) expected[word] = written(word, data, strb);
        if (kind == WRITE_ONE_CLEAR) expected[word] &= ~(data & {32{strb[0]}});
        if (kind == WRITE_ONLY && strb[0] && data[0])
          for (int q = 0; q < num_queues; q++) for (int k = 0; k < 3; k++) expected[stat_reg(k, q)] = 0;
      end
    endcase
    follow_buckets();
  endtask

  task read_all(string what);
    foreach (expected[word]) check_read(word, what);
  endtask

  // random values with all strobes, then ones, then random strobes, each read back
  task write_all(string what, int style);
    bit [15:0] words[$];
    foreach (expected[word]) words.push_back(word);
    foreach (words[i]) begin
      bit [31:0] mask;
      bit [31:0] data = 32'(rng.next());
      bit [3:0] strb = 4'hF;
      access_e kind = access(words[i], mask);
      if (kind != READ_WRITE) continue;
      if (style == 1) data = 32'hFFFF_FFFF;
      if (style == 2) strb = 4'(rng.range(1, 15));
      if (style == 3) data = 0;
      check_write(words[i] | 16'(rng.range(0, 3)), data, strb, what);
      check_read(words[i], what);
    end
  endtask

  // the minimum rules through the strobes
  task minimum_rules();
    for (int k = 0; k < 4; k++) begin
      int q = rng.range(0, num_queues - 1);
      check_write(queue_reg(q, Q_QUANTUM), 32'h1234, 4'hF, "quantum");
      check_write(queue_reg(q, Q_QUANTUM), 32'h0, 4'b0010, "quantum, high byte cleared");
      check_read(queue_reg(q, Q_QUANTUM), "quantum at the minimum");
      check_write(queue_reg(q, Q_QUANTUM), 32'h0100, 4'b0010, "quantum of 256");
      check_read(queue_reg(q, Q_QUANTUM), "quantum of 256");
      check_write(queue_reg(q, Q_QUANTUM), 32'h00FF, 4'b0001, "quantum, low byte");
      check_read(queue_reg(q, Q_QUANTUM), "quantum of 511");
      check_write(queue_reg(q, Q_QUANTUM), 32'hFF00_00FF, 4'b1101, "quantum of 255 with upper strobes");
      check_read(queue_reg(q, Q_QUANTUM), "quantum of 255 taken as 256");
      check_write(queue_reg(q, Q_ESTIMATE), 32'h0100, 4'hF, "estimate");
      check_write(queue_reg(q, Q_ESTIMATE), 32'h0, 4'b0010, "estimate, high byte cleared");
      check_read(queue_reg(q, Q_ESTIMATE), "estimate of zero taken as 1");
      check_write(queue_reg(q, Q_ESTIMATE), 32'hC000, 4'b0010, "estimate with bits above the field");
      check_read(queue_reg(q, Q_ESTIMATE), "estimate of zero in its field");
    end
  endtask

  // words of every hole of the map, and a few drawn anywhere
  task unmapped();
    bit [15:0] holes[$] = '{16'h0008, 16'h000C, 16'h0014, 16'h003C, 16'h0048, 16'h0050, 16'h00FC, 16'h0200,
                            16'h0FFC, 16'h2000, 16'h3FFC, 16'h4600, 16'h8000, 16'hFFFC};
    bit [31:0] mask;
    holes.push_back(port_reg(num_ports, 0));
    holes.push_back(port_reg(num_ports, 16'hC) | 16'h3);
    holes.push_back(16'h01FC);
    holes.push_back(queue_reg(num_queues, 0));
    holes.push_back(queue_reg(num_queues - 1, 16'h1C) + 16'h4);
    holes.push_back(16'h1FFC);
    for (int kind = 0; kind < 3; kind++) begin
      holes.push_back(stat_reg(kind, num_queues));
      holes.push_back(stat_reg(kind, 0) + 16'h1FC);
    end
    for (int k = 0; k < 60; k++) holes.push_back(16'(rng.next()));
    foreach (holes[i]) begin
      bit [31:0] data = 32'(rng.next());
      check_read(holes[i], "anywhere");
      if (access(holes[i], mask) == READ_WRITE) data = expected[{holes[i][15:2], 2'b00}];
      check_write(holes[i], data, 4'(rng.range(0, 15)), "anywhere");
    end
  endtask

  task read_only();
    bit [15:0] words[$];
    words.push_back(ADDR_ID);
    words.push_back(ADDR_PARAMS);
    for (int k = 0; k < 4; k++) begin
      int p = rng.range(0, num_ports - 1);
      int q = rng.range(0, num_queues - 1);
      words.push_back(port_reg(p, PORT_BUCKET));
      words.push_back(queue_reg(q, Q_STATE));
      words.push_back(queue_reg(q, Q_DEFICIT));
      words.push_back(queue_reg(q, Q_BUCKET));
    end
    foreach (words[i]) begin
      check_write(words[i], 32'(rng.next()), 4'hF, "read-only");
      check_read(words[i], "read-only after a write");
    end
  endtask

  // cause bits are write-one-to-clear and read zero while nothing is raised;
  // STAT_CLEAR reads zero and clears only with bit 0 strobed
  task special();
    check_write(ADDR_INT_STATUS, 32'hFFFF_FFFF, 4'hF, "INT_STATUS");
    check_read(ADDR_INT_STATUS, "INT_STATUS");
    for (int q = 0; q < num_queues; q++) check_write(stat_reg(q % 3, q), 32'(rng.next()), 4'hF, "statistic");
    check_write(ADDR_STAT_CLEAR, 32'h1, 4'b1110, "STAT_CLEAR without byte 0");
    check_write(ADDR_STAT_CLEAR, 32'hFFFF_FFFE, 4'hF, "STAT_CLEAR without bit 0");
    for (int q = 0; q < num_queues; q++) check_read(stat_reg(q % 3, q), "statistic kept");
    check_write(ADDR_STAT_CLEAR, 32'h1, 4'h1, "STAT_CLEAR");
    for (int q = 0; q < num_queues; q++) check_read(stat_reg(q % 3, q), "statistic cleared");
    check_read(ADDR_STAT_CLEAR, "STAT_CLEAR");
  endtask

  task body();
    env.apb.max_idle = 2;
    reset_values();
    read_all("reset value");
    write_all("random data", 0);
    write_all("ones", 1);
    write_all("random strobes", 2);
    minimum_rules();
    read_only();
    unmapped();
    special();
    write_all("zeros", 3);
    read_all("after zeros");
    $display("%s: %0d reads and %0d writes checked, %0d of them for pslverr, at clock %0d", name, reads_checked,
             writes_checked, errors_checked, now());

    // a reset restores every value
    reset(rng.range(1, 6));
    reset_values();
    read_all("reset value after a reset");
  endtask
endclass
