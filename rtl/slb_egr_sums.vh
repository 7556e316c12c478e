// three returns of 255 cells, three consumptions of 63 cells
localparam RET_W = LEN_W + 2;
localparam CON_W = LEN_W;

// signed sums of credits, thresholds and one clock of lanes
localparam SUM_W = CRD_W + 3;

function [SUM_W-1:0] widen;
  input [CRD_W-1:0] value;
  begin
    widen = {{(SUM_W - CRD_W) {1'b0}}, value};
  end
endfunction
