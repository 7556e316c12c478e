module slb_counter_read_checker (
  clk,
  rst_n,
  paddr,
  psel,
  penable,
  pwrite,
  pready,
  prdata,
  pslverr,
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
  input logic [APB_ADDR_W-1:0] paddr;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic pready;
  input logic [APB_DATA_W-1:0] prdata;
  input logic pslverr;
  input logic [NUM_PGS*CNT_W-1:0] pg_min;
  input logic [NUM_PGS*CNT_W-1:0] pg_shared;
  input logic [NUM_PGS*CNT_W-1:0] pg_hdrm;
  input logic [NUM_PGS*CNT_W-1:0] pg_ghdrm;
  input logic [NUM_PGS*POOL_W-1:0] pg_pool;
  input logic [NUM_QUEUES*CNT_W-1:0] q_depth;
  input logic [NUM_POOLS*CNT_W-1:0] pool_used;
  input logic [CNT_W-1:0] ghdrm_used;
  input logic [CNT_W-1:0] total;

  // counter registers of the specification
  localparam logic [APB_ADDR_W-1:0] ADDR_PG_COUNTERS = 16'h8000;
  localparam logic [APB_ADDR_W-1:0] ADDR_Q_DEPTH = 16'h9000;
  localparam logic [APB_ADDR_W-1:0] ADDR_POOL_USED = 16'h9400;
  localparam logic [APB_ADDR_W-1:0] ADDR_GHDRM_USED = 16'h9420;
  localparam logic [APB_ADDR_W-1:0] ADDR_TOTAL = 16'h9428;

  // expected value of a counter read at this clock
  logic [APB_ADDR_W-1:0] address;
  logic [APB_ADDR_W-1:0] offset;
  logic hit;
  logic [APB_DATA_W-1:0] value;

  always_comb begin
    int pg;
    address = {paddr[APB_ADDR_W-1:2], 2'b00};
    hit = 1'b0;
    value = '0;
    offset = address - ADDR_PG_COUNTERS;
    pg = int'(offset) / 'h20;
    if (address >= ADDR_PG_COUNTERS && int'(offset) < NUM_PGS * 'h20 && offset[4:0] <= 5'h10) begin
      hit = 1'b1;
      case (offset[4:0])
        5'h00: value = APB_DATA_W'(pg_min[pg*CNT_W+:CNT_W]);
        5'h04: value = APB_DATA_W'(pg_shared[pg*CNT_W+:CNT_W]);
        5'h08: value = APB_DATA_W'(pg_hdrm[pg*CNT_W+:CNT_W]);
        5'h0C: value = APB_DATA_W'(pg_ghdrm[pg*CNT_W+:CNT_W]);
        default: value = APB_DATA_W'(pg_pool[pg*POOL_W+:POOL_W]);
      endcase
    end
    offset = address - ADDR_Q_DEPTH;
    if (address >= ADDR_Q_DEPTH && int'(offset) < NUM_QUEUES * 8 && offset[2:0] == 3'd0) begin
      hit = 1'b1;
      value = APB_DATA_W'(q_depth[int'(offset) / 8*CNT_W+:CNT_W]);
    end
    offset = address - ADDR_POOL_USED;
    if (address >= ADDR_POOL_USED && int'(offset) < NUM_POOLS * 8 && offset[2:0] == 3'd0) begin
      hit = 1'b1;
      value = APB_DATA_W'(pool_used[int'(offset) / 8*CNT_W+:CNT_W]);
    end
    if (address == ADDR_GHDRM_USED) begin
      hit = 1'b1;
      value = APB_DATA_W'(ghdrm_used);
    end
    if (address == ADDR_TOTAL) begin
      hit = 1'b1;
      value = APB_DATA_W'(total);
    end
  end

  // A read returns the value of its first access clock, which is the clock
  // before pready, because every transfer has exactly one wait state.
  logic read_hit_q;
  logic [APB_DATA_W-1:0] expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_hit_q <= 1'b0;
      expected_q <= '0;
    end else begin
      read_hit_q <= psel && penable && !pwrite && !pready && hit;
      expected_q <= value;
    end
  end

  a_counter_read: assert property (@(posedge clk)
    !rst_n || !(read_hit_q && pready) || (prdata == expected_q && !pslverr))
    else $error("counter read at 0x%04h returned 0x%0h, cells admitted less released give 0x%0h",
                $sampled(address), $sampled(prdata), $sampled(expected_q));

`ifndef FORMAL
  a_counter_read_sva: assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pwrite && !pready && hit ##1 pready |->
    prdata == $past(value) && !pslverr)
    else $error("counter read at 0x%04h differs from the committed state", $sampled(address));
`endif
endmodule
