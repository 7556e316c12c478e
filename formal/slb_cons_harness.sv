module slb_cons_harness (
  clk,
  rst_n,
  adm_cm_valid,
  adm_cm_pg,
  adm_cm_pool,
  adm_cm_queue,
  adm_cm_bucket,
  adm_cm_cells,
  adm_rv_valid,
  adm_rv_pg,
  adm_rv_queue,
  adm_pg_busy,
  rel_cm_valid,
  rel_cm_pg,
  rel_cm_pool,
  rel_cm_queue,
  rel_cm_min,
  rel_cm_shared,
  rel_cm_hdrm,
  rel_cm_ghdrm,
  rel_cm_qcells,
  rel_cm_level,
  rel_cm_total,
  cfg_pool,
  wm_clr_valid,
  wm_clr_kind,
  wm_clr_index
);
  parameter NUM_PORTS = 2;
  parameter NUM_PRIOS = 2;
  `include "slb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [NUM_LANES-1:0] adm_cm_valid;
  input logic [NUM_LANES*PG_W-1:0] adm_cm_pg;
  input logic [NUM_LANES*POOL_W-1:0] adm_cm_pool;
  input logic [NUM_LANES*QUEUE_W-1:0] adm_cm_queue;
  input logic [NUM_LANES*BUCKET_W-1:0] adm_cm_bucket;
  input logic [NUM_LANES*CELL_W-1:0] adm_cm_cells;
  input logic [NUM_LANES-1:0] adm_rv_valid;
  input logic [NUM_LANES*PG_W-1:0] adm_rv_pg;
  input logic [NUM_LANES*QUEUE_W-1:0] adm_rv_queue;
  input logic [NUM_PGS-1:0] adm_pg_busy;
  input logic [NUM_LANES-1:0] rel_cm_valid;
  input logic [NUM_LANES*PG_W-1:0] rel_cm_pg;
  input logic [NUM_LANES*POOL_W-1:0] rel_cm_pool;
  input logic [NUM_LANES*QUEUE_W-1:0] rel_cm_queue;
  input logic [NUM_LANES*CELL_W-1:0] rel_cm_min;
  input logic [NUM_LANES*CELL_W-1:0] rel_cm_shared;
  input logic [NUM_LANES*CELL_W-1:0] rel_cm_hdrm;
  input logic [NUM_LANES*CELL_W-1:0] rel_cm_ghdrm;
  input logic [NUM_LANES*CELL_W-1:0] rel_cm_qcells;
  input logic [NUM_LANES*CELL_W-1:0] rel_cm_level;
  input logic [NUM_LANES*CELL_W-1:0] rel_cm_total;
  input logic [NUM_PGS*POOL_W-1:0] cfg_pool;
  input logic wm_clr_valid;
  input logic [WM_KIND_W-1:0] wm_clr_kind;
  input logic [PG_W-1:0] wm_clr_index;

  // counters are 16 bits, so every sum below is taken modulo 2^16
  localparam int WIDE_W = CNT_W;

  // counter file
  logic [NUM_PGS*CNT_W-1:0] cnt_pg_min;
  logic [NUM_PGS*CNT_W-1:0] cnt_pg_shared;
  logic [NUM_PGS*CNT_W-1:0] cnt_pg_hdrm;
  logic [NUM_PGS*CNT_W-1:0] cnt_pg_ghdrm;
  logic [NUM_PGS*CNT_W-1:0] cnt_pg_level;
  logic [NUM_PGS*POOL_W-1:0] cnt_pg_pool;
  logic [NUM_QUEUES*CNT_W-1:0] cnt_q_depth;
  logic [NUM_POOLS*CNT_W-1:0] cnt_pool_used;
  logic [CNT_W-1:0] cnt_ghdrm_used;
  logic [CNT_W-1:0] cnt_total;
  logic [NUM_PGS*CNT_W-1:0] cnt_wm_pg_hdrm;
  logic [NUM_QUEUES*CNT_W-1:0] cnt_wm_q_depth;
  logic [NUM_POOLS*CNT_W-1:0] cnt_wm_pool_used;
  logic [CNT_W-1:0] cnt_wm_ghdrm_used;
  logic [CNT_W-1:0] cnt_wm_total;

  slb_cnt #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_cnt (
    .clk(clk),
    .rst_n(rst_n),
    .adm_cm_valid(adm_cm_valid),
    .adm_cm_pg(adm_cm_pg),
    .adm_cm_pool(adm_cm_pool),
    .adm_cm_queue(adm_cm_queue),
    .adm_cm_bucket(adm_cm_bucket),
    .adm_cm_cells(adm_cm_cells),
    .rel_cm_valid(rel_cm_valid),
    .rel_cm_pg(rel_cm_pg),
    .rel_cm_pool(rel_cm_pool),
    .rel_cm_queue(rel_cm_queue),
    .rel_cm_min(rel_cm_min),
    .rel_cm_shared(rel_cm_shared),
    .rel_cm_hdrm(rel_cm_hdrm),
    .rel_cm_ghdrm(rel_cm_ghdrm),
    .rel_cm_qcells(rel_cm_qcells),
    .rel_cm_level(rel_cm_level),
    .rel_cm_total(rel_cm_total),
    .cfg_pool(cfg_pool),
    .adm_pg_busy(adm_pg_busy),
    .wm_clr_valid(wm_clr_valid),
    .wm_clr_kind(wm_clr_kind),
    .wm_clr_index(wm_clr_index),
    .pg_min(cnt_pg_min),
    .pg_shared(cnt_pg_shared),
    .pg_hdrm(cnt_pg_hdrm),
    .pg_ghdrm(cnt_pg_ghdrm),
    .pg_level(cnt_pg_level),
    .pg_pool(cnt_pg_pool),
    .q_depth(cnt_q_depth),
    .pool_used(cnt_pool_used),
    .ghdrm_used(cnt_ghdrm_used),
    .total(cnt_total),
    .wm_pg_hdrm(cnt_wm_pg_hdrm),
    .wm_q_depth(cnt_wm_q_depth),
    .wm_pool_used(cnt_wm_pool_used),
    .wm_ghdrm_used(cnt_wm_ghdrm_used),
    .wm_total(cnt_wm_total)
  );

  // reset in the first clock only
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  a_reset_first: assume property (@(posedge clk) started != !rst_n);

  // What the admission unit drives: a lane commits in A4 the PG and queue
  // that resolved on the same lane in A3, with 1 to 63 cells, and a shared
  // charge carries the pool that the PG follows, which the busy flag holds
  // from the request to the commit. The admission harness proves each one.
  logic [NUM_LANES-1:0] rv_valid_q;
  logic [NUM_LANES*PG_W-1:0] rv_pg_q;
  logic [NUM_LANES*QUEUE_W-1:0] rv_queue_q;
  logic [NUM_LANES-1:0] lane_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rv_valid_q <= '0;
      rv_pg_q <= '0;
      rv_queue_q <= '0;
    end else begin
      rv_valid_q <= adm_rv_valid;
      rv_pg_q <= adm_rv_pg;
      rv_queue_q <= adm_rv_queue;
    end
  end

  always_comb
    for (int k = 0; k < NUM_LANES; k++) begin
      logic [PG_W-1:0] pg;
      pg = adm_cm_pg[k*PG_W+:PG_W];
      lane_ok[k] = !adm_cm_valid[k] ||
                   (rv_valid_q[k] && pg == rv_pg_q[k*PG_W+:PG_W] &&
                    adm_cm_queue[k*QUEUE_W+:QUEUE_W] == rv_queue_q[k*QUEUE_W+:QUEUE_W] &&
                    adm_cm_cells[k*CELL_W+:CELL_W] != '0 &&
                    (adm_cm_bucket[k*BUCKET_W+:BUCKET_W] != BUCKET_SHARED ||
                     (adm_pg_busy[pg] &&
                      adm_cm_pool[k*POOL_W+:POOL_W] == cnt_pg_pool[pg*POOL_W+:POOL_W])));
    end

  a_adm_commit: assume property (@(posedge clk) lane_ok == '1);

  // What the release unit drives: the buffer total and the level of a lane
  // are the sums of its parts, and shared cells leave the pool that their PG
  // follows, from a PG that holds shared cells. The release harness proves
  // each one.
  logic [NUM_LANES-1:0] release_ok;

  always_comb
    for (int k = 0; k < NUM_LANES; k++) begin
      logic [PG_W-1:0] pg;
      logic [CELL_W+1:0] shared;
      logic [CELL_W+1:0] level;
      pg = rel_cm_pg[k*PG_W+:PG_W];
      shared = (CELL_W + 2)'(rel_cm_shared[k*CELL_W+:CELL_W]);
      level = shared + (CELL_W + 2)'(rel_cm_hdrm[k*CELL_W+:CELL_W]) +
          (CELL_W + 2)'(rel_cm_ghdrm[k*CELL_W+:CELL_W]);
      release_ok[k] = !rel_cm_valid[k] ||
                      (level == (CELL_W + 2)'(rel_cm_level[k*CELL_W+:CELL_W]) &&
                       level + (CELL_W + 2)'(rel_cm_min[k*CELL_W+:CELL_W]) ==
                       (CELL_W + 2)'(rel_cm_total[k*CELL_W+:CELL_W]) &&
                       (shared == '0 ||
                        (rel_cm_pool[k*POOL_W+:POOL_W] == cnt_pg_pool[pg*POOL_W+:POOL_W] &&
                         cnt_pg_shared[pg*CNT_W+:CNT_W] != '0)));
    end

  a_rel_commit: assume property (@(posedge clk) release_ok == '1);

  // cells admitted and released on the commit buses
  logic [WIDE_W-1:0] adm_cells_now;
  logic [WIDE_W-1:0] rel_cells_now;
  logic [WIDE_W-1:0] balance;

  always_comb begin
    adm_cells_now = '0;
    rel_cells_now = '0;
    for (int k = 0; k < NUM_LANES; k++) begin
      if (adm_cm_valid[k]) adm_cells_now += WIDE_W'(adm_cm_cells[k*CELL_W+:CELL_W]);
      if (rel_cm_valid[k])
        rel_cells_now += WIDE_W'(rel_cm_min[k*CELL_W+:CELL_W]) +
            WIDE_W'(rel_cm_shared[k*CELL_W+:CELL_W]) + WIDE_W'(rel_cm_hdrm[k*CELL_W+:CELL_W]) +
            WIDE_W'(rel_cm_ghdrm[k*CELL_W+:CELL_W]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) balance <= '0;
    else balance <= balance + adm_cells_now - rel_cells_now;
  end

  // Reference counters with plain adds, moved by the same buses. The proof
  // shows every counter of the file equal to its reference, and conservation
  // on the references, so that no step mixes the file's carry-save update with
  // the sums.
  logic [CNT_W-1:0] ref_min[NUM_PGS];
  logic [CNT_W-1:0] ref_shared[NUM_PGS];
  logic [CNT_W-1:0] ref_hdrm[NUM_PGS];
  logic [CNT_W-1:0] ref_ghdrm[NUM_PGS];
  logic [CNT_W-1:0] ref_level[NUM_PGS];
  logic [POOL_W-1:0] ref_pool[NUM_PGS];
  logic [CNT_W-1:0] ref_depth[NUM_QUEUES];
  logic [CNT_W-1:0] ref_used[NUM_POOLS];
  logic [CNT_W-1:0] ref_ghdrm_used;
  logic [CNT_W-1:0] ref_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int pg = 0; pg < NUM_PGS; pg++) begin
        ref_min[pg] <= '0;
        ref_shared[pg] <= '0;
        ref_hdrm[pg] <= '0;
        ref_ghdrm[pg] <= '0;
        ref_level[pg] <= '0;
        ref_pool[pg] <= '0;
      end
      for (int q = 0; q < NUM_QUEUES; q++) ref_depth[q] <= '0;
      for (int k = 0; k < NUM_POOLS; k++) ref_used[k] <= '0;
      ref_ghdrm_used <= '0;
      ref_total <= '0;
    end else begin
      for (int pg = 0; pg < NUM_PGS; pg++) begin
        logic [CNT_W-1:0] min;
        logic [CNT_W-1:0] shared;
        logic [CNT_W-1:0] hdrm;
        logic [CNT_W-1:0] ghdrm;
        logic [CNT_W-1:0] level;
        min = ref_min[pg];
        shared = ref_shared[pg];
        hdrm = ref_hdrm[pg];
        ghdrm = ref_ghdrm[pg];
        level = ref_level[pg];
        for (int k = 0; k < NUM_LANES; k++) begin
          logic adm_hit;
          logic rel_hit;
          logic [BUCKET_W-1:0] bucket;
          logic [CNT_W-1:0] n;
          adm_hit = adm_cm_valid[k] && adm_cm_pg[k*PG_W+:PG_W] == PG_W'(pg);
          rel_hit = rel_cm_valid[k] && rel_cm_pg[k*PG_W+:PG_W] == PG_W'(pg);
          bucket = adm_cm_bucket[k*BUCKET_W+:BUCKET_W];
          n = CNT_W'(adm_cm_cells[k*CELL_W+:CELL_W]);
          min = min + (adm_hit && bucket == BUCKET_MIN ? n : '0) -
              (rel_hit ? CNT_W'(rel_cm_min[k*CELL_W+:CELL_W]) : '0);
          shared = shared + (adm_hit && bucket == BUCKET_SHARED ? n : '0) -
              (rel_hit ? CNT_W'(rel_cm_shared[k*CELL_W+:CELL_W]) : '0);
          hdrm = hdrm + (adm_hit && bucket == BUCKET_HDRM ? n : '0) -
              (rel_hit ? CNT_W'(rel_cm_hdrm[k*CELL_W+:CELL_W]) : '0);
          ghdrm = ghdrm + (adm_hit && bucket == BUCKET_GHDRM ? n : '0) -
              (rel_hit ? CNT_W'(rel_cm_ghdrm[k*CELL_W+:CELL_W]) : '0);
          level = level + (adm_hit && bucket != BUCKET_MIN ? n : '0) -
              (rel_hit ? CNT_W'(rel_cm_level[k*CELL_W+:CELL_W]) : '0);
        end
        ref_min[pg] <= min;
        ref_shared[pg] <= shared;
        ref_hdrm[pg] <= hdrm;
        ref_ghdrm[pg] <= ghdrm;
        ref_level[pg] <= level;
        if (ref_shared[pg] == '0 && !adm_pg_busy[pg]) ref_pool[pg] <= cfg_pool[pg*POOL_W+:POOL_W];
      end

      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [CNT_W-1:0] depth;
        depth = ref_depth[q];
        for (int k = 0; k < NUM_LANES; k++)
          depth = depth +
              (adm_cm_valid[k] && adm_cm_queue[k*QUEUE_W+:QUEUE_W] == QUEUE_W'(q) ?
               CNT_W'(adm_cm_cells[k*CELL_W+:CELL_W]) : '0) -
              (rel_cm_valid[k] && rel_cm_queue[k*QUEUE_W+:QUEUE_W] == QUEUE_W'(q) ?
               CNT_W'(rel_cm_qcells[k*CELL_W+:CELL_W]) : '0);
        ref_depth[q] <= depth;
      end

      for (int p = 0; p < NUM_POOLS; p++) begin
        logic [CNT_W-1:0] used;
        used = ref_used[p];
        for (int k = 0; k < NUM_LANES; k++)
          used = used +
              (adm_cm_valid[k] && adm_cm_bucket[k*BUCKET_W+:BUCKET_W] == BUCKET_SHARED &&
               adm_cm_pool[k*POOL_W+:POOL_W] == POOL_W'(p) ?
               CNT_W'(adm_cm_cells[k*CELL_W+:CELL_W]) : '0) -
              (rel_cm_valid[k] && rel_cm_pool[k*POOL_W+:POOL_W] == POOL_W'(p) ?
               CNT_W'(rel_cm_shared[k*CELL_W+:CELL_W]) : '0);
        ref_used[p] <= used;
      end

      begin
        logic [CNT_W-1:0] ghdrm_used;
        logic [CNT_W-1:0] total;
        ghdrm_used = ref_ghdrm_used;
        total = ref_total;
        for (int k = 0; k < NUM_LANES; k++) begin
          total = total + (adm_cm_valid[k] ? CNT_W'(adm_cm_cells[k*CELL_W+:CELL_W]) : '0) -
              (rel_cm_valid[k] ? CNT_W'(rel_cm_total[k*CELL_W+:CELL_W]) : '0);
          ghdrm_used = ghdrm_used +
              (adm_cm_valid[k] && adm_cm_bucket[k*BUCKET_W+:BUCKET_W] == BUCKET_GHDRM ?
               CNT_W'(adm_cm_cells[k*CELL_W+:CELL_W]) : '0) -
              (rel_cm_valid[k] ? CNT_W'(rel_cm_ghdrm[k*CELL_W+:CELL_W]) : '0);
        end
        ref_ghdrm_used <= ghdrm_used;
        ref_total <= total;
      end
    end
  end

  // the counter file against the references
  logic [NUM_PGS-1:0] pg_match;
  logic [NUM_QUEUES-1:0] queue_match;
  logic [NUM_POOLS-1:0] pool_match;

  always_comb begin
    for (int pg = 0; pg < NUM_PGS; pg++)
      pg_match[pg] = cnt_pg_min[pg*CNT_W+:CNT_W] == ref_min[pg] &&
                     cnt_pg_shared[pg*CNT_W+:CNT_W] == ref_shared[pg] &&
                     cnt_pg_hdrm[pg*CNT_W+:CNT_W] == ref_hdrm[pg] &&
                     cnt_pg_ghdrm[pg*CNT_W+:CNT_W] == ref_ghdrm[pg] &&
                     cnt_pg_level[pg*CNT_W+:CNT_W] == ref_level[pg] &&
                     cnt_pg_pool[pg*POOL_W+:POOL_W] == ref_pool[pg];
    for (int q = 0; q < NUM_QUEUES; q++) queue_match[q] = cnt_q_depth[q*CNT_W+:CNT_W] == ref_depth[q];
    for (int k = 0; k < NUM_POOLS; k++) pool_match[k] = cnt_pool_used[k*CNT_W+:CNT_W] == ref_used[k];
  end

  a_pg_counters: assert property (@(posedge clk) !rst_n || pg_match == '1);

  a_queue_counters: assert property (@(posedge clk) !rst_n || queue_match == '1);

  a_pool_counters: assert property (@(posedge clk) !rst_n || pool_match == '1);

  a_global_counters: assert property (@(posedge clk)
    !rst_n || (cnt_ghdrm_used == ref_ghdrm_used && cnt_total == ref_total));

  // sums over the references
  logic [WIDE_W-1:0] pg_sum;
  logic [WIDE_W-1:0] ghdrm_sum;
  logic [WIDE_W-1:0] pool_sum[NUM_POOLS];
  logic [NUM_PGS-1:0] level_ok;
  logic [NUM_POOLS-1:0] pool_ok;

  always_comb begin
    pg_sum = '0;
    ghdrm_sum = '0;
    for (int k = 0; k < NUM_POOLS; k++) pool_sum[k] = '0;
    for (int pg = 0; pg < NUM_PGS; pg++) begin
      pg_sum += ref_min[pg] + ref_shared[pg] + ref_hdrm[pg] + ref_ghdrm[pg];
      ghdrm_sum += ref_ghdrm[pg];
      pool_sum[ref_pool[pg]] += ref_shared[pg];
      level_ok[pg] = ref_level[pg] == ref_shared[pg] + ref_hdrm[pg] + ref_ghdrm[pg];
    end
    for (int k = 0; k < NUM_POOLS; k++) pool_ok[k] = pool_sum[k] == ref_used[k];
  end

  // cells admitted less cells released, and the counter sums
  a_total_balance: assert property (@(posedge clk) !rst_n || ref_total == balance);

  a_pg_sum: assert property (@(posedge clk) !rst_n || pg_sum == ref_total);

  a_pool_sum: assert property (@(posedge clk) !rst_n || pool_ok == '1);

  a_ghdrm_sum: assert property (@(posedge clk) !rst_n || ghdrm_sum == ref_ghdrm_used);

  a_pg_level: assert property (@(posedge clk) !rst_n || level_ok == '1);
endmodule
