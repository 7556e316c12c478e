module slb_sch_csr_stat (
  clk,
  rst_n,
  inc,
  load,
  load_strb,
  load_data,
  count,
  pending
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  parameter INC_W = 2;
  `include "slb_sch_defs.vh"

  input wire clk;
  input wire rst_n;

  // events of this clock
  input wire [INC_W-1:0] inc;

  // write or clear completing in this clock
  input wire load;
  input wire [APB_STRB_W-1:0] load_strb;
  input wire [STAT_W-1:0] load_data;

  // the statistic is count + pending
  output wire [STAT_W-1:0] count;
  output wire [INC_W-1:0] pending;

  reg [STAT_W-1:0] count_q;
  reg [INC_W-1:0] pending_q;

  // The events are held one clock before they join the count, so the add
  // starts at flops and the late event buses see one flop. A read adds the
  // held events to the count, and a write replaces bytes of that sum.
  wire [INC_W:0] low_sum = {1'b0, count_q[INC_W-1:0]} + {1'b0, pending_q};

  // The upper bits pick their increment on the carry out of the low bits.
  // The increment is kept whole, because synthesis otherwise chains it
  // behind the carry.
  (* keep *)
  wire [STAT_W-INC_W-1:0] high_up = count_q[STAT_W-1:INC_W] + 1'b1;
  wire [STAT_W-INC_W-1:0] high_sum = low_sum[INC_W] ? high_up : count_q[STAT_W-1:INC_W];
  wire [STAT_W-1:0] sum = {high_sum, low_sum[INC_W-1:0]};

  reg [STAT_W-1:0] count_next;
  integer byte_index;

  always @* begin
    for (byte_index = 0; byte_index < APB_STRB_W; byte_index = byte_index + 1) begin
      count_next[byte_index*8+:8] = (load && load_strb[byte_index])
        ? load_data[byte_index*8+:8]
        : sum[byte_index*8+:8];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q   <= {STAT_W{1'b0}};
      pending_q <= {INC_W{1'b0}};
    end else begin
      count_q   <= count_next;
      pending_q <= inc;
    end
  end

  assign count   = count_q;
  assign pending = pending_q;

endmodule
