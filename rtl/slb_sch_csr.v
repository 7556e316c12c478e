module slb_sch_csr (
  clk,
  rst_n,
  ready,
  paddr,
  psel,
  penable,
  pwrite,
  pwdata,
  pstrb,
  pprot,
  pready,
  prdata,
  pslverr,
  q_count,
  q_outstanding,
  q_cand_pkts,
  q_deficit,
  q_bucket,
  p_bucket,
  ev_normal,
  ev_discard,
  ev_bytes,
  ev_enq_full,
  ev_rpt_unexpected,
  ev_rpt_zero,
  cfg_dwrr,
  cfg_q_shaper,
  cfg_quantum,
  cfg_estimate,
  cfg_q_rate,
  cfg_q_burst,
  cfg_p_shaper,
  cfg_p_rate,
  cfg_p_burst,
  cfg_overhead,
  irq
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_sch_defs.vh"

  // room in the map, whatever the configured size
  localparam MAP_PORT_W = 4;
  localparam MAP_QUEUE_W = 7;

  // block and slot positions in the address
  localparam PORT_SLOT_LSB = $clog2(PORT_STRIDE);
  localparam PORT_BLOCK_LSB = PORT_SLOT_LSB + MAP_PORT_W;
  localparam QUEUE_SLOT_LSB = $clog2(QUEUE_STRIDE);
  localparam QUEUE_BLOCK_LSB = QUEUE_SLOT_LSB + MAP_QUEUE_W;
  localparam STAT_BLOCK_LSB = 2 + MAP_QUEUE_W;
  localparam PORT_WORD_W = PORT_SLOT_LSB - 2;
  localparam QUEUE_WORD_W = QUEUE_SLOT_LSB - 2;

  // statistic kinds, in address order
  localparam [1:0] KIND_NORMAL = 2'd0;
  localparam [1:0] KIND_DISCARD = 2'd1;
  localparam [1:0] KIND_BYTES = 2'd2;

  // global words, one-hot in the decode
  localparam GLOBAL_WORDS = 6;
  localparam G_ID = 0;
  localparam G_PARAMS = 1;
  localparam G_OVERHEAD = 2;
  localparam G_INT_STATUS = 3;
  localparam G_INT_ENABLE = 4;
  localparam G_STAT_CLEAR = 5;

  localparam EV_BYTES_W = 16;

  // PARAMS fields
  localparam [31:0] PARAM_PORTS = NUM_PORTS;
  localparam [31:0] PARAM_PRIOS = NUM_PRIOS;
  localparam [31:0] PARAM_OUT_LIMIT = OUT_LIMIT;
  localparam [APB_DATA_W-1:0] PARAMS_VALUE = {
    8'd0, PARAM_OUT_LIMIT[7:0], PARAM_PRIOS[7:0], PARAM_PORTS[7:0]
  };

  // smallest quantum and estimate that a write leaves
  localparam QUANTUM_LOW_W = $clog2(QUANTUM_MIN);

  input wire clk;
  input wire rst_n;
  input wire ready;

  // apb4
  // byte lanes are chosen by pstrb, so the two low address bits are unused
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [APB_ADDR_W-1:0] paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_DATA_W-1:0] pwdata;
  input wire [APB_STRB_W-1:0] pstrb;
  // protection attributes carry no meaning for this block
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire pready;
  output wire [APB_DATA_W-1:0] prdata;
  output wire pslverr;

  // state for the read-only views
  input wire [NUM_QUEUES*COUNT_W-1:0] q_count;
  input wire [NUM_QUEUES*OUT_W-1:0] q_outstanding;
  input wire [NUM_QUEUES*PKTS_W-1:0] q_cand_pkts;
  input wire [NUM_QUEUES*DEFICIT_W-1:0] q_deficit;
  // the views show whole bytes, so the fraction bits of the buckets are unused
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NUM_QUEUES*BUCKET_W-1:0] q_bucket;
  input wire [NUM_PORTS*BUCKET_W-1:0] p_bucket;
  /* verilator lint_on UNUSEDSIGNAL */

  // statistic and interrupt events of this clock
  input wire [NUM_QUEUES*PKTS_W-1:0] ev_normal;
  input wire [NUM_QUEUES*PKTS_W-1:0] ev_discard;
  input wire [NUM_QUEUES*EV_BYTES_W-1:0] ev_bytes;
  input wire [NUM_QUEUES-1:0] ev_enq_full;
  input wire [NUM_QUEUES-1:0] ev_rpt_unexpected;
  input wire ev_rpt_zero;

  // settings
  output wire [NUM_QUEUES-1:0] cfg_dwrr;
  output wire [NUM_QUEUES-1:0] cfg_q_shaper;
  output wire [NUM_QUEUES*QUANTUM_W-1:0] cfg_quantum;
  output wire [NUM_QUEUES*EST_W-1:0] cfg_estimate;
  output wire [NUM_QUEUES*RATE_W-1:0] cfg_q_rate;
  output wire [NUM_QUEUES*BURST_W-1:0] cfg_q_burst;
  output wire [NUM_PORTS-1:0] cfg_p_shaper;
  output wire [NUM_PORTS*RATE_W-1:0] cfg_p_rate;
  output wire [NUM_PORTS*BURST_W-1:0] cfg_p_burst;
  output wire [OVERHEAD_W-1:0] cfg_overhead;

  output wire irq;

  genvar port;
  genvar queue;
  genvar bit_index;

  function in_block;
    input [APB_ADDR_W-1:0] addr;
    input [APB_ADDR_W-1:0] base;
    input integer lsb;
    begin
      in_block = (addr >> lsb) == (base >> lsb);
    end
  endfunction

  // transfer
  reg apb_done_q;
  reg apb_write_q;
  reg apb_err_q;
  reg [APB_DATA_W-1:0] apb_wdata_q;
  reg [APB_STRB_W-1:0] apb_wstrb_q;
  reg [APB_DATA_W-1:0] apb_rdata_q;

  // global registers
  reg [OVERHEAD_W-1:0] csr_overhead_q;
  reg [INT_W-1:0] csr_int_status_q;
  reg [INT_W-1:0] csr_int_enable_q;

  wire apb_start = psel & penable & ~apb_done_q & ready;

  // address decode
  wire [APB_ADDR_W-1:0] dec_addr = {paddr[APB_ADDR_W-1:2], 2'b00};

  wire [MAP_PORT_W-1:0] dec_port_slot = dec_addr[PORT_SLOT_LSB+:MAP_PORT_W];
  wire dec_port_sel = in_block(
    dec_addr, ADDR_PORT_BASE, PORT_BLOCK_LSB
  ) && ({{(32 - MAP_PORT_W) {1'b0}}, dec_port_slot} < NUM_PORTS);

  wire dec_in_normal = in_block(dec_addr, ADDR_STAT_NORMAL, STAT_BLOCK_LSB);
  wire dec_in_discard = in_block(dec_addr, ADDR_STAT_DISCARD, STAT_BLOCK_LSB);
  wire dec_in_bytes = in_block(dec_addr, ADDR_STAT_BYTES, STAT_BLOCK_LSB);
  wire dec_in_stat = dec_in_normal | dec_in_discard | dec_in_bytes;
  wire [1:0] dec_stat_kind = dec_in_bytes ? KIND_BYTES : dec_in_discard ? KIND_DISCARD : KIND_NORMAL;
  wire [MAP_QUEUE_W-1:0] dec_queue_slot = dec_in_stat
    ? dec_addr[2+:MAP_QUEUE_W]
    : dec_addr[QUEUE_SLOT_LSB+:MAP_QUEUE_W];
  wire dec_queue_mapped = {{(32 - MAP_QUEUE_W) {1'b0}}, dec_queue_slot} < NUM_QUEUES;
  wire dec_queue_sel = in_block(dec_addr, ADDR_QUEUE_BASE, QUEUE_BLOCK_LSB) && dec_queue_mapped;
  wire dec_stat_sel = dec_in_stat && dec_queue_mapped;

  // one-hot port and queue indexes, which select the read words and the
  // registers written
  wire [NUM_PORTS-1:0] dec_port_hot;
  wire [NUM_QUEUES-1:0] dec_queue_hot;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port_hot
      localparam [MAP_PORT_W-1:0] SLOT = port;

      assign dec_port_hot[port] = dec_port_slot == SLOT;
    end
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue_hot
      localparam [MAP_QUEUE_W-1:0] SLOT = queue;

      assign dec_queue_hot[queue] = dec_queue_slot == SLOT;
    end
  endgenerate

  reg [GLOBAL_WORDS-1:0] dec_global;

  always @* begin
    dec_global = {GLOBAL_WORDS{1'b0}};
    case (dec_addr)
      ADDR_ID: dec_global[G_ID] = 1'b1;
      ADDR_PARAMS: dec_global[G_PARAMS] = 1'b1;
      ADDR_OVERHEAD: dec_global[G_OVERHEAD] = 1'b1;
      ADDR_INT_STATUS: dec_global[G_INT_STATUS] = 1'b1;
      ADDR_INT_ENABLE: dec_global[G_INT_ENABLE] = 1'b1;
      ADDR_STAT_CLEAR: dec_global[G_STAT_CLEAR] = 1'b1;
      default: dec_global = {GLOBAL_WORDS{1'b0}};
    endcase
  end

  // The decode is registered at every edge, so it is ready in the first
  // access clock from the setup clock, where APB already holds the address,
  // and still holds in the completing clock. No path runs from paddr into
  // the read multiplexers.
  reg [GLOBAL_WORDS-1:0] apb_global_q;
  reg apb_port_sel_q;
  reg [NUM_PORTS-1:0] apb_port_hot_q;
  reg [PORT_WORD_W-1:0] apb_port_word_q;
  reg apb_queue_sel_q;
  reg apb_stat_sel_q;
  reg [NUM_QUEUES-1:0] apb_queue_hot_q;
  reg [QUEUE_WORD_W-1:0] apb_queue_word_q;
  reg [1:0] apb_stat_kind_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_global_q <= {GLOBAL_WORDS{1'b0}};
      apb_port_sel_q <= 1'b0;
      apb_port_hot_q <= {NUM_PORTS{1'b0}};
      apb_port_word_q <= {PORT_WORD_W{1'b0}};
      apb_queue_sel_q <= 1'b0;
      apb_stat_sel_q <= 1'b0;
      apb_queue_hot_q <= {NUM_QUEUES{1'b0}};
      apb_queue_word_q <= {QUEUE_WORD_W{1'b0}};
      apb_stat_kind_q <= KIND_NORMAL;
    end else begin
      apb_global_q <= dec_global;
      apb_port_sel_q <= dec_port_sel;
      apb_port_hot_q <= dec_port_hot;
      apb_port_word_q <= dec_addr[2+:PORT_WORD_W];
      apb_queue_sel_q <= dec_queue_sel;
      apb_stat_sel_q <= dec_stat_sel;
      apb_queue_hot_q <= dec_queue_hot;
      apb_queue_word_q <= dec_addr[2+:QUEUE_WORD_W];
      apb_stat_kind_q <= dec_stat_kind;
    end
  end

  // ports
  wire csr_port_sel = apb_port_sel_q;
  wire [PORT_WORD_W-1:0] csr_port_word = apb_port_word_q;
  wire csr_port_ro = csr_port_word == PORT_BUCKET[PORT_SLOT_LSB-1:2];

  // queues and statistics, which share one queue index
  wire csr_queue_sel = apb_queue_sel_q;
  wire csr_stat_sel = apb_stat_sel_q;
  wire [QUEUE_WORD_W-1:0] csr_queue_word = apb_queue_word_q;
  wire [1:0] csr_stat_kind = apb_stat_kind_q;
  wire csr_queue_ro = csr_queue_word >= Q_STATE[QUEUE_SLOT_LSB-1:2];

  // global registers
  wire csr_global_sel = |apb_global_q;
  wire csr_global_ro = apb_global_q[G_ID] | apb_global_q[G_PARAMS];
  wire csr_global_keep = apb_global_q[G_OVERHEAD] | apb_global_q[G_INT_ENABLE];
  wire [APB_DATA_W-1:0] csr_global_data = ({APB_DATA_W{apb_global_q[G_ID]}} & SCH_ID)
    | ({APB_DATA_W{apb_global_q[G_PARAMS]}} & PARAMS_VALUE)
    | {{(APB_DATA_W - OVERHEAD_W) {1'b0}}, {OVERHEAD_W{apb_global_q[G_OVERHEAD]}} & csr_overhead_q}
    | {{(APB_DATA_W - INT_W) {1'b0}}, {INT_W{apb_global_q[G_INT_STATUS]}} & csr_int_status_q}
    | {{(APB_DATA_W - INT_W) {1'b0}}, {INT_W{apb_global_q[G_INT_ENABLE]}} & csr_int_enable_q};

  // read data
  wire [NUM_PORTS*BUCKET_INT_W-1:0] csr_p_bucket_bytes;
  wire [NUM_QUEUES*BUCKET_INT_W-1:0] csr_q_bucket_bytes;
  wire [NUM_QUEUES*STAT_W-1:0] csr_stat_normal;
  wire [NUM_QUEUES*STAT_W-1:0] csr_stat_discard;
  wire [NUM_QUEUES*STAT_W-1:0] csr_stat_bytes;
  wire [NUM_QUEUES*PKTS_W-1:0] csr_pend_normal;
  wire [NUM_QUEUES*PKTS_W-1:0] csr_pend_discard;
  wire [NUM_QUEUES*EV_BYTES_W-1:0] csr_pend_bytes;
  wire [APB_DATA_W-1:0] csr_rd_array;
  wire [APB_DATA_W-1:0] csr_rd_stat;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_p_bucket
      assign csr_p_bucket_bytes[port*BUCKET_INT_W+:BUCKET_INT_W] =
        p_bucket[port*BUCKET_W+RATE_FRAC_W+:BUCKET_INT_W];
    end
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_q_bucket
      assign csr_q_bucket_bytes[queue*BUCKET_INT_W+:BUCKET_INT_W] =
        q_bucket[queue*BUCKET_W+RATE_FRAC_W+:BUCKET_INT_W];
    end
  endgenerate

  slb_sch_csr_read #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_PRIOS(NUM_PRIOS)
  ) u_read (
    .rd_port_sel(csr_port_sel),
    .rd_port_hot(apb_port_hot_q),
    .rd_port_word(csr_port_word),
    .rd_queue_sel(csr_queue_sel),
    .rd_stat_sel(csr_stat_sel),
    .rd_queue_hot(apb_queue_hot_q),
    .rd_queue_word(csr_queue_word),
    .rd_stat_kind(csr_stat_kind),
    .cfg_p_shaper(cfg_p_shaper),
    .cfg_p_rate(cfg_p_rate),
    .cfg_p_burst(cfg_p_burst),
    .p_bucket_bytes(csr_p_bucket_bytes),
    .cfg_dwrr(cfg_dwrr),
    .cfg_q_shaper(cfg_q_shaper),
    .cfg_quantum(cfg_quantum),
    .cfg_estimate(cfg_estimate),
    .cfg_q_rate(cfg_q_rate),
    .cfg_q_burst(cfg_q_burst),
    .q_count(q_count),
    .q_outstanding(q_outstanding),
    .q_cand_pkts(q_cand_pkts),
    .q_deficit(q_deficit),
    .q_bucket_bytes(csr_q_bucket_bytes),
    .stat_normal(csr_stat_normal),
    .stat_discard(csr_stat_discard),
    .stat_bytes(csr_stat_bytes),
    .pend_normal(csr_pend_normal),
    .pend_discard(csr_pend_discard),
    .pend_bytes(csr_pend_bytes),
    .rd_data(csr_rd_array),
    .rd_stat(csr_rd_stat)
  );

  wire [APB_DATA_W-1:0] csr_rd_setting = ({APB_DATA_W{csr_global_sel}} & csr_global_data)
    | csr_rd_array;
  wire [APB_DATA_W-1:0] csr_rd_data = csr_rd_setting | csr_rd_stat;

  // response of the transfer
  wire csr_hit = csr_global_sel | csr_port_sel | csr_queue_sel | csr_stat_sel;
  wire csr_ro = (csr_global_sel & csr_global_ro)
    | (csr_port_sel & csr_port_ro)
    | (csr_queue_sel & csr_queue_ro);
  wire csr_err = !csr_hit || (pwrite && csr_ro);

  // A write to a setting merges its bytes with the value read here, so the
  // completing clock loads whole fields. Statistics merge at their own adder,
  // and INT_STATUS and STAT_CLEAR count the bytes not written as zero.
  wire csr_keep = (csr_global_sel & csr_global_keep) | csr_port_sel | csr_queue_sel;
  wire [APB_DATA_W-1:0] csr_wmask;

  generate
    for (bit_index = 0; bit_index < APB_DATA_W; bit_index = bit_index + 1) begin : g_wmask
      assign csr_wmask[bit_index] = pstrb[bit_index>>3];
    end
  endgenerate

  wire [APB_DATA_W-1:0] csr_wdata = (pwdata & csr_wmask)
    | (csr_rd_setting & ~csr_wmask & {APB_DATA_W{csr_keep}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_done_q  <= 1'b0;
      apb_write_q <= 1'b0;
      apb_err_q   <= 1'b0;
      apb_wdata_q <= {APB_DATA_W{1'b0}};
      apb_wstrb_q <= {APB_STRB_W{1'b0}};
      apb_rdata_q <= {APB_DATA_W{1'b0}};
    end else begin
      apb_done_q  <= apb_start;
      apb_write_q <= apb_start && pwrite && !csr_err;
      apb_err_q   <= apb_start && csr_err;
      apb_rdata_q <= (apb_start && !pwrite && !csr_err) ? csr_rd_data : {APB_DATA_W{1'b0}};
      if (apb_start) begin
        apb_wdata_q <= csr_wdata;
        apb_wstrb_q <= pstrb;
      end
    end
  end

  assign pready  = apb_done_q & ready;
  assign prdata  = apb_rdata_q;
  assign pslverr = apb_err_q;

  // completing clock
  // ready falls only with the reset, which clears apb_write_q, so the write
  // enables start at flops alone
  wire csr_wr_fire = apb_done_q & apb_write_q;
  wire csr_wr_global = csr_wr_fire & csr_global_sel;
  wire csr_wr_port = csr_wr_fire & csr_port_sel;
  wire csr_wr_queue = csr_wr_fire & csr_queue_sel;
  wire csr_wr_stat = csr_wr_fire & csr_stat_sel;

  // global settings
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_overhead_q   <= OVERHEAD_RESET;
      csr_int_enable_q <= {INT_W{1'b0}};
    end else if (csr_wr_global) begin
      if (apb_global_q[G_OVERHEAD]) begin
        csr_overhead_q <= apb_wdata_q[OVERHEAD_W-1:0];
      end
      if (apb_global_q[G_INT_ENABLE]) begin
        csr_int_enable_q <= apb_wdata_q[INT_W-1:0];
      end
    end
  end

  // interrupt causes, where an event in the clearing clock keeps its cause
  wire [INT_W-1:0] csr_int_raise;

  assign csr_int_raise[INT_ENQ_FULL] = |ev_enq_full;
  assign csr_int_raise[INT_RPT_UNEXPECTED] = |ev_rpt_unexpected;
  assign csr_int_raise[INT_RPT_ZERO] = ev_rpt_zero;

  wire [INT_W-1:0] csr_int_clear = (csr_wr_global && apb_global_q[G_INT_STATUS])
    ? apb_wdata_q[INT_W-1:0]
    : {INT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_int_status_q <= {INT_W{1'b0}};
    end else begin
      csr_int_status_q <= (csr_int_status_q & ~csr_int_clear) | csr_int_raise;
    end
  end

  assign irq = |(csr_int_status_q & csr_int_enable_q);

  // port settings
  wire csr_wr_p_shaper = csr_wr_port && (csr_port_word == PORT_SHAPER[PORT_SLOT_LSB-1:2]);
  wire csr_wr_p_rate = csr_wr_port && (csr_port_word == PORT_RATE[PORT_SLOT_LSB-1:2]);
  wire csr_wr_p_burst = csr_wr_port && (csr_port_word == PORT_BURST[PORT_SLOT_LSB-1:2]);

  reg [NUM_PORTS-1:0] csr_p_shaper_q;
  reg [NUM_PORTS*RATE_W-1:0] csr_p_rate_q;
  reg [NUM_PORTS*BURST_W-1:0] csr_p_burst_q;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire here = apb_port_hot_q[port];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          csr_p_shaper_q[port] <= 1'b0;
          csr_p_rate_q[port*RATE_W+:RATE_W] <= RATE_RESET;
          csr_p_burst_q[port*BURST_W+:BURST_W] <= BURST_RESET;
        end else begin
          if (csr_wr_p_shaper && here) begin
            csr_p_shaper_q[port] <= apb_wdata_q[0];
          end
          if (csr_wr_p_rate && here) begin
            csr_p_rate_q[port*RATE_W+:RATE_W] <= apb_wdata_q[RATE_W-1:0];
          end
          if (csr_wr_p_burst && here) begin
            csr_p_burst_q[port*BURST_W+:BURST_W] <= apb_wdata_q[BURST_W-1:0];
          end
        end
      end
    end
  endgenerate

  // queue settings, with the minimum quantum and estimate applied once on the
  // merged write data
  wire csr_wr_q_cfg = csr_wr_queue && (csr_queue_word == Q_CFG[QUEUE_SLOT_LSB-1:2]);
  wire csr_wr_q_quantum = csr_wr_queue && (csr_queue_word == Q_QUANTUM[QUEUE_SLOT_LSB-1:2]);
  wire csr_wr_q_estimate = csr_wr_queue && (csr_queue_word == Q_ESTIMATE[QUEUE_SLOT_LSB-1:2]);
  wire csr_wr_q_rate = csr_wr_queue && (csr_queue_word == Q_RATE[QUEUE_SLOT_LSB-1:2]);
  wire csr_wr_q_burst = csr_wr_queue && (csr_queue_word == Q_BURST[QUEUE_SLOT_LSB-1:2]);

  wire [QUANTUM_W-1:0] csr_wr_quantum_field = apb_wdata_q[QUANTUM_W-1:0];
  wire [EST_W-1:0] csr_wr_estimate_field = apb_wdata_q[EST_W-1:0];
  wire csr_quantum_low = csr_wr_quantum_field[QUANTUM_W-1:QUANTUM_LOW_W] == 0;
  wire csr_estimate_zero = csr_wr_estimate_field == 0;
  wire [QUANTUM_W-1:0] csr_wr_quantum = csr_quantum_low ? QUANTUM_MIN : csr_wr_quantum_field;
  wire [EST_W-1:0] csr_wr_estimate = csr_estimate_zero ? EST_MIN : csr_wr_estimate_field;

  reg [NUM_QUEUES-1:0] csr_dwrr_q;
  reg [NUM_QUEUES-1:0] csr_q_shaper_q;
  reg [NUM_QUEUES*QUANTUM_W-1:0] csr_quantum_q;
  reg [NUM_QUEUES*EST_W-1:0] csr_estimate_q;
  reg [NUM_QUEUES*RATE_W-1:0] csr_q_rate_q;
  reg [NUM_QUEUES*BURST_W-1:0] csr_q_burst_q;

  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      wire here = apb_queue_hot_q[queue];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          csr_dwrr_q[queue] <= 1'b1;
          csr_q_shaper_q[queue] <= 1'b0;
          csr_quantum_q[queue*QUANTUM_W+:QUANTUM_W] <= QUANTUM_RESET;
          csr_estimate_q[queue*EST_W+:EST_W] <= EST_RESET;
          csr_q_rate_q[queue*RATE_W+:RATE_W] <= RATE_RESET;
          csr_q_burst_q[queue*BURST_W+:BURST_W] <= BURST_RESET;
        end else begin
          if (csr_wr_q_cfg && here) begin
            csr_dwrr_q[queue] <= apb_wdata_q[Q_CFG_DWRR];
            csr_q_shaper_q[queue] <= apb_wdata_q[Q_CFG_SHAPER];
          end
          if (csr_wr_q_quantum && here) begin
            csr_quantum_q[queue*QUANTUM_W+:QUANTUM_W] <= csr_wr_quantum;
          end
          if (csr_wr_q_estimate && here) begin
            csr_estimate_q[queue*EST_W+:EST_W] <= csr_wr_estimate;
          end
          if (csr_wr_q_rate && here) begin
            csr_q_rate_q[queue*RATE_W+:RATE_W] <= apb_wdata_q[RATE_W-1:0];
          end
          if (csr_wr_q_burst && here) begin
            csr_q_burst_q[queue*BURST_W+:BURST_W] <= apb_wdata_q[BURST_W-1:0];
          end
        end
      end
    end
  endgenerate

  // statistics, where a clear loads zero into every byte
  wire csr_stat_clear = csr_wr_global && apb_global_q[G_STAT_CLEAR] && apb_wdata_q[0];
  wire [STAT_W-1:0] csr_stat_data = csr_stat_clear ? {STAT_W{1'b0}} : apb_wdata_q;
  wire [APB_STRB_W-1:0] csr_stat_strb = csr_stat_clear ? {APB_STRB_W{1'b1}} : apb_wstrb_q;
  wire csr_wr_normal = csr_wr_stat && (csr_stat_kind == KIND_NORMAL);
  wire csr_wr_discard = csr_wr_stat && (csr_stat_kind == KIND_DISCARD);
  wire csr_wr_bytes = csr_wr_stat && (csr_stat_kind == KIND_BYTES);

  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_stat
      wire here = apb_queue_hot_q[queue];

      slb_sch_csr_stat #(
        .NUM_PORTS(NUM_PORTS),
        .NUM_PRIOS(NUM_PRIOS),
        .INC_W(PKTS_W)
      ) u_normal (
        .clk(clk),
        .rst_n(rst_n),
        .inc(ev_normal[queue*PKTS_W+:PKTS_W]),
        .load(csr_stat_clear || (csr_wr_normal && here)),
        .load_strb(csr_stat_strb),
        .load_data(csr_stat_data),
        .count(csr_stat_normal[queue*STAT_W+:STAT_W]),
        .pending(csr_pend_normal[queue*PKTS_W+:PKTS_W])
      );

      slb_sch_csr_stat #(
        .NUM_PORTS(NUM_PORTS),
        .NUM_PRIOS(NUM_PRIOS),
        .INC_W(PKTS_W)
      ) u_discard (
        .clk(clk),
        .rst_n(rst_n),
        .inc(ev_discard[queue*PKTS_W+:PKTS_W]),
        .load(csr_stat_clear || (csr_wr_discard && here)),
        .load_strb(csr_stat_strb),
        .load_data(csr_stat_data),
        .count(csr_stat_discard[queue*STAT_W+:STAT_W]),
        .pending(csr_pend_discard[queue*PKTS_W+:PKTS_W])
      );

      slb_sch_csr_stat #(
        .NUM_PORTS(NUM_PORTS),
        .NUM_PRIOS(NUM_PRIOS),
        .INC_W(EV_BYTES_W)
      ) u_bytes (
        .clk(clk),
        .rst_n(rst_n),
        .inc(ev_bytes[queue*EV_BYTES_W+:EV_BYTES_W]),
        .load(csr_stat_clear || (csr_wr_bytes && here)),
        .load_strb(csr_stat_strb),
        .load_data(csr_stat_data),
        .count(csr_stat_bytes[queue*STAT_W+:STAT_W]),
        .pending(csr_pend_bytes[queue*EV_BYTES_W+:EV_BYTES_W])
      );
    end
  endgenerate

  // settings are the register flops
  assign cfg_dwrr = csr_dwrr_q;
  assign cfg_q_shaper = csr_q_shaper_q;
  assign cfg_quantum = csr_quantum_q;
  assign cfg_estimate = csr_estimate_q;
  assign cfg_q_rate = csr_q_rate_q;
  assign cfg_q_burst = csr_q_burst_q;
  assign cfg_p_shaper = csr_p_shaper_q;
  assign cfg_p_rate = csr_p_rate_q;
  assign cfg_p_burst = csr_p_burst_q;
  assign cfg_overhead = csr_overhead_q;

endmodule
