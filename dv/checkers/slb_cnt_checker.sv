module slb_cnt_checker (
  clk,
  rst_n,
  rst_sync_n,
  adm_cm_valid,
  adm_cm_pg,
  adm_cm_pool,
  adm_cm_queue,
  adm_cm_bucket,
  adm_cm_cells,
  rel_cm_valid,
  rel_cm_pg,
  rel_cm_pool,
  rel_cm_queue,
  rel_cm_min,
  rel_cm_shared,
  rel_cm_hdrm,
  rel_cm_ghdrm,
  rel_cm_qcells,
  cnt_pg_min,
  cnt_pg_shared,
  cnt_pg_hdrm,
  cnt_pg_ghdrm,
  cnt_pg_level,
  cnt_q_depth,
  cnt_pool_used,
  cnt_ghdrm_used,
  cnt_total,
  cnt_pg_pool,
  adm_rv_valid,
  adm_rv_pg,
  adm_rv_queue,
  adm_pg_busy,
  rel_rsp_valid,
  rel_rsp_uflow
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic rst_sync_n;
  input logic [NUM_LANES-1:0] adm_cm_valid;
  input logic [NUM_LANES*PG_W-1:0] adm_cm_pg;
  input logic [NUM_LANES*POOL_W-1:0] adm_cm_pool;
  input logic [NUM_LANES*QUEUE_W-1:0] adm_cm_queue;
  input logic [NUM_LANES*BUCKET_W-1:0] adm_cm_bucket;
  input logic [NUM_LANES*CELL_W-1:0] adm_cm_cells;
  input logic [NUM_LANES-1:0] rel_cm_valid;
  input logic [NUM_LANES*PG_W-1:0] rel_cm_pg;
  input logic [NUM_LANES*POOL_W-1:0] rel_cm_pool;
  input logic [NUM_LANES*QUEUE_W-1:0] rel_cm_queue;
  input logic [NUM_LANES*CELL_W-1:0] rel_cm_min;
  input logic [NUM_LANES*CELL_W-1:0] rel_cm_shared;
  input logic [NUM_LANES*CELL_W-1:0] rel_cm_hdrm;
  input logic [NUM_LANES*CELL_W-1:0] rel_cm_ghdrm;
  input logic [NUM_LANES*CELL_W-1:0] rel_cm_qcells;
  input logic [NUM_PGS*CNT_W-1:0] cnt_pg_min;
  input logic [NUM_PGS*CNT_W-1:0] cnt_pg_shared;
  input logic [NUM_PGS*CNT_W-1:0] cnt_pg_hdrm;
  input logic [NUM_PGS*CNT_W-1:0] cnt_pg_ghdrm;
  input logic [NUM_PGS*CNT_W-1:0] cnt_pg_level;
  input logic [NUM_QUEUES*CNT_W-1:0] cnt_q_depth;
  input logic [NUM_POOLS*CNT_W-1:0] cnt_pool_used;
  input logic [CNT_W-1:0] cnt_ghdrm_used;
  input logic [CNT_W-1:0] cnt_total;
  input logic [NUM_PGS*POOL_W-1:0] cnt_pg_pool;
  input logic [NUM_LANES-1:0] adm_rv_valid;
  input logic [NUM_LANES*PG_W-1:0] adm_rv_pg;
  input logic [NUM_LANES*QUEUE_W-1:0] adm_rv_queue;
  input logic [NUM_PGS-1:0] adm_pg_busy;
  input logic [NUM_LANES-1:0] rel_rsp_valid;
  input logic [NUM_LANES-1:0] rel_rsp_uflow;

  // counters and sums are held wide and signed, so a wrap or a negative value shows
  localparam int WIDE_W = 24;
  typedef logic signed [WIDE_W-1:0] wide_t;
  localparam wide_t CNT_MAX = wide_t'((1 << CNT_W) - 1);

  function automatic wide_t field(logic [NUM_PGS*CNT_W-1:0] vector, int index);
    return wide_t'(vector[index*CNT_W+:CNT_W]);
  endfunction

  function automatic int lane_index(logic [NUM_LANES*PG_W-1:0] vector, int lane);
    return int'(vector[lane*PG_W+:PG_W]);
  endfunction

  function automatic wide_t cells(logic [NUM_LANES*CELL_W-1:0] vector, int lane);
    return wide_t'(vector[lane*CELL_W+:CELL_W]);
  endfunction

  // next committed state from the current one and the buses of this clock
  wide_t pg_min_next[NUM_PGS];
  wide_t pg_shared_next[NUM_PGS];
  wide_t pg_hdrm_next[NUM_PGS];
  wide_t pg_ghdrm_next[NUM_PGS];
  wide_t pg_level_next[NUM_PGS];
  wide_t q_depth_next[NUM_QUEUES];
  wide_t pool_used_next[NUM_POOLS];
  wide_t ghdrm_used_next;
  wide_t total_next;
  wide_t adm_cells_sum;
  wide_t rel_cells_sum;
  wide_t rel_qcells_sum;

  always_comb begin
    for (int pg = 0; pg < NUM_PGS; pg++) begin
      pg_min_next[pg] = field(cnt_pg_min, pg);
      pg_shared_next[pg] = field(cnt_pg_shared, pg);
      pg_hdrm_next[pg] = field(cnt_pg_hdrm, pg);
      pg_ghdrm_next[pg] = field(cnt_pg_ghdrm, pg);
      pg_level_next[pg] = field(cnt_pg_level, pg);
    end
    for (int q = 0; q < NUM_QUEUES; q++) q_depth_next[q] = field(cnt_q_depth, q);
    for (int k = 0; k < NUM_POOLS; k++) pool_used_next[k] = wide_t'(cnt_pool_used[k*CNT_W+:CNT_W]);
    ghdrm_used_next = wide_t'(cnt_ghdrm_used);
    total_next = wide_t'(cnt_total);
    adm_cells_sum = '0;
    rel_cells_sum = '0;
    rel_qcells_sum = '0;

    for (int k = 0; k < NUM_LANES; k++) begin
      int pg;
      int q;
      logic [POOL_W-1:0] pool;
      wide_t n;
      pg = lane_index(adm_cm_pg, k);
      q = lane_index(adm_cm_queue, k);
      pool = adm_cm_pool[k*POOL_W+:POOL_W];
      n = cells(adm_cm_cells, k);
      if (adm_cm_valid[k] && pg < NUM_PGS && q < NUM_QUEUES) begin
        adm_cells_sum += n;
        total_next += n;
        q_depth_next[q] += n;
        case (adm_cm_bucket[k*BUCKET_W+:BUCKET_W])
          BUCKET_MIN: pg_min_next[pg] += n;
          BUCKET_SHARED: begin
            pg_shared_next[pg] += n;
            pool_used_next[pool] += n;
          end
          BUCKET_HDRM: pg_hdrm_next[pg] += n;
          default: begin
            pg_ghdrm_next[pg] += n;
            ghdrm_used_next += n;
          end
        endcase
        if (adm_cm_bucket[k*BUCKET_W+:BUCKET_W] != BUCKET_MIN) pg_level_next[pg] += n;
      end
    end

    for (int k = 0; k < NUM_LANES; k++) begin
      int pg;
      int q;
      logic [POOL_W-1:0] pool;
      wide_t part_min;
      wide_t part_shared;
      wide_t part_hdrm;
      wide_t part_ghdrm;
      wide_t part_queue;
      pg = lane_index(rel_cm_pg, k);
      q = lane_index(rel_cm_queue, k);
      pool = rel_cm_pool[k*POOL_W+:POOL_W];
      part_min = cells(rel_cm_min, k);
      part_shared = cells(rel_cm_shared, k);
      part_hdrm = cells(rel_cm_hdrm, k);
      part_ghdrm = cells(rel_cm_ghdrm, k);
      part_queue = cells(rel_cm_qcells, k);
      if (rel_cm_valid[k] && pg < NUM_PGS && q < NUM_QUEUES) begin
        rel_cells_sum += part_min + part_shared + part_hdrm + part_ghdrm;
        rel_qcells_sum += part_queue;
        total_next -= part_min + part_shared + part_hdrm + part_ghdrm;
        q_depth_next[q] -= part_queue;
        pg_min_next[pg] -= part_min;
        pg_shared_next[pg] -= part_shared;
        pg_hdrm_next[pg] -= part_hdrm;
        pg_ghdrm_next[pg] -= part_ghdrm;
        pg_level_next[pg] -= part_shared + part_hdrm + part_ghdrm;
        pool_used_next[pool] -= part_shared;
        ghdrm_used_next -= part_ghdrm;
      end
    end
  end

  // range of every next value, with the first offender for the message
  function automatic bit in_range(wide_t value);
    return value >= 0 && value <= CNT_MAX;
  endfunction

  logic range_bad;
  string range_what;

  always_comb begin
    range_bad = 1'b0;
    range_what = "";
    for (int pg = NUM_PGS - 1; pg >= 0; pg--) begin
      if (!in_range(pg_min_next[pg]) || !in_range(pg_shared_next[pg]) ||
          !in_range(pg_hdrm_next[pg]) ||
          !in_range(pg_ghdrm_next[pg]) || !in_range(pg_level_next[pg])) begin
        range_bad = 1'b1;
        range_what = $sformatf("pg %0d min %0d shared %0d hdrm %0d ghdrm %0d level %0d", pg,
                               pg_min_next[pg], pg_shared_next[pg], pg_hdrm_next[pg],
                               pg_ghdrm_next[pg], pg_level_next[pg]);
      end
    end
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      if (!in_range(q_depth_next[q])) begin
        range_bad = 1'b1;
        range_what = $sformatf("queue %0d depth %0d", q, q_depth_next[q]);
      end
    end
    for (int k = NUM_POOLS - 1; k >= 0; k--) begin
      if (!in_range(pool_used_next[k])) begin
        range_bad = 1'b1;
        range_what = $sformatf("pool %0d use %0d", k, pool_used_next[k]);
      end
    end
    if (!in_range(ghdrm_used_next)) begin
      range_bad = 1'b1;
      range_what = $sformatf("global headroom use %0d", ghdrm_used_next);
    end
    if (!in_range(total_next)) begin
      range_bad = 1'b1;
      range_what = $sformatf("buffer total %0d", total_next);
    end
  end

  // packed copies of the next values for $past
  logic [NUM_PGS*CNT_W-1:0] pg_min_expect;
  logic [NUM_PGS*CNT_W-1:0] pg_shared_expect;
  logic [NUM_PGS*CNT_W-1:0] pg_hdrm_expect;
  logic [NUM_PGS*CNT_W-1:0] pg_ghdrm_expect;
  logic [NUM_PGS*CNT_W-1:0] pg_level_expect;
  logic [NUM_QUEUES*CNT_W-1:0] q_depth_expect;
  logic [NUM_POOLS*CNT_W-1:0] pool_used_expect;

  always_comb begin
    for (int pg = 0; pg < NUM_PGS; pg++) begin
      pg_min_expect[pg*CNT_W+:CNT_W] = pg_min_next[pg][CNT_W-1:0];
      pg_shared_expect[pg*CNT_W+:CNT_W] = pg_shared_next[pg][CNT_W-1:0];
      pg_hdrm_expect[pg*CNT_W+:CNT_W] = pg_hdrm_next[pg][CNT_W-1:0];
      pg_ghdrm_expect[pg*CNT_W+:CNT_W] = pg_ghdrm_next[pg][CNT_W-1:0];
      pg_level_expect[pg*CNT_W+:CNT_W] = pg_level_next[pg][CNT_W-1:0];
    end
    for (int q = 0; q < NUM_QUEUES; q++)
      q_depth_expect[q*CNT_W+:CNT_W] = q_depth_next[q][CNT_W-1:0];
    for (int k = 0; k < NUM_POOLS; k++)
      pool_used_expect[k*CNT_W+:CNT_W] = pool_used_next[k][CNT_W-1:0];
  end

  // cells admitted less cells released, and the sums over the counter file
  wide_t balance;
  wide_t queue_balance;
  wide_t pg_sum;
  wide_t pool_sum;
  wide_t ghdrm_sum;
  wide_t queue_sum;
  logic level_bad;
  int level_bad_pg;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      balance <= '0;
      queue_balance <= '0;
    end else begin
      balance <= balance + adm_cells_sum - rel_cells_sum;
      queue_balance <= queue_balance + adm_cells_sum - rel_qcells_sum;
    end
  end

  always_comb begin
    pg_sum = '0;
    pool_sum = wide_t'(cnt_ghdrm_used);
    ghdrm_sum = '0;
    queue_sum = '0;
    level_bad = 1'b0;
    level_bad_pg = 0;
    for (int pg = 0; pg < NUM_PGS; pg++) begin
      pg_sum += field(cnt_pg_min, pg) + field(cnt_pg_shared, pg) + field(cnt_pg_hdrm, pg) +
                field(cnt_pg_ghdrm, pg);
      pool_sum += field(cnt_pg_min, pg) + field(cnt_pg_hdrm, pg);
      ghdrm_sum += field(cnt_pg_ghdrm, pg);
      if (field(cnt_pg_level, pg) != field(cnt_pg_shared, pg) + field(cnt_pg_hdrm, pg) +
                                     field(cnt_pg_ghdrm, pg) && !level_bad) begin
        level_bad = 1'b1;
        level_bad_pg = pg;
      end
    end
    for (int k = 0; k < NUM_POOLS; k++) pool_sum += wide_t'(cnt_pool_used[k*CNT_W+:CNT_W]);
    for (int q = 0; q < NUM_QUEUES; q++) queue_sum += field(cnt_q_depth, q);
  end

  // conservation in the committed state
  a_total_balance: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    wide_t'(cnt_total) == balance)
    else $error("buffer total %0d, cells admitted less released %0d", cnt_total, balance);

  a_pg_sum_balance: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    pg_sum == balance)
    else $error("sum of the pg counters %0d, cells admitted less released %0d", pg_sum, balance);

  a_pool_sum_balance: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    pool_sum == balance)
    else $error("pool use, global headroom use, pg minimum and headroom sum to %0d, balance %0d",
                pool_sum, balance);

  a_ghdrm_sum: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    ghdrm_sum == wide_t'(cnt_ghdrm_used))
    else $error("pg global headroom shares sum to %0d, global headroom use %0d", ghdrm_sum,
                cnt_ghdrm_used);

  a_queue_balance: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    queue_sum == queue_balance)
    else $error("queue depths sum to %0d, cells queued less dequeued %0d", queue_sum,
                queue_balance);

  a_pg_level: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    !level_bad)
    else $error("pg %0d level is not S + H + G", level_bad_pg);

  // every counter moves by the buses of the clock before, and never wraps
  a_no_wrap: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    !range_bad)
    else $error("counter leaves 0 to 65535 at the next edge: %s", range_what);

  a_pg_min_update: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    1'b1 |=> cnt_pg_min == $past(pg_min_expect))
    else $error("pg minimum counters differ from the commit buses of the last clock");

  a_pg_shared_update: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    1'b1 |=> cnt_pg_shared == $past(pg_shared_expect))
    else $error("pg shared counters differ from the commit buses of the last clock");

  a_pg_hdrm_update: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    1'b1 |=> cnt_pg_hdrm == $past(pg_hdrm_expect))
    else $error("pg headroom counters differ from the commit buses of the last clock");

  a_pg_ghdrm_update: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    1'b1 |=> cnt_pg_ghdrm == $past(pg_ghdrm_expect))
    else $error("pg global headroom counters differ from the commit buses of the last clock");

  a_pg_level_update: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    1'b1 |=> cnt_pg_level == $past(pg_level_expect))
    else $error("pg level counters differ from the commit buses of the last clock");

  a_queue_update: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    1'b1 |=> cnt_q_depth == $past(q_depth_expect))
    else $error("queue depths differ from the commit buses of the last clock");

  a_pool_update: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    1'b1 |=> cnt_pool_used == $past(pool_used_expect))
    else $error("pool use differs from the commit buses of the last clock");

  a_ghdrm_update: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    1'b1 |=> cnt_ghdrm_used == $past(ghdrm_used_next[CNT_W-1:0]))
    else $error("global headroom use differs from the commit buses of the last clock");

  a_total_update: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    1'b1 |=> cnt_total == $past(total_next[CNT_W-1:0]))
    else $error("buffer total differs from the commit buses of the last clock");

  // a release never takes more than a packet, and a queue part never exceeds it
  for (genvar k = 0; k < NUM_LANES; k++) begin : g_lane
    a_rel_parts: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
      rel_cm_valid[k] |-> cells(rel_cm_min, k) + cells(rel_cm_shared, k) + cells(rel_cm_hdrm, k) +
                          cells(rel_cm_ghdrm, k) <= wide_t'(MAX_CELLS))
      else $error("release lane %0d drains more than 63 cells", k);

    a_adm_cells: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
      adm_cm_valid[k] |-> cells(adm_cm_cells, k) != 0)
      else $error("admission lane %0d commits zero cells", k);
  end
  // each pool's use is the shared count of the PGs that follow it
  wide_t pool_pg_sum[NUM_POOLS];

  always_comb begin
    for (int k = 0; k < NUM_POOLS; k++) pool_pg_sum[k] = '0;
    for (int pg = 0; pg < NUM_PGS; pg++)
      pool_pg_sum[cnt_pg_pool[pg*POOL_W+:POOL_W]] += field(cnt_pg_shared, pg);
  end

  for (genvar k = 0; k < NUM_POOLS; k++) begin : g_pool
    a_pool_split: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
      pool_pg_sum[k] == wide_t'(cnt_pool_used[k*CNT_W+:CNT_W]))
      else $error("pool %0d use %0d against a shared count of %0d in its pgs", k,
                  cnt_pool_used[k*CNT_W+:CNT_W], pool_pg_sum[k]);
  end

  // the queue depths sum to the buffer total until a release underflows, whose
  // response comes two clocks after the counters show its commit
  logic uflow_seen;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) uflow_seen <= 1'b0;
    else if ((rel_rsp_valid & rel_rsp_uflow) != '0) uflow_seen <= 1'b1;
  end

  a_queue_total: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    1'b1 ##2 !uflow_seen && (rel_rsp_valid & rel_rsp_uflow) == '0 |->
    $past(queue_sum, 2) == $past(wide_t'(cnt_total), 2))
    else $error("queue depths sum to %0d and the buffer total is %0d with no underflow",
                $past(queue_sum, 2), $past(cnt_total, 2));

  // a level rises only by an admission commit of the clock before
  // The commit flags sit outside the generate loop, because Verilator samples
  // the antecedent of |=> from the first instance when the net is declared
  // inside a generate scope.
  logic [NUM_PGS-1:0] level_commit;

  always_comb begin
    level_commit = '0;
    for (int k = 0; k < NUM_LANES; k++)
      if (adm_cm_valid[k] && adm_cm_bucket[k*BUCKET_W+:BUCKET_W] != BUCKET_MIN)
        level_commit[lane_index(adm_cm_pg, k)] = 1'b1;
  end

  for (genvar pg = 0; pg < NUM_PGS; pg++) begin : g_level
    a_level_rise: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
      !level_commit[pg] |=> cnt_pg_level[pg*CNT_W+:CNT_W] <= $past(cnt_pg_level[pg*CNT_W+:CNT_W]))
      else $error("pg %0d level rose without an admission commit", pg);
  end

  // an admission commit carries the PG and queue that resolved on its lane a
  // clock before, and a shared charge the pool that its busy PG follows
  for (genvar k = 0; k < NUM_LANES; k++) begin : g_commit
    wire [PG_W-1:0] commit_pg = adm_cm_pg[k*PG_W+:PG_W];

    a_commit_lane: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
      adm_rv_valid[k] ##1 adm_cm_valid[k] |-> adm_cm_pg[k*PG_W+:PG_W] == $past(adm_rv_pg[k*PG_W+:PG_W]) &&
      adm_cm_queue[k*QUEUE_W+:QUEUE_W] == $past(adm_rv_queue[k*QUEUE_W+:QUEUE_W]))
      else $error("admission lane %0d commits another pg or queue than resolved", k);

    a_commit_resolved: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
      1'b1 ##1 adm_cm_valid[k] |-> $past(adm_rv_valid[k]))
      else $error("admission lane %0d commits without a resolving request", k);

    a_commit_pool: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
      adm_cm_valid[k] && adm_cm_bucket[k*BUCKET_W+:BUCKET_W] == BUCKET_SHARED |->
      adm_pg_busy[commit_pg] && adm_cm_pool[k*POOL_W+:POOL_W] == cnt_pg_pool[commit_pg*POOL_W+:POOL_W])
      else $error("admission lane %0d charges shared cells to a pool its pg does not follow", k);
  end
endmodule
