module slb_rst_sync (
  clk,
  rst_n,
  rst_sync_n,
  ready
);
  input wire clk;
  input wire rst_n;
  output wire rst_sync_n;
  output wire ready;

  reg ready_s3;

  // asserts with rst_n, releases on the second edge after it
  slb_sync_cell u_sync (
    .clk(clk),
    .rst_n(rst_n),
    .d(1'b1),
    .q(rst_sync_n)
  );

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ready_s3 <= 1'b0;
    end else begin
      ready_s3 <= 1'b1;
    end
  end

  assign ready = ready_s3;

endmodule
