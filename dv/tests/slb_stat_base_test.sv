// statistic and interrupt register helpers
class slb_stat_base_test extends slb_base_test;
  typedef slb_stats_model stats_t;

  function new(string name, slb_env env, int unsigned seed);
    super.new(name, env, seed);
  endfunction

  function stats_t stats();
    return sb.model.stats;
  endfunction

  function bit [15:0] stat_address(int kind, int entry);
    return 16'(stats().address_of(kind, entry));
  endfunction

  // entries of a kind, reasons counting from 1
  function int first_entry(int kind);
    return (kind == stats_t::STAT_DROP_REASON || kind == stats_t::STAT_REJECT_REASON) ? 1 : 0;
  endfunction

  function int last_entry(int kind);
    return first_entry(kind) + stats().size_of[kind] - 1;
  endfunction

  task stat_read(int kind, int entry, output bit [31:0] data);
    reg_read(stat_address(kind, entry), data);
  endtask

  task stat_write(int kind, int entry, bit [31:0] data, bit [3:0] strb = 4'hF);
    reg_write(stat_address(kind, entry), data, strb);
  endtask

  // one write of STAT_CLEAR, returning the clock in which it completed
  task stat_clear(bit [31:0] data, bit [3:0] strb, output longint clock);
    slb_apb_item item;
    env.apb.write(REG_STAT_CLEAR, data, strb, item);
    if (item.slverr) fail($sformatf("pslverr on %s", item.sprint()));
    clock = item.end_clock;
  endtask

  // every statistic address of the configured size, in address order
  task read_all_stats();
    bit [31:0] data;
    for (int kind = 0; kind < stats_t::STAT_KINDS; kind++) begin
      for (int entry = first_entry(kind); entry <= last_entry(kind); entry++)
        stat_read(kind, entry, data);
    end
  endtask

  task read_random_stats(int count);
    bit [31:0] data;
    repeat (count) begin
      int kind = rng.range(0, stats_t::STAT_KINDS - 1);
      stat_read(kind, rng.range(first_entry(kind), last_entry(kind)), data);
    end
  endtask
endclass
