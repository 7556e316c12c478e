module slb_adm_fwd (
  pg,
  adm_valid,
  adm_pg,
  adm_bucket,
  adm_cells,
  rel_valid,
  rel_pg,
  add_min,
  add_shared,
  add_hdrm,
  add_level,
  rel_hit
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  /* verilator lint_off UNUSEDPARAM */
  `include "slb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam VEC_W = NUM_LANES * CELL_W;

  input wire [PG_W-1:0] pg;
  input wire [NUM_LANES-1:0] adm_valid;
  input wire [NUM_LANES*PG_W-1:0] adm_pg;
  input wire [NUM_LANES*BUCKET_W-1:0] adm_bucket;
  input wire [VEC_W-1:0] adm_cells;
  input wire [NUM_LANES-1:0] rel_valid;
  input wire [NUM_LANES*PG_W-1:0] rel_pg;
  output wire [VEC_W-1:0] add_min;
  output wire [VEC_W-1:0] add_shared;
  output wire [VEC_W-1:0] add_hdrm;
  output wire [VEC_W-1:0] add_level;
  output wire [NUM_LANES-1:0] rel_hit;

  // cells of each admission lane that land on this pg's counters, zero
  // elsewhere, and the release lanes that drain it
  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      wire [BUCKET_W-1:0] bucket = adm_bucket[lane*BUCKET_W+:BUCKET_W];
      wire adm_hit = adm_valid[lane] && adm_pg[lane*PG_W+:PG_W] == pg;
      wire [CELL_W-1:0] cells = adm_cells[lane*CELL_W+:CELL_W];

      assign add_min[lane*CELL_W+:CELL_W] = {CELL_W{adm_hit && bucket == BUCKET_MIN}} & cells;
      assign add_shared[lane*CELL_W+:CELL_W] =
          {CELL_W{adm_hit && bucket == BUCKET_SHARED}} & cells;
      assign add_hdrm[lane*CELL_W+:CELL_W] = {CELL_W{adm_hit && bucket == BUCKET_HDRM}} & cells;
      assign add_level[lane*CELL_W+:CELL_W] =
          {CELL_W{adm_hit && bucket != BUCKET_MIN}} & cells;
      assign rel_hit[lane] = rel_valid[lane] && rel_pg[lane*PG_W+:PG_W] == pg;
    end
  endgenerate

endmodule
