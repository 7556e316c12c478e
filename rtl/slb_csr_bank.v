module slb_csr_bank (
  clk,
  rst_n,
  wr_pg,
  wr_min_limit,
  wr_hdrm_limit,
  wr_xoff_thr,
  wr_xon_thr,
  wr_pg_cfg,
  wr_limit,
  wr_limit_mask,
  wr_alpha,
  wr_alpha_mask,
  wr_pool,
  wr_pool_mask,
  wr_lossless,
  wr_lossless_mask,
  commit,
  shadow_min_limit,
  shadow_hdrm_limit,
  shadow_xoff_thr,
  shadow_xon_thr,
  shadow_alpha,
  shadow_pool,
  shadow_lossless,
  cfg_min_limit,
  cfg_hdrm_limit,
  cfg_xoff_thr,
  cfg_xon_thr,
  cfg_alpha,
  cfg_pool,
  cfg_lossless
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"

  // reset values of a threshold set
  localparam [CNT_W-1:0] RESET_MIN_LIMIT = 16'd32;
  localparam [CNT_W-1:0] RESET_HDRM_LIMIT = 16'd32;
  localparam [CNT_W-1:0] RESET_XOFF_THR = 16'd512;
  localparam [CNT_W-1:0] RESET_XON_THR = 16'd256;
  localparam [ALPHA_W-1:0] RESET_ALPHA = ALPHA_ONE;
  localparam [POOL_W-1:0] RESET_POOL = 2'd0;
  localparam RESET_LOSSLESS = 1'b0;

  input wire clk;
  input wire rst_n;

  // shadow write port, one field enable per register
  input wire [PG_W-1:0] wr_pg;
  input wire wr_min_limit;
  input wire wr_hdrm_limit;
  input wire wr_xoff_thr;
  input wire wr_xon_thr;
  input wire wr_pg_cfg;
  input wire [CNT_W-1:0] wr_limit;
  input wire [CNT_W-1:0] wr_limit_mask;
  input wire [ALPHA_W-1:0] wr_alpha;
  input wire [ALPHA_W-1:0] wr_alpha_mask;
  input wire [POOL_W-1:0] wr_pool;
  input wire [POOL_W-1:0] wr_pool_mask;
  input wire wr_lossless;
  input wire wr_lossless_mask;

  // shadow to active copy, one bit per port
  input wire [NUM_PORTS-1:0] commit;

  output wire [NUM_PGS*CNT_W-1:0] shadow_min_limit;
  output wire [NUM_PGS*CNT_W-1:0] shadow_hdrm_limit;
  output wire [NUM_PGS*CNT_W-1:0] shadow_xoff_thr;
  output wire [NUM_PGS*CNT_W-1:0] shadow_xon_thr;
  output wire [NUM_PGS*ALPHA_W-1:0] shadow_alpha;
  output wire [NUM_PGS*POOL_W-1:0] shadow_pool;
  output wire [NUM_PGS-1:0] shadow_lossless;

  output wire [NUM_PGS*CNT_W-1:0] cfg_min_limit;
  output wire [NUM_PGS*CNT_W-1:0] cfg_hdrm_limit;
  output wire [NUM_PGS*CNT_W-1:0] cfg_xoff_thr;
  output wire [NUM_PGS*CNT_W-1:0] cfg_xon_thr;
  output wire [NUM_PGS*ALPHA_W-1:0] cfg_alpha;
  output wire [NUM_PGS*POOL_W-1:0] cfg_pool;
  output wire [NUM_PGS-1:0] cfg_lossless;

  genvar port;
  genvar prio;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      for (prio = 0; prio < NUM_PRIOS; prio = prio + 1) begin : g_prio
        localparam PG = port * NUM_PRIOS + prio;

        wire pg_sel = ({{(32 - PG_W) {1'b0}}, wr_pg} == PG);

        reg [CNT_W-1:0] shadow_min_limit_q;
        reg [CNT_W-1:0] shadow_hdrm_limit_q;
        reg [CNT_W-1:0] shadow_xoff_thr_q;
        reg [CNT_W-1:0] shadow_xon_thr_q;
        reg [ALPHA_W-1:0] shadow_alpha_q;
        reg [POOL_W-1:0] shadow_pool_q;
        reg shadow_lossless_q;

        reg [CNT_W-1:0] active_min_limit_q;
        reg [CNT_W-1:0] active_hdrm_limit_q;
        reg [CNT_W-1:0] active_xoff_thr_q;
        reg [CNT_W-1:0] active_xon_thr_q;
        reg [ALPHA_W-1:0] active_alpha_q;
        reg [POOL_W-1:0] active_pool_q;
        reg active_lossless_q;

        // shadow bank
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            shadow_min_limit_q <= RESET_MIN_LIMIT;
            shadow_hdrm_limit_q <= RESET_HDRM_LIMIT;
            shadow_xoff_thr_q <= RESET_XOFF_THR;
            shadow_xon_thr_q <= RESET_XON_THR;
            shadow_alpha_q <= RESET_ALPHA;
            shadow_pool_q <= RESET_POOL;
            shadow_lossless_q <= RESET_LOSSLESS;
          end else if (pg_sel) begin
            if (wr_min_limit) begin
              shadow_min_limit_q <= (shadow_min_limit_q & ~wr_limit_mask) | wr_limit;
            end
            if (wr_hdrm_limit) begin
              shadow_hdrm_limit_q <= (shadow_hdrm_limit_q & ~wr_limit_mask) | wr_limit;
            end
            if (wr_xoff_thr) begin
              shadow_xoff_thr_q <= (shadow_xoff_thr_q & ~wr_limit_mask) | wr_limit;
            end
            if (wr_xon_thr) begin
              shadow_xon_thr_q <= (shadow_xon_thr_q & ~wr_limit_mask) | wr_limit;
            end
            if (wr_pg_cfg) begin
              shadow_alpha_q <= (shadow_alpha_q & ~wr_alpha_mask) | wr_alpha;
              shadow_pool_q <= (shadow_pool_q & ~wr_pool_mask) | wr_pool;
              shadow_lossless_q <= (shadow_lossless_q & ~wr_lossless_mask) | wr_lossless;
            end
          end
        end

        // active bank
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            active_min_limit_q <= RESET_MIN_LIMIT;
            active_hdrm_limit_q <= RESET_HDRM_LIMIT;
            active_xoff_thr_q <= RESET_XOFF_THR;
            active_xon_thr_q <= RESET_XON_THR;
            active_alpha_q <= RESET_ALPHA;
            active_pool_q <= RESET_POOL;
            active_lossless_q <= RESET_LOSSLESS;
          end else if (commit[port]) begin
            active_min_limit_q <= shadow_min_limit_q;
            active_hdrm_limit_q <= shadow_hdrm_limit_q;
            active_xoff_thr_q <= shadow_xoff_thr_q;
            active_xon_thr_q <= shadow_xon_thr_q;
            active_alpha_q <= shadow_alpha_q;
            active_pool_q <= shadow_pool_q;
            active_lossless_q <= shadow_lossless_q;
          end
        end

        assign shadow_min_limit[PG*CNT_W+:CNT_W] = shadow_min_limit_q;
        assign shadow_hdrm_limit[PG*CNT_W+:CNT_W] = shadow_hdrm_limit_q;
        assign shadow_xoff_thr[PG*CNT_W+:CNT_W] = shadow_xoff_thr_q;
        assign shadow_xon_thr[PG*CNT_W+:CNT_W] = shadow_xon_thr_q;
        assign shadow_alpha[PG*ALPHA_W+:ALPHA_W] = shadow_alpha_q;
        assign shadow_pool[PG*POOL_W+:POOL_W] = shadow_pool_q;
        assign shadow_lossless[PG] = shadow_lossless_q;

        assign cfg_min_limit[PG*CNT_W+:CNT_W] = active_min_limit_q;
        assign cfg_hdrm_limit[PG*CNT_W+:CNT_W] = active_hdrm_limit_q;
        assign cfg_xoff_thr[PG*CNT_W+:CNT_W] = active_xoff_thr_q;
        assign cfg_xon_thr[PG*CNT_W+:CNT_W] = active_xon_thr_q;
        assign cfg_alpha[PG*ALPHA_W+:ALPHA_W] = active_alpha_q;
        assign cfg_pool[PG*POOL_W+:POOL_W] = active_pool_q;
        assign cfg_lossless[PG] = active_lossless_q;
      end
    end
  endgenerate

endmodule
