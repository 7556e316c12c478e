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

  // frame layout, byte offsets from the destination address
  localparam BEAT_W = 3;
  localparam [BEAT_W-1:0] BEAT_LAST = {BEAT_W{1'b1}};
  localparam [BEAT_W-1:0] BEAT_HEADER = 3'd1;
  localparam TYPE_BYTE = 12;
  localparam OPCODE_BYTE = 14;
  localparam PAUSE_BYTE = 16;
  localparam TIME_BYTE = 18;
  localparam BEAT_PAUSE = PAUSE_BYTE / RX_KEEP_W;
  localparam BEATS = 1 << BEAT_W;
  localparam [BEATS-1:0] BEAT_ONE = {{(BEATS - 1) {1'b0}}, 1'b1};
  localparam [NUM_PORTS-1:0] PORT_ONE = {{(NUM_PORTS - 1) {1'b0}}, 1'b1};
  localparam WORD_W = 16;

  // byte counts saturate above the frame length
  localparam BYTES_W = 7;
  localparam KEEP_COUNT_W = 4;
  localparam [BYTES_W-1:0] BYTES_MAX = 7'd64;
  localparam [BYTES_W-1:0] FRAME_BYTES = RX_FRAME_BYTES;

  localparam YIELD_STEPS = 1 << YIELD_W;

  // phase >= start as a tree of bit pairs, because synthesis keeps a plain
  // compare as a chain and the phase arrives late
  function phase_reached;
    input [FRAC_W-1:0] phase;
    input [FRAC_W-1:0] start;
    reg [FRAC_W-1:0] greater;
    reg [FRAC_W-1:0] equal;
    integer width;
    integer pair;
    begin
      greater = phase & ~start;
      equal = ~(phase ^ start);
      for (width = FRAC_W; width > 1; width = (width + 1) / 2) begin
        for (pair = 0; pair < width / 2; pair = pair + 1) begin
          greater[pair] = greater[2*pair+1] | (equal[2*pair+1] & greater[2*pair]);
          equal[pair] = equal[2*pair+1] & equal[2*pair];
        end
        if (width % 2 == 1) begin
          greater[width/2] = greater[width-1];
          equal[width/2] = equal[width-1];
        end
      end
      phase_reached = greater[0] | equal[0];
    end
  endfunction

  // stream handshake
  wire pfcrx_take_f1;
  wire pfcrx_end_f1;
  wire [PORT_W-1:0] pfcrx_user_port_f1;
  wire pfcrx_user_bad_f1;

  assign rx_tready = ready;
  assign pfcrx_take_f1 = rx_tvalid && ready;
  assign pfcrx_end_f1 = pfcrx_take_f1 && rx_tlast;
  assign pfcrx_user_port_f1 = rx_tuser[PORT_W-1:0];
  assign pfcrx_user_bad_f1 = rx_tuser[RX_USER_W-1];

  // beat bytes in frame order, first byte on top
  wire [RX_DATA_W-1:0] pfcrx_bytes_f1;
  genvar lane;

  generate
    for (lane = 0; lane < RX_KEEP_W; lane = lane + 1) begin : g_lane
      assign pfcrx_bytes_f1[(RX_KEEP_W-1-lane)*8+:8] = rx_tdata[lane*8+:8];
    end
  endgenerate

  // bytes of the beat
  reg [KEEP_COUNT_W-1:0] pfcrx_keep_count_f1;
  integer keep_bit;

  always @(*) begin
    pfcrx_keep_count_f1 = {KEEP_COUNT_W{1'b0}};
    for (keep_bit = 0; keep_bit < RX_KEEP_W; keep_bit = keep_bit + 1) begin
      pfcrx_keep_count_f1 = pfcrx_keep_count_f1 + {{(KEEP_COUNT_W - 1) {1'b0}}, rx_tkeep[keep_bit]};
    end
  end

  // frame state
  reg [BEAT_W-1:0] pfcrx_beat_f1;
  reg [BYTES_W-1:0] pfcrx_length_f1;
  reg pfcrx_bad_f1;
  reg [PORT_W-1:0] pfcrx_port_f1;
  reg pfcrx_da_ok_f1;
  reg pfcrx_type_ok_f1;
  reg pfcrx_op_pfc_f1;
  reg pfcrx_op_pause_f1;
  wire [BEATS-1:0] pfcrx_beat_hot_f1;
  wire [BYTES_W-1:0] pfcrx_length_sum_f1;
  wire [WORD_W-1:0] pfcrx_type_f1;
  wire [WORD_W-1:0] pfcrx_opcode_f1;

  assign pfcrx_beat_hot_f1 = BEAT_ONE << pfcrx_beat_f1;
  assign pfcrx_length_sum_f1 = pfcrx_length_f1 +
      {{(BYTES_W - KEEP_COUNT_W) {1'b0}}, pfcrx_keep_count_f1};
  assign pfcrx_type_f1 = pfcrx_bytes_f1[RX_DATA_W-8*(TYPE_BYTE%RX_KEEP_W)-1-:WORD_W];
  assign pfcrx_opcode_f1 = pfcrx_bytes_f1[RX_DATA_W-8*(OPCODE_BYTE%RX_KEEP_W)-1-:WORD_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pfcrx_beat_f1 <= {BEAT_W{1'b0}};
      pfcrx_length_f1 <= {BYTES_W{1'b0}};
      pfcrx_bad_f1 <= 1'b0;
    end else if (pfcrx_end_f1) begin
      pfcrx_beat_f1 <= {BEAT_W{1'b0}};
      pfcrx_length_f1 <= {BYTES_W{1'b0}};
      pfcrx_bad_f1 <= 1'b0;
    end else if (pfcrx_take_f1) begin
      if (pfcrx_beat_f1 != BEAT_LAST) begin
        pfcrx_beat_f1 <= pfcrx_beat_f1 + 1'b1;
      end
      pfcrx_length_f1 <= (pfcrx_length_sum_f1 > BYTES_MAX) ? BYTES_MAX : pfcrx_length_sum_f1;
      pfcrx_bad_f1 <= pfcrx_bad_f1 || pfcrx_user_bad_f1;
    end
  end

  // header fields, kept until the next frame overwrites them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pfcrx_port_f1 <= {PORT_W{1'b0}};
      pfcrx_da_ok_f1 <= 1'b0;
      pfcrx_type_ok_f1 <= 1'b0;
      pfcrx_op_pfc_f1 <= 1'b0;
      pfcrx_op_pause_f1 <= 1'b0;
    end else if (pfcrx_take_f1) begin
      if (pfcrx_beat_f1 == {BEAT_W{1'b0}}) begin
        pfcrx_port_f1 <= pfcrx_user_port_f1;
        pfcrx_da_ok_f1 <= pfcrx_bytes_f1[RX_DATA_W-1-:48] == MAC_CTRL_DA;
      end
      if (pfcrx_beat_f1 == BEAT_HEADER) begin
        pfcrx_type_ok_f1 <= pfcrx_type_f1 == MAC_CTRL_ETHERTYPE;
        pfcrx_op_pfc_f1 <= pfcrx_opcode_f1 == OPCODE_PFC;
        pfcrx_op_pause_f1 <= pfcrx_opcode_f1 == OPCODE_PAUSE;
      end
    end
  end

  // pause time and class-enable byte, then the class times
  reg [WORD_W-1:0] pfcrx_pause_time_f2;
  wire [NUM_PRIOS*TIME_W-1:0] pfcrx_time_f2;
  genvar prio;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pfcrx_pause_time_f2 <= {WORD_W{1'b0}};
    end else if (pfcrx_take_f1 && pfcrx_beat_hot_f1[BEAT_PAUSE]) begin
      pfcrx_pause_time_f2 <= pfcrx_bytes_f1[RX_DATA_W-8*(PAUSE_BYTE%RX_KEEP_W)-1-:WORD_W];
    end
  end

  generate
    for (prio = 0; prio < NUM_PRIOS; prio = prio + 1) begin : g_time
      localparam FIRST = TIME_BYTE + 2 * prio;
      localparam BEAT = FIRST / RX_KEEP_W;
      reg [TIME_W-1:0] time_f2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          time_f2 <= {TIME_W{1'b0}};
        end else if (pfcrx_take_f1 && pfcrx_beat_hot_f1[BEAT]) begin
          time_f2 <= pfcrx_bytes_f1[RX_DATA_W-8*(FIRST%RX_KEEP_W)-1-:WORD_W];
        end
      end

      assign pfcrx_time_f2[prio*TIME_W+:TIME_W] = time_f2;
    end
  endgenerate

  // checks in order, on the last beat
  wire pfcrx_bad_end_f1;
  wire [PORT_W-1:0] pfcrx_port_end_f1;
  wire [RX_MODE_W-1:0] pfcrx_mode_f1;
  wire pfcrx_mode_ok_f1;
  reg [RX_REASON_W-1:0] pfcrx_reason_f1;
  wire pfcrx_accept_f1;

  assign pfcrx_bad_end_f1 = pfcrx_bad_f1 || pfcrx_user_bad_f1;
  assign pfcrx_port_end_f1 = (pfcrx_beat_f1 == {BEAT_W{1'b0}}) ? pfcrx_user_port_f1 : pfcrx_port_f1;
  assign pfcrx_mode_f1 = cfg_rx_mode[pfcrx_port_f1*RX_MODE_W+:RX_MODE_W];

  // a frame that ends on its first beat fails the length check, so the
  // registered port serves the mode check
  assign pfcrx_mode_ok_f1 = cfg_port_en[pfcrx_port_f1] &&
      ((pfcrx_mode_f1 == RX_MODE_PFC && pfcrx_op_pfc_f1) ||
      (pfcrx_mode_f1 == RX_MODE_PAUSE && pfcrx_op_pause_f1));

  always @(*) begin
    if (pfcrx_bad_end_f1) begin
      pfcrx_reason_f1 = RX_REASON_BAD;
    end else if (pfcrx_length_sum_f1 != FRAME_BYTES) begin
      pfcrx_reason_f1 = RX_REASON_LENGTH;
    end else if (!pfcrx_da_ok_f1) begin
      pfcrx_reason_f1 = RX_REASON_DA;
    end else if (!pfcrx_type_ok_f1) begin
      pfcrx_reason_f1 = RX_REASON_ETHERTYPE;
    end else if (!pfcrx_op_pfc_f1 && !pfcrx_op_pause_f1) begin
      pfcrx_reason_f1 = RX_REASON_OPCODE;
    end else if (!pfcrx_mode_ok_f1) begin
      pfcrx_reason_f1 = RX_REASON_MODE;
    end else begin
      pfcrx_reason_f1 = RX_REASON_NONE;
    end
  end

  assign pfcrx_accept_f1 = pfcrx_end_f1 && (pfcrx_reason_f1 == RX_REASON_NONE);

  // acting frame
  reg pfcrx_evt_valid_f2;
  reg [PORT_W-1:0] pfcrx_evt_port_f2;
  reg [RX_REASON_W-1:0] pfcrx_evt_reason_f2;
  reg pfcrx_evt_pause_f2;
  reg [NUM_PRIOS-1:0] pfcrx_load_prio_f2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pfcrx_evt_valid_f2 <= 1'b0;
      pfcrx_evt_port_f2 <= {PORT_W{1'b0}};
      pfcrx_evt_reason_f2 <= RX_REASON_NONE;
      pfcrx_evt_pause_f2 <= 1'b0;
      pfcrx_load_prio_f2 <= {NUM_PRIOS{1'b0}};
    end else begin
      pfcrx_evt_valid_f2 <= pfcrx_end_f1;
      pfcrx_evt_port_f2 <= pfcrx_end_f1 ? pfcrx_port_end_f1 : {PORT_W{1'b0}};
      pfcrx_evt_reason_f2 <= pfcrx_end_f1 ? pfcrx_reason_f1 : RX_REASON_NONE;
      pfcrx_evt_pause_f2 <= pfcrx_accept_f1 && pfcrx_op_pause_f1;
      if (!pfcrx_accept_f1) begin
        pfcrx_load_prio_f2 <= {NUM_PRIOS{1'b0}};
      end else if (pfcrx_op_pause_f1) begin
        pfcrx_load_prio_f2 <= {NUM_PRIOS{1'b1}};
      end else begin
        pfcrx_load_prio_f2 <= pfcrx_pause_time_f2[NUM_PRIOS-1:0];
      end
    end
  end

  assign evt_valid = pfcrx_evt_valid_f2;
  assign evt_port = pfcrx_evt_port_f2;
  assign evt_reason = pfcrx_evt_reason_f2;
  assign evt_pause = pfcrx_evt_pause_f2;

  // load value of each class, less the yield of the acting clock; an accepted
  // frame has at least eight beats, so the next frame reaches the time
  // registers two clocks after this one has loaded its timers
  wire [NUM_PRIOS-1:0] pfcrx_load_run_f2;
  wire [NUM_PRIOS*TIMER_W-1:0] pfcrx_load_count_f2;

  generate
    for (prio = 0; prio < NUM_PRIOS; prio = prio + 1) begin : g_load
      wire [TIME_W-1:0] load_time;
      wire [TIMER_W-1:0] load_full;
      wire [YIELD_STEPS*TIMER_W-1:0] load_less;
      genvar step;

      assign load_time = pfcrx_evt_pause_f2 ? pfcrx_pause_time_f2 : pfcrx_time_f2[prio*TIME_W+:TIME_W];
      assign load_full = {{(TIMER_W - TIME_W) {1'b0}}, load_time};

      for (step = 0; step < YIELD_STEPS; step = step + 1) begin : g_step
        assign load_less[step*TIMER_W+:TIMER_W] = load_full - step;
      end

      assign pfcrx_load_run_f2[prio] = load_time != {TIME_W{1'b0}};
      assign pfcrx_load_count_f2[prio*TIMER_W+:TIMER_W] = load_less[tick_yield*TIMER_W+:TIMER_W];
    end
  endgenerate

  // phase of the last load, for the timers loaded one clock ago
  reg [FRAC_W-1:0] pfcrx_load_phase_f3;
  reg [NUM_QUEUES-1:0] pfcrx_fresh_f3;
  wire [NUM_PORTS-1:0] pfcrx_port_hot_f2;
  wire [NUM_QUEUES-1:0] pfcrx_load_f2;

  assign pfcrx_port_hot_f2 = PORT_ONE << pfcrx_evt_port_f2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pfcrx_load_phase_f3 <= {FRAC_W{1'b0}};
      pfcrx_fresh_f3 <= {NUM_QUEUES{1'b0}};
    end else begin
      if (pfcrx_load_prio_f2 != {NUM_PRIOS{1'b0}}) begin
        pfcrx_load_phase_f3 <= tick_phase;
      end
      pfcrx_fresh_f3 <= pfcrx_load_f2;
    end
  end

  // pause timers
  reg [NUM_QUEUES-1:0] pfcrx_run_f3;
  reg [NUM_QUEUES*TIMER_W-1:0] pfcrx_count_f3;
  reg [NUM_QUEUES*FRAC_W-1:0] pfcrx_start_phase_f4;
  wire [NUM_QUEUES*FRAC_W-1:0] pfcrx_start_phase_f3;
  wire [NUM_QUEUES-1:0] pfcrx_expire_f3;
  wire [NUM_QUEUES-1:0] pfcrx_run_next_f3;
  wire [NUM_QUEUES*TIMER_W-1:0] pfcrx_count_next_f3;
  genvar queue;

  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_timer
      localparam PORT = queue / NUM_PRIOS;
      localparam PRIO = queue % NUM_PRIOS;
      wire [TIMER_W-1:0] count;
      wire [FRAC_W-1:0] start_phase;
      wire [YIELD_STEPS*TIMER_W-1:0] count_less;
      wire count_zero;
      wire phase_due;
      wire running;
      genvar step;

      // the start phase reaches the timer one clock after its load, so the
      // phase input drives only the compare
      assign start_phase = pfcrx_fresh_f3[queue] ? pfcrx_load_phase_f3 :
          pfcrx_start_phase_f4[queue*FRAC_W+:FRAC_W];
      assign count = pfcrx_count_f3[queue*TIMER_W+:TIMER_W];
      assign count_zero = count == {TIMER_W{1'b0}};

      assign phase_due = phase_reached(tick_phase, start_phase);
      assign pfcrx_expire_f3[queue] = count[TIMER_W-1] || (count_zero && phase_due);
      assign pfcrx_load_f2[queue] = pfcrx_load_prio_f2[PRIO] && pfcrx_port_hot_f2[PORT];
      assign running = pfcrx_run_f3[queue] && !pfcrx_expire_f3[queue];

      // count for every yield, so the late tick only selects
      for (step = 0; step < YIELD_STEPS; step = step + 1) begin : g_step
        assign count_less[step*TIMER_W+:TIMER_W] = count - step;
      end

      // an expiring timer also counts down, since its count is not read
      // again before a load
      assign pfcrx_run_next_f3[queue] = pfcrx_load_f2[queue] ? pfcrx_load_run_f2[PRIO] : running;
      assign pfcrx_count_next_f3[queue*TIMER_W+:TIMER_W] =
          pfcrx_load_f2[queue] ? pfcrx_load_count_f2[PRIO*TIMER_W+:TIMER_W] :
          pfcrx_run_f3[queue] ? count_less[tick_yield*TIMER_W+:TIMER_W] : count;
      assign pfcrx_start_phase_f3[queue*FRAC_W+:FRAC_W] = start_phase;
      assign paused[queue] = running;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pfcrx_run_f3 <= {NUM_QUEUES{1'b0}};
      pfcrx_count_f3 <= {(NUM_QUEUES * TIMER_W) {1'b0}};
      pfcrx_start_phase_f4 <= {(NUM_QUEUES * FRAC_W) {1'b0}};
    end else begin
      pfcrx_run_f3 <= pfcrx_run_next_f3;
      pfcrx_count_f3 <= pfcrx_count_next_f3;
      pfcrx_start_phase_f4 <= pfcrx_start_phase_f3;
    end
  end

endmodule
