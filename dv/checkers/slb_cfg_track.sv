module slb_cfg_track (
  clk,
  rst_n,
  paddr,
  psel,
  penable,
  pwrite,
  pwdata,
  pstrb,
  pready,
  pslverr,
  port_enabled,
  pause_time,
  min_limit,
  xoff_thr,
  xon_thr,
  active_pool,
  lossless
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [APB_ADDR_W-1:0] paddr;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [APB_DATA_W-1:0] pwdata;
  input logic [APB_STRB_W-1:0] pstrb;
  input logic pready;
  input logic pslverr;
  output logic [NUM_PORTS-1:0] port_enabled;
  output logic [TIME_W-1:0] pause_time;
  output logic [NUM_PGS*CNT_W-1:0] min_limit;
  output logic [NUM_PGS*CNT_W-1:0] xoff_thr;
  output logic [NUM_PGS*CNT_W-1:0] xon_thr;
  output logic [NUM_PGS*POOL_W-1:0] active_pool;
  output logic [NUM_PGS-1:0] lossless;

  // register map of the specification
  localparam logic [APB_ADDR_W-1:0] ADDR_PORT_MODE = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] ADDR_PORT_ENABLE = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] ADDR_PAUSE_TIME = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] ADDR_SHADOW = 16'h1000;
  localparam int BANK_PORT_BYTES = 'h200;
  localparam int BANK_PRIO_BYTES = 'h20;
  localparam logic [4:0] OFFSET_MIN_LIMIT = 5'h00;
  localparam logic [4:0] OFFSET_XOFF_THR = 5'h08;
  localparam logic [4:0] OFFSET_XON_THR = 5'h0C;
  localparam logic [4:0] OFFSET_PG_CFG = 5'h10;

  // reset values
  localparam logic [CNT_W-1:0] MIN_LIMIT_RESET = 16'd32;
  localparam logic [CNT_W-1:0] XOFF_THR_RESET = 16'd512;
  localparam logic [CNT_W-1:0] XON_THR_RESET = 16'd256;
  localparam logic [TIME_W-1:0] PAUSE_TIME_RESET = 16'hFFFF;

  // write decode
  logic write_fire;
  logic [APB_ADDR_W-1:0] address;
  logic [APB_DATA_W-1:0] byte_mask;
  logic [APB_ADDR_W-1:0] bank_offset;
  logic shadow_hit;
  int shadow_pg;
  logic [4:0] shadow_field;

  always_comb begin
    write_fire = psel && penable && pready && pwrite && !pslverr;
    address = {paddr[APB_ADDR_W-1:2], 2'b00};
    for (int b = 0; b < APB_STRB_W; b++) byte_mask[b*8+:8] = {8{pstrb[b]}};
    bank_offset = address - ADDR_SHADOW;
    shadow_pg = int'(bank_offset) / BANK_PORT_BYTES * NUM_PRIOS +
                int'(bank_offset) % BANK_PORT_BYTES / BANK_PRIO_BYTES;
    shadow_field = bank_offset[4:0];
    shadow_hit = address >= ADDR_SHADOW &&
                 int'(bank_offset) < NUM_PORTS * BANK_PORT_BYTES &&
                 int'(bank_offset) % BANK_PORT_BYTES / BANK_PRIO_BYTES < NUM_PRIOS &&
                 bank_offset[8] == 1'b0;
  end

  function automatic logic [CNT_W-1:0] merge16(logic [CNT_W-1:0] old_value,
                                               logic [APB_DATA_W-1:0] data,
                                               logic [APB_DATA_W-1:0] mask);
    return (old_value & ~mask[CNT_W-1:0]) | (data[CNT_W-1:0] & mask[CNT_W-1:0]);
  endfunction

  // global registers
  logic [MODE_W-1:0] port_mode;
  logic [NUM_PORTS-1:0] port_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_mode <= MODE_16X50G;
      port_enable <= '1;
      pause_time <= PAUSE_TIME_RESET;
    end else if (write_fire) begin
      if (address == ADDR_PORT_MODE && pstrb[0]) port_mode <= pwdata[MODE_W-1:0];
      if (address == ADDR_PORT_ENABLE)
        port_enable <= (port_enable & ~byte_mask[NUM_PORTS-1:0]) |
                       (pwdata[NUM_PORTS-1:0] & byte_mask[NUM_PORTS-1:0]);
      if (address == ADDR_PAUSE_TIME) pause_time <= merge16(pause_time, pwdata, byte_mask);
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      case (port_mode)
        MODE_16X50G: port_enabled[p] = port_enable[p];
        MODE_8X100G: port_enabled[p] = port_enable[p] && p % 2 == 0;
        MODE_2X400G: port_enabled[p] = port_enable[p] && (p == 0 || p == 8);
        default: port_enabled[p] = 1'b0;
      endcase
    end
  end

  // shadow and active banks
  logic [NUM_PGS*CNT_W-1:0] shadow_min_limit;
  logic [NUM_PGS*CNT_W-1:0] shadow_xoff_thr;
  logic [NUM_PGS*CNT_W-1:0] shadow_xon_thr;
  logic [NUM_PGS*POOL_W-1:0] shadow_pool;
  logic [NUM_PGS-1:0] shadow_lossless;
  logic [NUM_PORTS-1:0] commit_ports;

  assign commit_ports = write_fire && address == ADDR_COMMIT ?
                        pwdata[NUM_PORTS-1:0] & byte_mask[NUM_PORTS-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int pg = 0; pg < NUM_PGS; pg++) begin
        shadow_min_limit[pg*CNT_W+:CNT_W] <= MIN_LIMIT_RESET;
        shadow_xoff_thr[pg*CNT_W+:CNT_W] <= XOFF_THR_RESET;
        shadow_xon_thr[pg*CNT_W+:CNT_W] <= XON_THR_RESET;
        min_limit[pg*CNT_W+:CNT_W] <= MIN_LIMIT_RESET;
        xoff_thr[pg*CNT_W+:CNT_W] <= XOFF_THR_RESET;
        xon_thr[pg*CNT_W+:CNT_W] <= XON_THR_RESET;
      end
      shadow_pool <= '0;
      shadow_lossless <= '0;
      active_pool <= '0;
      lossless <= '0;
    end else begin
      for (int pg = 0; pg < NUM_PGS; pg++) begin
        if (write_fire && shadow_hit && shadow_pg == pg) begin
          case (shadow_field)
            OFFSET_MIN_LIMIT:
              shadow_min_limit[pg*CNT_W+:CNT_W] <=
                merge16(shadow_min_limit[pg*CNT_W+:CNT_W], pwdata, byte_mask);
            OFFSET_XOFF_THR:
              shadow_xoff_thr[pg*CNT_W+:CNT_W] <=
                merge16(shadow_xoff_thr[pg*CNT_W+:CNT_W], pwdata, byte_mask);
            OFFSET_XON_THR:
              shadow_xon_thr[pg*CNT_W+:CNT_W] <=
                merge16(shadow_xon_thr[pg*CNT_W+:CNT_W], pwdata, byte_mask);
            OFFSET_PG_CFG: begin
              if (pstrb[0]) shadow_pool[pg*POOL_W+:POOL_W] <= pwdata[5:4];
              if (pstrb[1]) shadow_lossless[pg] <= pwdata[8];
            end
            default: ;
          endcase
        end
        if (commit_ports[pg/NUM_PRIOS]) begin
          min_limit[pg*CNT_W+:CNT_W] <= shadow_min_limit[pg*CNT_W+:CNT_W];
          xoff_thr[pg*CNT_W+:CNT_W] <= shadow_xoff_thr[pg*CNT_W+:CNT_W];
          xon_thr[pg*CNT_W+:CNT_W] <= shadow_xon_thr[pg*CNT_W+:CNT_W];
          active_pool[pg*POOL_W+:POOL_W] <= shadow_pool[pg*POOL_W+:POOL_W];
          lossless[pg] <= shadow_lossless[pg];
        end
      end
    end
  end
endmodule
