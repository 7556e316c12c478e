module slb_csr_stat (
  clk,
  rst_n,
  ready,
  adm_req_valid,
  adm_req_in_port,
  adm_req_prio,
  adm_rsp_valid,
  adm_rsp_admit,
  adm_rsp_reason,
  rel_req_valid,
  rel_req_eg_port,
  rel_req_tc,
  rel_rsp_valid,
  rel_rsp_ce,
  pfc_req_valid,
  pfc_req_ready,
  pfcrx_evt_valid,
  pfcrx_evt_port,
  pfcrx_evt_reason,
  pfcrx_evt_pause,
  egr_evt_storm,
  rd_addr,
  rd_hit,
  rd_data,
  wr_start,
  wr_data,
  wr_mask,
  clear_start
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"

  // statistic blocks of the address map
  localparam [APB_ADDR_W-1:0] ADDR_DROP_PG = 16'hA000;
  localparam [APB_ADDR_W-1:0] ADDR_ECN_MARK = 16'hA200;
  localparam [APB_ADDR_W-1:0] ADDR_PORT_STAT = 16'hA400;
  localparam [APB_ADDR_W-1:0] ADDR_DROP_REASON = 16'hA540;
  localparam [APB_ADDR_W-1:0] ADDR_REJECT_REASON = 16'hA560;
  localparam BLOCK_LSB = 9;
  localparam KIND_LSB = 6;
  localparam REASON_BLOCK_LSB = 5;

  // per-port statistics, one 0x40 block each from ADDR_PORT_STAT
  localparam KIND_W = 3;
  localparam [KIND_W-1:0] KIND_PFC_TX = 3'd0;
  localparam [KIND_W-1:0] KIND_PFC_RX = 3'd1;
  localparam [KIND_W-1:0] KIND_PAUSE_RX = 3'd2;
  localparam [KIND_W-1:0] KIND_RX_REJECT = 3'd3;
  localparam [KIND_W-1:0] KIND_WD_STORM = 3'd4;
  localparam PORT_KINDS = 5;

  localparam LANE_INC_W = 2;
  localparam STORM_INC_W = $clog2(NUM_PRIOS + 1);

  input wire clk;
  input wire rst_n;
  input wire ready;

  // admission and release lanes at the ports
  input wire [NUM_LANES-1:0] adm_req_valid;
  input wire [NUM_LANES*PORT_W-1:0] adm_req_in_port;
  input wire [NUM_LANES*PRIO_W-1:0] adm_req_prio;
  input wire [NUM_LANES-1:0] adm_rsp_valid;
  input wire [NUM_LANES-1:0] adm_rsp_admit;
  input wire [NUM_LANES*REASON_W-1:0] adm_rsp_reason;
  input wire [NUM_LANES-1:0] rel_req_valid;
  input wire [NUM_LANES*PORT_W-1:0] rel_req_eg_port;
  input wire [NUM_LANES*PRIO_W-1:0] rel_req_tc;
  input wire [NUM_LANES-1:0] rel_rsp_valid;
  input wire [NUM_LANES-1:0] rel_rsp_ce;

  // frames taken by the macs
  input wire [NUM_PORTS-1:0] pfc_req_valid;
  input wire [NUM_PORTS-1:0] pfc_req_ready;

  // receive and watchdog events
  input wire pfcrx_evt_valid;
  input wire [PORT_W-1:0] pfcrx_evt_port;
  input wire [RX_REASON_W-1:0] pfcrx_evt_reason;
  input wire pfcrx_evt_pause;
  input wire [NUM_QUEUES-1:0] egr_evt_storm;

  // read port of the first access clock
  input wire [APB_ADDR_W-1:0] rd_addr;
  output wire rd_hit;
  output wire [STAT_W-1:0] rd_data;

  // write or clear in the first access clock, with the address at rd_addr
  input wire wr_start;
  input wire [STAT_W-1:0] wr_data;
  input wire [STAT_W-1:0] wr_mask;
  input wire clear_start;

  genvar lane;
  genvar port;
  genvar prio;
  genvar reason;
  genvar kind;

  function [LANE_INC_W-1:0] lane_count;
    input [NUM_LANES-1:0] hits;
    integer index;
    begin
      lane_count = {LANE_INC_W{1'b0}};
      for (index = 0; index < NUM_LANES; index = index + 1) begin
        lane_count = lane_count + {{(LANE_INC_W - 1) {1'b0}}, hits[index]};
      end
    end
  endfunction

  function [STORM_INC_W-1:0] storm_count;
    input [NUM_PRIOS-1:0] storms;
    integer index;
    begin
      storm_count = {STORM_INC_W{1'b0}};
      for (index = 0; index < NUM_PRIOS; index = index + 1) begin
        storm_count = storm_count + {{(STORM_INC_W - 1) {1'b0}}, storms[index]};
      end
    end
  endfunction

  // request delay lines, which meet each response with the request's pg or queue
  reg [ADM_LATENCY*NUM_LANES-1:0] adm_line_valid_q;
  reg [ADM_LATENCY*NUM_LANES*PORT_W-1:0] adm_line_port_q;
  reg [ADM_LATENCY*NUM_LANES*PRIO_W-1:0] adm_line_prio_q;
  reg [REL_LATENCY*NUM_LANES-1:0] rel_line_valid_q;
  reg [REL_LATENCY*NUM_LANES*PORT_W-1:0] rel_line_port_q;
  reg [REL_LATENCY*NUM_LANES*PRIO_W-1:0] rel_line_tc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_line_valid_q <= {(ADM_LATENCY * NUM_LANES) {1'b0}};
      adm_line_port_q <= {(ADM_LATENCY * NUM_LANES * PORT_W) {1'b0}};
      adm_line_prio_q <= {(ADM_LATENCY * NUM_LANES * PRIO_W) {1'b0}};
      rel_line_valid_q <= {(REL_LATENCY * NUM_LANES) {1'b0}};
      rel_line_port_q <= {(REL_LATENCY * NUM_LANES * PORT_W) {1'b0}};
      rel_line_tc_q <= {(REL_LATENCY * NUM_LANES * PRIO_W) {1'b0}};
    end else begin
      adm_line_valid_q <= {
        adm_line_valid_q[(ADM_LATENCY-1)*NUM_LANES-1:0], adm_req_valid & {NUM_LANES{ready}}
      };
      adm_line_port_q <= {adm_line_port_q[(ADM_LATENCY-1)*NUM_LANES*PORT_W-1:0], adm_req_in_port};
      adm_line_prio_q <= {adm_line_prio_q[(ADM_LATENCY-1)*NUM_LANES*PRIO_W-1:0], adm_req_prio};
      rel_line_valid_q <= {
        rel_line_valid_q[(REL_LATENCY-1)*NUM_LANES-1:0], rel_req_valid & {NUM_LANES{ready}}
      };
      rel_line_port_q <= {rel_line_port_q[(REL_LATENCY-1)*NUM_LANES*PORT_W-1:0], rel_req_eg_port};
      rel_line_tc_q <= {rel_line_tc_q[(REL_LATENCY-1)*NUM_LANES*PRIO_W-1:0], rel_req_tc};
    end
  end

  wire [NUM_LANES-1:0] adm_line_valid = adm_line_valid_q[(ADM_LATENCY-1)*NUM_LANES+:NUM_LANES];
  wire [NUM_LANES*PORT_W-1:0] adm_line_port =
    adm_line_port_q[(ADM_LATENCY-1)*NUM_LANES*PORT_W+:NUM_LANES*PORT_W];
  wire [NUM_LANES*PRIO_W-1:0] adm_line_prio =
    adm_line_prio_q[(ADM_LATENCY-1)*NUM_LANES*PRIO_W+:NUM_LANES*PRIO_W];
  wire [NUM_LANES-1:0] rel_line_valid = rel_line_valid_q[(REL_LATENCY-1)*NUM_LANES+:NUM_LANES];
  wire [NUM_LANES*PORT_W-1:0] rel_line_port =
    rel_line_port_q[(REL_LATENCY-1)*NUM_LANES*PORT_W+:NUM_LANES*PORT_W];
  wire [NUM_LANES*PRIO_W-1:0] rel_line_tc =
    rel_line_tc_q[(REL_LATENCY-1)*NUM_LANES*PRIO_W+:NUM_LANES*PRIO_W];

  // events of the clock, registered before they are decoded and added
  reg [NUM_LANES-1:0] evt_drop_q;
  reg [NUM_LANES*PORT_W-1:0] evt_drop_port_q;
  reg [NUM_LANES*PRIO_W-1:0] evt_drop_prio_q;
  reg [NUM_LANES*REASON_W-1:0] evt_drop_reason_q;
  reg [NUM_LANES-1:0] evt_mark_q;
  reg [NUM_LANES*PORT_W-1:0] evt_mark_port_q;
  reg [NUM_LANES*PRIO_W-1:0] evt_mark_tc_q;
  reg [NUM_PORTS-1:0] evt_pfc_tx_q;
  reg evt_rx_q;
  reg [PORT_W-1:0] evt_rx_port_q;
  reg [RX_REASON_W-1:0] evt_rx_reason_q;
  reg evt_rx_pause_q;
  reg [NUM_QUEUES-1:0] evt_storm_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_drop_q <= {NUM_LANES{1'b0}};
      evt_drop_port_q <= {(NUM_LANES * PORT_W) {1'b0}};
      evt_drop_prio_q <= {(NUM_LANES * PRIO_W) {1'b0}};
      evt_drop_reason_q <= {(NUM_LANES * REASON_W) {1'b0}};
      evt_mark_q <= {NUM_LANES{1'b0}};
      evt_mark_port_q <= {(NUM_LANES * PORT_W) {1'b0}};
      evt_mark_tc_q <= {(NUM_LANES * PRIO_W) {1'b0}};
      evt_pfc_tx_q <= {NUM_PORTS{1'b0}};
      evt_rx_q <= 1'b0;
      evt_rx_port_q <= {PORT_W{1'b0}};
      evt_rx_reason_q <= RX_REASON_NONE;
      evt_rx_pause_q <= 1'b0;
      evt_storm_q <= {NUM_QUEUES{1'b0}};
    end else begin
      evt_drop_q <= adm_rsp_valid & ~adm_rsp_admit & adm_line_valid & {NUM_LANES{ready}};
      evt_drop_port_q <= adm_line_port;
      evt_drop_prio_q <= adm_line_prio;
      evt_drop_reason_q <= adm_rsp_reason;
      evt_mark_q <= rel_rsp_valid & rel_rsp_ce & rel_line_valid & {NUM_LANES{ready}};
      evt_mark_port_q <= rel_line_port;
      evt_mark_tc_q <= rel_line_tc;
      evt_pfc_tx_q <= pfc_req_valid & pfc_req_ready & {NUM_PORTS{ready}};
      evt_rx_q <= pfcrx_evt_valid & ready;
      evt_rx_port_q <= pfcrx_evt_port;
      evt_rx_reason_q <= pfcrx_evt_reason;
      evt_rx_pause_q <= pfcrx_evt_pause;
      evt_storm_q <= egr_evt_storm & {NUM_QUEUES{ready}};
    end
  end

  wire evt_rx_accept = evt_rx_q && (evt_rx_reason_q == RX_REASON_NONE);
  wire evt_rx_reject = evt_rx_q && (evt_rx_reason_q != RX_REASON_NONE);

  // write data of the first access clock, where a clear loads zero into every byte
  wire [STAT_W-1:0] wr_bytes = clear_start ? {STAT_W{1'b0}} : wr_data & wr_mask;
  wire [STAT_W-1:0] wr_keep = clear_start ? {STAT_W{1'b1}} : wr_mask;

  // counters
  wire [NUM_PGS*STAT_W-1:0] drop_pg_count;
  wire [NUM_QUEUES*STAT_W-1:0] ecn_mark_count;
  wire [PORT_KINDS*NUM_PORTS*STAT_W-1:0] port_count;
  wire [DROP_REASONS*STAT_W-1:0] drop_reason_count;
  wire [RX_REASONS*STAT_W-1:0] reject_reason_count;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      localparam [APB_ADDR_W-1:0] PORT_OFFSET = 4 * port;
      localparam [APB_ADDR_W-1:0] KIND_STRIDE = 1 << KIND_LSB;

      for (prio = 0; prio < NUM_PRIOS; prio = prio + 1) begin : g_prio
        localparam INDEX = port * NUM_PRIOS + prio;
        localparam [31:0] INDEX_BYTES = 4 * INDEX;
        localparam [APB_ADDR_W-1:0] INDEX_OFFSET = INDEX_BYTES[APB_ADDR_W-1:0];

        wire [NUM_LANES-1:0] drop_hit;
        wire [NUM_LANES-1:0] mark_hit;

        for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
          assign drop_hit[lane] = evt_drop_q[lane]
            && ({{(32 - PORT_W) {1'b0}}, evt_drop_port_q[lane*PORT_W+:PORT_W]} == port)
            && ({{(32 - PRIO_W) {1'b0}}, evt_drop_prio_q[lane*PRIO_W+:PRIO_W]} == prio);
          assign mark_hit[lane] = evt_mark_q[lane]
            && ({{(32 - PORT_W) {1'b0}}, evt_mark_port_q[lane*PORT_W+:PORT_W]} == port)
            && ({{(32 - PRIO_W) {1'b0}}, evt_mark_tc_q[lane*PRIO_W+:PRIO_W]} == prio);
        end

        slb_csr_stat_cnt #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_PRIOS(NUM_PRIOS),
          .INC_W(LANE_INC_W)
        ) u_drop_pg (
          .clk(clk),
          .rst_n(rst_n),
          .inc(lane_count(drop_hit)),
          .wr_select(clear_start || (wr_start && (rd_addr == ADDR_DROP_PG + INDEX_OFFSET))),
          .wr_data(wr_bytes),
          .wr_mask(wr_keep),
          .count(drop_pg_count[INDEX*STAT_W+:STAT_W])
        );

        slb_csr_stat_cnt #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_PRIOS(NUM_PRIOS),
          .INC_W(LANE_INC_W)
        ) u_ecn_mark (
          .clk(clk),
          .rst_n(rst_n),
          .inc(lane_count(mark_hit)),
          .wr_select(clear_start || (wr_start && (rd_addr == ADDR_ECN_MARK + INDEX_OFFSET))),
          .wr_data(wr_bytes),
          .wr_mask(wr_keep),
          .count(ecn_mark_count[INDEX*STAT_W+:STAT_W])
        );
      end

      // frame and storm events of the port
      wire rx_here = {{(32 - PORT_W) {1'b0}}, evt_rx_port_q} == port;
      wire [PORT_KINDS*STORM_INC_W-1:0] port_inc;

      assign port_inc[KIND_PFC_TX*STORM_INC_W+:STORM_INC_W] = {
        {(STORM_INC_W - 1) {1'b0}}, evt_pfc_tx_q[port]
      };
      assign port_inc[KIND_PFC_RX*STORM_INC_W+:STORM_INC_W] = {
        {(STORM_INC_W - 1) {1'b0}}, evt_rx_accept && rx_here && !evt_rx_pause_q
      };
      assign port_inc[KIND_PAUSE_RX*STORM_INC_W+:STORM_INC_W] = {
        {(STORM_INC_W - 1) {1'b0}}, evt_rx_accept && rx_here && evt_rx_pause_q
      };
      assign port_inc[KIND_RX_REJECT*STORM_INC_W+:STORM_INC_W] = {
        {(STORM_INC_W - 1) {1'b0}}, evt_rx_reject && rx_here
      };
      assign port_inc[KIND_WD_STORM*STORM_INC_W+:STORM_INC_W] = storm_count(
        evt_storm_q[port*NUM_PRIOS+:NUM_PRIOS]
      );

      for (kind = 0; kind < PORT_KINDS; kind = kind + 1) begin : g_kind
        localparam [APB_ADDR_W-1:0] ADDR = ADDR_PORT_STAT + kind * KIND_STRIDE + PORT_OFFSET;

        slb_csr_stat_cnt #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_PRIOS(NUM_PRIOS),
          .INC_W(STORM_INC_W)
        ) u_count (
          .clk(clk),
          .rst_n(rst_n),
          .inc(port_inc[kind*STORM_INC_W+:STORM_INC_W]),
          .wr_select(clear_start || (wr_start && (rd_addr == ADDR))),
          .wr_data(wr_bytes),
          .wr_mask(wr_keep),
          .count(port_count[(kind*NUM_PORTS+port)*STAT_W+:STAT_W])
        );
      end
    end

    // pipe totals by reason, from reason 1
    for (reason = 1; reason <= DROP_REASONS; reason = reason + 1) begin : g_drop_reason
      localparam [APB_ADDR_W-1:0] ADDR = ADDR_DROP_REASON + 4 * reason;

      wire [NUM_LANES-1:0] reason_hit;

      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
        assign reason_hit[lane] = evt_drop_q[lane]
          && ({{(32 - REASON_W) {1'b0}}, evt_drop_reason_q[lane*REASON_W+:REASON_W]} == reason);
      end

      slb_csr_stat_cnt #(
        .NUM_PORTS(NUM_PORTS),
        .NUM_PRIOS(NUM_PRIOS),
        .INC_W(LANE_INC_W)
      ) u_count (
        .clk(clk),
        .rst_n(rst_n),
        .inc(lane_count(reason_hit)),
        .wr_select(clear_start || (wr_start && (rd_addr == ADDR))),
        .wr_data(wr_bytes),
        .wr_mask(wr_keep),
        .count(drop_reason_count[(reason-1)*STAT_W+:STAT_W])
      );
    end

    for (reason = 1; reason <= RX_REASONS; reason = reason + 1) begin : g_reject_reason
      localparam [APB_ADDR_W-1:0] ADDR = ADDR_REJECT_REASON + 4 * reason;

      slb_csr_stat_cnt #(
        .NUM_PORTS(NUM_PORTS),
        .NUM_PRIOS(NUM_PRIOS),
        .INC_W(1)
      ) u_count (
        .clk(clk),
        .rst_n(rst_n),
        .inc(evt_rx_q && ({{(32 - RX_REASON_W) {1'b0}}, evt_rx_reason_q} == reason)),
        .wr_select(clear_start || (wr_start && (rd_addr == ADDR))),
        .wr_data(wr_bytes),
        .wr_mask(wr_keep),
        .count(reject_reason_count[(reason-1)*STAT_W+:STAT_W])
      );
    end
  endgenerate

  // read decode
  wire [BLOCK_LSB-1:2] rd_word = rd_addr[BLOCK_LSB-1:2];
  wire [KIND_W-1:0] rd_kind = rd_addr[KIND_LSB+:KIND_W];
  wire [KIND_LSB-1:2] rd_port_slot = rd_addr[KIND_LSB-1:2];
  wire [REASON_BLOCK_LSB-1:2] rd_reason = rd_addr[REASON_BLOCK_LSB-1:2];
  wire [PG_W-1:0] rd_index = rd_addr[2+:PG_W];
  wire [PORT_W-1:0] rd_port = rd_addr[2+:PORT_W];
  wire [2:0] rd_reason_index = rd_reason - 3'd1;

  wire rd_drop_pg = (rd_addr[APB_ADDR_W-1:BLOCK_LSB] == ADDR_DROP_PG[APB_ADDR_W-1:BLOCK_LSB])
    && ({25'd0, rd_word} < NUM_PGS);
  wire rd_ecn_mark = (rd_addr[APB_ADDR_W-1:BLOCK_LSB] == ADDR_ECN_MARK[APB_ADDR_W-1:BLOCK_LSB])
    && ({25'd0, rd_word} < NUM_QUEUES);
  wire rd_port_stat = (rd_addr[APB_ADDR_W-1:BLOCK_LSB] == ADDR_PORT_STAT[APB_ADDR_W-1:BLOCK_LSB])
    && ({29'd0, rd_kind} < PORT_KINDS)
    && ({28'd0, rd_port_slot} < NUM_PORTS);
  wire rd_drop_reason =
    (rd_addr[APB_ADDR_W-1:REASON_BLOCK_LSB]
      == ADDR_DROP_REASON[APB_ADDR_W-1:REASON_BLOCK_LSB])
    && (rd_reason != 3'd0)
    && ({29'd0, rd_reason} <= DROP_REASONS);
  wire rd_reject_reason =
    (rd_addr[APB_ADDR_W-1:REASON_BLOCK_LSB]
      == ADDR_REJECT_REASON[APB_ADDR_W-1:REASON_BLOCK_LSB])
    && (rd_reason != 3'd0)
    && ({29'd0, rd_reason} <= RX_REASONS);

  // read multiplexers, one per block
  wire [STAT_W-1:0] rd_drop_pg_data = drop_pg_count[rd_index*STAT_W+:STAT_W];
  wire [STAT_W-1:0] rd_ecn_mark_data = ecn_mark_count[rd_index*STAT_W+:STAT_W];
  wire [PORT_KINDS*STAT_W-1:0] rd_kind_data;

  generate
    for (kind = 0; kind < PORT_KINDS; kind = kind + 1) begin : g_rd_kind
      wire [NUM_PORTS*STAT_W-1:0] kind_count = port_count[kind*NUM_PORTS*STAT_W+:NUM_PORTS*STAT_W];

      assign rd_kind_data[kind*STAT_W+:STAT_W] = kind_count[rd_port*STAT_W+:STAT_W];
    end
  endgenerate

  reg [STAT_W-1:0] rd_port_data;
  reg [STAT_W-1:0] rd_drop_reason_data;
  reg [STAT_W-1:0] rd_reject_reason_data;

  integer index;

  always @* begin
    rd_port_data = {STAT_W{1'b0}};
    for (index = 0; index < PORT_KINDS; index = index + 1) begin
      if ({{(32 - KIND_W) {1'b0}}, rd_kind} == index) begin
        rd_port_data = rd_kind_data[index*STAT_W+:STAT_W];
      end
    end
  end

  always @* begin
    rd_drop_reason_data   = {STAT_W{1'b0}};
    rd_reject_reason_data = {STAT_W{1'b0}};
    for (index = 0; index < RX_REASONS; index = index + 1) begin
      if ({29'd0, rd_reason_index} == index) begin
        rd_reject_reason_data = reject_reason_count[index*STAT_W+:STAT_W];
        if (index < DROP_REASONS) begin
          rd_drop_reason_data = drop_reason_count[index*STAT_W+:STAT_W];
        end
      end
    end
  end

  assign rd_hit = rd_drop_pg | rd_ecn_mark | rd_port_stat | rd_drop_reason | rd_reject_reason;
  assign rd_data = ({STAT_W{rd_drop_pg}} & rd_drop_pg_data)
    | ({STAT_W{rd_ecn_mark}} & rd_ecn_mark_data)
    | ({STAT_W{rd_port_stat}} & rd_port_data)
    | ({STAT_W{rd_drop_reason}} & rd_drop_reason_data)
    | ({STAT_W{rd_reject_reason}} & rd_reject_reason_data);

endmodule
