module slb_sch_csr_read (
  rd_port_sel,
  rd_port_hot,
  rd_port_word,
  rd_queue_sel,
  rd_stat_sel,
  rd_queue_hot,
  rd_queue_word,
  rd_stat_kind,
  cfg_p_shaper,
  cfg_p_rate,
  cfg_p_burst,
  p_bucket_bytes,
  cfg_dwrr,
  cfg_q_shaper,
  cfg_quantum,
  cfg_estimate,
  cfg_q_rate,
  cfg_q_burst,
  q_count,
  q_outstanding,
  q_cand_pkts,
  q_deficit,
  q_bucket_bytes,
  stat_normal,
  stat_discard,
  stat_bytes,
  pend_normal,
  pend_discard,
  pend_bytes,
  rd_data,
  rd_stat
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_sch_defs.vh"

  // word codes within a port's and a queue's registers
  localparam PORT_SLOT_LSB = $clog2(PORT_STRIDE);
  localparam QUEUE_SLOT_LSB = $clog2(QUEUE_STRIDE);
  localparam PORT_WORD_W = PORT_SLOT_LSB - 2;
  localparam QUEUE_WORD_W = QUEUE_SLOT_LSB - 2;
  localparam [PORT_WORD_W-1:0] WORD_PORT_SHAPER = PORT_SHAPER[PORT_SLOT_LSB-1:2];
  localparam [PORT_WORD_W-1:0] WORD_PORT_RATE = PORT_RATE[PORT_SLOT_LSB-1:2];
  localparam [PORT_WORD_W-1:0] WORD_PORT_BURST = PORT_BURST[PORT_SLOT_LSB-1:2];
  localparam [PORT_WORD_W-1:0] WORD_PORT_BUCKET = PORT_BUCKET[PORT_SLOT_LSB-1:2];
  localparam [QUEUE_WORD_W-1:0] WORD_Q_CFG = Q_CFG[QUEUE_SLOT_LSB-1:2];
  localparam [QUEUE_WORD_W-1:0] WORD_Q_QUANTUM = Q_QUANTUM[QUEUE_SLOT_LSB-1:2];
  localparam [QUEUE_WORD_W-1:0] WORD_Q_ESTIMATE = Q_ESTIMATE[QUEUE_SLOT_LSB-1:2];
  localparam [QUEUE_WORD_W-1:0] WORD_Q_RATE = Q_RATE[QUEUE_SLOT_LSB-1:2];
  localparam [QUEUE_WORD_W-1:0] WORD_Q_BURST = Q_BURST[QUEUE_SLOT_LSB-1:2];
  localparam [QUEUE_WORD_W-1:0] WORD_Q_STATE = Q_STATE[QUEUE_SLOT_LSB-1:2];
  localparam [QUEUE_WORD_W-1:0] WORD_Q_DEFICIT = Q_DEFICIT[QUEUE_SLOT_LSB-1:2];
  localparam [QUEUE_WORD_W-1:0] WORD_Q_BUCKET = Q_BUCKET[QUEUE_SLOT_LSB-1:2];

  // statistic kinds, in address order
  localparam [1:0] KIND_NORMAL = 2'd0;
  localparam [1:0] KIND_DISCARD = 2'd1;
  localparam [1:0] KIND_BYTES = 2'd2;

  // Q_STATE fields
  localparam STATE_OUT_LSB = 16;
  localparam STATE_CAND_LSB = 24;

  localparam PEND_W = 16;

  // decoded in the first access clock, all from flops
  input wire rd_port_sel;
  input wire [NUM_PORTS-1:0] rd_port_hot;
  input wire [PORT_WORD_W-1:0] rd_port_word;
  input wire rd_queue_sel;
  input wire rd_stat_sel;
  input wire [NUM_QUEUES-1:0] rd_queue_hot;
  input wire [QUEUE_WORD_W-1:0] rd_queue_word;
  input wire [1:0] rd_stat_kind;

  // port registers and views
  input wire [NUM_PORTS-1:0] cfg_p_shaper;
  input wire [NUM_PORTS*RATE_W-1:0] cfg_p_rate;
  input wire [NUM_PORTS*BURST_W-1:0] cfg_p_burst;
  input wire [NUM_PORTS*BUCKET_INT_W-1:0] p_bucket_bytes;

  // queue registers, views and statistics
  input wire [NUM_QUEUES-1:0] cfg_dwrr;
  input wire [NUM_QUEUES-1:0] cfg_q_shaper;
  input wire [NUM_QUEUES*QUANTUM_W-1:0] cfg_quantum;
  input wire [NUM_QUEUES*EST_W-1:0] cfg_estimate;
  input wire [NUM_QUEUES*RATE_W-1:0] cfg_q_rate;
  input wire [NUM_QUEUES*BURST_W-1:0] cfg_q_burst;
  input wire [NUM_QUEUES*COUNT_W-1:0] q_count;
  input wire [NUM_QUEUES*OUT_W-1:0] q_outstanding;
  input wire [NUM_QUEUES*PKTS_W-1:0] q_cand_pkts;
  input wire [NUM_QUEUES*DEFICIT_W-1:0] q_deficit;
  input wire [NUM_QUEUES*BUCKET_INT_W-1:0] q_bucket_bytes;
  input wire [NUM_QUEUES*STAT_W-1:0] stat_normal;
  input wire [NUM_QUEUES*STAT_W-1:0] stat_discard;
  input wire [NUM_QUEUES*STAT_W-1:0] stat_bytes;
  input wire [NUM_QUEUES*PKTS_W-1:0] pend_normal;
  input wire [NUM_QUEUES*PKTS_W-1:0] pend_discard;
  input wire [NUM_QUEUES*PEND_W-1:0] pend_bytes;

  // settings and views, and statistics apart, because only settings are
  // merged into a write
  output wire [APB_DATA_W-1:0] rd_data;
  output wire [APB_DATA_W-1:0] rd_stat;

  // each field is selected over the ports or queues first, then the word,
  // by an AND-OR with the registered one-hot index
  integer index;

  reg p_shaper;
  reg [RATE_W-1:0] p_rate;
  reg [BURST_W-1:0] p_burst;
  reg [BUCKET_INT_W-1:0] p_bucket;

  always @* begin
    p_shaper = 1'b0;
    p_rate   = {RATE_W{1'b0}};
    p_burst  = {BURST_W{1'b0}};
    p_bucket = {BUCKET_INT_W{1'b0}};
    for (index = 0; index < NUM_PORTS; index = index + 1) begin
      if (rd_port_hot[index]) begin
        p_shaper = p_shaper | cfg_p_shaper[index];
        p_rate   = p_rate | cfg_p_rate[index*RATE_W+:RATE_W];
        p_burst  = p_burst | cfg_p_burst[index*BURST_W+:BURST_W];
        p_bucket = p_bucket | p_bucket_bytes[index*BUCKET_INT_W+:BUCKET_INT_W];
      end
    end
  end

  reg [APB_DATA_W-1:0] port_word;

  always @* begin
    port_word = {APB_DATA_W{1'b0}};
    case (rd_port_word)
      WORD_PORT_SHAPER: port_word[0] = p_shaper;
      WORD_PORT_RATE: port_word[RATE_W-1:0] = p_rate;
      WORD_PORT_BURST: port_word[BURST_W-1:0] = p_burst;
      WORD_PORT_BUCKET: begin
        port_word = {{(APB_DATA_W - BUCKET_INT_W) {p_bucket[BUCKET_INT_W-1]}}, p_bucket};
      end
      default: port_word = {APB_DATA_W{1'b0}};
    endcase
  end

  reg q_dwrr;
  reg q_shaper;
  reg [QUANTUM_W-1:0] q_quantum;
  reg [EST_W-1:0] q_estimate;
  reg [RATE_W-1:0] q_rate;
  reg [BURST_W-1:0] q_burst;
  reg [COUNT_W-1:0] q_count_one;
  reg [OUT_W-1:0] q_out_one;
  reg [PKTS_W-1:0] q_cand_one;
  reg [DEFICIT_W-1:0] q_deficit_one;
  reg [BUCKET_INT_W-1:0] q_bucket_one;
  reg [STAT_W-1:0] normal_one;
  reg [STAT_W-1:0] discard_one;
  reg [STAT_W-1:0] bytes_one;
  reg [PKTS_W-1:0] normal_pend_one;
  reg [PKTS_W-1:0] discard_pend_one;
  reg [PEND_W-1:0] bytes_pend_one;

  always @* begin
    q_dwrr = 1'b0;
    q_shaper = 1'b0;
    q_quantum = {QUANTUM_W{1'b0}};
    q_estimate = {EST_W{1'b0}};
    q_rate = {RATE_W{1'b0}};
    q_burst = {BURST_W{1'b0}};
    q_count_one = {COUNT_W{1'b0}};
    q_out_one = {OUT_W{1'b0}};
    q_cand_one = {PKTS_W{1'b0}};
    q_deficit_one = {DEFICIT_W{1'b0}};
    q_bucket_one = {BUCKET_INT_W{1'b0}};
    normal_one = {STAT_W{1'b0}};
    discard_one = {STAT_W{1'b0}};
    bytes_one = {STAT_W{1'b0}};
    normal_pend_one = {PKTS_W{1'b0}};
    discard_pend_one = {PKTS_W{1'b0}};
    bytes_pend_one = {PEND_W{1'b0}};
    for (index = 0; index < NUM_QUEUES; index = index + 1) begin
      if (rd_queue_hot[index]) begin
        q_dwrr = q_dwrr | cfg_dwrr[index];
        q_shaper = q_shaper | cfg_q_shaper[index];
        q_quantum = q_quantum | cfg_quantum[index*QUANTUM_W+:QUANTUM_W];
        q_estimate = q_estimate | cfg_estimate[index*EST_W+:EST_W];
        q_rate = q_rate | cfg_q_rate[index*RATE_W+:RATE_W];
        q_burst = q_burst | cfg_q_burst[index*BURST_W+:BURST_W];
        q_count_one = q_count_one | q_count[index*COUNT_W+:COUNT_W];
        q_out_one = q_out_one | q_outstanding[index*OUT_W+:OUT_W];
        q_cand_one = q_cand_one | q_cand_pkts[index*PKTS_W+:PKTS_W];
        q_deficit_one = q_deficit_one | q_deficit[index*DEFICIT_W+:DEFICIT_W];
        q_bucket_one = q_bucket_one | q_bucket_bytes[index*BUCKET_INT_W+:BUCKET_INT_W];
        normal_one = normal_one | stat_normal[index*STAT_W+:STAT_W];
        discard_one = discard_one | stat_discard[index*STAT_W+:STAT_W];
        bytes_one = bytes_one | stat_bytes[index*STAT_W+:STAT_W];
        normal_pend_one = normal_pend_one | pend_normal[index*PKTS_W+:PKTS_W];
        discard_pend_one = discard_pend_one | pend_discard[index*PKTS_W+:PKTS_W];
        bytes_pend_one = bytes_pend_one | pend_bytes[index*PEND_W+:PEND_W];
      end
    end
  end

  reg [APB_DATA_W-1:0] queue_word;

  always @* begin
    queue_word = {APB_DATA_W{1'b0}};
    case (rd_queue_word)
      WORD_Q_CFG: begin
        queue_word[Q_CFG_DWRR]   = q_dwrr;
        queue_word[Q_CFG_SHAPER] = q_shaper;
      end
      WORD_Q_QUANTUM: queue_word[QUANTUM_W-1:0] = q_quantum;
      WORD_Q_ESTIMATE: queue_word[EST_W-1:0] = q_estimate;
      WORD_Q_RATE: queue_word[RATE_W-1:0] = q_rate;
      WORD_Q_BURST: queue_word[BURST_W-1:0] = q_burst;
      WORD_Q_STATE: begin
        queue_word[COUNT_W-1:0] = q_count_one;
        queue_word[STATE_OUT_LSB+:OUT_W] = q_out_one;
        queue_word[STATE_CAND_LSB+:PKTS_W] = q_cand_one;
      end
      WORD_Q_DEFICIT: begin
        queue_word = {{(APB_DATA_W - DEFICIT_W) {q_deficit_one[DEFICIT_W-1]}}, q_deficit_one};
      end
      WORD_Q_BUCKET: begin
        queue_word = {{(APB_DATA_W - BUCKET_INT_W) {q_bucket_one[BUCKET_INT_W-1]}}, q_bucket_one};
      end
      default: queue_word = {APB_DATA_W{1'b0}};
    endcase
  end

  // a statistic reads as its count plus the events held for it
  reg [STAT_W-1:0] stat_count;
  reg [PEND_W-1:0] stat_pending;

  always @* begin
    stat_pending = {PEND_W{1'b0}};
    case (rd_stat_kind)
      KIND_NORMAL: begin
        stat_count = normal_one;
        stat_pending[PKTS_W-1:0] = normal_pend_one;
      end
      KIND_DISCARD: begin
        stat_count = discard_one;
        stat_pending[PKTS_W-1:0] = discard_pend_one;
      end
      KIND_BYTES: begin
        stat_count   = bytes_one;
        stat_pending = bytes_pend_one;
      end
      default: stat_count = {STAT_W{1'b0}};
    endcase
  end

  wire [STAT_W-1:0] stat_word;

  slb_prefix_add #(
    .WIDTH(STAT_W)
  ) u_stat_add (
    .a(stat_count),
    .b({{(STAT_W - PEND_W) {1'b0}}, stat_pending}),
    .carry_in(1'b0),
    .sum(stat_word)
  );

  assign rd_data = ({APB_DATA_W{rd_port_sel}} & port_word)
    | ({APB_DATA_W{rd_queue_sel}} & queue_word);
  assign rd_stat = {APB_DATA_W{rd_stat_sel}} & stat_word;

endmodule
