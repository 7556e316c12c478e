module slb_csr_ecn (
  clk,
  rst_n,
  wr_queue,
  wr_field,
  wr_enable,
  wr_data,
  wr_mask,
  commit,
  rd_queue,
  rd_field,
  rd_active,
  rd_data,
  cfg_ecn_kmin,
  cfg_ecn_kmax,
  cfg_ecn_pmax,
  cfg_ecn_slope
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"

  // reset values of a parameter set, which mark nothing
  localparam [CNT_W-1:0] RESET_KMIN = 16'hFFFF;
  localparam [CNT_W-1:0] RESET_KMAX = 16'hFFFF;
  localparam [ECN_PROB_W-1:0] RESET_PMAX = 16'd0;
  localparam [CNT_W-1:0] RESET_SLOPE = 16'd0;

  input wire clk;
  input wire rst_n;

  // shadow write port
  input wire [QUEUE_W-1:0] wr_queue;
  input wire [ECN_FIELD_W-1:0] wr_field;
  input wire wr_enable;
  input wire [CNT_W-1:0] wr_data;
  input wire [CNT_W-1:0] wr_mask;

  // shadow to active copy, one bit per port
  input wire [NUM_PORTS-1:0] commit;

  // read port of the first access clock
  input wire [QUEUE_W-1:0] rd_queue;
  input wire [ECN_FIELD_W-1:0] rd_field;
  input wire rd_active;
  output reg [CNT_W-1:0] rd_data;

  output wire [NUM_QUEUES*CNT_W-1:0] cfg_ecn_kmin;
  output wire [NUM_QUEUES*CNT_W-1:0] cfg_ecn_kmax;
  output wire [NUM_QUEUES*ECN_PROB_W-1:0] cfg_ecn_pmax;
  output wire [NUM_QUEUES*CNT_W-1:0] cfg_ecn_slope;

  wire [NUM_QUEUES*CNT_W-1:0] shadow_kmin;
  wire [NUM_QUEUES*CNT_W-1:0] shadow_kmax;
  wire [NUM_QUEUES*ECN_PROB_W-1:0] shadow_pmax;
  wire [NUM_QUEUES*CNT_W-1:0] shadow_slope;

  genvar port;
  genvar tc;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      for (tc = 0; tc < NUM_PRIOS; tc = tc + 1) begin : g_tc
        localparam QUEUE = port * NUM_PRIOS + tc;

        wire queue_sel = wr_enable && ({{(32 - QUEUE_W) {1'b0}}, wr_queue} == QUEUE);

        reg [CNT_W-1:0] shadow_kmin_q;
        reg [CNT_W-1:0] shadow_kmax_q;
        reg [ECN_PROB_W-1:0] shadow_pmax_q;
        reg [CNT_W-1:0] shadow_slope_q;

        reg [CNT_W-1:0] active_kmin_q;
        reg [CNT_W-1:0] active_kmax_q;
        reg [ECN_PROB_W-1:0] active_pmax_q;
        reg [CNT_W-1:0] active_slope_q;

        // shadow bank
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            shadow_kmin_q  <= RESET_KMIN;
            shadow_kmax_q  <= RESET_KMAX;
            shadow_pmax_q  <= RESET_PMAX;
            shadow_slope_q <= RESET_SLOPE;
          end else if (queue_sel) begin
            case (wr_field)
              ECN_FIELD_KMIN: shadow_kmin_q <= (shadow_kmin_q & ~wr_mask) | wr_data;
              ECN_FIELD_KMAX: shadow_kmax_q <= (shadow_kmax_q & ~wr_mask) | wr_data;
              ECN_FIELD_PMAX: shadow_pmax_q <= (shadow_pmax_q & ~wr_mask) | wr_data;
              default: shadow_slope_q <= (shadow_slope_q & ~wr_mask) | wr_data;
            endcase
          end
        end

        // active bank
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            active_kmin_q  <= RESET_KMIN;
            active_kmax_q  <= RESET_KMAX;
            active_pmax_q  <= RESET_PMAX;
            active_slope_q <= RESET_SLOPE;
          end else if (commit[port]) begin
            active_kmin_q  <= shadow_kmin_q;
            active_kmax_q  <= shadow_kmax_q;
            active_pmax_q  <= shadow_pmax_q;
            active_slope_q <= shadow_slope_q;
          end
        end

        assign shadow_kmin[QUEUE*CNT_W+:CNT_W] = shadow_kmin_q;
        assign shadow_kmax[QUEUE*CNT_W+:CNT_W] = shadow_kmax_q;
        assign shadow_pmax[QUEUE*ECN_PROB_W+:ECN_PROB_W] = shadow_pmax_q;
        assign shadow_slope[QUEUE*CNT_W+:CNT_W] = shadow_slope_q;

        assign cfg_ecn_kmin[QUEUE*CNT_W+:CNT_W] = active_kmin_q;
        assign cfg_ecn_kmax[QUEUE*CNT_W+:CNT_W] = active_kmax_q;
        assign cfg_ecn_pmax[QUEUE*ECN_PROB_W+:ECN_PROB_W] = active_pmax_q;
        assign cfg_ecn_slope[QUEUE*CNT_W+:CNT_W] = active_slope_q;
      end
    end
  endgenerate

  // register read
  always @* begin
    case (rd_field)
      ECN_FIELD_KMIN: begin
        rd_data = rd_active ? cfg_ecn_kmin[rd_queue*CNT_W+:CNT_W]
          : shadow_kmin[rd_queue*CNT_W+:CNT_W];
      end
      ECN_FIELD_KMAX: begin
        rd_data = rd_active ? cfg_ecn_kmax[rd_queue*CNT_W+:CNT_W]
          : shadow_kmax[rd_queue*CNT_W+:CNT_W];
      end
      ECN_FIELD_PMAX: begin
        rd_data = rd_active ? cfg_ecn_pmax[rd_queue*ECN_PROB_W+:ECN_PROB_W]
          : shadow_pmax[rd_queue*ECN_PROB_W+:ECN_PROB_W];
      end
      default: begin
        rd_data = rd_active ? cfg_ecn_slope[rd_queue*CNT_W+:CNT_W]
          : shadow_slope[rd_queue*CNT_W+:CNT_W];
      end
    endcase
  end

endmodule
