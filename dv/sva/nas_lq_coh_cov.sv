// =============================================================================
// nas_lq_coh_cov.sv : coherence replays by cause and thread
// =============================================================================

module nas_lq_coh_cov (
    clk,
    rst_n,
    inv_valid_q,
    drain_valid_q,
    inv_same,
    drain_same,
    drain_other,
    inv_open,
    drain_open,
    entry_ag,
    entry_thread,
    lsm_older,
    coh_flag
);

`include "nas_params.vh"

  input logic                             clk;
  input logic                             rst_n;
  input logic                             inv_valid_q;
  input logic                             drain_valid_q;
  input logic [LQ_ENTRIES-1:0]            inv_same;
  input logic [LQ_ENTRIES-1:0]            drain_same;
  input logic [LQ_ENTRIES-1:0]            drain_other;
  input logic [LQ_ENTRIES-1:0]            inv_open;
  input logic [LQ_ENTRIES-1:0]            drain_open;
  input logic [LQ_ENTRIES-1:0]            entry_ag;
  input logic [LQ_ENTRIES*TID_W-1:0]      entry_thread;
  input logic [LQ_ENTRIES*LQ_ENTRIES-1:0] lsm_older;
  input logic [LQ_ENTRIES-1:0]            coh_flag;

  // ===========================================================================
  // Replay by cause, thread and the older load that is open
  // ===========================================================================
  logic [NAS_THREADS-1:0] by_inv;
  logic [NAS_THREADS-1:0] by_drain;
  logic                   open_no_addr;
  logic                   open_same_line;

  always_comb begin
    by_inv         = '0;
    by_drain       = '0;
    open_no_addr   = 1'b0;
    open_same_line = 1'b0;
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      logic [LQ_ENTRIES-1:0] older;
      logic [LQ_ENTRIES-1:0] open_inv;
      logic [LQ_ENTRIES-1:0] open_drain;
      older      = lsm_older[e*LQ_ENTRIES+:LQ_ENTRIES];
      open_inv   = older & inv_open & {LQ_ENTRIES{inv_valid_q && inv_same[e]}};
      open_drain = older & drain_open &
                   {LQ_ENTRIES{drain_valid_q && drain_other[e] && drain_same[e]}};
      if (coh_flag[e]) begin
        if (|open_inv) by_inv[entry_thread[e*TID_W+:TID_W]] = 1'b1;
        if (|open_drain) by_drain[entry_thread[e*TID_W+:TID_W]] = 1'b1;
        if (|((open_inv | open_drain) & ~entry_ag)) open_no_addr = 1'b1;
        if (|((open_inv | open_drain) & entry_ag)) open_same_line = 1'b1;
      end
    end
  end

  c_coh_inval_t0 : cover property (@(posedge clk) disable iff (!rst_n) by_inv[0]);
  c_coh_inval_t1 : cover property (@(posedge clk) disable iff (!rst_n) by_inv[1]);
  c_coh_drain_t0 : cover property (@(posedge clk) disable iff (!rst_n) by_drain[0]);
  c_coh_drain_t1 : cover property (@(posedge clk) disable iff (!rst_n) by_drain[1]);
  c_coh_older_no_addr : cover property (@(posedge clk) disable iff (!rst_n) open_no_addr);
  c_coh_older_same_line : cover property (@(posedge clk) disable iff (!rst_n) open_same_line);

endmodule

bind nas_lq_coh nas_lq_coh_cov u_cov (.*);
