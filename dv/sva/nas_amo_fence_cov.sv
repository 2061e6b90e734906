// =============================================================================
// nas_amo_fence_cov.sv : FENCE predecessor and successor sets
// =============================================================================

module nas_amo_fence_cov (
    clk,
    rst_n,
    disp_thread,
    disp_fence_pred,
    disp_fence_succ,
    slot_fence,
    fence_hold,
    busy
);

`include "nas_params.vh"
`include "nas_defs.vh"

  input logic                          clk;
  input logic                          rst_n;
  input logic [DISP_SLOTS*TID_W-1:0]   disp_thread;
  input logic [DISP_SLOTS*FENCE_W-1:0] disp_fence_pred;
  input logic [DISP_SLOTS*FENCE_W-1:0] disp_fence_succ;
  input logic [DISP_SLOTS-1:0]         slot_fence;
  input logic [LQ_ENTRIES-1:0]         fence_hold;
  input logic [NAS_THREADS*FENCE_TRACKERS-1:0] busy;

  // ===========================================================================
  // Sets as the trackers read them
  // ===========================================================================
  // Each set reduces to R and W, with I counted as R and O as W. The code is
  // {R, W}, so 0 is the empty set and 3 is RW.
  localparam [1:0] SET_NONE = 2'd0;
  localparam [1:0] SET_W    = 2'd1;
  localparam [1:0] SET_R    = 2'd2;
  localparam [1:0] SET_RW   = 2'd3;

  function automatic logic [1:0] reads_writes(input logic [FENCE_W-1:0] set);
    return {set[FENCE_BIT_R] || set[FENCE_BIT_I], set[FENCE_BIT_W] || set[FENCE_BIT_O]};
  endfunction

  logic [DISP_SLOTS*2-1:0] pred;
  logic [DISP_SLOTS*2-1:0] succ;

  always_comb begin
    for (int s = 0; s < DISP_SLOTS; s++) begin
      pred[s*2+:2] = reads_writes(disp_fence_pred[s*FENCE_W+:FENCE_W]);
      succ[s*2+:2] = reads_writes(disp_fence_succ[s*FENCE_W+:FENCE_W]);
    end
  end

  function automatic logic sets(input logic [1:0] pred_set, input logic [1:0] succ_set);
    logic seen;
    seen = 1'b0;
    for (int s = 0; s < DISP_SLOTS; s++) begin
      if (slot_fence[s] && pred[s*2+:2] == pred_set && succ[s*2+:2] == succ_set) seen = 1'b1;
    end
    return seen;
  endfunction

  // ===========================================================================
  // Predecessor and successor sets
  // ===========================================================================
  c_fence_none_none : cover property (@(posedge clk) disable iff (!rst_n) sets(SET_NONE, SET_NONE));
  c_fence_none_w    : cover property (@(posedge clk) disable iff (!rst_n) sets(SET_NONE, SET_W));
  c_fence_none_r    : cover property (@(posedge clk) disable iff (!rst_n) sets(SET_NONE, SET_R));
  c_fence_none_rw   : cover property (@(posedge clk) disable iff (!rst_n) sets(SET_NONE, SET_RW));
  c_fence_w_none    : cover property (@(posedge clk) disable iff (!rst_n) sets(SET_W, SET_NONE));
  c_fence_w_w       : cover property (@(posedge clk) disable iff (!rst_n) sets(SET_W, SET_W));
  c_fence_w_r       : cover property (@(posedge clk) disable iff (!rst_n) sets(SET_W, SET_R));
  c_fence_w_rw      : cover property (@(posedge clk) disable iff (!rst_n) sets(SET_W, SET_RW));
  c_fence_r_none    : cover property (@(posedge clk) disable iff (!rst_n) sets(SET_R, SET_NONE));
  c_fence_r_w       : cover property (@(posedge clk) disable iff (!rst_n) sets(SET_R, SET_W));
  c_fence_r_r       : cover property (@(posedge clk) disable iff (!rst_n) sets(SET_R, SET_R));
  c_fence_r_rw      : cover property (@(posedge clk) disable iff (!rst_n) sets(SET_R, SET_RW));
  c_fence_rw_none   : cover property (@(posedge clk) disable iff (!rst_n) sets(SET_RW, SET_NONE));
  c_fence_rw_w      : cover property (@(posedge clk) disable iff (!rst_n) sets(SET_RW, SET_W));
  c_fence_rw_r      : cover property (@(posedge clk) disable iff (!rst_n) sets(SET_RW, SET_R));
  c_fence_rw_rw     : cover property (@(posedge clk) disable iff (!rst_n) sets(SET_RW, SET_RW));

  // ===========================================================================
  // I and O standing alone
  // ===========================================================================
  logic pred_i_only;
  logic pred_o_only;
  logic succ_i_only;
  logic succ_o_only;

  always_comb begin
    pred_i_only = 1'b0;
    pred_o_only = 1'b0;
    succ_i_only = 1'b0;
    succ_o_only = 1'b0;
    for (int s = 0; s < DISP_SLOTS; s++) begin
      logic [FENCE_W-1:0] p;
      logic [FENCE_W-1:0] q;
      p = disp_fence_pred[s*FENCE_W+:FENCE_W];
      q = disp_fence_succ[s*FENCE_W+:FENCE_W];
      if (slot_fence[s]) begin
        if (p[FENCE_BIT_I] && !p[FENCE_BIT_R]) pred_i_only = 1'b1;
        if (p[FENCE_BIT_O] && !p[FENCE_BIT_W]) pred_o_only = 1'b1;
        if (q[FENCE_BIT_I] && !q[FENCE_BIT_R]) succ_i_only = 1'b1;
        if (q[FENCE_BIT_O] && !q[FENCE_BIT_W]) succ_o_only = 1'b1;
      end
    end
  end

  c_fence_pred_i_as_r : cover property (@(posedge clk) disable iff (!rst_n) pred_i_only);
  c_fence_pred_o_as_w : cover property (@(posedge clk) disable iff (!rst_n) pred_o_only);
  c_fence_succ_i_as_r : cover property (@(posedge clk) disable iff (!rst_n) succ_i_only);
  c_fence_succ_o_as_w : cover property (@(posedge clk) disable iff (!rst_n) succ_o_only);

  // ===========================================================================
  // Trackers
  // ===========================================================================
  c_fence_group_of_two : cover property (@(posedge clk) disable iff (!rst_n)
      &slot_fence && (disp_thread[0+:TID_W] == disp_thread[TID_W+:TID_W]));
  c_fence_holds_load : cover property (@(posedge clk) disable iff (!rst_n) |fence_hold);
  c_fence_trackers_busy_t0 : cover property (@(posedge clk) disable iff (!rst_n)
      &busy[0+:FENCE_TRACKERS]);
  c_fence_trackers_busy_t1 : cover property (@(posedge clk) disable iff (!rst_n)
      &busy[FENCE_TRACKERS+:FENCE_TRACKERS]);

endmodule

bind nas_amo_fence nas_amo_fence_cov u_cov (.*);
