// =============================================================================
// fakeram7_64x256.v : simulation model of the 64x256 SRAM macro
// =============================================================================

module fakeram7_64x256 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam DEPTH = 64;
  localparam ADDR_W = 6;
  localparam BITS = 256;

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [ADDR_W-1:0] addr_in;
  input wire [BITS-1:0] wd_in;
  output reg [BITS-1:0] rd_out;

  // ---------------------------------------------------------------------------
  // Array and written marks
  // ---------------------------------------------------------------------------
  reg     [BITS-1:0] mem    [0:DEPTH-1];
  reg                written[0:DEPTH-1];

  // Every word starts unwritten so that a read before the first write returns
  // X, whatever the simulator does with uninitialized variables.
  integer            word;
  initial begin
    for (word = 0; word < DEPTH; word = word + 1) begin
      written[word] = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Port
  // ---------------------------------------------------------------------------
  // Read data is defined only on the edge after a read. A write or an idle
  // cycle leaves X on rd_out, so a user that samples it late fails in test.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in]     <= wd_in;
      written[addr_in] <= 1'b1;
      rd_out           <= {BITS{1'bx}};
    end else if (ce_in) begin
      rd_out <= written[addr_in] ? mem[addr_in] : {BITS{1'bx}};
    end else begin
      rd_out <= {BITS{1'bx}};
    end
  end

endmodule
