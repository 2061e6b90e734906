// =============================================================================
// nas_hint_cov.sv : forwards from the second store chosen by address
// =============================================================================

module nas_hint_cov (
    clk,
    rst_sync_n,
    ldp_fwd_event,
    ldp_walk_event,
    ldp_hint_event,
    ldp_res_idx_c3,
    lq_thread
);

`include "nas_params.vh"

  input logic                         clk;
  input logic                         rst_sync_n;
  input logic [LD_PIPES-1:0]          ldp_fwd_event;
  input logic [LD_PIPES-1:0]          ldp_walk_event;
  input logic [LD_PIPES-1:0]          ldp_hint_event;
  input logic [LD_PIPES*LQ_IDX_W-1:0] ldp_res_idx_c3;
  input logic [LQ_ENTRIES-1:0]        lq_thread;

  // ===========================================================================
  // Forward by pipe and thread
  // ===========================================================================
  logic [LD_PIPES-1:0] fwd_hint;
  logic [LD_PIPES-1:0] fwd_named;
  logic [LD_PIPES-1:0] fwd_thread;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      fwd_thread[p] = lq_thread[ldp_res_idx_c3[p*LQ_IDX_W+:LQ_IDX_W]];
      fwd_hint[p]   = ldp_fwd_event[p] && ldp_hint_event[p];
      fwd_named[p]  = ldp_fwd_event[p] && ldp_walk_event[p] && !ldp_hint_event[p];
    end
  end

  c_fwd_hint_p0_t0 : cover property (@(posedge clk) disable iff (!rst_sync_n)
      fwd_hint[0] && !fwd_thread[0]);
  c_fwd_hint_p0_t1 : cover property (@(posedge clk) disable iff (!rst_sync_n)
      fwd_hint[0] && fwd_thread[0]);
  c_fwd_hint_p1_t0 : cover property (@(posedge clk) disable iff (!rst_sync_n)
      fwd_hint[1] && !fwd_thread[1]);
  c_fwd_hint_p1_t1 : cover property (@(posedge clk) disable iff (!rst_sync_n)
      fwd_hint[1] && fwd_thread[1]);

  // a second-store forward from the store the prediction names
  c_fwd_fp1_named : cover property (@(posedge clk) disable iff (!rst_sync_n) |fwd_named);

endmodule

bind nas_lsu nas_hint_cov u_hint_cov (.*);
