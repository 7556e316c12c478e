module slb_port_checker (
  clk,
  rst_n,
  ready,
  adm_req_valid,
  adm_rsp_valid,
  rel_req_valid,
  rel_rsp_valid,
  psel,
  penable,
  pwrite,
  pready,
  prdata,
  pslverr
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
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic pready;
  input logic [APB_DATA_W-1:0] prdata;
  input logic pslverr;

  // the first edge samples the block before its reset has acted, so these rules, which
  // also hold in reset, start one clock later
  a_pready_access: assert property (@(posedge clk)
    1'b1 ##1 pready |-> psel && penable)
    else $error("pready outside an access phase");

  a_pready_ready: assert property (@(posedge clk)
    1'b1 ##1 !ready |-> !pready)
    else $error("pready high while ready is low");

  a_first_access_waits: assert property (@(posedge clk) disable iff (!rst_n)
    psel && !penable ##1 psel && penable |-> !pready)
    else $error("transfer completed without its wait state");

  // ready is sampled in the sequence rather than named in disable iff, whose operand takes
  // current values, so an access held through a reset counts from the first clock with ready
  a_second_access_ends: assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready && ready ##1 psel && penable && ready |-> pready)
    else $error("transfer took more than one wait state");

  a_held_access_waits: assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !ready ##1 psel && penable && ready |-> !pready)
    else $error("access held through a reset completed without its wait state");

  a_completion_known: assert property (@(posedge clk) disable iff (!rst_n)
    pready |-> !$isunknown(pslverr) && (pwrite || !$isunknown(prdata)))
    else $error("pslverr or read data unknown at completion");

  // responses in their slot, and only for requests taken while ready was high
  for (genvar k = 0; k < NUM_LANES; k++) begin : g_lane
    a_adm_answered: assert property (@(posedge clk) disable iff (!rst_n)
      adm_req_valid[k] && ready ##1 ready ##1 ready ##1 ready ##1 ready |-> adm_rsp_valid[k])
      else $error("admission lane %0d not answered 4 clocks after its request", k);

    a_adm_origin: assert property (@(posedge clk)
      1'b1 ##1 adm_rsp_valid[k] |-> ready && $past(ready) && $past(ready, 2) && $past(ready, 3) &&
                           $past(adm_req_valid[k] && ready, ADM_LATENCY))
      else $error("admission response on lane %0d without a request taken 4 clocks before", k);

    a_rel_answered: assert property (@(posedge clk) disable iff (!rst_n)
      rel_req_valid[k] && ready ##1 ready ##1 ready ##1 ready ##1 ready ##1 ready ##1 ready
      |-> rel_rsp_valid[k])
      else $error("release lane %0d not answered 6 clocks after its request", k);

    a_rel_origin: assert property (@(posedge clk)
      1'b1 ##1 rel_rsp_valid[k] |-> ready && $past(ready) && $past(ready, 2) && $past(ready, 3) &&
                           $past(ready, 4) && $past(ready, 5) &&
                           $past(rel_req_valid[k] && ready, REL_LATENCY))
      else $error("release response on lane %0d without a request taken 6 clocks before", k);
  end
endmodule
