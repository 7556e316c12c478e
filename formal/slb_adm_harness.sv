module slb_adm_harness (
  clk,
  rst_n,
  ready,
  adm_req_valid,
  adm_req_in_port,
  adm_req_prio,
  adm_req_eg_port,
  adm_req_tc,
  adm_req_cells,
  cfg_port_en,
  cfg_min_limit,
  cfg_hdrm_limit,
  cfg_xoff_thr,
  cfg_alpha,
  cfg_lossless,
  cfg_pool_size,
  cfg_ghdrm_size,
  cnt_pg_min,
  cnt_pg_shared,
  cnt_pg_hdrm,
  cnt_pg_ghdrm,
  cnt_pg_pool,
  cnt_pool_used,
  cnt_ghdrm_used,
  cnt_total,
  rel_cm_valid,
  rel_cm_pg,
  rel_cm_pool,
  rel_cm_min,
  rel_cm_shared,
  rel_cm_hdrm,
  rel_cm_ghdrm,
  rel_rv_valid,
  rel_rv_pg,
  rel_rv_pool
);
  parameter NUM_PORTS = 2;
  parameter NUM_PRIOS = 2;
  `include "slb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic ready;
  input logic [NUM_LANES-1:0] adm_req_valid;
  input logic [NUM_LANES*PORT_W-1:0] adm_req_in_port;
  input logic [NUM_LANES*PRIO_W-1:0] adm_req_prio;
  input logic [NUM_LANES*PORT_W-1:0] adm_req_eg_port;
  input logic [NUM_LANES*PRIO_W-1:0] adm_req_tc;
  input logic [NUM_LANES*LEN_W-1:0] adm_req_cells;
  input logic [NUM_PORTS-1:0] cfg_port_en;
  input logic [NUM_PGS*CNT_W-1:0] cfg_min_limit;
  input logic [NUM_PGS*CNT_W-1:0] cfg_hdrm_limit;
  input logic [NUM_PGS*CNT_W-1:0] cfg_xoff_thr;
  input logic [NUM_PGS*ALPHA_W-1:0] cfg_alpha;
  input logic [NUM_PGS-1:0] cfg_lossless;
  input logic [NUM_POOLS*CNT_W-1:0] cfg_pool_size;
  input logic [CNT_W-1:0] cfg_ghdrm_size;
  input logic [NUM_PGS*CNT_W-1:0] cnt_pg_min;
  input logic [NUM_PGS*CNT_W-1:0] cnt_pg_shared;
  input logic [NUM_PGS*CNT_W-1:0] cnt_pg_hdrm;
  input logic [NUM_PGS*CNT_W-1:0] cnt_pg_ghdrm;
  input logic [NUM_PGS*POOL_W-1:0] cnt_pg_pool;
  input logic [NUM_POOLS*CNT_W-1:0] cnt_pool_used;
  input logic [CNT_W-1:0] cnt_ghdrm_used;
  input logic [CNT_W-1:0] cnt_total;
  input logic [NUM_LANES-1:0] rel_cm_valid;
  input logic [NUM_LANES*PG_W-1:0] rel_cm_pg;
  input logic [NUM_LANES*POOL_W-1:0] rel_cm_pool;
  input logic [NUM_LANES*CELL_W-1:0] rel_cm_min;
  input logic [NUM_LANES*CELL_W-1:0] rel_cm_shared;
  input logic [NUM_LANES*CELL_W-1:0] rel_cm_hdrm;
  input logic [NUM_LANES*CELL_W-1:0] rel_cm_ghdrm;
  input logic [NUM_LANES-1:0] rel_rv_valid;
  input logic [NUM_LANES*PG_W-1:0] rel_rv_pg;
  input logic [NUM_LANES*POOL_W-1:0] rel_rv_pool;

  logic [NUM_LANES-1:0] rsp_valid;
  logic [NUM_LANES-1:0] rsp_admit;
  logic [NUM_LANES*BUCKET_W-1:0] rsp_bucket;
  logic [NUM_LANES*REASON_W-1:0] rsp_reason;
  logic [NUM_LANES-1:0] evt_lossless_drop;
  logic [NUM_LANES-1:0] cm_valid;
  logic [NUM_LANES*PG_W-1:0] cm_pg;
  logic [NUM_LANES*POOL_W-1:0] cm_pool;
  logic [NUM_LANES*QUEUE_W-1:0] cm_queue;
  logic [NUM_LANES*BUCKET_W-1:0] cm_bucket;
  logic [NUM_LANES*CELL_W-1:0] cm_cells;
  logic [NUM_LANES-1:0] cm_xoff;
  logic [NUM_LANES-1:0] rv_valid;
  logic [NUM_LANES*PG_W-1:0] rv_pg;
  logic [NUM_LANES*QUEUE_W-1:0] rv_queue;
  logic [NUM_PGS-1:0] pg_busy;

  slb_adm #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_adm (
    .clk(clk),
    .rst_n(rst_n),
    .ready(ready),
    .req_valid(adm_req_valid),
    .req_in_port(adm_req_in_port),
    .req_prio(adm_req_prio),
    .req_eg_port(adm_req_eg_port),
    .req_tc(adm_req_tc),
    .req_cells(adm_req_cells),
    .rsp_valid(rsp_valid),
    .rsp_admit(rsp_admit),
    .rsp_bucket(rsp_bucket),
    .rsp_reason(rsp_reason),
    .evt_lossless_drop(evt_lossless_drop),
    .cfg_port_en(cfg_port_en),
    .cfg_min_limit(cfg_min_limit),
    .cfg_hdrm_limit(cfg_hdrm_limit),
    .cfg_xoff_thr(cfg_xoff_thr),
    .cfg_alpha(cfg_alpha),
    .cfg_lossless(cfg_lossless),
    .cfg_pool_size(cfg_pool_size),
    .cfg_ghdrm_size(cfg_ghdrm_size),
    .cnt_pg_min(cnt_pg_min),
    .cnt_pg_shared(cnt_pg_shared),
    .cnt_pg_hdrm(cnt_pg_hdrm),
    .cnt_pg_ghdrm(cnt_pg_ghdrm),
    .cnt_pg_pool(cnt_pg_pool),
    .cnt_pool_used(cnt_pool_used),
    .cnt_ghdrm_used(cnt_ghdrm_used),
    .cnt_total(cnt_total),
    .cm_valid(cm_valid),
    .cm_pg(cm_pg),
    .cm_pool(cm_pool),
    .cm_queue(cm_queue),
    .cm_bucket(cm_bucket),
    .cm_cells(cm_cells),
    .cm_xoff(cm_xoff),
    .rv_valid(rv_valid),
    .rv_pg(rv_pg),
    .rv_queue(rv_queue),
    .pg_busy(pg_busy),
    .rel_cm_valid(rel_cm_valid),
    .rel_cm_pg(rel_cm_pg),
    .rel_cm_pool(rel_cm_pool),
    .rel_cm_min(rel_cm_min),
    .rel_cm_shared(rel_cm_shared),
    .rel_cm_hdrm(rel_cm_hdrm),
    .rel_cm_ghdrm(rel_cm_ghdrm),
    .rel_rv_valid(rel_rv_valid),
    .rel_rv_pg(rel_rv_pg),
    .rel_rv_pool(rel_rv_pool)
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

  // the counter file moves a PG to another pool only after a clock in which
  // the PG was not busy
  logic [NUM_PGS*POOL_W-1:0] pool_q;
  logic [NUM_PGS-1:0] busy_q;
  logic [NUM_PGS-1:0] pool_ok;

  always_ff @(posedge clk) begin
    pool_q <= cnt_pg_pool;
    busy_q <= pg_busy;
  end

  always_comb
    for (int pg = 0; pg < NUM_PGS; pg++)
      pool_ok[pg] = !started || !busy_q[pg] ||
                    cnt_pg_pool[pg*POOL_W+:POOL_W] == pool_q[pg*POOL_W+:POOL_W];

  a_pool_held: assume property (@(posedge clk) pool_ok == '1);

  // The commit of a lane in A4 carries the PG and queue that resolved on the
  // lane in A3 and 1 to 63 cells, and a shared charge carries the pool that
  // its PG follows while the PG is busy.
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
      rv_valid_q <= rv_valid;
      rv_pg_q <= rv_pg;
      rv_queue_q <= rv_queue;
    end
  end

  always_comb
    for (int k = 0; k < NUM_LANES; k++) begin
      logic [PG_W-1:0] pg;
      pg = cm_pg[k*PG_W+:PG_W];
      lane_ok[k] = !cm_valid[k] ||
                   (rv_valid_q[k] && pg == rv_pg_q[k*PG_W+:PG_W] &&
                    cm_queue[k*QUEUE_W+:QUEUE_W] == rv_queue_q[k*QUEUE_W+:QUEUE_W] &&
                    cm_cells[k*CELL_W+:CELL_W] != '0 &&
                    (cm_bucket[k*BUCKET_W+:BUCKET_W] != BUCKET_SHARED ||
                     (pg_busy[pg] && cm_pool[k*POOL_W+:POOL_W] == cnt_pg_pool[pg*POOL_W+:POOL_W])));
    end

  a_adm_commit: assert property (@(posedge clk) !rst_n || lane_ok == '1);

  // a request resolving in A3 keeps its PG busy from A1 on
  logic [NUM_PGS-1:0] busy_q1;
  logic [NUM_PGS-1:0] busy_q2;
  logic [NUM_LANES-1:0] busy_ok;

  always_ff @(posedge clk) begin
    busy_q1 <= pg_busy;
    busy_q2 <= busy_q1;
  end

  always_comb
    for (int k = 0; k < NUM_LANES; k++) begin
      logic [PG_W-1:0] pg;
      pg = rv_pg[k*PG_W+:PG_W];
      busy_ok[k] = !rv_valid[k] || (pg_busy[pg] && busy_q1[pg] && busy_q2[pg]);
    end

  a_busy_span: assert property (@(posedge clk) !rst_n || busy_ok == '1);
endmodule
