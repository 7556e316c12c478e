module slb_latency_checker (
  clk,
  rst_n,
  ready,
  adm_req_valid,
  adm_rsp_valid,
  rel_req_valid,
  rel_rsp_valid
);
  parameter NUM_PORTS = 16;
  parameter NUM_PRIOS = 8;
  `include "slb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic ready;
  input logic [NUM_LANES-1:0] adm_req_valid;
  input logic [NUM_LANES-1:0] adm_rsp_valid;
  input logic [NUM_LANES-1:0] rel_req_valid;
  input logic [NUM_LANES-1:0] rel_rsp_valid;

  // lanes taken, kept while ready stays high
  logic [NUM_LANES-1:0] adm_taken[1:ADM_LATENCY];
  logic [NUM_LANES-1:0] rel_taken[1:REL_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 1; d <= ADM_LATENCY; d++) adm_taken[d] <= '0;
      for (int d = 1; d <= REL_LATENCY; d++) rel_taken[d] <= '0;
    end else begin
      adm_taken[1] <= ready ? adm_req_valid : '0;
      rel_taken[1] <= ready ? rel_req_valid : '0;
      for (int d = 2; d <= ADM_LATENCY; d++) adm_taken[d] <= ready ? adm_taken[d-1] : '0;
      for (int d = 2; d <= REL_LATENCY; d++) rel_taken[d] <= ready ? rel_taken[d-1] : '0;
    end
  end

  a_adm_slot: assert property (@(posedge clk)
    !rst_n || adm_rsp_valid == (ready ? adm_taken[ADM_LATENCY] : '0))
    else $error("admission responses 0b%b, requests taken 4 clocks before 0b%b", $sampled(adm_rsp_valid),
                $sampled(adm_taken[ADM_LATENCY]));

  a_rel_slot: assert property (@(posedge clk)
    !rst_n || rel_rsp_valid == (ready ? rel_taken[REL_LATENCY] : '0))
    else $error("release responses 0b%b, releases taken 6 clocks before 0b%b", $sampled(rel_rsp_valid),
                $sampled(rel_taken[REL_LATENCY]));
endmodule
