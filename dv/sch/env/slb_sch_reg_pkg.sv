// register map of the scheduler, from the shared definitions at the testbench size
package slb_sch_reg_pkg;
  localparam int NUM_PORTS = `SLB_NUM_PORTS;
  localparam int NUM_PRIOS = `SLB_NUM_PRIOS;
`include "slb_sch_defs.vh"

  function automatic bit [15:0] port_reg(int port, bit [15:0] offset);
    return ADDR_PORT_BASE + 16'(port) * PORT_STRIDE + offset;
  endfunction

  function automatic bit [15:0] queue_reg(int queue, bit [15:0] offset);
    return ADDR_QUEUE_BASE + 16'(queue) * QUEUE_STRIDE + offset;
  endfunction

  // kind 0 normal grants, 1 discard grants, 2 reported bytes
  function automatic bit [15:0] stat_reg(int kind, int queue);
    bit [15:0] base;
    case (kind)
      0: base = ADDR_STAT_NORMAL;
      1: base = ADDR_STAT_DISCARD;
      default: base = ADDR_STAT_BYTES;
    endcase
    return base + 16'(queue) * 16'd4;
  endfunction

  // rate in bytes per clock, 8 integer and 16 fraction bits
  function automatic bit [23:0] rate_field(real bytes_per_clock);
    real scaled = bytes_per_clock * 65536.0;
    if (scaled > 16777215.0) scaled = 16777215.0;
    if (scaled < 0.0) scaled = 0.0;
    return 24'(longint'(scaled));
  endfunction

  // a line rate in Gb/s at 480 MHz, as a rate field
  function automatic bit [23:0] rate_gbps(real gbps);
    return rate_field(gbps * 1.0e9 / 8.0 / 480.0e6);
  endfunction
endpackage
