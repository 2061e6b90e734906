// =============================================================================
// nas_dc_tag_ram.v : four tag ways of one copy on a macro
// =============================================================================

module nas_dc_tag_ram (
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
  input wire [DC_SET_W-1:0] addr;
  input wire [DC_TAG_RAM_BITS-1:0] wdata;
  output wire [DC_TAG_RAM_BITS-1:0] rdata;

  // ---------------------------------------------------------------------------
  // Macro
  // ---------------------------------------------------------------------------
  fakeram7_64x256 u_macro (
      .clk    (clk),
      .ce_in  (ce),
      .we_in  (we),
      .addr_in(addr),
      .wd_in  (wdata),
      .rd_out (rdata)
  );

endmodule
