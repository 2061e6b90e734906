// =============================================================================
// nas_lsu_cov.sv : forwards, c1 flushes, epoch bumps and trap causes
// =============================================================================

module nas_lsu_cov (
    clk,
    rst_sync_n,
    ldp_fwd_event,
    ldp_walk_event,
    ldp_res_idx_c3,
    lq_valid,
    lq_thread,
    lq_flush_kill,
    lsm_grant_c1,
    lsm_grant_valid_c1,
    sq_valid,
    sq_completed,
    lsm_matrix,
    pred_epoch_count,
    csr_epoch_clear,
    lq_train_hold,
    wb_valid,
    wb_trap,
    wb_cause,
    cmpl_valid,
    cmpl_trap,
    cmpl_cause
);

`include "nas_params.vh"
`include "nas_defs.vh"

  input logic                             clk;
  input logic                             rst_sync_n;
  input logic [LD_PIPES-1:0]              ldp_fwd_event;
  input logic [LD_PIPES-1:0]              ldp_walk_event;
  input logic [LD_PIPES*LQ_IDX_W-1:0]     ldp_res_idx_c3;
  input logic [LQ_ENTRIES-1:0]            lq_valid;
  input logic [LQ_ENTRIES-1:0]            lq_thread;
  input logic [LQ_ENTRIES-1:0]            lq_flush_kill;
  input logic [LD_PIPES*LQ_ENTRIES-1:0]   lsm_grant_c1;
  input logic [LD_PIPES-1:0]              lsm_grant_valid_c1;
  input logic [SQ_ENTRIES-1:0]            sq_valid;
  input logic [SQ_ENTRIES-1:0]            sq_completed;
  input logic [LQ_ENTRIES*SQ_ENTRIES-1:0] lsm_matrix;
  input logic [EPOCH_CNT_W-1:0]           pred_epoch_count;
  input logic                             csr_epoch_clear;
  input logic [NAS_THREADS-1:0]           lq_train_hold;
  input logic [LD_PIPES-1:0]              wb_valid;
  input logic [LD_PIPES-1:0]              wb_trap;
  input logic [LD_PIPES*CAUSE_W-1:0]      wb_cause;
  input logic                             cmpl_valid;
  input logic                             cmpl_trap;
  input logic [CAUSE_W-1:0]               cmpl_cause;

  // ===========================================================================
  // Forward by pipe, thread and compare
  // ===========================================================================
  // The outcome cycle of a forward from FP1 is the cycle of its FP1 compare,
  // and c3 holds the same load.
  logic [LD_PIPES-1:0] fwd_fp;
  logic [LD_PIPES-1:0] fwd_fp1;
  logic [LD_PIPES-1:0] fwd_thread;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      fwd_thread[p] = lq_thread[ldp_res_idx_c3[p*LQ_IDX_W+:LQ_IDX_W]];
      fwd_fp[p]     = ldp_fwd_event[p] && !ldp_walk_event[p];
      fwd_fp1[p]    = ldp_fwd_event[p] && ldp_walk_event[p];
    end
  end

  c_fwd_fp_p0_t0 : cover property (@(posedge clk) disable iff (!rst_sync_n)
      fwd_fp[0] && !fwd_thread[0]);
  c_fwd_fp_p0_t1 : cover property (@(posedge clk) disable iff (!rst_sync_n)
      fwd_fp[0] && fwd_thread[0]);
  c_fwd_fp_p1_t0 : cover property (@(posedge clk) disable iff (!rst_sync_n)
      fwd_fp[1] && !fwd_thread[1]);
  c_fwd_fp_p1_t1 : cover property (@(posedge clk) disable iff (!rst_sync_n)
      fwd_fp[1] && fwd_thread[1]);

  c_fwd_fp1_p0_t0 : cover property (@(posedge clk) disable iff (!rst_sync_n)
      fwd_fp1[0] && !fwd_thread[0]);
  c_fwd_fp1_p0_t1 : cover property (@(posedge clk) disable iff (!rst_sync_n)
      fwd_fp1[0] && fwd_thread[0]);
  c_fwd_fp1_p1_t0 : cover property (@(posedge clk) disable iff (!rst_sync_n)
      fwd_fp1[1] && !fwd_thread[1]);
  c_fwd_fp1_p1_t1 : cover property (@(posedge clk) disable iff (!rst_sync_n)
      fwd_fp1[1] && fwd_thread[1]);

  // ===========================================================================
  // Flush of a load in c1
  // ===========================================================================
  logic [LD_PIPES-1:0] grant_killed;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      grant_killed[p] = lsm_grant_valid_c1[p] &&
                        |(lsm_grant_c1[p*LQ_ENTRIES+:LQ_ENTRIES] & lq_flush_kill);
    end
  end

  c_flush_c1 : cover property (@(posedge clk) disable iff (!rst_sync_n) |grant_killed);

  // ===========================================================================
  // Epoch bump
  // ===========================================================================
  // The count steps one cycle after the bump, so the state beside it is
  // registered. A load waits in the matrix while its row holds a store that
  // is valid and not completed.
  logic                   waiting;
  logic                   waiting_q;
  logic                   clear_q;
  logic                   train_q;
  logic [EPOCH_CNT_W-1:0] epoch_count_q;
  logic                   bump;

  always_comb begin
    waiting = 1'b0;
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      if (lq_valid[e] && |(lsm_matrix[e*SQ_ENTRIES+:SQ_ENTRIES] & sq_valid & ~sq_completed)) begin
        waiting = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      waiting_q     <= 1'b0;
      clear_q       <= 1'b0;
      train_q       <= 1'b0;
      epoch_count_q <= '0;
    end else begin
      waiting_q     <= waiting;
      clear_q       <= csr_epoch_clear;
      train_q       <= |lq_train_hold;
      epoch_count_q <= pred_epoch_count;
    end
  end

  assign bump = (pred_epoch_count != epoch_count_q);

  c_epoch_clear_loads_waiting : cover property (@(posedge clk) disable iff (!rst_sync_n)
      bump && clear_q && waiting_q);
  c_epoch_timer_loads_waiting : cover property (@(posedge clk) disable iff (!rst_sync_n)
      bump && !clear_q && waiting_q);
  c_epoch_training_held : cover property (@(posedge clk) disable iff (!rst_sync_n)
      bump && train_q);

  // ===========================================================================
  // Trap causes on the ports
  // ===========================================================================
  logic [LD_PIPES-1:0] wb_ld_misalign;
  logic [LD_PIPES-1:0] wb_ld_fault;
  logic [LD_PIPES-1:0] wb_lr_misalign;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      wb_ld_misalign[p] = wb_valid[p] && wb_trap[p] &&
                          (wb_cause[p*CAUSE_W+:CAUSE_W] == CAUSE_LD_MISALIGN);
      wb_ld_fault[p]    = wb_valid[p] && wb_trap[p] &&
                          (wb_cause[p*CAUSE_W+:CAUSE_W] == CAUSE_LD_FAULT);
      wb_lr_misalign[p] = wb_valid[p] && wb_trap[p] &&
                          (wb_cause[p*CAUSE_W+:CAUSE_W] == CAUSE_ST_MISALIGN);
    end
  end

  c_port_wb_cause4 : cover property (@(posedge clk) disable iff (!rst_sync_n) |wb_ld_misalign);
  c_port_wb_cause5 : cover property (@(posedge clk) disable iff (!rst_sync_n) |wb_ld_fault);
  c_port_wb_cause6 : cover property (@(posedge clk) disable iff (!rst_sync_n) |wb_lr_misalign);
  c_port_cmpl_cause6 : cover property (@(posedge clk) disable iff (!rst_sync_n)
      cmpl_valid && cmpl_trap && (cmpl_cause == CAUSE_ST_MISALIGN));
  c_port_cmpl_cause7 : cover property (@(posedge clk) disable iff (!rst_sync_n)
      cmpl_valid && cmpl_trap && (cmpl_cause == CAUSE_ST_FAULT));

endmodule

// The matrix is not a net of the top, so its register is connected by path.
bind nas_lsu nas_lsu_cov u_cov (
    .*,
    .lsm_matrix(u_lsm.matrix_q)
);
