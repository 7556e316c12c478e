module slb_cnt (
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
  cfg_pool,
  adm_pg_busy,
  wm_clr_valid,
  wm_clr_kind,
  wm_clr_index,
  pg_min,
  pg_shared,
  pg_hdrm,
  pg_ghdrm,
  pg_level,
  pg_pool,
  q_depth,
  pool_used,
  ghdrm_used,
  total,
  wm_pg_hdrm,
  wm_q_depth,
  wm_pool_used,
  wm_ghdrm_used,
  wm_total
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"

  input wire clk;
  input wire rst_n;

  // admission commits
  input wire [NUM_LANES-1:0] adm_cm_valid;
  input wire [NUM_LANES*PG_W-1:0] adm_cm_pg;
  input wire [NUM_LANES*POOL_W-1:0] adm_cm_pool;
  input wire [NUM_LANES*QUEUE_W-1:0] adm_cm_queue;
  input wire [NUM_LANES*BUCKET_W-1:0] adm_cm_bucket;
  input wire [NUM_LANES*CELL_W-1:0] adm_cm_cells;

  // release commits
  input wire [NUM_LANES-1:0] rel_cm_valid;
  input wire [NUM_LANES*PG_W-1:0] rel_cm_pg;
  input wire [NUM_LANES*POOL_W-1:0] rel_cm_pool;
  input wire [NUM_LANES*QUEUE_W-1:0] rel_cm_queue;
  input wire [NUM_LANES*CELL_W-1:0] rel_cm_min;
  input wire [NUM_LANES*CELL_W-1:0] rel_cm_shared;
  input wire [NUM_LANES*CELL_W-1:0] rel_cm_hdrm;
  input wire [NUM_LANES*CELL_W-1:0] rel_cm_ghdrm;
  input wire [NUM_LANES*CELL_W-1:0] rel_cm_qcells;
  input wire [NUM_LANES*CELL_W-1:0] rel_cm_level;
  input wire [NUM_LANES*CELL_W-1:0] rel_cm_total;

  // service pool assignment
  input wire [NUM_PGS*POOL_W-1:0] cfg_pool;
  input wire [NUM_PGS-1:0] adm_pg_busy;

  // watermark clear
  input wire wm_clr_valid;
  input wire [WM_KIND_W-1:0] wm_clr_kind;
  input wire [PG_W-1:0] wm_clr_index;

  // committed state
  output wire [NUM_PGS*CNT_W-1:0] pg_min;
  output wire [NUM_PGS*CNT_W-1:0] pg_shared;
  output wire [NUM_PGS*CNT_W-1:0] pg_hdrm;
  output wire [NUM_PGS*CNT_W-1:0] pg_ghdrm;
  output wire [NUM_PGS*CNT_W-1:0] pg_level;
  output wire [NUM_PGS*POOL_W-1:0] pg_pool;
  output wire [NUM_QUEUES*CNT_W-1:0] q_depth;
  output wire [NUM_POOLS*CNT_W-1:0] pool_used;
  output wire [CNT_W-1:0] ghdrm_used;
  output wire [CNT_W-1:0] total;

  // watermarks
  output wire [NUM_PGS*CNT_W-1:0] wm_pg_hdrm;
  output wire [NUM_QUEUES*CNT_W-1:0] wm_q_depth;
  output wire [NUM_POOLS*CNT_W-1:0] wm_pool_used;
  output wire [CNT_W-1:0] wm_ghdrm_used;
  output wire [CNT_W-1:0] wm_total;

  // indexes are decoded in two halves, so an index bit drives a few
  // predecode gates rather than every entry
  localparam DEC_LO_W = PG_W >> 1;
  localparam DEC_HI_W = PG_W - DEC_LO_W;
  localparam DEC_LO_SIZE = 1 << DEC_LO_W;
  localparam DEC_HI_SIZE = 1 << DEC_HI_W;

  // low part of a counter update, and the padding of a lane term to it
  localparam LOW_W = 8;
  localparam HIGH_W = CNT_W - LOW_W;
  localparam LOW_PAD_W = LOW_W + 2 - CELL_W;

  // a lane's valid joins the high half of its decode, so the lane terms fan
  // out ungated
  function [NUM_PGS-1:0] decode;
    input [PG_W-1:0] index;
    input valid;
    reg [DEC_LO_SIZE-1:0] lo_hot;
    reg [DEC_HI_SIZE-1:0] hi_hot;
    integer i;
    begin
      lo_hot = {{(DEC_LO_SIZE - 1) {1'b0}}, 1'b1} << index[DEC_LO_W-1:0];
      hi_hot = {{(DEC_HI_SIZE - 1) {1'b0}}, valid} << index[PG_W-1:DEC_LO_W];
      for (i = 0; i < NUM_PGS; i = i + 1) begin
        decode[i] = lo_hot[i&(DEC_LO_SIZE-1)] & hi_hot[i>>DEC_LO_W];
      end
    end
  endfunction


  // the terms of one clock move a counter by less than 256, so they are added
  // to the low byte in a sum two bits wider, which synthesis builds as a
  // carry-save tree with one short carry network, and its two upper bits
  // select the high byte, its increment or its decrement; these are written
  // bit by bit from the register so that synthesis keeps them beside the sum
  function [CNT_W-1:0] update;
    input [CNT_W-1:0] value;
    input [NUM_LANES*CELL_W-1:0] adds;
    input [NUM_LANES*CELL_W-1:0] subs;
    reg [LOW_W+1:0] low;
    reg [HIGH_W-1:0] high;
    reg [HIGH_W-1:0] high_up;
    reg [HIGH_W-1:0] high_down;
    reg [HIGH_W-1:0] below;
    integer i;
    begin
      low = {2'b00, value[LOW_W-1:0]};
      for (i = 0; i < NUM_LANES; i = i + 1) begin
        low = low + {{LOW_PAD_W{1'b0}}, adds[i*CELL_W+:CELL_W]} -
            {{LOW_PAD_W{1'b0}}, subs[i*CELL_W+:CELL_W]};
      end

      high = value[CNT_W-1:LOW_W];
      for (i = 0; i < HIGH_W; i = i + 1) begin
        below = ({{(HIGH_W - 1) {1'b0}}, 1'b1} << i) - 1'b1;
        high_up[i] = high[i] ^ (&(high | ~below));
        high_down[i] = high[i] ^ ~(|(high & below));
      end

      if (low[LOW_W+1]) begin
        update = {high_down, low[LOW_W-1:0]};
      end else if (low[LOW_W]) begin
        update = {high_up, low[LOW_W-1:0]};
      end else begin
        update = {high, low[LOW_W-1:0]};
      end
    end
  endfunction

  // lane terms
  wire [NUM_LANES*NUM_PGS-1:0] cnt_adm_pg_hit_c1;
  wire [NUM_LANES*NUM_QUEUES-1:0] cnt_adm_q_hit_c1;
  wire [NUM_LANES*NUM_PGS-1:0] cnt_rel_pg_hit_c1;
  wire [NUM_LANES*NUM_QUEUES-1:0] cnt_rel_q_hit_c1;
  wire [NUM_LANES*CELL_W-1:0] cnt_adm_min_c1;
  wire [NUM_LANES*CELL_W-1:0] cnt_adm_shared_c1;
  wire [NUM_LANES*CELL_W-1:0] cnt_adm_hdrm_c1;
  wire [NUM_LANES*CELL_W-1:0] cnt_adm_ghdrm_c1;
  wire [NUM_LANES*CELL_W-1:0] cnt_adm_level_c1;
  wire [NUM_LANES*CELL_W-1:0] cnt_adm_valid_cells_c1;
  wire [NUM_LANES*CELL_W-1:0] cnt_adm_valid_ghdrm_c1;
  wire [NUM_LANES*CELL_W-1:0] cnt_adm_valid_shared_c1;
  wire [NUM_LANES*CELL_W-1:0] cnt_rel_valid_shared_c1;
  wire [NUM_LANES*CELL_W-1:0] cnt_rel_valid_ghdrm_c1;
  wire [NUM_LANES*CELL_W-1:0] cnt_rel_valid_total_c1;

  genvar lane;
  genvar pg;
  genvar queue;
  genvar pool;

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      wire [CELL_W-1:0] adm_cells_c1 = adm_cm_cells[lane*CELL_W+:CELL_W];
      wire [BUCKET_W-1:0] adm_bucket_c1 = adm_cm_bucket[lane*BUCKET_W+:BUCKET_W];
      wire [CELL_W-1:0] rel_shared_c1 = rel_cm_shared[lane*CELL_W+:CELL_W];
      wire [CELL_W-1:0] rel_ghdrm_c1 = rel_cm_ghdrm[lane*CELL_W+:CELL_W];

      assign cnt_adm_pg_hit_c1[lane*NUM_PGS+:NUM_PGS] =
          decode(adm_cm_pg[lane*PG_W+:PG_W], adm_cm_valid[lane]);
      assign cnt_adm_q_hit_c1[lane*NUM_QUEUES+:NUM_QUEUES] =
          decode(adm_cm_queue[lane*QUEUE_W+:QUEUE_W], adm_cm_valid[lane]);
      assign cnt_rel_pg_hit_c1[lane*NUM_PGS+:NUM_PGS] =
          decode(rel_cm_pg[lane*PG_W+:PG_W], rel_cm_valid[lane]);
      assign cnt_rel_q_hit_c1[lane*NUM_QUEUES+:NUM_QUEUES] =
          decode(rel_cm_queue[lane*QUEUE_W+:QUEUE_W], rel_cm_valid[lane]);

      // admission buckets
      assign cnt_adm_min_c1[lane*CELL_W+:CELL_W] =
          {CELL_W{adm_bucket_c1 == BUCKET_MIN}} & adm_cells_c1;
      assign cnt_adm_shared_c1[lane*CELL_W+:CELL_W] =
          {CELL_W{adm_bucket_c1 == BUCKET_SHARED}} & adm_cells_c1;
      assign cnt_adm_hdrm_c1[lane*CELL_W+:CELL_W] =
          {CELL_W{adm_bucket_c1 == BUCKET_HDRM}} & adm_cells_c1;
      assign cnt_adm_ghdrm_c1[lane*CELL_W+:CELL_W] =
          {CELL_W{adm_bucket_c1 == BUCKET_GHDRM}} & adm_cells_c1;
      assign cnt_adm_level_c1[lane*CELL_W+:CELL_W] =
          {CELL_W{adm_bucket_c1 != BUCKET_MIN}} & adm_cells_c1;

      // pools and global counters have no decode to carry the valid
      assign cnt_adm_valid_cells_c1[lane*CELL_W+:CELL_W] =
          {CELL_W{adm_cm_valid[lane]}} & adm_cells_c1;
      assign cnt_adm_valid_ghdrm_c1[lane*CELL_W+:CELL_W] =
          {CELL_W{adm_cm_valid[lane]}} & cnt_adm_ghdrm_c1[lane*CELL_W+:CELL_W];
      assign cnt_adm_valid_shared_c1[lane*CELL_W+:CELL_W] =
          {CELL_W{adm_cm_valid[lane]}} & cnt_adm_shared_c1[lane*CELL_W+:CELL_W];
      assign cnt_rel_valid_shared_c1[lane*CELL_W+:CELL_W] =
          {CELL_W{rel_cm_valid[lane]}} & rel_shared_c1;
      assign cnt_rel_valid_ghdrm_c1[lane*CELL_W+:CELL_W] =
          {CELL_W{rel_cm_valid[lane]}} & rel_ghdrm_c1;
      assign cnt_rel_valid_total_c1[lane*CELL_W+:CELL_W] =
          {CELL_W{rel_cm_valid[lane]}} & rel_cm_total[lane*CELL_W+:CELL_W];
    end
  endgenerate

  // watermark clear selects
  wire cnt_wm_clr_all_c1 = wm_clr_valid && wm_clr_kind == WM_ALL;
  wire cnt_wm_clr_pg_c1 = wm_clr_valid && wm_clr_kind == WM_PG_HDRM;
  wire cnt_wm_clr_q_c1 = wm_clr_valid && wm_clr_kind == WM_QUEUE;
  wire cnt_wm_clr_pool_c1 = wm_clr_valid && wm_clr_kind == WM_POOL;
  wire cnt_wm_clr_ghdrm_c1 = cnt_wm_clr_all_c1 || (wm_clr_valid && wm_clr_kind == WM_GHDRM);
  wire cnt_wm_clr_total_c1 = cnt_wm_clr_all_c1 || (wm_clr_valid && wm_clr_kind == WM_TOTAL);
  wire [NUM_PGS-1:0] cnt_wm_clr_hit_c1 = decode(wm_clr_index, 1'b1);

  // pg counters
  generate
    for (pg = 0; pg < NUM_PGS; pg = pg + 1) begin : g_pg
      wire [NUM_LANES*CELL_W-1:0] adm_pick_c1;
      wire [NUM_LANES*CELL_W-1:0] rel_pick_c1;
      wire [CNT_W-1:0] min_c1;
      wire [CNT_W-1:0] shared_c1;
      wire [CNT_W-1:0] hdrm_c1;
      wire [CNT_W-1:0] ghdrm_c1;
      wire [CNT_W-1:0] level_c1;
      wire [CNT_W-1:0] hdrm_sum_c2;
      wire wm_clr_c1;
      reg [CNT_W-1:0] min_c2;
      reg [CNT_W-1:0] shared_c2;
      reg [CNT_W-1:0] hdrm_c2;
      reg [CNT_W-1:0] ghdrm_c2;
      reg [CNT_W-1:0] level_c2;
      reg [POOL_W-1:0] pool_c2;
      reg [CNT_W-1:0] wm_c2;

      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_pick
        assign adm_pick_c1[lane*CELL_W+:CELL_W] = {CELL_W{cnt_adm_pg_hit_c1[lane*NUM_PGS+pg]}};
        assign rel_pick_c1[lane*CELL_W+:CELL_W] = {CELL_W{cnt_rel_pg_hit_c1[lane*NUM_PGS+pg]}};
      end

      assign min_c1 = update(min_c2, adm_pick_c1 & cnt_adm_min_c1, rel_pick_c1 & rel_cm_min);

      assign shared_c1 =
          update(shared_c2, adm_pick_c1 & cnt_adm_shared_c1, rel_pick_c1 & rel_cm_shared);

      assign hdrm_c1 = update(hdrm_c2, adm_pick_c1 & cnt_adm_hdrm_c1, rel_pick_c1 & rel_cm_hdrm);

      assign ghdrm_c1 =
          update(ghdrm_c2, adm_pick_c1 & cnt_adm_ghdrm_c1, rel_pick_c1 & rel_cm_ghdrm);

      assign level_c1 =
          update(level_c2, adm_pick_c1 & cnt_adm_level_c1, rel_pick_c1 & rel_cm_level);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          min_c2 <= {CNT_W{1'b0}};
          shared_c2 <= {CNT_W{1'b0}};
          hdrm_c2 <= {CNT_W{1'b0}};
          ghdrm_c2 <= {CNT_W{1'b0}};
          level_c2 <= {CNT_W{1'b0}};
        end else begin
          min_c2 <= min_c1;
          shared_c2 <= shared_c1;
          hdrm_c2 <= hdrm_c1;
          ghdrm_c2 <= ghdrm_c1;
          level_c2 <= level_c1;
        end
      end

      // a pg moves to a new pool only while it holds no shared cells and has
      // none in flight, so every shared cell leaves the pool it entered
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pool_c2 <= {POOL_W{1'b0}};
        end else if (shared_c2 == {CNT_W{1'b0}} && !adm_pg_busy[pg]) begin
          pool_c2 <= cfg_pool[pg*POOL_W+:POOL_W];
        end
      end

      // headroom watermark
      assign hdrm_sum_c2 = hdrm_c2 + ghdrm_c2;
      assign wm_clr_c1   = cnt_wm_clr_all_c1 || (cnt_wm_clr_pg_c1 && cnt_wm_clr_hit_c1[pg]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wm_c2 <= {CNT_W{1'b0}};
        end else if (wm_clr_c1 || hdrm_sum_c2 > wm_c2) begin
          wm_c2 <= hdrm_sum_c2;
        end
      end

      assign pg_min[pg*CNT_W+:CNT_W] = min_c2;
      assign pg_shared[pg*CNT_W+:CNT_W] = shared_c2;
      assign pg_hdrm[pg*CNT_W+:CNT_W] = hdrm_c2;
      assign pg_ghdrm[pg*CNT_W+:CNT_W] = ghdrm_c2;
      assign pg_level[pg*CNT_W+:CNT_W] = level_c2;
      assign pg_pool[pg*POOL_W+:POOL_W] = pool_c2;
      assign wm_pg_hdrm[pg*CNT_W+:CNT_W] = wm_c2;
    end
  endgenerate

  // egress queue depths
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      wire [NUM_LANES*CELL_W-1:0] adm_pick_c1;
      wire [NUM_LANES*CELL_W-1:0] rel_pick_c1;
      wire wm_clr_c1;
      wire [CNT_W-1:0] depth_c1;
      reg [CNT_W-1:0] depth_c2;
      reg [CNT_W-1:0] wm_c2;

      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_pick
        assign adm_pick_c1[lane*CELL_W+:CELL_W] = {CELL_W{cnt_adm_q_hit_c1[lane*NUM_QUEUES+queue]}};
        assign rel_pick_c1[lane*CELL_W+:CELL_W] = {CELL_W{cnt_rel_q_hit_c1[lane*NUM_QUEUES+queue]}};
      end

      assign depth_c1 = update(depth_c2, adm_pick_c1 & adm_cm_cells, rel_pick_c1 & rel_cm_qcells);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          depth_c2 <= {CNT_W{1'b0}};
        end else begin
          depth_c2 <= depth_c1;
        end
      end

      assign wm_clr_c1 = cnt_wm_clr_all_c1 || (cnt_wm_clr_q_c1 && cnt_wm_clr_hit_c1[queue]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wm_c2 <= {CNT_W{1'b0}};
        end else if (wm_clr_c1 || depth_c2 > wm_c2) begin
          wm_c2 <= depth_c2;
        end
      end

      assign q_depth[queue*CNT_W+:CNT_W] = depth_c2;
      assign wm_q_depth[queue*CNT_W+:CNT_W] = wm_c2;
    end
  endgenerate

  // service pools
  generate
    for (pool = 0; pool < NUM_POOLS; pool = pool + 1) begin : g_pool
      wire [NUM_LANES*CELL_W-1:0] adm_pick_c1;
      wire [NUM_LANES*CELL_W-1:0] rel_pick_c1;
      wire wm_clr_c1;
      wire [CNT_W-1:0] used_c1;
      reg [CNT_W-1:0] used_c2;
      reg [CNT_W-1:0] wm_c2;

      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_pick
        assign adm_pick_c1[lane*CELL_W+:CELL_W] = {CELL_W{adm_cm_pool[lane*POOL_W+:POOL_W] == pool}};
        assign rel_pick_c1[lane*CELL_W+:CELL_W] = {CELL_W{rel_cm_pool[lane*POOL_W+:POOL_W] == pool}};
      end

      assign used_c1 =
          update(used_c2, adm_pick_c1 & cnt_adm_valid_shared_c1,
              rel_pick_c1 & cnt_rel_valid_shared_c1);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          used_c2 <= {CNT_W{1'b0}};
        end else begin
          used_c2 <= used_c1;
        end
      end

      assign wm_clr_c1 = cnt_wm_clr_all_c1 || (cnt_wm_clr_pool_c1 && wm_clr_index == pool);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wm_c2 <= {CNT_W{1'b0}};
        end else if (wm_clr_c1 || used_c2 > wm_c2) begin
          wm_c2 <= used_c2;
        end
      end

      assign pool_used[pool*CNT_W+:CNT_W] = used_c2;
      assign wm_pool_used[pool*CNT_W+:CNT_W] = wm_c2;
    end
  endgenerate

  // global headroom and buffer total
  wire [CNT_W-1:0] cnt_ghdrm_used_c1;
  wire [CNT_W-1:0] cnt_total_c1;
  reg [CNT_W-1:0] cnt_ghdrm_used_c2;
  reg [CNT_W-1:0] cnt_total_c2;
  reg [CNT_W-1:0] cnt_wm_ghdrm_used_c2;
  reg [CNT_W-1:0] cnt_wm_total_c2;

  assign cnt_ghdrm_used_c1 =
      update(cnt_ghdrm_used_c2, cnt_adm_valid_ghdrm_c1, cnt_rel_valid_ghdrm_c1);

  assign cnt_total_c1 = update(cnt_total_c2, cnt_adm_valid_cells_c1, cnt_rel_valid_total_c1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_ghdrm_used_c2 <= {CNT_W{1'b0}};
      cnt_total_c2 <= {CNT_W{1'b0}};
    end else begin
      cnt_ghdrm_used_c2 <= cnt_ghdrm_used_c1;
      cnt_total_c2 <= cnt_total_c1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_wm_ghdrm_used_c2 <= {CNT_W{1'b0}};
    end else if (cnt_wm_clr_ghdrm_c1 || cnt_ghdrm_used_c2 > cnt_wm_ghdrm_used_c2) begin
      cnt_wm_ghdrm_used_c2 <= cnt_ghdrm_used_c2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_wm_total_c2 <= {CNT_W{1'b0}};
    end else if (cnt_wm_clr_total_c1 || cnt_total_c2 > cnt_wm_total_c2) begin
      cnt_wm_total_c2 <= cnt_total_c2;
    end
  end

  assign ghdrm_used = cnt_ghdrm_used_c2;
  assign total = cnt_total_c2;
  assign wm_ghdrm_used = cnt_wm_ghdrm_used_c2;
  assign wm_total = cnt_wm_total_c2;

endmodule
