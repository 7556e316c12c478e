module slb_sch_shaper_checker (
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

  localparam longint BUCKET_MIN = -(longint'(1) << (BUCKET_W - 1));

  input logic clk;
  input logic rst_n;
  input logic cfg_enable;
  input logic [RATE_W-1:0] cfg_rate;
  input logic [BURST_W-1:0] cfg_burst;
  input logic [PKTS_W-1:0] charge_pkts;
  input logic [EST_W-1:0] charge_bytes;
  input logic [NUM_LANES*CORR_W-1:0] corr;
  input logic [BUCKET_W-1:0] bucket;
  input logic conform;

  // bucket of the next clock
  longint full;
  longint level;
  longint bucket_step;

  always_comb begin
    longint charge;

    charge = longint'(charge_pkts) * longint'(charge_bytes);
    for (int k = 0; k < NUM_LANES; k++) charge += longint'($signed(corr[k*CORR_W+:CORR_W]));
    full = longint'(cfg_burst) << RATE_FRAC_W;
    level = longint'($signed(bucket));
    bucket_step = level + longint'(cfg_rate) - (charge << RATE_FRAC_W);
    if (!cfg_enable || bucket_step > full) bucket_step = full;
    else if (bucket_step < BUCKET_MIN) bucket_step = BUCKET_MIN;
  end

  longint bucket_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bucket_expected <= longint'(BURST_RESET) << RATE_FRAC_W;
    else bucket_expected <= bucket_step;
  end

  a_bucket_step: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> level == bucket_expected)
    else $error("%m: bucket %0d, expected %0d (whole bytes %0d and %0d)", $sampled(level),
                $sampled(bucket_expected),
                $sampled(level >>> RATE_FRAC_W), $sampled(bucket_expected >>> RATE_FRAC_W));

  a_conform: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> conform == (!cfg_enable || level > 0))
    else $error("%m: conform %b with enable %b and bucket %0d", $sampled(conform), $sampled(cfg_enable),
                $sampled(level));
endmodule
