module slb_pfcrx (
  clk,
  rst_n,
  ready,
  rx_tvalid,
  rx_tready,
  rx_tdata,
  rx_tkeep,
  rx_tlast,
  rx_tuser,
  cfg_port_en,
  cfg_rx_mode,
  tick_yield,
  tick_phase,
  paused,
  evt_valid,
  evt_port,
  evt_reason,
  evt_pause
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ready;

  // mac control frames
  input wire rx_tvalid;
  output wire rx_tready;
  input wire [RX_DATA_W-1:0] rx_tdata;
  input wire [RX_KEEP_W-1:0] rx_tkeep;
  input wire rx_tlast;
  input wire [RX_USER_W-1:0] rx_tuser;

  // settings and quantum tick
  input wire [NUM_PORTS-1:0] cfg_port_en;
  input wire [NUM_PORTS*RX_MODE_W-1:0] cfg_rx_mode;
  input wire [YIELD_W-1:0] tick_yield;
  input wire [FRAC_W-1:0] tick_phase;

  // pause state of each egress queue
  output wire [NUM_QUEUES-1:0] paused;

  // frame acting in this clock
  output wire evt_valid;
  output wire [PORT_W-1:0] evt_port;
  output wire [RX_REASON_W-1:0] evt_reason;
  output wire evt_pause;

  // body not written yet
  assign rx_tready = 1'b0;
  assign paused = {NUM_QUEUES{1'b0}};
  assign evt_valid = 1'b0;
  assign evt_port = {PORT_W{1'b0}};
  assign evt_reason = RX_REASON_NONE;
  assign evt_pause = 1'b0;

endmodule
