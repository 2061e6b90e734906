// =============================================================================
// nas_amo_resv_sva.sv : reservation set and clear assertions
// =============================================================================

module nas_amo_resv_sva (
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

  input  logic                                clk;
  input  logic                                rst_n;
  input  logic [NAS_THREADS-1:0]              set_valid;
  input  logic [NAS_THREADS*WORD_ADDR_W-1:0]  set_addr;
  input  logic [NAS_THREADS-1:0]              sc_clear;
  input  logic                                inv_valid;
  input  logic [LINE_ADDR_W-1:0]              inv_line;
  input  logic                                drain_valid;
  input  logic [TID_W-1:0]                    drain_thread;
  input  logic [WORD_ADDR_W-1:0]              drain_addr;
  input  logic [NAS_THREADS-1:0]              resv_valid;
  input  logic [NAS_THREADS*WORD_ADDR_W-1:0]  resv_addr;

  localparam LINE_WORD_W = LINE_OFS_W - WORD_OFS_W;

  // The rules are applied in a model of the checker's own, kept in flops, so
  // that no assertion reads a combinational net of the checker. Verilator
  // gives such nets their value after the edge.
  logic [NAS_THREADS-1:0]  ref_valid_q;
  logic [WORD_ADDR_W-1:0]  ref_addr_q [NAS_THREADS];
  logic [NAS_THREADS-1:0]  beaten_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid_q <= '0;
      beaten_q       <= '0;
      for (int t = 0; t < NAS_THREADS; t++) ref_addr_q[t] <= '0;
    end else begin
      for (int t = 0; t < NAS_THREADS; t++) begin
        logic [WORD_ADDR_W-1:0] granule;
        logic                   clear;
        granule = set_valid[t] ? set_addr[t*WORD_ADDR_W+:WORD_ADDR_W] : ref_addr_q[t];
        clear   = sc_clear[t] ||
                  (inv_valid && granule[WORD_ADDR_W-1:LINE_WORD_W] == inv_line) ||
                  (drain_valid && drain_thread != TID_W'(t) && drain_addr == granule);
        ref_valid_q[t] <= (ref_valid_q[t] || set_valid[t]) && !clear;
        ref_addr_q[t]  <= granule;
        beaten_q[t]       <= set_valid[t] && clear;
      end
    end
  end

  generate
    for (genvar t = 0; t < NAS_THREADS; t++) begin : g_thread
      // a set takes effect unless a clear of the same granule meets it, and
      // any other cycle keeps or clears the reservation
      a_model :
      assert property (@(posedge clk) disable iff (!rst_n)
                       resv_valid[t] == ref_valid_q[t] &&
                       (!ref_valid_q[t] || resv_addr[t*WORD_ADDR_W+:WORD_ADDR_W] == ref_addr_q[t]));

      a_clear_beats_set :
      assert property (@(posedge clk) disable iff (!rst_n) beaten_q[t] |-> !resv_valid[t]);
    end
  endgenerate

endmodule

bind nas_amo_resv nas_amo_resv_sva u_sva (.*);
