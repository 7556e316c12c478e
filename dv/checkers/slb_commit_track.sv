module slb_commit_track (
  clk,
  rst_n,
  ready,
  adm_req_valid,
  adm_req_in_port,
  adm_req_prio,
  adm_req_eg_port,
  adm_req_tc,
  adm_req_cells,
  adm_rsp_valid,
  adm_rsp_admit,
  adm_rsp_bucket,
  rel_req_valid,
  rel_req_in_port,
  rel_req_prio,
  rel_req_eg_port,
  rel_req_tc,
  rel_req_cells,
  active_pool,
  pg_min_prev,
  pg_shared_prev,
  pg_hdrm_prev,
  pg_ghdrm_prev,
  total_prev,
  pg_min,
  pg_shared,
  pg_hdrm,
  pg_ghdrm,
  pg_pool,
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
  input logic ready;
  input logic [NUM_LANES-1:0] adm_req_valid;
  input logic [NUM_LANES*PORT_W-1:0] adm_req_in_port;
  input logic [NUM_LANES*PRIO_W-1:0] adm_req_prio;
  input logic [NUM_LANES*PORT_W-1:0] adm_req_eg_port;
  input logic [NUM_LANES*PRIO_W-1:0] adm_req_tc;
  input logic [NUM_LANES*LEN_W-1:0] adm_req_cells;
  input logic [NUM_LANES-1:0] adm_rsp_valid;
  input logic [NUM_LANES-1:0] adm_rsp_admit;
  input logic [NUM_LANES*BUCKET_W-1:0] adm_rsp_bucket;
  input logic [NUM_LANES-1:0] rel_req_valid;
  input logic [NUM_LANES*PORT_W-1:0] rel_req_in_port;
  input logic [NUM_LANES*PRIO_W-1:0] rel_req_prio;
  input logic [NUM_LANES*PORT_W-1:0] rel_req_eg_port;
  input logic [NUM_LANES*PRIO_W-1:0] rel_req_tc;
  input logic [NUM_LANES*LEN_W-1:0] rel_req_cells;
  input logic [NUM_PGS*POOL_W-1:0] active_pool;
  // committed state of the clock before
  output logic [NUM_PGS*CNT_W-1:0] pg_min_prev;
  output logic [NUM_PGS*CNT_W-1:0] pg_shared_prev;
  output logic [NUM_PGS*CNT_W-1:0] pg_hdrm_prev;
  output logic [NUM_PGS*CNT_W-1:0] pg_ghdrm_prev;
  output logic [CNT_W-1:0] total_prev;
  // committed state of this clock
  output logic [NUM_PGS*CNT_W-1:0] pg_min;
  output logic [NUM_PGS*CNT_W-1:0] pg_shared;
  output logic [NUM_PGS*CNT_W-1:0] pg_hdrm;
  output logic [NUM_PGS*CNT_W-1:0] pg_ghdrm;
  output logic [NUM_PGS*POOL_W-1:0] pg_pool;
  output logic [NUM_QUEUES*CNT_W-1:0] q_depth;
  output logic [NUM_POOLS*CNT_W-1:0] pool_used;
  output logic [CNT_W-1:0] ghdrm_used;
  output logic [CNT_W-1:0] total;

  localparam int HISTORY = ADM_LATENCY;

  // request history, taken lanes only
  logic [NUM_LANES-1:0] adm_valid_now;
  logic [NUM_LANES-1:0] adm_valid_h[1:HISTORY];
  logic [NUM_LANES*PG_W-1:0] adm_pg_now;
  logic [NUM_LANES*PG_W-1:0] adm_pg_h[1:HISTORY];
  logic [NUM_LANES*QUEUE_W-1:0] adm_queue_now;
  logic [NUM_LANES*QUEUE_W-1:0] adm_queue_h[1:HISTORY];
  logic [NUM_LANES*LEN_W-1:0] adm_cells_now;
  logic [NUM_LANES*LEN_W-1:0] adm_cells_h[1:HISTORY];
  logic [NUM_LANES-1:0] rel_valid_now;
  logic [NUM_LANES-1:0] rel_valid_h[1:HISTORY];
  logic [NUM_LANES*PG_W-1:0] rel_pg_now;
  logic [NUM_LANES*PG_W-1:0] rel_pg_h[1:HISTORY];
  logic [NUM_LANES*QUEUE_W-1:0] rel_queue_now;
  logic [NUM_LANES*QUEUE_W-1:0] rel_queue_h[1:HISTORY];
  logic [NUM_LANES*LEN_W-1:0] rel_cells_now;
  logic [NUM_LANES*LEN_W-1:0] rel_cells_h[1:HISTORY];

  always_comb begin
    adm_valid_now = ready ? adm_req_valid : '0;
    rel_valid_now = ready ? rel_req_valid : '0;
    for (int k = 0; k < NUM_LANES; k++) begin
      adm_pg_now[k*PG_W+:PG_W] = {adm_req_in_port[k*PORT_W+:PORT_W], adm_req_prio[k*PRIO_W+:PRIO_W]};
      adm_queue_now[k*QUEUE_W+:QUEUE_W] = {adm_req_eg_port[k*PORT_W+:PORT_W],
                                            adm_req_tc[k*PRIO_W+:PRIO_W]};
      rel_pg_now[k*PG_W+:PG_W] = {rel_req_in_port[k*PORT_W+:PORT_W], rel_req_prio[k*PRIO_W+:PRIO_W]};
      rel_queue_now[k*QUEUE_W+:QUEUE_W] = {rel_req_eg_port[k*PORT_W+:PORT_W],
                                            rel_req_tc[k*PRIO_W+:PRIO_W]};
    end
    adm_cells_now = adm_req_cells;
    rel_cells_now = rel_req_cells;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 1; d <= HISTORY; d++) begin
        adm_valid_h[d] <= '0;
        adm_pg_h[d] <= '0;
        adm_queue_h[d] <= '0;
        adm_cells_h[d] <= '0;
        rel_valid_h[d] <= '0;
        rel_pg_h[d] <= '0;
        rel_queue_h[d] <= '0;
        rel_cells_h[d] <= '0;
      end
    end else begin
      adm_valid_h[1] <= adm_valid_now;
      adm_pg_h[1] <= adm_pg_now;
      adm_queue_h[1] <= adm_queue_now;
      adm_cells_h[1] <= adm_cells_now;
      rel_valid_h[1] <= rel_valid_now;
      rel_pg_h[1] <= rel_pg_now;
      rel_queue_h[1] <= rel_queue_now;
      rel_cells_h[1] <= rel_cells_now;
      for (int d = 2; d <= HISTORY; d++) begin
        adm_valid_h[d] <= adm_valid_h[d-1];
        adm_pg_h[d] <= adm_pg_h[d-1];
        adm_queue_h[d] <= adm_queue_h[d-1];
        adm_cells_h[d] <= adm_cells_h[d-1];
        rel_valid_h[d] <= rel_valid_h[d-1];
        rel_pg_h[d] <= rel_pg_h[d-1];
        rel_queue_h[d] <= rel_queue_h[d-1];
        rel_cells_h[d] <= rel_cells_h[d-1];
      end
    end
  end

  // Admissions are taken from their responses, which come four clocks after
  // the request, so the state registers hold the committed state of the
  // clock before and the current one is formed here.
  logic [NUM_PGS*CNT_W-1:0] pg_min_q;
  logic [NUM_PGS*CNT_W-1:0] pg_shared_q;
  logic [NUM_PGS*CNT_W-1:0] pg_hdrm_q;
  logic [NUM_PGS*CNT_W-1:0] pg_ghdrm_q;
  logic [NUM_PGS*POOL_W-1:0] pg_pool_q;
  logic [NUM_QUEUES*CNT_W-1:0] q_depth_q;
  logic [NUM_POOLS*CNT_W-1:0] pool_used_q;
  logic [CNT_W-1:0] ghdrm_used_q;
  logic [CNT_W-1:0] total_q;

  assign pg_min_prev = pg_min_q;
  assign pg_shared_prev = pg_shared_q;
  assign pg_hdrm_prev = pg_hdrm_q;
  assign pg_ghdrm_prev = pg_ghdrm_q;
  assign total_prev = total_q;
  assign pg_pool = pg_pool_q;

  function automatic logic [CNT_W-1:0] least(logic [CNT_W-1:0] a, logic [CNT_W-1:0] b);
    return a < b ? a : b;
  endfunction

  always_comb begin
    logic [CNT_W-1:0] rel_min[NUM_PGS];
    logic [CNT_W-1:0] rel_shared[NUM_PGS];
    logic [CNT_W-1:0] rel_hdrm[NUM_PGS];
    logic [CNT_W-1:0] rel_ghdrm[NUM_PGS];
    logic [CNT_W-1:0] rel_depth[NUM_QUEUES];
    logic [CNT_W-1:0] take_min[NUM_LANES];
    logic [CNT_W-1:0] take_shared[NUM_LANES];
    logic [CNT_W-1:0] take_hdrm[NUM_LANES];
    logic [CNT_W-1:0] take_ghdrm[NUM_LANES];
    logic [CNT_W-1:0] take_queue[NUM_LANES];

    pg_min = pg_min_q;
    pg_shared = pg_shared_q;
    pg_hdrm = pg_hdrm_q;
    pg_ghdrm = pg_ghdrm_q;
    q_depth = q_depth_q;
    pool_used = pool_used_q;
    ghdrm_used = ghdrm_used_q;
    total = total_q;

    // releases drain in lane order from the state of earlier clocks
    for (int pg = 0; pg < NUM_PGS; pg++) begin
      rel_min[pg] = pg_min_q[pg*CNT_W+:CNT_W];
      rel_shared[pg] = pg_shared_q[pg*CNT_W+:CNT_W];
      rel_hdrm[pg] = pg_hdrm_q[pg*CNT_W+:CNT_W];
      rel_ghdrm[pg] = pg_ghdrm_q[pg*CNT_W+:CNT_W];
    end
    for (int q = 0; q < NUM_QUEUES; q++) rel_depth[q] = q_depth_q[q*CNT_W+:CNT_W];
    for (int k = 0; k < NUM_LANES; k++) begin
      int pg;
      int q;
      logic [CNT_W-1:0] left;
      pg = int'(rel_pg_h[HISTORY][k*PG_W+:PG_W]);
      q = int'(rel_queue_h[HISTORY][k*QUEUE_W+:QUEUE_W]);
      left = CNT_W'(rel_cells_h[HISTORY][k*LEN_W+:LEN_W]);
      take_min[k] = '0;
      take_shared[k] = '0;
      take_hdrm[k] = '0;
      take_ghdrm[k] = '0;
      take_queue[k] = '0;
      if (rel_valid_h[HISTORY][k] && left >= 1 && left <= MAX_CELLS && pg < NUM_PGS &&
          q < NUM_QUEUES) begin
        take_queue[k] = least(left, rel_depth[q]);
        rel_depth[q] -= take_queue[k];
        take_ghdrm[k] = least(left, rel_ghdrm[pg]);
        left -= take_ghdrm[k];
        rel_ghdrm[pg] -= take_ghdrm[k];
        take_hdrm[k] = least(left, rel_hdrm[pg]);
        left -= take_hdrm[k];
        rel_hdrm[pg] -= take_hdrm[k];
        take_shared[k] = least(left, rel_shared[pg]);
        left -= take_shared[k];
        rel_shared[pg] -= take_shared[k];
        take_min[k] = least(left, rel_min[pg]);
        rel_min[pg] -= take_min[k];
      end
    end

    // admissions of that clock, then both sets of changes
    for (int k = 0; k < NUM_LANES; k++) begin
      int pg;
      int q;
      logic [CNT_W-1:0] n;
      logic [POOL_W-1:0] pool;
      pg = int'(adm_pg_h[HISTORY][k*PG_W+:PG_W]);
      q = int'(adm_queue_h[HISTORY][k*QUEUE_W+:QUEUE_W]);
      n = CNT_W'(adm_cells_h[HISTORY][k*LEN_W+:LEN_W]);
      pool = pg < NUM_PGS ? pg_pool_q[pg*POOL_W+:POOL_W] : '0;
      if (adm_valid_h[HISTORY][k] && adm_rsp_valid[k] && adm_rsp_admit[k] && pg < NUM_PGS &&
          q < NUM_QUEUES) begin
        total += n;
        q_depth[q*CNT_W+:CNT_W] += n;
        case (adm_rsp_bucket[k*BUCKET_W+:BUCKET_W])
          BUCKET_MIN: pg_min[pg*CNT_W+:CNT_W] += n;
          BUCKET_SHARED: begin
            pg_shared[pg*CNT_W+:CNT_W] += n;
            pool_used[pool*CNT_W+:CNT_W] += n;
          end
          BUCKET_HDRM: pg_hdrm[pg*CNT_W+:CNT_W] += n;
          default: begin
            pg_ghdrm[pg*CNT_W+:CNT_W] += n;
            ghdrm_used += n;
          end
        endcase
      end
    end
    for (int k = 0; k < NUM_LANES; k++) begin
      int pg;
      int q;
      logic [POOL_W-1:0] pool;
      pg = int'(rel_pg_h[HISTORY][k*PG_W+:PG_W]);
      q = int'(rel_queue_h[HISTORY][k*QUEUE_W+:QUEUE_W]);
      pool = pg < NUM_PGS ? pg_pool_q[pg*POOL_W+:POOL_W] : '0;
      if (pg < NUM_PGS && q < NUM_QUEUES) begin
        total -= take_min[k] + take_shared[k] + take_hdrm[k] + take_ghdrm[k];
        q_depth[q*CNT_W+:CNT_W] -= take_queue[k];
        pg_min[pg*CNT_W+:CNT_W] -= take_min[k];
        pg_shared[pg*CNT_W+:CNT_W] -= take_shared[k];
        pg_hdrm[pg*CNT_W+:CNT_W] -= take_hdrm[k];
        pg_ghdrm[pg*CNT_W+:CNT_W] -= take_ghdrm[k];
        pool_used[pool*CNT_W+:CNT_W] -= take_shared[k];
        ghdrm_used -= take_ghdrm[k];
      end
    end
  end

  // service pool followed by each pg
  logic [NUM_PGS-1:0] pg_requested;

  always_comb begin
    pg_requested = '0;
    for (int k = 0; k < NUM_LANES; k++) begin
      int pg;
      pg = int'(adm_pg_now[k*PG_W+:PG_W]);
      if (adm_valid_now[k] && pg < NUM_PGS) pg_requested[pg] = 1'b1;
      for (int d = 1; d < HISTORY; d++) begin
        pg = int'(adm_pg_h[d][k*PG_W+:PG_W]);
        if (adm_valid_h[d][k] && pg < NUM_PGS) pg_requested[pg] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pg_min_q <= '0;
      pg_shared_q <= '0;
      pg_hdrm_q <= '0;
      pg_ghdrm_q <= '0;
      q_depth_q <= '0;
      pool_used_q <= '0;
      ghdrm_used_q <= '0;
      total_q <= '0;
      pg_pool_q <= '0;
    end else begin
      pg_min_q <= pg_min;
      pg_shared_q <= pg_shared;
      pg_hdrm_q <= pg_hdrm;
      pg_ghdrm_q <= pg_ghdrm;
      q_depth_q <= q_depth;
      pool_used_q <= pool_used;
      ghdrm_used_q <= ghdrm_used;
      total_q <= total;
      for (int pg = 0; pg < NUM_PGS; pg++)
        if (pg_shared[pg*CNT_W+:CNT_W] == '0 && !pg_requested[pg])
          pg_pool_q[pg*POOL_W+:POOL_W] <= active_pool[pg*POOL_W+:POOL_W];
    end
  end
endmodule
