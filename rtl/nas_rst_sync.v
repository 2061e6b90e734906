// =============================================================================
// nas_rst_sync.v : asynchronous assert, synchronous release reset
// =============================================================================

module nas_rst_sync (
    clk,
    rst_n,
    rst_sync_n
);

  input  wire clk;
  input  wire rst_n;
  output wire rst_sync_n;

  // ---------------------------------------------------------------------------
  // Two-stage release
  // ---------------------------------------------------------------------------
  reg stage1_q;
  reg stage2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_q <= 1'b0;
      stage2_q <= 1'b0;
    end else begin
      stage1_q <= 1'b1;
      stage2_q <= stage1_q;
    end
  end

  assign rst_sync_n = stage2_q;

endmodule
