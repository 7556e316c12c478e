module slb_cnt_step_checker (
  clk,
  rst_n,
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
  rel_cm_level,
  rel_cm_total,
  pg_min,
  pg_shared,
  pg_hdrm,
  pg_ghdrm,
  pg_level,
  q_depth,
  pool_used,
  ghdrm_used,
  total
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"

  input logic clk;
  input logic rst_n;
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
  input logic [NUM_LANES*CELL_W-1:0] rel_cm_level;
  input logic [NUM_LANES*CELL_W-1:0] rel_cm_total;
  input logic [NUM_PGS*CNT_W-1:0] pg_min;
  input logic [NUM_PGS*CNT_W-1:0] pg_shared;
  input logic [NUM_PGS*CNT_W-1:0] pg_hdrm;
  input logic [NUM_PGS*CNT_W-1:0] pg_ghdrm;
  input logic [NUM_PGS*CNT_W-1:0] pg_level;
  input logic [NUM_QUEUES*CNT_W-1:0] q_depth;
  input logic [NUM_POOLS*CNT_W-1:0] pool_used;
  input logic [CNT_W-1:0] ghdrm_used;
  input logic [CNT_W-1:0] total;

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

  // every counter moves by the plain add of its lanes
  logic [NUM_PGS*CNT_W-1:0] next_min;
  logic [NUM_PGS*CNT_W-1:0] next_shared;
  logic [NUM_PGS*CNT_W-1:0] next_hdrm;
  logic [NUM_PGS*CNT_W-1:0] next_ghdrm;
  logic [NUM_PGS*CNT_W-1:0] next_level;
  logic [NUM_QUEUES*CNT_W-1:0] next_depth;
  logic [NUM_POOLS*CNT_W-1:0] next_used;
  logic [CNT_W-1:0] next_ghdrm_used;
  logic [CNT_W-1:0] next_total;

  always_comb begin
    logic [NUM_LANES-1:0] is_min;
    logic [NUM_LANES-1:0] is_shared;
    logic [NUM_LANES-1:0] is_hdrm;
    logic [NUM_LANES-1:0] is_ghdrm;
    for (int k = 0; k < NUM_LANES; k++) begin
      is_min[k] = adm_cm_bucket[k*BUCKET_W+:BUCKET_W] == BUCKET_MIN;
      is_shared[k] = adm_cm_bucket[k*BUCKET_W+:BUCKET_W] == BUCKET_SHARED;
      is_hdrm[k] = adm_cm_bucket[k*BUCKET_W+:BUCKET_W] == BUCKET_HDRM;
      is_ghdrm[k] = adm_cm_bucket[k*BUCKET_W+:BUCKET_W] == BUCKET_GHDRM;
    end

    for (int pg = 0; pg < NUM_PGS; pg++) begin
      logic [NUM_LANES-1:0] adm_hit;
      logic [NUM_LANES-1:0] rel_hit;
      for (int k = 0; k < NUM_LANES; k++) begin
        adm_hit[k] = adm_cm_valid[k] && adm_cm_pg[k*PG_W+:PG_W] == PG_W'(pg);
        rel_hit[k] = rel_cm_valid[k] && rel_cm_pg[k*PG_W+:PG_W] == PG_W'(pg);
      end
      next_min[pg*CNT_W+:CNT_W] =
          plain(pg_min[pg*CNT_W+:CNT_W], adm_hit & is_min, adm_cm_cells, rel_hit, rel_cm_min);
      next_shared[pg*CNT_W+:CNT_W] = plain(pg_shared[pg*CNT_W+:CNT_W], adm_hit & is_shared,
          adm_cm_cells, rel_hit, rel_cm_shared);
      next_hdrm[pg*CNT_W+:CNT_W] =
          plain(pg_hdrm[pg*CNT_W+:CNT_W], adm_hit & is_hdrm, adm_cm_cells, rel_hit, rel_cm_hdrm);
      next_ghdrm[pg*CNT_W+:CNT_W] = plain(pg_ghdrm[pg*CNT_W+:CNT_W], adm_hit & is_ghdrm,
          adm_cm_cells, rel_hit, rel_cm_ghdrm);
      next_level[pg*CNT_W+:CNT_W] = plain(pg_level[pg*CNT_W+:CNT_W], adm_hit & ~is_min,
          adm_cm_cells, rel_hit, rel_cm_level);
    end

    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [NUM_LANES-1:0] adm_hit;
      logic [NUM_LANES-1:0] rel_hit;
      for (int k = 0; k < NUM_LANES; k++) begin
        adm_hit[k] = adm_cm_valid[k] && adm_cm_queue[k*QUEUE_W+:QUEUE_W] == QUEUE_W'(q);
        rel_hit[k] = rel_cm_valid[k] && rel_cm_queue[k*QUEUE_W+:QUEUE_W] == QUEUE_W'(q);
      end
      next_depth[q*CNT_W+:CNT_W] =
          plain(q_depth[q*CNT_W+:CNT_W], adm_hit, adm_cm_cells, rel_hit, rel_cm_qcells);
    end

    for (int p = 0; p < NUM_POOLS; p++) begin
      logic [NUM_LANES-1:0] adm_hit;
      logic [NUM_LANES-1:0] rel_hit;
      for (int k = 0; k < NUM_LANES; k++) begin
        adm_hit[k] = adm_cm_valid[k] && is_shared[k] &&
            adm_cm_pool[k*POOL_W+:POOL_W] == POOL_W'(p);
        rel_hit[k] = rel_cm_valid[k] && rel_cm_pool[k*POOL_W+:POOL_W] == POOL_W'(p);
      end
      next_used[p*CNT_W+:CNT_W] =
          plain(pool_used[p*CNT_W+:CNT_W], adm_hit, adm_cm_cells, rel_hit, rel_cm_shared);
    end

    next_ghdrm_used =
        plain(ghdrm_used, adm_cm_valid & is_ghdrm, adm_cm_cells, rel_cm_valid, rel_cm_ghdrm);
    next_total = plain(total, adm_cm_valid, adm_cm_cells, rel_cm_valid, rel_cm_total);
  end

  a_cnt_step: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> pg_min == $past(next_min) && pg_shared == $past(next_shared) &&
             pg_hdrm == $past(next_hdrm) && pg_ghdrm == $past(next_ghdrm) &&
             pg_level == $past(next_level) && q_depth == $past(next_depth) &&
             pool_used == $past(next_used) && ghdrm_used == $past(next_ghdrm_used) &&
             total == $past(next_total))
    else $error("a counter of the file moved by other than the plain add of its lanes");
endmodule
