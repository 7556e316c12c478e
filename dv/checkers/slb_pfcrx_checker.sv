module slb_pfcrx_checker (
  clk,
  rst_n,
  rst_sync_n,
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
  evt_pause,
  timer_load,
  timer_run,
  timer_count,
  timer_start_phase
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic rst_sync_n;
  input logic ready;
  input logic rx_tvalid;
  input logic rx_tready;
  input logic [RX_DATA_W-1:0] rx_tdata;
  input logic [RX_KEEP_W-1:0] rx_tkeep;
  input logic rx_tlast;
  input logic [RX_USER_W-1:0] rx_tuser;
  input logic [NUM_PORTS-1:0] cfg_port_en;
  input logic [NUM_PORTS*RX_MODE_W-1:0] cfg_rx_mode;
  input logic [YIELD_W-1:0] tick_yield;
  input logic [FRAC_W-1:0] tick_phase;
  input logic [NUM_QUEUES-1:0] paused;
  input logic evt_valid;
  input logic [PORT_W-1:0] evt_port;
  input logic [RX_REASON_W-1:0] evt_reason;
  input logic evt_pause;
  input logic [NUM_QUEUES-1:0] timer_load;
  input logic [NUM_QUEUES-1:0] timer_run;
  input logic [NUM_QUEUES*TIMER_W-1:0] timer_count;
  input logic [NUM_QUEUES*FRAC_W-1:0] timer_start_phase;

  // bytes up to the last class time
  localparam int HEAD_BYTES = 34;

  // frame as seen on the stream, apart from the design
  logic take;
  logic in_frame;
  int beats;
  int length;
  logic bad_seen;
  logic [PORT_W-1:0] first_port;
  logic [7:0] head[HEAD_BYTES];
  logic [7:0] head_now[HEAD_BYTES];
  logic [PORT_W-1:0] port_now;
  logic bad_now;
  int length_now;

  assign take = rx_tvalid && rx_tready;

  always_comb begin
    head_now = head;
    for (int lane = 0; lane < RX_KEEP_W; lane++) begin
      int index;
      index = beats * RX_KEEP_W + lane;
      if (index < HEAD_BYTES) head_now[index] = rx_tdata[lane*8+:8];
    end
    port_now = in_frame ? first_port : rx_tuser[PORT_W-1:0];
    bad_now = bad_seen || rx_tuser[RX_USER_W-1];
    length_now = length + $countones(rx_tkeep);
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n || !rst_n) begin
      in_frame <= 1'b0;
      beats <= 0;
      length <= 0;
      bad_seen <= 1'b0;
      first_port <= '0;
      for (int i = 0; i < HEAD_BYTES; i++) head[i] <= '0;
    end else if (take) begin
      head <= head_now;
      first_port <= port_now;
      if (rx_tlast) begin
        in_frame <= 1'b0;
        beats <= 0;
        length <= 0;
        bad_seen <= 1'b0;
      end else begin
        in_frame <= 1'b1;
        beats <= beats + 1;
        length <= length_now;
        bad_seen <= bad_now;
      end
    end
  end

  // checks of the specification on the last beat
  function automatic logic [RX_REASON_W-1:0] reason_of(logic [7:0] bytes[HEAD_BYTES], logic bad,
                                                       int frame_length, logic port_en,
                                                       logic [RX_MODE_W-1:0] mode);
    logic [15:0] opcode;
    opcode = {bytes[14], bytes[15]};
    if (bad) return RX_REASON_BAD;
    if (frame_length != RX_FRAME_BYTES) return RX_REASON_LENGTH;
    if ({bytes[0], bytes[1], bytes[2], bytes[3], bytes[4], bytes[5]} != MAC_CTRL_DA)
      return RX_REASON_DA;
    if ({bytes[12], bytes[13]} != MAC_CTRL_ETHERTYPE) return RX_REASON_ETHERTYPE;
    if (opcode != OPCODE_PFC && opcode != OPCODE_PAUSE) return RX_REASON_OPCODE;
    if (!port_en) return RX_REASON_MODE;
    if (mode == RX_MODE_PFC && opcode == OPCODE_PFC) return RX_REASON_NONE;
    if (mode == RX_MODE_PAUSE && opcode == OPCODE_PAUSE) return RX_REASON_NONE;
    return RX_REASON_MODE;
  endfunction

  logic end_now;
  logic [RX_REASON_W-1:0] reason_now;
  logic [NUM_PRIOS-1:0] classes_now;
  logic [TIME_W-1:0] time_now[NUM_PRIOS];

  always_comb begin
    logic [15:0] opcode;
    end_now = take && rx_tlast;
    reason_now = reason_of(head_now, bad_now, length_now, cfg_port_en[port_now],
                           cfg_rx_mode[port_now*RX_MODE_W+:RX_MODE_W]);
    opcode = {head_now[14], head_now[15]};
    for (int i = 0; i < NUM_PRIOS; i++) begin
      if (opcode == OPCODE_PAUSE) begin
        classes_now[i] = 1'b1;
        time_now[i] = {head_now[16], head_now[17]};
      end else begin
        classes_now[i] = head_now[17][i];
        time_now[i] = {head_now[18+2*i], head_now[19+2*i]};
      end
    end
  end

  // expected frame and loads in the acting clock
  logic act_valid;
  logic [PORT_W-1:0] act_port;
  logic [RX_REASON_W-1:0] act_reason;
  logic act_pause;
  logic [NUM_QUEUES-1:0] act_load;
  logic [TIME_W-1:0] act_time[NUM_PRIOS];

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n || !rst_n) begin
      act_valid <= 1'b0;
      act_port <= '0;
      act_reason <= '0;
      act_pause <= 1'b0;
      act_load <= '0;
      for (int i = 0; i < NUM_PRIOS; i++) act_time[i] <= '0;
    end else begin
      act_valid <= end_now;
      act_port <= port_now;
      act_reason <= reason_now;
      act_pause <= end_now && reason_now == RX_REASON_NONE &&
                   {head_now[14], head_now[15]} == OPCODE_PAUSE;
      act_load <= '0;
      if (end_now && reason_now == RX_REASON_NONE) begin
        for (int i = 0; i < NUM_PRIOS; i++)
          act_load[int'(port_now)*NUM_PRIOS+i] <= classes_now[i];
      end
      act_time <= time_now;
    end
  end

  // stream handshake and frame events
  a_tready: assert property (@(posedge clk) rx_tready == ready)
    else $error("rx_tready %0d differs from ready %0d", rx_tready, ready);

  a_evt_after_last: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    take && rx_tlast |=> evt_valid)
    else $error("no frame event in the clock after a last beat");

  a_evt_origin: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    evt_valid |-> act_valid)
    else $error("frame event without a last beat in the clock before");

  a_evt_port: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    evt_valid |-> evt_port == act_port)
    else $error("frame event on port %0d, the frame came on port %0d", evt_port, act_port);

  a_evt_reason: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    evt_valid |-> evt_reason == act_reason)
    else $error("frame on port %0d rejected with reason %0d, expected %0d", act_port, evt_reason,
                act_reason);

  a_evt_pause: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    evt_pause == act_pause)
    else $error("pause flag %0d of the frame event, expected %0d", evt_pause, act_pause);

  a_load: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
    timer_load == act_load)
    else $error("timer loads 0x%0h, the acting frame loads 0x%0h", timer_load, act_load);

  // pause timers against the quanta yielded since their load
  logic [NUM_QUEUES-1:0] model_run;
  logic [TIME_W-1:0] model_time[NUM_QUEUES];
  longint model_yield[NUM_QUEUES];
  logic [FRAC_W-1:0] model_phase[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] model_paused;

  // a timer has run its time once the quanta since its load reach it
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      longint elapsed;
      elapsed = (model_yield[q] << FRAC_W) + longint'(tick_phase) - longint'(model_phase[q]);
      model_paused[q] = model_run[q] && elapsed < (longint'(model_time[q]) << FRAC_W);
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n || !rst_n) begin
      model_run <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        model_time[q] <= '0;
        model_yield[q] <= 0;
        model_phase[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (act_load[q]) begin
          model_run[q] <= act_time[q%NUM_PRIOS] != '0;
          model_time[q] <= act_time[q%NUM_PRIOS];
          model_yield[q] <= longint'(tick_yield);
          model_phase[q] <= tick_phase;
        end else if (model_run[q]) begin
          model_run[q] <= model_paused[q];
          model_yield[q] <= model_yield[q] + longint'(tick_yield);
        end
      end
    end
  end

  // timer state of the previous clock
  logic [NUM_QUEUES-1:0] paused_before;
  logic [NUM_QUEUES-1:0] load_before;
  logic [NUM_QUEUES-1:0] run_before;
  logic [NUM_QUEUES*TIMER_W-1:0] count_before;
  logic [NUM_QUEUES*FRAC_W-1:0] start_phase_before;
  logic [YIELD_W-1:0] yield_before;
  logic state_before;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n || !rst_n) begin
      state_before <= 1'b0;
    end else begin
      state_before <= 1'b1;
      paused_before <= paused;
      load_before <= timer_load;
      run_before <= timer_run;
      count_before <= timer_count;
      start_phase_before <= timer_start_phase;
      yield_before <= tick_yield;
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    wire signed [TIMER_W-1:0] count = timer_count[q*TIMER_W+:TIMER_W];
    wire signed [TIMER_W-1:0] count_last = count_before[q*TIMER_W+:TIMER_W];
    wire [FRAC_W-1:0] start_phase = timer_start_phase[q*FRAC_W+:FRAC_W];
    wire [FRAC_W-1:0] start_phase_last = start_phase_before[q*FRAC_W+:FRAC_W];

    a_paused: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
      paused[q] == model_paused[q])
      else $error("queue %0d paused %0d, expected %0d after %0d of %0d quanta", q, paused[q],
                  model_paused[q], model_yield[q], model_time[q]);

    a_paused_runs: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
      paused[q] |-> timer_run[q])
      else $error("queue %0d paused with its timer stopped", q);

    a_count_range: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
      timer_run[q] |-> count >= -(1 << YIELD_W) + 1 && count < (1 << TIME_W))
      else $error("queue %0d timer count %0d out of range", q, count);

    a_rise_by_load: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
      state_before && !paused_before[q] && paused[q] |-> load_before[q])
      else $error("queue %0d paused without a load", q);

    a_count_step: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
      state_before && paused_before[q] && !load_before[q] |->
        count == count_last - signed'(TIMER_W'(yield_before)) && start_phase == start_phase_last)
      else $error("queue %0d timer count %0d after %0d less a yield of %0d", q, count, count_last,
                  yield_before);

    a_expiry_stops: assert property (@(posedge clk) disable iff (!rst_n || !rst_sync_n)
      state_before && run_before[q] && !paused_before[q] && !load_before[q] |-> !timer_run[q])
      else $error("queue %0d timer kept running after its expiry", q);
  end
endmodule
