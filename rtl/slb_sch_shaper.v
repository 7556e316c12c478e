module slb_sch_shaper (
  clk,
  rst_n,
  cfg_enable,
  cfg_rate,
  cfg_burst,
  charge_pkts,
  charge_bytes,
  corr,
  bucket,
  conform
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_sch_defs.vh"

  localparam RATE_INT_W = RATE_W - RATE_FRAC_W;
  localparam CHARGE_W = EST_W + 1;
  localparam INT_SUM_W = BUCKET_INT_W + 1;
  localparam [BUCKET_W-1:0] BUCKET_RESET = {
    {(BUCKET_INT_W - BURST_W) {1'b0}}, BURST_RESET, {RATE_FRAC_W{1'b0}}
  };
  localparam [BUCKET_W-1:0] BUCKET_MIN = {1'b1, {(BUCKET_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;

  // settings
  input wire cfg_enable;
  input wire [RATE_W-1:0] cfg_rate;
  input wire [BURST_W-1:0] cfg_burst;

  // charges of this clock
  input wire [PKTS_W-1:0] charge_pkts;
  input wire [EST_W-1:0] charge_bytes;
  input wire [NUM_LANES*CORR_W-1:0] corr;

  output wire [BUCKET_W-1:0] bucket;
  output wire conform;

  reg [BUCKET_W-1:0] shaper_bucket;

  // refill, fraction and whole bytes apart, since charges are whole bytes
  wire [RATE_FRAC_W:0] shaper_frac_sum;
  wire [RATE_FRAC_W-1:0] shaper_frac;
  wire shaper_frac_nz;
  wire [INT_SUM_W-1:0] shaper_int_wide;
  wire [INT_SUM_W-1:0] shaper_rate_int;
  wire [INT_SUM_W-1:0] shaper_corr_total;

  assign shaper_frac_sum = {1'b0, shaper_bucket[RATE_FRAC_W-1:0]} +
      {1'b0, cfg_rate[RATE_FRAC_W-1:0]};
  assign shaper_frac = shaper_frac_sum[RATE_FRAC_W-1:0];
  assign shaper_int_wide = {shaper_bucket[BUCKET_W-1], shaper_bucket[BUCKET_W-1:RATE_FRAC_W]};
  assign shaper_rate_int = {{(INT_SUM_W - RATE_INT_W) {1'b0}}, cfg_rate[RATE_W-1:RATE_FRAC_W]};
  assign shaper_corr_total = {{(INT_SUM_W - CORR_W) {corr[CORR_W-1]}}, corr[0+:CORR_W]} +
      {{(INT_SUM_W - CORR_W) {corr[2*CORR_W-1]}}, corr[CORR_W+:CORR_W]} +
      {{(INT_SUM_W - CORR_W) {corr[3*CORR_W-1]}}, corr[2*CORR_W+:CORR_W]};

  // The fraction is tested for zero without its carries, so that the cap does not wait for
  // them. A sum is zero when every bit of a ^ b equals a | b of the bit below.
  assign shaper_frac_nz = (shaper_bucket[RATE_FRAC_W-1:0] ^ cfg_rate[RATE_FRAC_W-1:0]) !=
      {shaper_bucket[RATE_FRAC_W-2:0] | cfg_rate[RATE_FRAC_W-2:0], 1'b0};

  // whole bytes, exact in one bit more
  wire [CHARGE_W-1:0] shaper_charge;
  wire [INT_SUM_W-1:0] shaper_int_sum;

  assign shaper_charge = charge_pkts[1] ? {charge_bytes, 1'b0} :
      (charge_pkts[0] ? {1'b0, charge_bytes} : {CHARGE_W{1'b0}});
  assign shaper_int_sum = shaper_int_wide + shaper_rate_int +
      {{(INT_SUM_W - 1) {1'b0}}, shaper_frac_sum[RATE_FRAC_W]} - shaper_corr_total -
      {{(INT_SUM_W - CHARGE_W) {1'b0}}, shaper_charge};

  // cap at the burst, floor at the most negative bucket
  wire shaper_over_burst;
  wire shaper_under_floor;
  reg [BUCKET_W-1:0] shaper_bucket_next;

  assign shaper_over_burst = $signed(shaper_int_sum) >
      $signed({{(INT_SUM_W - BURST_W) {1'b0}}, cfg_burst}) ||
      (shaper_int_sum == {{(INT_SUM_W - BURST_W) {1'b0}}, cfg_burst} && shaper_frac_nz);
  assign shaper_under_floor = shaper_int_sum[INT_SUM_W-1:INT_SUM_W-2] == 2'b10;

  always @(*) begin
    if (!cfg_enable || shaper_over_burst) begin
      shaper_bucket_next = {{(BUCKET_INT_W - BURST_W) {1'b0}}, cfg_burst, {RATE_FRAC_W{1'b0}}};
    end else if (shaper_under_floor) begin
      shaper_bucket_next = BUCKET_MIN;
    end else begin
      shaper_bucket_next = {shaper_int_sum[BUCKET_INT_W-1:0], shaper_frac};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shaper_bucket <= BUCKET_RESET;
    end else begin
      shaper_bucket <= shaper_bucket_next;
    end
  end

  assign bucket = shaper_bucket;
  assign conform = !cfg_enable ||
      (!shaper_bucket[BUCKET_W-1] && shaper_bucket != {BUCKET_W{1'b0}});

endmodule
