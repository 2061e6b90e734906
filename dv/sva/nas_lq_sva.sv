// =============================================================================
// nas_lq_sva.sv : load queue and ordering checker assertions
// =============================================================================

module nas_lq_sva (
    clk,
    rst_n,
    alloc_lq_wr_d0,
    alloc_lq_idx_d0,
    alloc_lq_commit,
    alloc_lq_commit_idx,
    alloc_flush_f1,
    alloc_flush_thread_f1,
    alloc_flush_rob_tag_f1,
    pred_row_wr_d2,
    pred_row_lq_idx_d2,
    pred_fp_d2,
    pred_fp1_d2,
    lsm_sel_c0,
    lsm_sel_valid_c0,
    lsm_grant_c1,
    lsm_grant_valid_c1,
    ldp_ag_wr_a2,
    ldp_ag_idx_a2,
    ldp_fwd_valid_c2,
    ldp_fwd_idx_c2,
    ldp_res_valid_c3,
    ldp_res_idx_c3,
    ldp_res_kind_c3,
    sq_psearch_valid,
    sq_psearch_thread,
    sq_psearch_tag,
    pred_train_ready,
    pred_train_pending,
    ordf_ready,
    lq_valid,
    lq_thread,
    lq_rob_tag,
    lq_flush_kill,
    lq_issue_ok,
    lq_rd_valid_c1,
    lq_rd_idx_c1,
    lq_rd_fp_c1,
    lq_rd_fp1_c1,
    lq_psearch_done,
    lq_psearch_done_thread,
    lq_psearch_done_tag,
    lq_train_valid,
    lq_train_thread,
    lq_train_pred_idx,
    lq_train_dist,
    lq_train_hold,
    ordf_valid,
    ordf_rob_tag,
    lq_ordf_event,
    entry_row,
    entry_ag,
    entry_issued,
    entry_fwd_pending,
    entry_bound,
    entry_miss_wait,
    entry_replay_wait,
    entry_store_wait,
    flag_valid,
    flag_store,
    flag_tag,
    mark_valid,
    search_flag,
    search_mark,
    search_thread,
    coh_flag,
    train_push,
    train_lost,
    ldp_wait_hint_valid_c4,
    ldp_wait_hint_idx_c4,
    ldp_wait_hint_thread_c4,
    ldp_wait_hint_dist_c4,
    entry_pred_idx,
    lq_wait_hint_valid,
    lq_wait_hint_thread,
    lq_wait_hint_pred_idx,
    lq_wait_hint_dist
);

`include "nas_params.vh"
`include "nas_defs.vh"

  localparam integer SEARCH_PORTS = 2;
  localparam integer DONE_LATENCY = PSEARCH_DONE_LAT;
  localparam integer TRAIN_DEPTH  = 4;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  logic                                clk;
  input  logic                                rst_n;
  input  logic [DISP_SLOTS-1:0]               alloc_lq_wr_d0;
  input  logic [DISP_SLOTS*LQ_IDX_W-1:0]      alloc_lq_idx_d0;
  input  logic [DISP_SLOTS-1:0]               alloc_lq_commit;
  input  logic [DISP_SLOTS*LQ_IDX_W-1:0]      alloc_lq_commit_idx;
  input  logic                                alloc_flush_f1;
  input  logic [TID_W-1:0]                    alloc_flush_thread_f1;
  input  logic [ROB_TAG_W-1:0]                alloc_flush_rob_tag_f1;
  input  logic [DISP_SLOTS-1:0]               pred_row_wr_d2;
  input  logic [DISP_SLOTS*LQ_IDX_W-1:0]      pred_row_lq_idx_d2;
  input  logic [DISP_SLOTS*SQ_ENTRIES-1:0]    pred_fp_d2;
  input  logic [DISP_SLOTS*SQ_ENTRIES-1:0]    pred_fp1_d2;
  input  logic [LD_PIPES*LQ_ENTRIES-1:0]      lsm_sel_c0;
  input  logic [LD_PIPES-1:0]                 lsm_sel_valid_c0;
  input  logic [LD_PIPES*LQ_ENTRIES-1:0]      lsm_grant_c1;
  input  logic [LD_PIPES-1:0]                 lsm_grant_valid_c1;
  input  logic [LD_PIPES-1:0]                 ldp_ag_wr_a2;
  input  logic [LD_PIPES*LQ_IDX_W-1:0]        ldp_ag_idx_a2;
  input  logic [LD_PIPES-1:0]                 ldp_fwd_valid_c2;
  input  logic [LD_PIPES*LQ_IDX_W-1:0]        ldp_fwd_idx_c2;
  input  logic [LD_PIPES-1:0]                 ldp_res_valid_c3;
  input  logic [LD_PIPES*LQ_IDX_W-1:0]        ldp_res_idx_c3;
  input  logic [LD_PIPES*RES_KIND_W-1:0]      ldp_res_kind_c3;
  input  logic                                sq_psearch_valid;
  input  logic [TID_W-1:0]                    sq_psearch_thread;
  input  logic [TAG_W-1:0]                    sq_psearch_tag;
  input  logic                                pred_train_ready;
  input  logic [NAS_THREADS-1:0]              pred_train_pending;
  input  logic [NAS_THREADS-1:0]              ordf_ready;
  input  logic [LQ_ENTRIES-1:0]               lq_valid;
  input  logic [LQ_ENTRIES*TID_W-1:0]         lq_thread;
  input  logic [LQ_ENTRIES*ROB_TAG_W-1:0]     lq_rob_tag;
  input  logic [LQ_ENTRIES-1:0]               lq_flush_kill;
  input  logic [LQ_ENTRIES-1:0]               lq_issue_ok;
  input  logic [LD_PIPES-1:0]                 lq_rd_valid_c1;
  input  logic [LD_PIPES*LQ_IDX_W-1:0]        lq_rd_idx_c1;
  input  logic [LD_PIPES*SQ_ENTRIES-1:0]      lq_rd_fp_c1;
  input  logic [LD_PIPES*SQ_ENTRIES-1:0]      lq_rd_fp1_c1;
  input  logic                                lq_psearch_done;
  input  logic [TID_W-1:0]                    lq_psearch_done_thread;
  input  logic [TAG_W-1:0]                    lq_psearch_done_tag;
  input  logic                                lq_train_valid;
  input  logic [TID_W-1:0]                    lq_train_thread;
  input  logic [PRED_IDX_W-1:0]               lq_train_pred_idx;
  input  logic [DIST_W-1:0]                   lq_train_dist;
  input  logic [NAS_THREADS-1:0]              lq_train_hold;
  input  logic [NAS_THREADS-1:0]              ordf_valid;
  input  logic [NAS_THREADS*ROB_TAG_W-1:0]    ordf_rob_tag;
  input  logic [NAS_THREADS-1:0]              lq_ordf_event;
  input  logic [LQ_ENTRIES-1:0]               entry_row;
  input  logic [LQ_ENTRIES-1:0]               entry_ag;
  input  logic [LQ_ENTRIES-1:0]               entry_issued;
  input  logic [LQ_ENTRIES-1:0]               entry_fwd_pending;
  input  logic [LQ_ENTRIES-1:0]               entry_bound;
  input  logic [LQ_ENTRIES-1:0]               entry_miss_wait;
  input  logic [LQ_ENTRIES-1:0]               entry_replay_wait;
  input  logic [LQ_ENTRIES-1:0]               entry_store_wait;
  input  logic [LQ_ENTRIES-1:0]               flag_valid;
  input  logic [LQ_ENTRIES-1:0]               flag_store;
  input  logic [LQ_ENTRIES*TAG_W-1:0]         flag_tag;
  input  logic [LQ_ENTRIES-1:0]               mark_valid;
  input  logic [SEARCH_PORTS*LQ_ENTRIES-1:0]  search_flag;
  input  logic [SEARCH_PORTS*LQ_ENTRIES-1:0]  search_mark;
  input  logic [SEARCH_PORTS*TID_W-1:0]       search_thread;
  input  logic [LQ_ENTRIES-1:0]               coh_flag;
  input  logic [NAS_THREADS-1:0]              train_push;
  input  logic [NAS_THREADS-1:0]              train_lost;
  input  logic [LD_PIPES-1:0]                 ldp_wait_hint_valid_c4;
  input  logic [LD_PIPES*LQ_IDX_W-1:0]        ldp_wait_hint_idx_c4;
  input  logic [LD_PIPES*TID_W-1:0]           ldp_wait_hint_thread_c4;
  input  logic [LD_PIPES*DIST_W-1:0]          ldp_wait_hint_dist_c4;
  input  logic [LQ_ENTRIES*PRED_IDX_W-1:0]    entry_pred_idx;
  input  logic [LD_PIPES-1:0]                 lq_wait_hint_valid;
  input  logic [LD_PIPES*TID_W-1:0]           lq_wait_hint_thread;
  input  logic [LD_PIPES*PRED_IDX_W-1:0]      lq_wait_hint_pred_idx;
  input  logic [LD_PIPES*DIST_W-1:0]          lq_wait_hint_dist;

  // ===========================================================================
  // Reference functions
  // ===========================================================================
  function automatic logic rob_older(input logic [ROB_TAG_W-1:0] rob_a,
                                     input logic [ROB_TAG_W-1:0] rob_b);
    logic [ROB_TAG_W-1:0] diff;
    diff = rob_a - rob_b;
    return diff[ROB_TAG_W-1];
  endfunction

  // store tag a is older than b
  function automatic logic tag_older(input logic [TAG_W-1:0] tag_a,
                                     input logic [TAG_W-1:0] tag_b);
    logic [TAG_W-1:0] diff;
    diff = tag_a - tag_b;
    return diff[TAG_W-1];
  endfunction

  // a valid flagged load of the thread with this ROB tag that survives this cycle
  function automatic logic named_load(input logic [TID_W-1:0] thread,
                                      input logic [ROB_TAG_W-1:0] rob_tag);
    logic found;
    found = 1'b0;
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      if ($sampled(lq_valid[e]) && $sampled(flag_valid[e]) && !$sampled(lq_flush_kill[e]) &&
          ($sampled(lq_thread[e*TID_W+:TID_W]) == thread) &&
          ($sampled(lq_rob_tag[e*ROB_TAG_W+:ROB_TAG_W]) == rob_tag)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // store flag of the load with this ROB tag, from the given flag vector
  function automatic logic named_store_flag(input logic [TID_W-1:0] thread,
                                            input logic [ROB_TAG_W-1:0] rob_tag,
                                            input logic [LQ_ENTRIES-1:0] store_flags);
    logic found;
    found = 1'b0;
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      if ($sampled(lq_valid[e]) && store_flags[e] &&
          ($sampled(lq_thread[e*TID_W+:TID_W]) == thread) &&
          ($sampled(lq_rob_tag[e*ROB_TAG_W+:ROB_TAG_W]) == rob_tag)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // ===========================================================================
  // Allocation, commit, row and address writes
  // ===========================================================================
  for (genvar s = 0; s < DISP_SLOTS; s++) begin : g_slot
    a_alloc_free :
    assert property (@(posedge clk) disable iff (!rst_n)
                     alloc_lq_wr_d0[s] |-> !lq_valid[alloc_lq_idx_d0[s*LQ_IDX_W+:LQ_IDX_W]]);

    // The LSM writes a new entry's age row at the end of D1, so in D1 the
    // entry must give the coherence search and the oldest-flag pick no reason
    // to read it.
    a_alloc_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
                     alloc_lq_wr_d0[s] |=>
                     !entry_issued[$past(alloc_lq_idx_d0[s*LQ_IDX_W+:LQ_IDX_W])] &&
                     !flag_valid[$past(alloc_lq_idx_d0[s*LQ_IDX_W+:LQ_IDX_W])] &&
                     !coh_flag[$past(alloc_lq_idx_d0[s*LQ_IDX_W+:LQ_IDX_W])]);

    a_commit_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
                     alloc_lq_commit[s] |->
                     lq_valid[alloc_lq_commit_idx[s*LQ_IDX_W+:LQ_IDX_W]] &&
                     entry_bound[alloc_lq_commit_idx[s*LQ_IDX_W+:LQ_IDX_W]] &&
                     !lq_flush_kill[alloc_lq_commit_idx[s*LQ_IDX_W+:LQ_IDX_W]]);

    a_row_once :
    assert property (@(posedge clk) disable iff (!rst_n)
                     pred_row_wr_d2[s] && lq_valid[pred_row_lq_idx_d2[s*LQ_IDX_W+:LQ_IDX_W]] |->
                     !entry_row[pred_row_lq_idx_d2[s*LQ_IDX_W+:LQ_IDX_W]] &&
                     $onehot0(pred_fp_d2[s*SQ_ENTRIES+:SQ_ENTRIES]));

    // FP1 is one further entry, never without an FP
    a_row_fp1 :
    assert property (@(posedge clk) disable iff (!rst_n)
                     pred_row_wr_d2[s] |->
                     $onehot0(pred_fp1_d2[s*SQ_ENTRIES+:SQ_ENTRIES]) &&
                     ((pred_fp1_d2[s*SQ_ENTRIES+:SQ_ENTRIES] &
                       pred_fp_d2[s*SQ_ENTRIES+:SQ_ENTRIES]) == '0) &&
                     ((pred_fp1_d2[s*SQ_ENTRIES+:SQ_ENTRIES] == '0) ||
                      (pred_fp_d2[s*SQ_ENTRIES+:SQ_ENTRIES] != '0)));
  end

  a_alloc_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   &alloc_lq_wr_d0 |->
                   alloc_lq_idx_d0[0+:LQ_IDX_W] != alloc_lq_idx_d0[LQ_IDX_W+:LQ_IDX_W]);

  a_commit_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   &alloc_lq_commit |->
                   alloc_lq_commit_idx[0+:LQ_IDX_W] != alloc_lq_commit_idx[LQ_IDX_W+:LQ_IDX_W]);

  a_ag_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   &ldp_ag_wr_a2 |->
                   ldp_ag_idx_a2[0+:LQ_IDX_W] != ldp_ag_idx_a2[LQ_IDX_W+:LQ_IDX_W]);

  // ===========================================================================
  // Select, grant and read ports
  // ===========================================================================
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_pipe
    logic [LQ_ENTRIES-1:0] parity;

    for (genvar e = 0; e < LQ_ENTRIES; e++) begin : g_parity
      assign parity[e] = ((e % LD_PIPES) == p);
    end

    a_sel_onehot :
    assert property (@(posedge clk) disable iff (!rst_n)
                     lsm_sel_valid_c0[p] |-> $onehot(lsm_sel_c0[p*LQ_ENTRIES+:LQ_ENTRIES]));

    a_sel_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
                     lsm_sel_valid_c0[p] |->
                     (lsm_sel_c0[p*LQ_ENTRIES+:LQ_ENTRIES] & ~(lq_issue_ok & parity)) == '0);

    a_grant_onehot :
    assert property (@(posedge clk) disable iff (!rst_n)
                     lsm_grant_valid_c1[p] |->
                     $onehot(lsm_grant_c1[p*LQ_ENTRIES+:LQ_ENTRIES]) &&
                     (lsm_grant_c1[p*LQ_ENTRIES+:LQ_ENTRIES] & ~parity) == '0);

    a_rd_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
                     lq_rd_valid_c1[p] |->
                     lsm_grant_valid_c1[p] &&
                     lsm_grant_c1[p*LQ_ENTRIES+lq_rd_idx_c1[p*LQ_IDX_W+:LQ_IDX_W]] &&
                     lq_valid[lq_rd_idx_c1[p*LQ_IDX_W+:LQ_IDX_W]] &&
                     !lq_flush_kill[lq_rd_idx_c1[p*LQ_IDX_W+:LQ_IDX_W]] &&
                     $onehot0(lq_rd_fp_c1[p*SQ_ENTRIES+:SQ_ENTRIES]) &&
                     $onehot0(lq_rd_fp1_c1[p*SQ_ENTRIES+:SQ_ENTRIES]));

    a_rd_killed :
    assert property (@(posedge clk) disable iff (!rst_n)
                     lsm_grant_valid_c1[p] &&
                     ((lsm_grant_c1[p*LQ_ENTRIES+:LQ_ENTRIES] & lq_valid & ~lq_flush_kill) == '0)
                     |-> !lq_rd_valid_c1[p]);

    a_ag_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ldp_ag_wr_a2[p] |->
                     lq_valid[ldp_ag_idx_a2[p*LQ_IDX_W+:LQ_IDX_W]] &&
                     !entry_ag[ldp_ag_idx_a2[p*LQ_IDX_W+:LQ_IDX_W]]);

    a_fwd_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ldp_fwd_valid_c2[p] |->
                     parity[ldp_fwd_idx_c2[p*LQ_IDX_W+:LQ_IDX_W]] &&
                     entry_fwd_pending[ldp_fwd_idx_c2[p*LQ_IDX_W+:LQ_IDX_W]]);

    // A walking load reports its forward outcome in the cycle of its outcome.
    a_res_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ldp_res_valid_c3[p] |->
                     parity[ldp_res_idx_c3[p*LQ_IDX_W+:LQ_IDX_W]] &&
                     entry_issued[ldp_res_idx_c3[p*LQ_IDX_W+:LQ_IDX_W]] &&
                     (!entry_fwd_pending[ldp_res_idx_c3[p*LQ_IDX_W+:LQ_IDX_W]] ||
                      (ldp_fwd_valid_c2[p] &&
                       (ldp_fwd_idx_c2[p*LQ_IDX_W+:LQ_IDX_W] ==
                        ldp_res_idx_c3[p*LQ_IDX_W+:LQ_IDX_W]))) &&
                     (ldp_res_kind_c3[p*RES_KIND_W+:RES_KIND_W] inside
                      {RES_BOUND, RES_MISS, RES_REPLAY, RES_WAIT_STORE, RES_WAIT_DRAIN, RES_TRAP}));
  end

  // ===========================================================================
  // Entry invariants
  // ===========================================================================
  for (genvar e = 0; e < LQ_ENTRIES; e++) begin : g_entry
    logic kill_ref;
    logic [ROB_TAG_W-1:0] rob_tag;

    assign rob_tag  = lq_rob_tag[e*ROB_TAG_W+:ROB_TAG_W];
    assign kill_ref = lq_valid[e] && alloc_flush_f1 &&
                      (lq_thread[e*TID_W+:TID_W] == alloc_flush_thread_f1) &&
                      !rob_older(rob_tag, alloc_flush_rob_tag_f1);

    a_kill :
    assert property (@(posedge clk) disable iff (!rst_n) lq_flush_kill[e] == kill_ref);

    a_issue_ok :
    assert property (@(posedge clk) disable iff (!rst_n)
                     lq_issue_ok[e] == (lq_valid[e] && entry_row[e] && entry_ag[e] &&
                                        !entry_issued[e] && !entry_bound[e] &&
                                        !entry_miss_wait[e] && !entry_replay_wait[e] &&
                                        !entry_store_wait[e] && !kill_ref));

    a_issued_has_address :
    assert property (@(posedge clk) disable iff (!rst_n) entry_issued[e] |-> entry_ag[e]);

    a_bound_issued :
    assert property (@(posedge clk) disable iff (!rst_n) entry_bound[e] |-> entry_issued[e]);

    a_pending_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
                     entry_fwd_pending[e] |-> entry_issued[e] && !entry_bound[e]);

    a_wait_not_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
                     entry_miss_wait[e] || entry_replay_wait[e] || entry_store_wait[e] |->
                     !entry_issued[e] &&
                     $onehot({entry_miss_wait[e], entry_replay_wait[e], entry_store_wait[e]}));

    a_state_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !lq_valid[e] |->
                     !entry_row[e] && !entry_ag[e] && !entry_issued[e] && !entry_bound[e] &&
                     !flag_valid[e] && !mark_valid[e]);

    a_mark_pending :
    assert property (@(posedge clk) disable iff (!rst_n) mark_valid[e] |-> entry_fwd_pending[e]);

    // the training tag only moves to a younger store
    a_flag_tag_younger :
    assert property (@(posedge clk) disable iff (!rst_n)
                     $past(flag_store[e]) && flag_store[e] |->
                     !tag_older(flag_tag[e*TAG_W+:TAG_W], $past(flag_tag[e*TAG_W+:TAG_W])));

    a_coh_performed :
    assert property (@(posedge clk) disable iff (!rst_n)
                     coh_flag[e] |-> lq_valid[e] && entry_issued[e] && !lq_flush_kill[e]);

    for (genvar q = 0; q < SEARCH_PORTS; q++) begin : g_port
      a_search_thread :
      assert property (@(posedge clk) disable iff (!rst_n)
                       search_flag[q*LQ_ENTRIES+e] || search_mark[q*LQ_ENTRIES+e] |->
                       lq_thread[e*TID_W+:TID_W] == search_thread[q*TID_W+:TID_W] &&
                       entry_issued[e]);

      a_mark_only_pending :
      assert property (@(posedge clk) disable iff (!rst_n)
                       search_mark[q*LQ_ENTRIES+e] |-> entry_fwd_pending[e]);

      a_flag_not_pending :
      assert property (@(posedge clk) disable iff (!rst_n)
                       search_flag[q*LQ_ENTRIES+e] |-> !entry_fwd_pending[e]);
    end
  end

  // ===========================================================================
  // Ordering-flush requests
  // ===========================================================================
  logic [NAS_THREADS-1:0] transfer;
  logic [NAS_THREADS-1:0] answered_q;
  logic [NAS_THREADS-1:0] flush_here;

  assign transfer = ordf_valid & ordf_ready;

  for (genvar t = 0; t < NAS_THREADS; t++) begin : g_thread
    assign flush_here[t] = alloc_flush_f1 && (alloc_flush_thread_f1 == t);
  end

  // waiting for the flush that answers a transfer, from its tag or older
  logic [NAS_THREADS-1:0]           answer_here;
  logic [NAS_THREADS*ROB_TAG_W-1:0] sent_tag_q;

  for (genvar t = 0; t < NAS_THREADS; t++) begin : g_answer
    assign answer_here[t] = flush_here[t] &&
                            !rob_older(sent_tag_q[t*ROB_TAG_W+:ROB_TAG_W], alloc_flush_rob_tag_f1);

    always_ff @(posedge clk) begin
      if (transfer[t]) sent_tag_q[t*ROB_TAG_W+:ROB_TAG_W] <= ordf_rob_tag[t*ROB_TAG_W+:ROB_TAG_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered_q <= '0;
    end else begin
      answered_q <= transfer | (answered_q & ~answer_here);
    end
  end

  for (genvar t = 0; t < NAS_THREADS; t++) begin : g_request
    a_request_named :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ordf_valid[t] |-> named_load(TID_W'(t), ordf_rob_tag[t*ROB_TAG_W+:ROB_TAG_W]));

    a_request_survives :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ordf_valid[t] && flush_here[t] |->
                     rob_older(ordf_rob_tag[t*ROB_TAG_W+:ROB_TAG_W], alloc_flush_rob_tag_f1));

    a_quiet_after_transfer :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ordf_valid[t] |-> !answered_q[t] || answer_here[t]);
  end

  a_ordf_event :
  assert property (@(posedge clk) disable iff (!rst_n) lq_ordf_event == transfer);

  // ===========================================================================
  // Training queue
  // ===========================================================================
  // Reference occupancy: one push per store-flagged load that the request
  // register takes, in the cycle before, while there is room, and one pop per
  // accepted request. The per-thread counts give the dispatch hold. Wait
  // hints are not counted, so the exact checks below leave a hint no way
  // into the queue, the hold or the room.
  logic [LQ_ENTRIES-1:0] flag_store_q;
  int                    train_count_q;
  int                    train_fill;
  int                    queued_q [NAS_THREADS];
  int                    queued_next [NAS_THREADS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_store_q <= '0;
    end else begin
      flag_store_q <= flag_store;
    end
  end

  always_comb begin
    train_fill = train_count_q;
    for (int t = 0; t < NAS_THREADS; t++) begin
      queued_next[t] = queued_q[t] + int'(train_push[t]) -
                       int'(lq_train_valid && pred_train_ready && (lq_train_thread == TID_W'(t)));
      if (train_push[t]) train_fill++;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_count_q <= 0;
      queued_q      <= '{default: 0};
    end else begin
      train_count_q <= train_fill - int'(lq_train_valid && pred_train_ready);
      queued_q      <= queued_next;
    end
  end

  // a push finds room, a loss finds the queue full
  a_train_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (train_push[0] -> train_count_q < TRAIN_DEPTH) &&
                   (train_lost[0] -> train_count_q == TRAIN_DEPTH) &&
                   (train_push[1] -> train_count_q + int'(train_push[0]) < TRAIN_DEPTH) &&
                   (train_lost[1] -> train_count_q + int'(train_push[0]) == TRAIN_DEPTH));

  // ===========================================================================
  // Wait hints
  // ===========================================================================
  // A hint comes from a load that reported a drain wait one cycle before and
  // is still in the queue. It is passed on with the load's predictor index,
  // pipe 0 first, and at most one per thread.
  logic [LD_PIPES-1:0]          drain_wait_q;
  logic [LD_PIPES*LQ_IDX_W-1:0] drain_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_wait_q <= '0;
      drain_idx_q  <= '0;
    end else begin
      for (int p = 0; p < LD_PIPES; p++) begin
        drain_wait_q[p] <= ldp_res_valid_c3[p] &&
                           ldp_res_kind_c3[p*RES_KIND_W+:RES_KIND_W] == RES_WAIT_DRAIN;
      end
      drain_idx_q <= ldp_res_idx_c3;
    end
  end

  logic [LD_PIPES-1:0] hint_expected;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      hint_expected[p] = ldp_wait_hint_valid_c4[p];
      for (int q = 0; q < p; q++) begin
        if (ldp_wait_hint_valid_c4[q] &&
            ldp_wait_hint_thread_c4[q*TID_W+:TID_W] == ldp_wait_hint_thread_c4[p*TID_W+:TID_W])
          hint_expected[p] = 1'b0;
      end
    end
  end

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_hint
    a_hint_after_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ldp_wait_hint_valid_c4[p] |->
                     drain_wait_q[p] &&
                     drain_idx_q[p*LQ_IDX_W+:LQ_IDX_W] == ldp_wait_hint_idx_c4[p*LQ_IDX_W+:LQ_IDX_W] &&
                     lq_valid[ldp_wait_hint_idx_c4[p*LQ_IDX_W+:LQ_IDX_W]] &&
                     lq_thread[ldp_wait_hint_idx_c4[p*LQ_IDX_W+:LQ_IDX_W]*TID_W+:TID_W] ==
                     ldp_wait_hint_thread_c4[p*TID_W+:TID_W]);

    a_hint_passed :
    assert property (@(posedge clk) disable iff (!rst_n)
                     lq_wait_hint_valid[p] == hint_expected[p]);

    a_hint_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
                     lq_wait_hint_valid[p] |->
                     lq_wait_hint_thread[p*TID_W+:TID_W] == ldp_wait_hint_thread_c4[p*TID_W+:TID_W] &&
                     lq_wait_hint_dist[p*DIST_W+:DIST_W] == ldp_wait_hint_dist_c4[p*DIST_W+:DIST_W] &&
                     lq_wait_hint_pred_idx[p*PRED_IDX_W+:PRED_IDX_W] ==
                     entry_pred_idx[ldp_wait_hint_idx_c4[p*LQ_IDX_W+:LQ_IDX_W]*PRED_IDX_W+:PRED_IDX_W]);
  end

  a_hint_one_per_thread :
  assert property (@(posedge clk) disable iff (!rst_n)
                   &lq_wait_hint_valid |->
                   lq_wait_hint_thread[0+:TID_W] != lq_wait_hint_thread[TID_W+:TID_W]);

  // ROB tag of the request that the thread's last push or loss named
  logic [NAS_THREADS-1:0]           pushed_q;
  logic [NAS_THREADS-1:0]           trained_valid_q;
  logic [NAS_THREADS*ROB_TAG_W-1:0] trained_tag_q;
  logic [NAS_THREADS-1:0]           trained_valid;
  logic [NAS_THREADS*ROB_TAG_W-1:0] trained_tag;

  always_comb begin
    for (int t = 0; t < NAS_THREADS; t++) begin
      trained_valid[t] = pushed_q[t] || trained_valid_q[t];
      trained_tag[t*ROB_TAG_W+:ROB_TAG_W] = pushed_q[t] ? ordf_rob_tag[t*ROB_TAG_W+:ROB_TAG_W] :
                                                          trained_tag_q[t*ROB_TAG_W+:ROB_TAG_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q        <= '0;
      trained_valid_q <= '0;
      trained_tag_q   <= '0;
    end else begin
      pushed_q        <= train_push | train_lost;
      trained_valid_q <= trained_valid;
      trained_tag_q   <= trained_tag;
    end
  end

  for (genvar t = 0; t < NAS_THREADS; t++) begin : g_train
    // every raised request for a store flag was pushed one cycle before it
    a_train_before_raise :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ordf_valid[t] &&
                     named_store_flag(TID_W'(t), ordf_rob_tag[t*ROB_TAG_W+:ROB_TAG_W], flag_store_q)
                     |-> trained_valid[t] &&
                         trained_tag[t*ROB_TAG_W+:ROB_TAG_W] == ordf_rob_tag[t*ROB_TAG_W+:ROB_TAG_W]);

    // the pushed request is held while it is queued or with the predictor
    a_train_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     lq_train_hold[t] == (pred_train_pending[t] || (queued_q[t] != 0)));

    a_train_push_then_hold :
    assert property (@(posedge clk) disable iff (!rst_n) train_push[t] |=> lq_train_hold[t]);

    // the hold rises only for a violation's training, never for a hint
    a_hint_no_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     $rose(lq_train_hold[t]) |-> $past(train_push[t]) || pred_train_pending[t]);

    a_train_queued_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
                     queued_q[t] >= 0 && queued_q[t] <= TRAIN_DEPTH);
  end

  a_train_queued_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
                   queued_q[0] + queued_q[1] == train_count_q);

  a_train_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lq_train_valid == (train_count_q != 0));

  a_train_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   train_count_q >= 0 && train_count_q <= TRAIN_DEPTH);

  a_train_head_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lq_train_valid && !pred_train_ready |=>
                   lq_train_valid && $stable(lq_train_thread) && $stable(lq_train_pred_idx) &&
                   $stable(lq_train_dist));

  // ===========================================================================
  // Pre-commit search report
  // ===========================================================================
  a_done_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sq_psearch_valid |-> ##DONE_LATENCY
                   lq_psearch_done &&
                   lq_psearch_done_thread == $past(sq_psearch_thread, DONE_LATENCY) &&
                   lq_psearch_done_tag == $past(sq_psearch_tag, DONE_LATENCY));

  a_done_searched :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lq_psearch_done |-> $past(sq_psearch_valid, DONE_LATENCY));

endmodule

bind nas_lq nas_lq_sva u_sva (.*);

// =============================================================================
// Store searches, marks and flags
// =============================================================================
// The checkers of the ordering checker's two units are bound into the units
// themselves and read only their ports and the pick vector, and share this
// file so that every list that reads the load queue checker reads them too,
// hence the lint waiver.
// verilator lint_off DECLFILENAME
module nas_lq_search_sva (
    clk,
    rst_n,
    sq_rsearch_valid,
    sq_rsearch_thread,
    sq_rsearch_tag,
    sq_rsearch_addr,
    sq_rsearch_mask,
    sq_psearch_valid,
    sq_psearch_thread,
    sq_psearch_tag,
    sq_psearch_addr,
    sq_psearch_mask,
    ldp_fwd_hit_c2,
    ldp_fwd_tag_c2,
    entry_valid,
    entry_thread,
    entry_addr,
    entry_mask,
    entry_ag,
    entry_trap,
    entry_store_tail,
    entry_issued,
    entry_fwd_pending,
    entry_fwd_valid,
    entry_fwd_tag,
    entry_fwd_done,
    entry_kill,
    entry_clear,
    coh_flag,
    flag_valid,
    flag_store,
    flag_coh,
    mark_valid,
    search_flag,
    search_mark,
    search_thread
);

`include "nas_params.vh"

  localparam integer SEARCH_PORTS = 2;

  input  logic                                clk;
  input  logic                                rst_n;
  input  logic                                sq_rsearch_valid;
  input  logic [TID_W-1:0]                    sq_rsearch_thread;
  input  logic [TAG_W-1:0]                    sq_rsearch_tag;
  input  logic [WORD_ADDR_W-1:0]              sq_rsearch_addr;
  input  logic [MASK_W-1:0]                   sq_rsearch_mask;
  input  logic                                sq_psearch_valid;
  input  logic [TID_W-1:0]                    sq_psearch_thread;
  input  logic [TAG_W-1:0]                    sq_psearch_tag;
  input  logic [WORD_ADDR_W-1:0]              sq_psearch_addr;
  input  logic [MASK_W-1:0]                   sq_psearch_mask;
  input  logic [LD_PIPES-1:0]                 ldp_fwd_hit_c2;
  input  logic [LD_PIPES*TAG_W-1:0]           ldp_fwd_tag_c2;
  input  logic [LQ_ENTRIES-1:0]               entry_valid;
  input  logic [LQ_ENTRIES*TID_W-1:0]         entry_thread;
  input  logic [LQ_ENTRIES*PA_W-1:0]          entry_addr;
  input  logic [LQ_ENTRIES*MASK_W-1:0]        entry_mask;
  input  logic [LQ_ENTRIES-1:0]               entry_ag;
  input  logic [LQ_ENTRIES-1:0]               entry_trap;
  input  logic [LQ_ENTRIES*TAG_W-1:0]         entry_store_tail;
  input  logic [LQ_ENTRIES-1:0]               entry_issued;
  input  logic [LQ_ENTRIES-1:0]               entry_fwd_pending;
  input  logic [LQ_ENTRIES-1:0]               entry_fwd_valid;
  input  logic [LQ_ENTRIES*TAG_W-1:0]         entry_fwd_tag;
  input  logic [LQ_ENTRIES-1:0]               entry_fwd_done;
  input  logic [LQ_ENTRIES-1:0]               entry_kill;
  input  logic [LQ_ENTRIES-1:0]               entry_clear;
  input  logic [LQ_ENTRIES-1:0]               coh_flag;
  input  logic [LQ_ENTRIES-1:0]               flag_valid;
  input  logic [LQ_ENTRIES-1:0]               flag_store;
  input  logic [LQ_ENTRIES-1:0]               flag_coh;
  input  logic [LQ_ENTRIES-1:0]               mark_valid;
  input  logic [SEARCH_PORTS*LQ_ENTRIES-1:0]  search_flag;
  input  logic [SEARCH_PORTS*LQ_ENTRIES-1:0]  search_mark;
  input  logic [SEARCH_PORTS*TID_W-1:0]       search_thread;

  // Loop bound held in a variable, so the simulator keeps the loops rolled
  int loop_entries = LQ_ENTRIES;

  // store tag a is older than b
  function automatic logic tag_before(input logic [TAG_W-1:0] tag_a,
                                      input logic [TAG_W-1:0] tag_b);
    logic [TAG_W-1:0] diff;
    diff = tag_a - tag_b;
    return diff[TAG_W-1];
  endfunction

  // ===========================================================================
  // Loads a search hits
  // ===========================================================================
  // Address, thread and age are taken in the search cycle, issue and
  // forwarding state one cycle later.
  logic [SEARCH_PORTS-1:0]             port_valid;
  logic [SEARCH_PORTS*TID_W-1:0]       port_thread;
  logic [SEARCH_PORTS*TAG_W-1:0]       port_tag;
  logic [SEARCH_PORTS*WORD_ADDR_W-1:0] port_addr;
  logic [SEARCH_PORTS*MASK_W-1:0]      port_mask;
  logic [SEARCH_PORTS*LQ_ENTRIES-1:0]  overlap;
  logic [SEARCH_PORTS*LQ_ENTRIES-1:0]  overlap_q;
  logic [SEARCH_PORTS*TAG_W-1:0]       store_tag_q;
  logic [SEARCH_PORTS*TID_W-1:0]       store_thread_q;
  logic [SEARCH_PORTS*LQ_ENTRIES-1:0]  want_flag;
  logic [SEARCH_PORTS*LQ_ENTRIES-1:0]  want_mark;

  assign port_valid  = {sq_psearch_valid, sq_rsearch_valid};
  assign port_thread = {sq_psearch_thread, sq_rsearch_thread};
  assign port_tag    = {sq_psearch_tag, sq_rsearch_tag};
  assign port_addr   = {sq_psearch_addr, sq_rsearch_addr};
  assign port_mask   = {sq_psearch_mask, sq_rsearch_mask};

  always_comb begin
    for (int q = 0; q < SEARCH_PORTS; q++) begin
      for (int e = 0; e < loop_entries; e++) begin
        overlap[q*LQ_ENTRIES+e] =
            port_valid[q] && entry_valid[e] && entry_ag[e] && !entry_trap[e] &&
            entry_thread[e*TID_W+:TID_W] == port_thread[q*TID_W+:TID_W] &&
            entry_addr[e*PA_W+WORD_OFS_W+:WORD_ADDR_W] == port_addr[q*WORD_ADDR_W+:WORD_ADDR_W] &&
            (entry_mask[e*MASK_W+:MASK_W] & port_mask[q*MASK_W+:MASK_W]) != '0 &&
            tag_before(port_tag[q*TAG_W+:TAG_W], entry_store_tail[e*TAG_W+:TAG_W]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overlap_q      <= '0;
      store_tag_q    <= '0;
      store_thread_q <= '0;
    end else begin
      overlap_q      <= overlap;
      store_tag_q    <= port_tag;
      store_thread_q <= port_thread;
    end
  end

  always_comb begin
    for (int q = 0; q < SEARCH_PORTS; q++) begin
      for (int e = 0; e < loop_entries; e++) begin
        automatic logic live = entry_valid[e] && !entry_kill[e] && entry_issued[e];
        automatic logic fwd_older = !entry_fwd_valid[e] ||
            tag_before(entry_fwd_tag[e*TAG_W+:TAG_W], store_tag_q[q*TAG_W+:TAG_W]);
        want_flag[q*LQ_ENTRIES+e] = overlap_q[q*LQ_ENTRIES+e] && live && !entry_fwd_pending[e] &&
                                    fwd_older;
        want_mark[q*LQ_ENTRIES+e] = overlap_q[q*LQ_ENTRIES+e] && live && entry_fwd_pending[e];
      end
    end
  end

  // ===========================================================================
  // Marks and flags
  // ===========================================================================
  // A mark keeps the youngest marking store, the two ports merged first. At
  // the forward outcome it turns into a flag unless the load forwarded from
  // that store or a younger one.
  logic [LQ_ENTRIES-1:0]       ref_mark_q;
  logic [LQ_ENTRIES*TAG_W-1:0] ref_mark_tag_q;
  logic [LQ_ENTRIES-1:0]       ref_flag_q;
  logic [LQ_ENTRIES-1:0]       ref_store_q;
  logic [LQ_ENTRIES-1:0]       ref_coh_q;
  logic [LQ_ENTRIES-1:0]       mark_any;
  logic [LQ_ENTRIES*TAG_W-1:0] mark_youngest;
  logic [LQ_ENTRIES-1:0]       store_flagged;

  always_comb begin
    for (int e = 0; e < loop_entries; e++) begin
      automatic int               pipe     = e % LD_PIPES;
      automatic logic [TAG_W-1:0] fwd_from = ldp_fwd_tag_c2[pipe*TAG_W+:TAG_W];
      automatic logic [TAG_W-1:0] new_tag  = '0;
      automatic logic             new_any  = 1'b0;
      automatic logic             escaped  = 1'b0;

      for (int q = 0; q < SEARCH_PORTS; q++) begin
        if (want_mark[q*LQ_ENTRIES+e]) begin
          if (!new_any || tag_before(new_tag, store_tag_q[q*TAG_W+:TAG_W])) begin
            new_tag = store_tag_q[q*TAG_W+:TAG_W];
          end
          new_any = 1'b1;
          if (!(ldp_fwd_hit_c2[pipe] && !tag_before(fwd_from, store_tag_q[q*TAG_W+:TAG_W]))) begin
            escaped = 1'b1;
          end
        end
      end
      if (ref_mark_q[e] &&
          !(ldp_fwd_hit_c2[pipe] && !tag_before(fwd_from, ref_mark_tag_q[e*TAG_W+:TAG_W]))) begin
        escaped = 1'b1;
      end

      mark_any[e] = ref_mark_q[e] || new_any;
      if (new_any && (!ref_mark_q[e] || tag_before(ref_mark_tag_q[e*TAG_W+:TAG_W], new_tag))) begin
        mark_youngest[e*TAG_W+:TAG_W] = new_tag;
      end else begin
        mark_youngest[e*TAG_W+:TAG_W] = ref_mark_tag_q[e*TAG_W+:TAG_W];
      end
      store_flagged[e] = want_flag[e] || want_flag[LQ_ENTRIES+e] || (entry_fwd_done[e] && escaped);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_mark_q     <= '0;
      ref_mark_tag_q <= '0;
      ref_flag_q     <= '0;
      ref_store_q    <= '0;
      ref_coh_q      <= '0;
    end else begin
      for (int e = 0; e < loop_entries; e++) begin
        if (entry_clear[e]) begin
          ref_mark_q[e]  <= 1'b0;
          ref_flag_q[e]  <= 1'b0;
          ref_store_q[e] <= 1'b0;
          ref_coh_q[e]   <= 1'b0;
        end else begin
          ref_mark_q[e]  <= mark_any[e] && !entry_fwd_done[e];
          ref_flag_q[e]  <= ref_flag_q[e] || store_flagged[e] || coh_flag[e];
          ref_store_q[e] <= ref_store_q[e] || store_flagged[e];
          ref_coh_q[e]   <= ref_coh_q[e] || coh_flag[e];
        end
        ref_mark_tag_q[e*TAG_W+:TAG_W] <= mark_youngest[e*TAG_W+:TAG_W];
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  a_search_flag_exact: assert property (@(posedge clk) disable iff (!rst_n) search_flag == want_flag);
  a_search_mark_exact: assert property (@(posedge clk) disable iff (!rst_n) search_mark == want_mark);
  a_search_thread_port: assert property (@(posedge clk) disable iff (!rst_n)
      search_thread == store_thread_q);
  a_mark_exact: assert property (@(posedge clk) disable iff (!rst_n) mark_valid == ref_mark_q);
  a_flag_exact: assert property (@(posedge clk) disable iff (!rst_n)
      flag_valid == ref_flag_q && flag_store == ref_store_q && flag_coh == ref_coh_q);

endmodule

bind nas_lq_search nas_lq_search_sva u_sva (.*);

// =============================================================================
// Oldest flagged load per thread
// =============================================================================
module nas_lq_ordf_sva (
    clk,
    rst_n,
    alloc_flush_f1,
    alloc_flush_thread_f1,
    alloc_flush_rob_tag_f1,
    lsm_older,
    ordf_ready,
    entry_valid,
    entry_thread,
    entry_rob_tag,
    flag_valid,
    pick,
    ordf_valid,
    ordf_rob_tag,
    lq_ordf_event
);

`include "nas_params.vh"

  input  logic                                clk;
  input  logic                                rst_n;
  input  logic                                alloc_flush_f1;
  input  logic [TID_W-1:0]                    alloc_flush_thread_f1;
  input  logic [ROB_TAG_W-1:0]                alloc_flush_rob_tag_f1;
  input  logic [LQ_ENTRIES*LQ_ENTRIES-1:0]    lsm_older;
  input  logic [NAS_THREADS-1:0]              ordf_ready;
  input  logic [LQ_ENTRIES-1:0]               entry_valid;
  input  logic [LQ_ENTRIES*TID_W-1:0]         entry_thread;
  input  logic [LQ_ENTRIES*ROB_TAG_W-1:0]     entry_rob_tag;
  input  logic [LQ_ENTRIES-1:0]               flag_valid;
  input  logic [NAS_THREADS*LQ_ENTRIES-1:0]   pick;
  input  logic [NAS_THREADS-1:0]              ordf_valid;
  input  logic [NAS_THREADS*ROB_TAG_W-1:0]    ordf_rob_tag;
  input  logic [NAS_THREADS-1:0]              lq_ordf_event;

  // Loop bound held in a variable, so the simulator keeps the loops rolled
  int loop_entries = LQ_ENTRIES;

  function automatic logic rob_before(input logic [ROB_TAG_W-1:0] rob_a,
                                      input logic [ROB_TAG_W-1:0] rob_b);
    logic [ROB_TAG_W-1:0] diff;
    diff = rob_a - rob_b;
    return diff[ROB_TAG_W-1];
  endfunction

  // ===========================================================================
  // Oldest valid flagged load of each thread
  // ===========================================================================
  logic [LQ_ENTRIES-1:0]             eligible;
  logic [NAS_THREADS*LQ_ENTRIES-1:0] oldest;
  logic [NAS_THREADS*ROB_TAG_W-1:0]  oldest_rob_tag;
  logic [NAS_THREADS-1:0]            flagged;

  assign eligible = flag_valid & entry_valid;

  always_comb begin
    oldest         = '0;
    oldest_rob_tag = '0;
    flagged        = '0;
    for (int t = 0; t < NAS_THREADS; t++) begin
      for (int e = 0; e < loop_entries; e++) begin
        if (eligible[e] && entry_thread[e*TID_W+:TID_W] == TID_W'(t)) begin
          flagged[t] = 1'b1;
          if ((lsm_older[e*LQ_ENTRIES+:LQ_ENTRIES] & eligible) == '0) begin
            oldest[t*LQ_ENTRIES+e] = 1'b1;
            oldest_rob_tag[t*ROB_TAG_W+:ROB_TAG_W] = entry_rob_tag[e*ROB_TAG_W+:ROB_TAG_W];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Request of the next cycle
  // ===========================================================================
  // The request is raised while the picked load is still valid, survives the
  // flush of that cycle, and the thread is not waiting for the flush that
  // answers its last transfer.
  logic [NAS_THREADS*LQ_ENTRIES-1:0] oldest_q;
  logic [NAS_THREADS*ROB_TAG_W-1:0]  oldest_rob_tag_q;
  logic [NAS_THREADS-1:0]            waiting_q;
  logic [NAS_THREADS*ROB_TAG_W-1:0]  sent_q;
  logic [NAS_THREADS-1:0]            answer;
  logic [NAS_THREADS-1:0]            want_request;

  always_comb begin
    for (int t = 0; t < NAS_THREADS; t++) begin
      automatic logic flush_thread = alloc_flush_f1 && alloc_flush_thread_f1 == TID_W'(t);
      answer[t] = flush_thread && !rob_before(sent_q[t*ROB_TAG_W+:ROB_TAG_W], alloc_flush_rob_tag_f1);
      want_request[t] = (oldest_q[t*LQ_ENTRIES+:LQ_ENTRIES] & entry_valid) != '0 &&
                        !(flush_thread && !rob_before(oldest_rob_tag_q[t*ROB_TAG_W+:ROB_TAG_W],
                                                      alloc_flush_rob_tag_f1)) &&
                        (!waiting_q[t] || answer[t]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_q         <= '0;
      oldest_rob_tag_q <= '0;
      waiting_q        <= '0;
      sent_q           <= '0;
    end else begin
      oldest_q         <= oldest;
      oldest_rob_tag_q <= oldest_rob_tag;
      waiting_q        <= (want_request & ordf_ready) | (waiting_q & ~answer);
      for (int t = 0; t < NAS_THREADS; t++) begin
        if (want_request[t] && ordf_ready[t]) begin
          sent_q[t*ROB_TAG_W+:ROB_TAG_W] <= oldest_rob_tag_q[t*ROB_TAG_W+:ROB_TAG_W];
        end
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  for (genvar t = 0; t < NAS_THREADS; t++) begin : g_thread
    a_pick_oldest: assert property (@(posedge clk) disable iff (!rst_n)
        pick[t*LQ_ENTRIES+:LQ_ENTRIES] == oldest[t*LQ_ENTRIES+:LQ_ENTRIES] &&
        $onehot0(oldest[t*LQ_ENTRIES+:LQ_ENTRIES]) &&
        (oldest[t*LQ_ENTRIES+:LQ_ENTRIES] != '0) == flagged[t]);
    a_request_exact: assert property (@(posedge clk) disable iff (!rst_n)
        ordf_valid[t] == want_request[t]);
    a_request_oldest: assert property (@(posedge clk) disable iff (!rst_n)
        ordf_valid[t] |-> ordf_rob_tag[t*ROB_TAG_W+:ROB_TAG_W] ==
                          oldest_rob_tag_q[t*ROB_TAG_W+:ROB_TAG_W]);
    a_request_event: assert property (@(posedge clk) disable iff (!rst_n)
        lq_ordf_event[t] == (ordf_valid[t] && ordf_ready[t]));
  end

endmodule
// verilator lint_on DECLFILENAME

bind nas_lq_ordf nas_lq_ordf_sva u_sva (.*);
