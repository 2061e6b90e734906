// =============================================================================
// nas_dc_data_ram.v : one data bank of half-line rows
// =============================================================================

module nas_dc_data_ram (
    clk,
    ce,
    we,
    addr,
    wdata,
    rdata
);

  `include "nas_dc_params.vh"

  input wire clk;
  input wire ce;
  input wire we;
  input wire [DC_ROW_W-1:0] addr;
  input wire [DC_ROW_BITS-1:0] wdata;
  output wire [DC_ROW_BITS-1:0] rdata;

  // ---------------------------------------------------------------------------
  // Macro
  // ---------------------------------------------------------------------------
  fakeram7_256x256 u_macro (
      .clk    (clk),
      .ce_in  (ce),
      .we_in  (we),
      .addr_in(addr),
      .wd_in  (wdata),
      .rd_out (rdata)
  );

endmodule
