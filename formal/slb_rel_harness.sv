module slb_rel_harness (
  clk,
  rst_n,
  ready,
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
  rel_req_valid,
  rel_req_in_port,
  rel_req_prio,
  rel_req_eg_port,
  rel_req_tc,
  rel_req_cells,
  rel_req_ect,
  rel_req_discard,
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
  input logic ready;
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
  input logic [NUM_LANES-1:0] rel_req_valid;
  input logic [NUM_LANES*PORT_W-1:0] rel_req_in_port;
  input logic [NUM_LANES*PRIO_W-1:0] rel_req_prio;
  input logic [NUM_LANES*PORT_W-1:0] rel_req_eg_port;
  input logic [NUM_LANES*PRIO_W-1:0] rel_req_tc;
  input logic [NUM_LANES*LEN_W-1:0] rel_req_cells;
  input logic [NUM_LANES-1:0] rel_req_ect;
  input logic [NUM_LANES-1:0] rel_req_discard;
  input logic [NUM_PGS*POOL_W-1:0] cfg_pool;
  input logic wm_clr_valid;
  input logic [WM_KIND_W-1:0] wm_clr_kind;
  input logic [PG_W-1:0] wm_clr_index;


  // release unit
  logic [NUM_LANES-1:0] rel_rsp_valid;
  logic [NUM_LANES-1:0] rel_rsp_uflow;
  logic [NUM_LANES*QUEUE_W-1:0] rel_pre_queue;
  logic [NUM_LANES-1:0] rel_deq_valid;
  logic [NUM_LANES*CNT_W-1:0] rel_deq_depth;
  logic [NUM_LANES-1:0] rel_deq_ect;
  logic [NUM_LANES-1:0] rel_deq_discard;
  logic [NUM_LANES-1:0] rel_cm_valid;
  logic [NUM_LANES*PG_W-1:0] rel_cm_pg;
  logic [NUM_LANES*POOL_W-1:0] rel_cm_pool;
  logic [NUM_LANES*QUEUE_W-1:0] rel_cm_queue;
  logic [NUM_LANES*CELL_W-1:0] rel_cm_min;
  logic [NUM_LANES*CELL_W-1:0] rel_cm_shared;
  logic [NUM_LANES*CELL_W-1:0] rel_cm_hdrm;
  logic [NUM_LANES*CELL_W-1:0] rel_cm_ghdrm;
  logic [NUM_LANES*CELL_W-1:0] rel_cm_qcells;
  logic [NUM_LANES*CELL_W-1:0] rel_cm_level;
  logic [NUM_LANES*CELL_W-1:0] rel_cm_total;
  logic [NUM_LANES-1:0] rel_rv_valid;
  logic [NUM_LANES*PG_W-1:0] rel_rv_pg;
  logic [NUM_LANES*POOL_W-1:0] rel_rv_pool;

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

  slb_rel #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_rel (
    .clk(clk),
    .rst_n(rst_n),
    .ready(ready),
    .req_valid(rel_req_valid),
    .req_in_port(rel_req_in_port),
    .req_prio(rel_req_prio),
    .req_eg_port(rel_req_eg_port),
    .req_tc(rel_req_tc),
    .req_cells(rel_req_cells),
    .req_ect(rel_req_ect),
    .req_discard(rel_req_discard),
    .rsp_valid(rel_rsp_valid),
    .rsp_uflow(rel_rsp_uflow),
    .pre_queue(rel_pre_queue),
    .deq_valid(rel_deq_valid),
    .deq_depth(rel_deq_depth),
    .deq_ect(rel_deq_ect),
    .deq_discard(rel_deq_discard),
    .cnt_pg_min(cnt_pg_min),
    .cnt_pg_shared(cnt_pg_shared),
    .cnt_pg_hdrm(cnt_pg_hdrm),
    .cnt_pg_ghdrm(cnt_pg_ghdrm),
    .cnt_pg_pool(cnt_pg_pool),
    .cnt_q_depth(cnt_q_depth),
    .cm_valid(rel_cm_valid),
    .cm_pg(rel_cm_pg),
    .cm_pool(rel_cm_pool),
    .cm_queue(rel_cm_queue),
    .cm_min(rel_cm_min),
    .cm_shared(rel_cm_shared),
    .cm_hdrm(rel_cm_hdrm),
    .cm_ghdrm(rel_cm_ghdrm),
    .cm_qcells(rel_cm_qcells),
    .cm_level(rel_cm_level),
    .cm_total(rel_cm_total),
    .rv_valid(rel_rv_valid),
    .rv_pg(rel_rv_pg),
    .rv_pool(rel_rv_pool),
    .adm_cm_valid(adm_cm_valid),
    .adm_cm_pg(adm_cm_pg),
    .adm_cm_queue(adm_cm_queue),
    .adm_cm_bucket(adm_cm_bucket),
    .adm_cm_cells(adm_cm_cells),
    .adm_rv_valid(adm_rv_valid),
    .adm_rv_pg(adm_rv_pg),
    .adm_rv_queue(adm_rv_queue)
  );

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

  // the reset synchronizer raises ready once and holds it until the next reset
  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= ready;
  end

  a_ready_holds: assume property (@(posedge clk) !ready_q || ready);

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

  // a request resolving in A3 keeps its PG busy from A1 on
  logic [NUM_PGS-1:0] busy_q1;
  logic [NUM_PGS-1:0] busy_q2;
  logic [NUM_LANES-1:0] busy_ok;

  always_ff @(posedge clk) begin
    busy_q1 <= adm_pg_busy;
    busy_q2 <= busy_q1;
  end

  always_comb
    for (int k = 0; k < NUM_LANES; k++) begin
      logic [PG_W-1:0] pg;
      pg = adm_rv_pg[k*PG_W+:PG_W];
      busy_ok[k] = !adm_rv_valid[k] || (adm_pg_busy[pg] && busy_q1[pg] && busy_q2[pg]);
    end

  a_busy_span: assume property (@(posedge clk) !rst_n || busy_ok == '1);

  // the buffer total and the level of a release lane are the sums of its
  // parts, and shared cells leave the pool that their PG follows, from a PG
  // that holds shared cells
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

  a_rel_commit: assert property (@(posedge clk) !rst_n || release_ok == '1);

  logic [CNT_W-1:0] queue_sum;

  always_comb begin
    queue_sum = '0;
    for (int q = 0; q < NUM_QUEUES; q++) queue_sum += cnt_q_depth[q*CNT_W+:CNT_W];
  end

  // The queue depths follow the PG counters until a release underflows. The
  // underflow flag of a release is answered two clocks after the counters
  // show its commit, so the sums are compared two clocks late.
  logic uflow_seen;
  logic [CNT_W-1:0] queue_sum_q;
  logic [CNT_W-1:0] queue_sum_q2;
  logic [CNT_W-1:0] total_q;
  logic [CNT_W-1:0] total_q2;
  logic [1:0] history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uflow_seen <= 1'b0;
      history_q <= '0;
    end else begin
      if (rel_rsp_valid & rel_rsp_uflow) uflow_seen <= 1'b1;
      history_q <= {history_q[0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    queue_sum_q <= queue_sum;
    queue_sum_q2 <= queue_sum_q;
    total_q <= cnt_total;
    total_q2 <= total_q;
  end

  a_queue_sum: assert property (@(posedge clk)
    !rst_n || !history_q[1] || uflow_seen || (rel_rsp_valid & rel_rsp_uflow) != '0 ||
    queue_sum_q2 == total_q2);

  // a level rises only by an admission commit to shared or headroom
  logic [NUM_PGS-1:0] commit_now;
  logic [NUM_PGS-1:0] commit_q;
  logic [NUM_PGS*CNT_W-1:0] level_q;
  logic [NUM_PGS-1:0] rise_ok;

  always_comb begin
    commit_now = '0;
    for (int k = 0; k < NUM_LANES; k++)
      if (adm_cm_valid[k] && adm_cm_bucket[k*BUCKET_W+:BUCKET_W] != BUCKET_MIN)
        commit_now[adm_cm_pg[k*PG_W+:PG_W]] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= '0;
      level_q <= '0;
    end else begin
      commit_q <= commit_now;
      level_q <= cnt_pg_level;
    end
  end

  always_comb
    for (int pg = 0; pg < NUM_PGS; pg++)
      rise_ok[pg] = commit_q[pg] || cnt_pg_level[pg*CNT_W+:CNT_W] <= level_q[pg*CNT_W+:CNT_W];

  a_level_rise: assert property (@(posedge clk) !rst_n || rise_ok == '1);

`ifdef COVER
  // every bucket of PG 0 charged, then the buffer drained to zero
  logic [3:0] charged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) charged <= '0;
    else
      for (int k = 0; k < NUM_LANES; k++)
        if (adm_cm_valid[k] && adm_cm_pg[k*PG_W+:PG_W] == '0)
          charged[adm_cm_bucket[k*BUCKET_W+:BUCKET_W]] <= 1'b1;
  end

  c_drained: cover property (@(posedge clk) charged == '1 && cnt_total == '0);
`endif
endmodule
