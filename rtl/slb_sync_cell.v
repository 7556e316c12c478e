module slb_sync_cell (
  clk,
  rst_n,
  d,
  q
);
  input wire clk;
  input wire rst_n;
  input wire d;
  output wire q;

  reg meta_s1;
  reg sync_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_s1 <= 1'b0;
      sync_s2 <= 1'b0;
    end else begin
      meta_s1 <= d;
      sync_s2 <= meta_s1;
    end
  end

  assign q = sync_s2;

endmodule
