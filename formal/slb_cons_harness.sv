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

  // Lanes that move each counter. Every counter below, of the file in the
  // step lemma and of the references, takes its next value as the plain add
  // of these lanes to its value, lane by lane in the order of the file.
  logic [NUM_LANES-1:0] adm_pg_hit[NUM_PGS];
  logic [NUM_LANES-1:0] rel_pg_hit[NUM_PGS];
  logic [NUM_LANES-1:0] adm_q_hit[NUM_QUEUES];
  logic [NUM_LANES-1:0] rel_q_hit[NUM_QUEUES];
  logic [NUM_LANES-1:0] adm_pool_hit[NUM_POOLS];
  logic [NUM_LANES-1:0] rel_pool_hit[NUM_POOLS];
  logic [NUM_LANES-1:0] is_min;
  logic [NUM_LANES-1:0] is_shared;
  logic [NUM_LANES-1:0] is_hdrm;
  logic [NUM_LANES-1:0] is_ghdrm;

  always_comb
    for (int k = 0; k < NUM_LANES; k++) begin
      logic [BUCKET_W-1:0] bucket;
      bucket = adm_cm_bucket[k*BUCKET_W+:BUCKET_W];
      is_min[k] = bucket == BUCKET_MIN;
      is_shared[k] = bucket == BUCKET_SHARED;
      is_hdrm[k] = bucket == BUCKET_HDRM;
      is_ghdrm[k] = bucket == BUCKET_GHDRM;
      for (int pg = 0; pg < NUM_PGS; pg++) begin
        adm_pg_hit[pg][k] = adm_cm_valid[k] && adm_cm_pg[k*PG_W+:PG_W] == PG_W'(pg);
        rel_pg_hit[pg][k] = rel_cm_valid[k] && rel_cm_pg[k*PG_W+:PG_W] == PG_W'(pg);
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        adm_q_hit[q][k] = adm_cm_valid[k] && adm_cm_queue[k*QUEUE_W+:QUEUE_W] == QUEUE_W'(q);
        rel_q_hit[q][k] = rel_cm_valid[k] && rel_cm_queue[k*QUEUE_W+:QUEUE_W] == QUEUE_W'(q);
      end
      for (int p = 0; p < NUM_POOLS; p++) begin
        adm_pool_hit[p][k] = adm_cm_valid[k] && is_shared[k] &&
            adm_cm_pool[k*POOL_W+:POOL_W] == POOL_W'(p);
        rel_pool_hit[p][k] = rel_cm_valid[k] && rel_cm_pool[k*POOL_W+:POOL_W] == POOL_W'(p);
      end
    end

  function automatic logic [CNT_W-1:0] plain(input logic [CNT_W-1:0] value,
                                             input logic [NUM_LANES-1:0] add_hit,
                                             input logic [NUM_LANES*CELL_W-1:0] adds,
                                             input logic [NUM_LANES-1:0] sub_hit,
                                             input logic [NUM_LANES*CELL_W-1:0] subs);
    plain = value;
    for (int k = 0; k < NUM_LANES; k++)
      plain = plain + (add_hit[k] ? CNT_W'(adds[k*CELL_W+:CELL_W]) : '0) -
          (sub_hit[k] ? CNT_W'(subs[k*CELL_W+:CELL_W]) : '0);
  endfunction

  // Step lemma: every counter of the file moves by the plain add of its lanes
  // in every clock out of reset, from any value. The cons_step task proves it
  // for every state, and the cons task assumes it with the update logic of the
  // file cut away, so that its induction never meets the byte-split adders.
  logic live_q;
  logic [NUM_PGS*CNT_W-1:0] plain_min_q;
  logic [NUM_PGS*CNT_W-1:0] plain_shared_q;
  logic [NUM_PGS*CNT_W-1:0] plain_hdrm_q;
  logic [NUM_PGS*CNT_W-1:0] plain_ghdrm_q;
  logic [NUM_PGS*CNT_W-1:0] plain_level_q;
  logic [NUM_QUEUES*CNT_W-1:0] plain_depth_q;
  logic [NUM_POOLS*CNT_W-1:0] plain_used_q;
  logic [CNT_W-1:0] plain_ghdrm_used_q;
  logic [CNT_W-1:0] plain_total_q;

  always_ff @(posedge clk) begin
    live_q <= rst_n;
    for (int pg = 0; pg < NUM_PGS; pg++) begin
      plain_min_q[pg*CNT_W+:CNT_W] <= plain(cnt_pg_min[pg*CNT_W+:CNT_W],
          adm_pg_hit[pg] & is_min, adm_cm_cells, rel_pg_hit[pg], rel_cm_min);
      plain_shared_q[pg*CNT_W+:CNT_W] <= plain(cnt_pg_shared[pg*CNT_W+:CNT_W],
          adm_pg_hit[pg] & is_shared, adm_cm_cells, rel_pg_hit[pg], rel_cm_shared);
      plain_hdrm_q[pg*CNT_W+:CNT_W] <= plain(cnt_pg_hdrm[pg*CNT_W+:CNT_W],
          adm_pg_hit[pg] & is_hdrm, adm_cm_cells, rel_pg_hit[pg], rel_cm_hdrm);
      plain_ghdrm_q[pg*CNT_W+:CNT_W] <= plain(cnt_pg_ghdrm[pg*CNT_W+:CNT_W],
          adm_pg_hit[pg] & is_ghdrm, adm_cm_cells, rel_pg_hit[pg], rel_cm_ghdrm);
      plain_level_q[pg*CNT_W+:CNT_W] <= plain(cnt_pg_level[pg*CNT_W+:CNT_W],
          adm_pg_hit[pg] & ~is_min, adm_cm_cells, rel_pg_hit[pg], rel_cm_level);
    end
    for (int q = 0; q < NUM_QUEUES; q++)
      plain_depth_q[q*CNT_W+:CNT_W] <= plain(cnt_q_depth[q*CNT_W+:CNT_W], adm_q_hit[q],
          adm_cm_cells, rel_q_hit[q], rel_cm_qcells);
    for (int p = 0; p < NUM_POOLS; p++)
      plain_used_q[p*CNT_W+:CNT_W] <= plain(cnt_pool_used[p*CNT_W+:CNT_W], adm_pool_hit[p],
          adm_cm_cells, rel_pool_hit[p], rel_cm_shared);
    plain_ghdrm_used_q <= plain(cnt_ghdrm_used, adm_cm_valid & is_ghdrm, adm_cm_cells,
        rel_cm_valid, rel_cm_ghdrm);
    plain_total_q <= plain(cnt_total, adm_cm_valid, adm_cm_cells, rel_cm_valid, rel_cm_total);
  end

  logic step_ok;

  assign step_ok = !rst_n || !live_q ||
                   (cnt_pg_min == plain_min_q && cnt_pg_shared == plain_shared_q &&
                    cnt_pg_hdrm == plain_hdrm_q && cnt_pg_ghdrm == plain_ghdrm_q &&
                    cnt_pg_level == plain_level_q && cnt_q_depth == plain_depth_q &&
                    cnt_pool_used == plain_used_q && cnt_ghdrm_used == plain_ghdrm_used_q &&
                    cnt_total == plain_total_q);

`ifdef CNT_STEP
  a_cnt_step: assert property (@(posedge clk) step_ok);
`else
  a_cnt_step: assume property (@(posedge clk) step_ok);

  // reference counters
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
        ref_min[pg] <= plain(ref_min[pg], adm_pg_hit[pg] & is_min, adm_cm_cells, rel_pg_hit[pg],
            rel_cm_min);
        ref_shared[pg] <= plain(ref_shared[pg], adm_pg_hit[pg] & is_shared, adm_cm_cells,
            rel_pg_hit[pg], rel_cm_shared);
        ref_hdrm[pg] <= plain(ref_hdrm[pg], adm_pg_hit[pg] & is_hdrm, adm_cm_cells,
            rel_pg_hit[pg], rel_cm_hdrm);
        ref_ghdrm[pg] <= plain(ref_ghdrm[pg], adm_pg_hit[pg] & is_ghdrm, adm_cm_cells,
            rel_pg_hit[pg], rel_cm_ghdrm);
        ref_level[pg] <= plain(ref_level[pg], adm_pg_hit[pg] & ~is_min, adm_cm_cells,
            rel_pg_hit[pg], rel_cm_level);
        if (ref_shared[pg] == '0 && !adm_pg_busy[pg]) ref_pool[pg] <= cfg_pool[pg*POOL_W+:POOL_W];
      end
      for (int q = 0; q < NUM_QUEUES; q++)
        ref_depth[q] <= plain(ref_depth[q], adm_q_hit[q], adm_cm_cells, rel_q_hit[q],
            rel_cm_qcells);
      for (int p = 0; p < NUM_POOLS; p++)
        ref_used[p] <= plain(ref_used[p], adm_pool_hit[p], adm_cm_cells, rel_pool_hit[p],
            rel_cm_shared);
      ref_ghdrm_used <= plain(ref_ghdrm_used, adm_cm_valid & is_ghdrm, adm_cm_cells,
          rel_cm_valid, rel_cm_ghdrm);
      ref_total <= plain(ref_total, adm_cm_valid, adm_cm_cells, rel_cm_valid, rel_cm_total);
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
`endif
endmodule
