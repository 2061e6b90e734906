// =============================================================================
// nas_amo_resv.v : LR/SC reservation of each thread
// =============================================================================

module nas_amo_resv (
    clk,
    rst_n,
    set_valid,
    set_addr,
    sc_clear,
    inv_valid,
    inv_line,
    drain_valid,
    drain_thread,
    drain_addr,
    resv_valid,
    resv_addr
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                                clk;
  input  wire                                rst_n;

  // LR request and SC outcome
  input  wire [NAS_THREADS-1:0]              set_valid;
  input  wire [NAS_THREADS*WORD_ADDR_W-1:0]  set_addr;
  input  wire [NAS_THREADS-1:0]              sc_clear;

  // invalidation and accepted drain
  input  wire                                inv_valid;
  input  wire [LINE_ADDR_W-1:0]              inv_line;
  input  wire                                drain_valid;
  input  wire [TID_W-1:0]                    drain_thread;
  input  wire [WORD_ADDR_W-1:0]              drain_addr;

  // reservations
  output wire [NAS_THREADS-1:0]              resv_valid;
  output wire [NAS_THREADS*WORD_ADDR_W-1:0]  resv_addr;

  localparam LINE_WORD_W = LINE_OFS_W - WORD_OFS_W;

  // ===========================================================================
  // Per-thread granule
  // ===========================================================================
  // Clears are compared with the granule the reservation holds after this
  // cycle, so a clear of the granule being set beats the set.
  genvar thread;
  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_thread
      localparam [TID_W-1:0] THREAD_ID = thread;

      reg                                    valid_q;
      reg  [WORD_ADDR_W-1:0]                 addr_q;

      wire                                   set_here;
      wire [WORD_ADDR_W-1:0]                 addr_next;
      wire                                   inv_hit;
      wire                                   drain_hit;
      wire                                   clear;

      assign set_here  = set_valid[thread];
      assign addr_next = set_here ? set_addr[thread*WORD_ADDR_W+:WORD_ADDR_W] : addr_q;
      assign inv_hit   = inv_valid && (addr_next[WORD_ADDR_W-1:LINE_WORD_W] == inv_line);
      assign drain_hit = drain_valid && (drain_thread != THREAD_ID) && (drain_addr == addr_next);
      assign clear     = sc_clear[thread] || inv_hit || drain_hit;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
          addr_q  <= {WORD_ADDR_W{1'b0}};
        end else begin
          valid_q <= (set_here || valid_q) && !clear;
          addr_q  <= addr_next;
        end
      end

      assign resv_valid[thread]                         = valid_q;
      assign resv_addr[thread*WORD_ADDR_W+:WORD_ADDR_W] = addr_q;
    end
  endgenerate

endmodule
