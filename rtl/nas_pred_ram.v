// =============================================================================
// nas_pred_ram.v : predictor table copy on one SRAM macro
// =============================================================================

module nas_pred_ram (
    clk,
    ce,
    we,
    addr,
    wdata,
    rdata
);

`include "nas_params.vh"
`include "nas_defs.vh"

  input  wire                   clk;
  input  wire                   ce;
  input  wire                   we;
  input  wire [PRED_IDX_W-1:0]  addr;
  input  wire [PRED_WORD_W-1:0] wdata;
  output wire [PRED_WORD_W-1:0] rdata;

  // ---------------------------------------------------------------------------
  // Macro pin mapping
  // ---------------------------------------------------------------------------
  // The table fills the lower half of the macro and the low data bits. The
  // upper half and the spare bits are never written or read.
  localparam SPARE_ADDR_W = PRED_RAM_ADDR_W - PRED_IDX_W;
  localparam SPARE_DATA_W = PRED_RAM_W - PRED_WORD_W;

  wire [PRED_RAM_ADDR_W-1:0] macro_addr;
  wire [PRED_RAM_W-1:0]      macro_wdata;
  wire [PRED_RAM_W-1:0]      macro_rdata;

  assign macro_addr  = {{SPARE_ADDR_W{1'b0}}, addr};
  assign macro_wdata = {{SPARE_DATA_W{1'b0}}, wdata};
  assign rdata       = macro_rdata[PRED_WORD_W-1:0];

  wire unused_spare_rdata;
  assign unused_spare_rdata = ^macro_rdata[PRED_RAM_W-1:PRED_WORD_W];

  fakeram7_2048x39 u_macro (
      .clk    (clk),
      .ce_in  (ce),
      .we_in  (we),
      .addr_in(macro_addr),
      .wd_in  (macro_wdata),
      .rd_out (macro_rdata)
  );

endmodule
