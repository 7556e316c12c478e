// three returns of 255 cells, three consumptions of 63 cells
localparam RET_W = LEN_W + 2;
localparam CON_W = LEN_W;

// signed sums of credits, thresholds and one clock of lanes
localparam SUM_W = CRD_W + 3;
localparam [SUM_W-1:0] SUM_ONE = {{(SUM_W - 1) {1'b0}}, 1'b1};

// Three rows to two. A subtraction adds the inverted row, and the carry row has bit 0 free
// to take the +1 of another inverted row.
function [2*SUM_W-1:0] compress;
  input [SUM_W-1:0] a;
  input [SUM_W-1:0] b;
  input [SUM_W-1:0] c;
  begin
    compress = {((a & b) | (a & c) | (b & c)) << 1, a ^ b ^ c};
  end
endfunction

function [SUM_W-1:0] widen;
  input [CRD_W-1:0] value;
  begin
    widen = {{(SUM_W - CRD_W) {1'b0}}, value};
  end
endfunction
