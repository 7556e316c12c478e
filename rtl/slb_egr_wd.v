module slb_egr_wd (
  clk,
  rst_n,
  ready,
  paused,
  queued,
  cfg_port_en,
  cfg_wd_en,
  cfg_wd_tick,
  cfg_wd_limit,
  cfg_wd_restore,
  recover,
  evt_storm
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"

  localparam [WD_W-1:0] WD_ONE = {{(WD_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;
  input wire ready;

  // queue state in this clock
  input wire [NUM_QUEUES-1:0] paused;
  input wire [NUM_QUEUES-1:0] queued;

  // settings
  input wire [NUM_PORTS-1:0] cfg_port_en;
  input wire cfg_wd_en;
  input wire [WD_W-1:0] cfg_wd_tick;
  input wire [WD_W-1:0] cfg_wd_limit;
  input wire [WD_W-1:0] cfg_wd_restore;

  // recovery in this clock, storms of the previous clock
  output wire [NUM_QUEUES-1:0] recover;
  output wire [NUM_QUEUES-1:0] evt_storm;

  // coarse tick
  reg [WD_W-1:0] wd_tick_count_w1;
  wire wd_tick_w1;
  reg [WD_W-1:0] wd_tick_next_w1;

  assign wd_tick_w1 = ready && wd_tick_count_w1 == {WD_W{1'b0}};

  // the count stops at zero until ready, so the first tick comes with ready
  always @(*) begin
    if (wd_tick_w1) begin
      wd_tick_next_w1 = (cfg_wd_tick == {WD_W{1'b0}}) ? {WD_W{1'b0}} : cfg_wd_tick - WD_ONE;
    end else if (wd_tick_count_w1 != {WD_W{1'b0}}) begin
      wd_tick_next_w1 = wd_tick_count_w1 - WD_ONE;
    end else begin
      wd_tick_next_w1 = {WD_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_tick_count_w1 <= {WD_W{1'b0}};
    end else begin
      wd_tick_count_w1 <= wd_tick_next_w1;
    end
  end

  // watch + 1 >= WD_LIMIT, with the subtraction shared by every queue
  wire wd_limit_zero_w1;
  wire [WD_W-1:0] wd_limit_less_w1;

  assign wd_limit_zero_w1 = cfg_wd_limit == {WD_W{1'b0}};
  assign wd_limit_less_w1 = cfg_wd_limit - WD_ONE;

  // watch and recovery counts
  reg [NUM_QUEUES-1:0] wd_storm_w2;
  wire [NUM_QUEUES-1:0] wd_storm_w1;
  genvar queue;

  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      reg [WD_W-1:0] watch_w1;
      reg [WD_W-1:0] restore_w1;
      reg [WD_W-1:0] watch_next;
      reg [WD_W-1:0] restore_next;
      wire armed;
      wire recovering;
      wire stalled;
      wire limit_hit;

      assign armed = cfg_port_en[queue/NUM_PRIOS] && cfg_wd_en;
      assign recovering = restore_w1 != {WD_W{1'b0}};
      assign stalled = paused[queue] && queued[queue];
      assign limit_hit = wd_limit_zero_w1 || watch_w1 >= wd_limit_less_w1;
      assign wd_storm_w1[queue] = armed && !recovering && stalled && wd_tick_w1 && limit_hit;

      always @(*) begin
        watch_next = watch_w1;
        restore_next = restore_w1;
        if (!armed) begin
          watch_next = {WD_W{1'b0}};
          restore_next = {WD_W{1'b0}};
        end else if (recovering) begin
          watch_next = {WD_W{1'b0}};
          if (wd_tick_w1) begin
            restore_next = restore_w1 - WD_ONE;
          end
        end else if (!stalled) begin
          watch_next = {WD_W{1'b0}};
        end else if (wd_tick_w1) begin
          if (limit_hit) begin
            watch_next = {WD_W{1'b0}};
            restore_next = cfg_wd_restore;
          end else begin
            watch_next = watch_w1 + WD_ONE;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          watch_w1 <= {WD_W{1'b0}};
          restore_w1 <= {WD_W{1'b0}};
        end else begin
          watch_w1 <= watch_next;
          restore_w1 <= restore_next;
        end
      end

      assign recover[queue] = recovering;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_storm_w2 <= {NUM_QUEUES{1'b0}};
    end else begin
      wd_storm_w2 <= wd_storm_w1;
    end
  end

  assign evt_storm = wd_storm_w2;

endmodule
