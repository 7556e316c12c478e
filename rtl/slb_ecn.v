module slb_ecn (
  clk,
  rst_n,
  ready,
  rel_pre_queue,
  rel_deq_valid,
  rel_deq_depth,
  rel_deq_ect,
  rel_deq_discard,
  cfg_ecn_kmin,
  cfg_ecn_kmax,
  cfg_ecn_pmax,
  cfg_ecn_slope,
  ce
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ready;

  // release lanes, queue at presentation t and the dequeue at t+4
  input wire [NUM_LANES*QUEUE_W-1:0] rel_pre_queue;
  input wire [NUM_LANES-1:0] rel_deq_valid;
  input wire [NUM_LANES*CNT_W-1:0] rel_deq_depth;
  input wire [NUM_LANES-1:0] rel_deq_ect;
  input wire [NUM_LANES-1:0] rel_deq_discard;

  // active per-queue parameters
  input wire [NUM_QUEUES*CNT_W-1:0] cfg_ecn_kmin;
  input wire [NUM_QUEUES*CNT_W-1:0] cfg_ecn_kmax;
  input wire [NUM_QUEUES*ECN_PROB_W-1:0] cfg_ecn_pmax;
  input wire [NUM_QUEUES*CNT_W-1:0] cfg_ecn_slope;

  // mark of the release response at t+6
  output wire [NUM_LANES-1:0] ce;

  // (d - Kmin) x Slope is taken as d x Slope - Kmin x Slope, so no carry chain
  // stands in front of the tree in E5; Kmin x Slope is formed while the depth
  // is still in the release pipeline
  localparam PROD_W = 2 * CNT_W;
  localparam MARGIN_W = PROD_W + 2;

  // one lfsr step is a right shift with the polynomial folded in on a one out
  function [ECN_LFSR_W-1:0] lfsr_advance;
    input [ECN_LFSR_W-1:0] value;
    integer step;
    begin
      lfsr_advance = value;
      for (step = 0; step < ECN_LFSR_STEPS; step = step + 1) begin
        if (lfsr_advance[0]) begin
          lfsr_advance = (lfsr_advance >> 1) ^ ECN_LFSR_POLY;
        end else begin
          lfsr_advance = lfsr_advance >> 1;
        end
      end
    end
  endfunction

  genvar lane;
  genvar row;

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      localparam [ECN_LFSR_W-1:0] SEED = ECN_LFSR_SEEDS[lane*ECN_LFSR_W+:ECN_LFSR_W];

      wire [QUEUE_W-1:0] queue = rel_pre_queue[lane*QUEUE_W+:QUEUE_W];

      // draw lfsr, held at its seed until the first clock with ready
      reg [ECN_LFSR_W-1:0] ecn_lfsr_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ecn_lfsr_q <= SEED;
        end else if (ready) begin
          ecn_lfsr_q <= lfsr_advance(ecn_lfsr_q);
        end
      end

      // E1, clock t: parameters of the active bank and the draw
      wire [CNT_W-1:0] ecn_kmin_c1 = cfg_ecn_kmin[queue*CNT_W+:CNT_W];
      wire [CNT_W-1:0] ecn_kmax_c1 = cfg_ecn_kmax[queue*CNT_W+:CNT_W];
      wire [ECN_PROB_W-1:0] ecn_pmax_c1 = cfg_ecn_pmax[queue*ECN_PROB_W+:ECN_PROB_W];
      wire [CNT_W-1:0] ecn_slope_c1 = cfg_ecn_slope[queue*CNT_W+:CNT_W];
      wire [ECN_PROB_W-1:0] ecn_draw_c1 = ecn_lfsr_q[ECN_PROB_W-1:0];

      reg [CNT_W-1:0] ecn_kmin_r1;
      reg [CNT_W-1:0] ecn_kmax_r1;
      reg [ECN_PROB_W-1:0] ecn_pmax_r1;
      reg [CNT_W-1:0] ecn_slope_r1;
      reg [ECN_PROB_W-1:0] ecn_draw_r1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ecn_kmin_r1  <= {CNT_W{1'b0}};
          ecn_kmax_r1  <= {CNT_W{1'b0}};
          ecn_pmax_r1  <= {ECN_PROB_W{1'b0}};
          ecn_slope_r1 <= {CNT_W{1'b0}};
          ecn_draw_r1  <= {ECN_PROB_W{1'b0}};
        end else begin
          ecn_kmin_r1  <= ecn_kmin_c1;
          ecn_kmax_r1  <= ecn_kmax_c1;
          ecn_pmax_r1  <= ecn_pmax_c1;
          ecn_slope_r1 <= ecn_slope_c1;
          ecn_draw_r1  <= ecn_draw_c1;
        end
      end

      // E2, clock t+1: r < min(Pmax, q) is split into r < Pmax, taken here, and
      // r < q, taken in E6; Kmin x Slope reduced to two rows
      wire ecn_below_pmax_c2 = ecn_draw_r1 < ecn_pmax_r1;
      wire [CNT_W*PROD_W-1:0] ecn_offset_rows_c2;
      wire [PROD_W-1:0] ecn_offset_sum_c2;
      wire [PROD_W-1:0] ecn_offset_carry_c2;

      for (row = 0; row < CNT_W; row = row + 1) begin : g_offset_row
        assign ecn_offset_rows_c2[row*PROD_W+:PROD_W] =
          {{CNT_W{1'b0}}, ecn_kmin_r1 & {CNT_W{ecn_slope_r1[row]}}} << row;
      end

      slb_csa #(
        .NUM_TERMS(CNT_W),
        .WIDTH(PROD_W)
      ) u_offset_csa (
        .terms(ecn_offset_rows_c2),
        .sum  (ecn_offset_sum_c2),
        .carry(ecn_offset_carry_c2)
      );

      reg [PROD_W-1:0] ecn_offset_sum_r2;
      reg [PROD_W-1:0] ecn_offset_carry_r2;
      reg [CNT_W-1:0] ecn_kmin_r2;
      reg [CNT_W-1:0] ecn_kmax_r2;
      reg [CNT_W-1:0] ecn_slope_r2;
      reg [ECN_PROB_W-1:0] ecn_draw_r2;
      reg ecn_below_pmax_r2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ecn_offset_sum_r2 <= {PROD_W{1'b0}};
          ecn_offset_carry_r2 <= {PROD_W{1'b0}};
          ecn_kmin_r2 <= {CNT_W{1'b0}};
          ecn_kmax_r2 <= {CNT_W{1'b0}};
          ecn_slope_r2 <= {CNT_W{1'b0}};
          ecn_draw_r2 <= {ECN_PROB_W{1'b0}};
          ecn_below_pmax_r2 <= 1'b0;
        end else begin
          ecn_offset_sum_r2 <= ecn_offset_sum_c2;
          ecn_offset_carry_r2 <= ecn_offset_carry_c2;
          ecn_kmin_r2 <= ecn_kmin_r1;
          ecn_kmax_r2 <= ecn_kmax_r1;
          ecn_slope_r2 <= ecn_slope_r1;
          ecn_draw_r2 <= ecn_draw_r1;
          ecn_below_pmax_r2 <= ecn_below_pmax_c2;
        end
      end

      // E3, clock t+2: Kmin x Slope in binary; E4 waits for the depth
      wire [PROD_W-1:0] ecn_offset_c3 = ecn_offset_sum_r2 + ecn_offset_carry_r2;

      reg [PROD_W-1:0] ecn_offset_r3;
      reg [CNT_W-1:0] ecn_kmin_r3;
      reg [CNT_W-1:0] ecn_kmax_r3;
      reg [CNT_W-1:0] ecn_slope_r3;
      reg [ECN_PROB_W-1:0] ecn_draw_r3;
      reg ecn_below_pmax_r3;
      reg [PROD_W-1:0] ecn_offset_r4;
      reg [CNT_W-1:0] ecn_kmin_r4;
      reg [CNT_W-1:0] ecn_kmax_r4;
      reg [CNT_W-1:0] ecn_slope_r4;
      reg [ECN_PROB_W-1:0] ecn_draw_r4;
      reg ecn_below_pmax_r4;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ecn_offset_r3 <= {PROD_W{1'b0}};
          ecn_kmin_r3 <= {CNT_W{1'b0}};
          ecn_kmax_r3 <= {CNT_W{1'b0}};
          ecn_slope_r3 <= {CNT_W{1'b0}};
          ecn_draw_r3 <= {ECN_PROB_W{1'b0}};
          ecn_below_pmax_r3 <= 1'b0;
          ecn_offset_r4 <= {PROD_W{1'b0}};
          ecn_kmin_r4 <= {CNT_W{1'b0}};
          ecn_kmax_r4 <= {CNT_W{1'b0}};
          ecn_slope_r4 <= {CNT_W{1'b0}};
          ecn_draw_r4 <= {ECN_PROB_W{1'b0}};
          ecn_below_pmax_r4 <= 1'b0;
        end else begin
          ecn_offset_r3 <= ecn_offset_c3;
          ecn_kmin_r3 <= ecn_kmin_r2;
          ecn_kmax_r3 <= ecn_kmax_r2;
          ecn_slope_r3 <= ecn_slope_r2;
          ecn_draw_r3 <= ecn_draw_r2;
          ecn_below_pmax_r3 <= ecn_below_pmax_r2;
          ecn_offset_r4 <= ecn_offset_r3;
          ecn_kmin_r4 <= ecn_kmin_r3;
          ecn_kmax_r4 <= ecn_kmax_r3;
          ecn_slope_r4 <= ecn_slope_r3;
          ecn_draw_r4 <= ecn_draw_r3;
          ecn_below_pmax_r4 <= ecn_below_pmax_r3;
        end
      end

      // E5, clock t+4: depth against Kmin and Kmax, and d x Slope less Kmin x Slope
      // reduced to two rows; the inverted offset row is one short, and E6 adds the one
      wire [CNT_W-1:0] depth = rel_deq_depth[lane*CNT_W+:CNT_W];
      wire ecn_ramp_c5 = depth >= ecn_kmin_r4 && ecn_below_pmax_r4;
      wire ecn_full_c5 = depth >= ecn_kmax_r4;
      wire ecn_capable_c5 = rel_deq_valid[lane] && rel_deq_ect[lane] && !rel_deq_discard[lane];
      wire [(CNT_W+1)*MARGIN_W-1:0] ecn_rows_c5;
      wire [MARGIN_W-1:0] ecn_sum_c5;
      wire [MARGIN_W-1:0] ecn_carry_c5;

      for (row = 0; row < CNT_W; row = row + 1) begin : g_row
        assign ecn_rows_c5[row*MARGIN_W+:MARGIN_W] =
          {{(MARGIN_W - CNT_W) {1'b0}}, depth & {CNT_W{ecn_slope_r4[row]}}} << row;
      end

      assign ecn_rows_c5[CNT_W*MARGIN_W+:MARGIN_W] = ~{2'b00, ecn_offset_r4};

      slb_csa #(
        .NUM_TERMS(CNT_W + 1),
        .WIDTH(MARGIN_W)
      ) u_csa (
        .terms(ecn_rows_c5),
        .sum  (ecn_sum_c5),
        .carry(ecn_carry_c5)
      );

      reg [MARGIN_W-1:0] ecn_sum_r5;
      reg [MARGIN_W-1:0] ecn_carry_r5;
      reg [ECN_PROB_W-1:0] ecn_draw_r5;
      reg ecn_ramp_r5;
      reg ecn_full_r5;
      reg ecn_capable_r5;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ecn_sum_r5 <= {MARGIN_W{1'b0}};
          ecn_carry_r5 <= {MARGIN_W{1'b0}};
          ecn_draw_r5 <= {ECN_PROB_W{1'b0}};
          ecn_ramp_r5 <= 1'b0;
          ecn_full_r5 <= 1'b0;
          ecn_capable_r5 <= 1'b0;
        end else begin
          ecn_sum_r5 <= ecn_sum_c5;
          ecn_carry_r5 <= ecn_carry_c5;
          ecn_draw_r5 <= ecn_draw_r4;
          ecn_ramp_r5 <= ecn_ramp_c5;
          ecn_full_r5 <= ecn_full_c5;
          ecn_capable_r5 <= ecn_capable_c5;
        end
      end

      // E6, clock t+5: r < (product >> 8) is product - (r + 1) x 2^8 >= 0, where
      // -(r + 1) is ~r and the low byte carries the one owed by E5; the rows are
      // modulo 2^34, which holds every value in the ramp from -2^24 to 2^32
      wire [MARGIN_W-1:0] ecn_margin_c6 = ecn_sum_r5 + ecn_carry_r5 + {
        {(MARGIN_W - ECN_PROB_W - ECN_SLOPE_SHIFT) {1'b1}},
        ~ecn_draw_r5,
        {(ECN_SLOPE_SHIFT - 1) {1'b0}},
        1'b1
      };
      wire ecn_hit_c6 = ecn_ramp_r5 && !ecn_margin_c6[MARGIN_W-1];

      reg ecn_ce_r6;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ecn_ce_r6 <= 1'b0;
        end else begin
          ecn_ce_r6 <= ecn_capable_r5 && (ecn_full_r5 || ecn_hit_c6);
        end
      end

      assign ce[lane] = ecn_ce_r6;
    end
  endgenerate

endmodule
