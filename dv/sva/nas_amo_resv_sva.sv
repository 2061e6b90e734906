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

  generate
    for (genvar t = 0; t < NAS_THREADS; t++) begin : g_thread
      logic [WORD_ADDR_W-1:0] granule;
      logic                   clear_event;

      assign granule = set_valid[t] ? set_addr[t*WORD_ADDR_W+:WORD_ADDR_W] :
                                      resv_addr[t*WORD_ADDR_W+:WORD_ADDR_W];
      assign clear_event = sc_clear[t] ||
                           (inv_valid && granule[WORD_ADDR_W-1:LINE_WORD_W] == inv_line) ||
                           (drain_valid && drain_thread != TID_W'(t) && drain_addr == granule);

      // a set takes effect unless a clear of the same granule meets it
      a_set :
      assert property (@(posedge clk) disable iff (!rst_n)
                       set_valid[t] && !clear_event |=>
                       resv_valid[t] && resv_addr[t*WORD_ADDR_W+:WORD_ADDR_W] == $past(granule));

      a_clear_beats_set :
      assert property (@(posedge clk) disable iff (!rst_n)
                       clear_event |=> !resv_valid[t]);

      a_only_set_raises :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !resv_valid[t] && !set_valid[t] |=> !resv_valid[t]);

      a_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
                       resv_valid[t] && !set_valid[t] && !clear_event |=>
                       resv_valid[t] && $stable(resv_addr[t*WORD_ADDR_W+:WORD_ADDR_W]));
    end
  endgenerate

endmodule

bind nas_amo_resv nas_amo_resv_sva u_sva (.*);
