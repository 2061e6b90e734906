// =============================================================================
// nas_lq.v : load queue, issue read ports and ordering checker
// =============================================================================

module nas_lq (
    clk,
    rst_n,
    disp_thread,
    disp_kind,
    disp_size,
    disp_signed,
    disp_rob_tag,
    alloc_lq_wr_d0,
    alloc_lq_idx_d0,
    alloc_load_tag_d0,
    alloc_store_tag_d0,
    pred_hash_d0,
    alloc_lq_commit,
    alloc_lq_commit_idx,
    alloc_sq_head_tag,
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
    lsm_older,
    ldp_ag_wr_a2,
    ldp_ag_idx_a2,
    ldp_ag_addr_a2,
    ldp_ag_mask_a2,
    ldp_ag_trap_a2,
    ldp_ag_cause_a2,
    ldp_fwd_valid_c2,
    ldp_fwd_idx_c2,
    ldp_fwd_hit_c2,
    ldp_fwd_tag_c2,
    ldp_res_valid_c3,
    ldp_res_idx_c3,
    ldp_res_kind_c3,
    ldp_res_mshr_c3,
    ldp_res_wait_tag_c3,
    ldp_wait_hint_valid_c4,
    ldp_wait_hint_idx_c4,
    ldp_wait_hint_thread_c4,
    ldp_wait_hint_dist_c4,
    l1fill_valid,
    l1fill_mshr,
    l1inv_valid,
    l1inv_line,
    l1dr_req_valid,
    l1dr_req_ready,
    l1dr_req_thread,
    l1dr_req_addr,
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
    pred_train_ready,
    pred_train_pending,
    ordf_ready,
    lq_valid,
    lq_thread,
    lq_rob_tag,
    lq_size,
    lq_flush_kill,
    lq_bound,
    lq_issue_ok,
    lq_rd_valid_c1,
    lq_rd_idx_c1,
    lq_rd_thread_c1,
    lq_rd_rob_tag_c1,
    lq_rd_addr_c1,
    lq_rd_mask_c1,
    lq_rd_size_c1,
    lq_rd_signed_c1,
    lq_rd_store_tail_c1,
    lq_rd_fp_c1,
    lq_rd_fp1_c1,
    lq_rd_trap_c1,
    lq_rd_cause_c1,
    lq_psearch_done,
    lq_psearch_done_thread,
    lq_psearch_done_tag,
    lq_train_valid,
    lq_train_thread,
    lq_train_pred_idx,
    lq_train_dist,
    lq_train_hold,
    lq_wait_hint_valid,
    lq_wait_hint_thread,
    lq_wait_hint_pred_idx,
    lq_wait_hint_dist,
    ordf_valid,
    ordf_rob_tag,
    lq_ordf_event,
    lq_coh_replay_event
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                                clk;
  input  wire                                rst_n;

  // dispatch
  input  wire [DISP_SLOTS*TID_W-1:0]         disp_thread;
  input  wire [DISP_SLOTS*KIND_W-1:0]        disp_kind;
  input  wire [DISP_SLOTS*SIZE_W-1:0]        disp_size;
  input  wire [DISP_SLOTS-1:0]               disp_signed;
  input  wire [DISP_SLOTS*ROB_TAG_W-1:0]     disp_rob_tag;
  input  wire [DISP_SLOTS-1:0]               alloc_lq_wr_d0;
  input  wire [DISP_SLOTS*LQ_IDX_W-1:0]      alloc_lq_idx_d0;
  input  wire [DISP_SLOTS*TAG_W-1:0]         alloc_load_tag_d0;
  input  wire [DISP_SLOTS*TAG_W-1:0]         alloc_store_tag_d0;
  input  wire [DISP_SLOTS*PRED_IDX_W-1:0]    pred_hash_d0;

  // commit, store head and flush
  input  wire [DISP_SLOTS-1:0]               alloc_lq_commit;
  input  wire [DISP_SLOTS*LQ_IDX_W-1:0]      alloc_lq_commit_idx;
  input  wire [NAS_THREADS*TAG_W-1:0]        alloc_sq_head_tag;
  input  wire                                alloc_flush_f1;
  input  wire [TID_W-1:0]                    alloc_flush_thread_f1;
  input  wire [ROB_TAG_W-1:0]                alloc_flush_rob_tag_f1;

  // row and FP write
  input  wire [DISP_SLOTS-1:0]               pred_row_wr_d2;
  input  wire [DISP_SLOTS*LQ_IDX_W-1:0]      pred_row_lq_idx_d2;
  input  wire [DISP_SLOTS*SQ_ENTRIES-1:0]    pred_fp_d2;
  input  wire [DISP_SLOTS*SQ_ENTRIES-1:0]    pred_fp1_d2;

  // select, grant and age
  input  wire [LD_PIPES*LQ_ENTRIES-1:0]      lsm_sel_c0;
  input  wire [LD_PIPES-1:0]                 lsm_sel_valid_c0;
  input  wire [LD_PIPES*LQ_ENTRIES-1:0]      lsm_grant_c1;
  input  wire [LD_PIPES-1:0]                 lsm_grant_valid_c1;
  input  wire [LQ_ENTRIES*LQ_ENTRIES-1:0]    lsm_older;

  // load pipes
  input  wire [LD_PIPES-1:0]                 ldp_ag_wr_a2;
  input  wire [LD_PIPES*LQ_IDX_W-1:0]        ldp_ag_idx_a2;
  input  wire [LD_PIPES*PA_W-1:0]            ldp_ag_addr_a2;
  input  wire [LD_PIPES*MASK_W-1:0]          ldp_ag_mask_a2;
  input  wire [LD_PIPES-1:0]                 ldp_ag_trap_a2;
  input  wire [LD_PIPES*CAUSE_W-1:0]         ldp_ag_cause_a2;
  input  wire [LD_PIPES-1:0]                 ldp_fwd_valid_c2;
  input  wire [LD_PIPES*LQ_IDX_W-1:0]        ldp_fwd_idx_c2;
  input  wire [LD_PIPES-1:0]                 ldp_fwd_hit_c2;
  input  wire [LD_PIPES*TAG_W-1:0]           ldp_fwd_tag_c2;
  input  wire [LD_PIPES-1:0]                 ldp_res_valid_c3;
  input  wire [LD_PIPES*LQ_IDX_W-1:0]        ldp_res_idx_c3;
  input  wire [LD_PIPES*RES_KIND_W-1:0]      ldp_res_kind_c3;
  input  wire [LD_PIPES*MSHR_W-1:0]          ldp_res_mshr_c3;
  input  wire [LD_PIPES*TAG_W-1:0]           ldp_res_wait_tag_c3;

  // filter-wait hints
  input  wire [LD_PIPES-1:0]                 ldp_wait_hint_valid_c4;
  input  wire [LD_PIPES*LQ_IDX_W-1:0]        ldp_wait_hint_idx_c4;
  input  wire [LD_PIPES*TID_W-1:0]           ldp_wait_hint_thread_c4;
  input  wire [LD_PIPES*DIST_W-1:0]          ldp_wait_hint_dist_c4;

  // L1 fill, invalidation and drain
  input  wire                                l1fill_valid;
  input  wire [MSHR_W-1:0]                   l1fill_mshr;
  input  wire                                l1inv_valid;
  input  wire [LINE_ADDR_W-1:0]              l1inv_line;
  input  wire                                l1dr_req_valid;
  input  wire                                l1dr_req_ready;
  input  wire [TID_W-1:0]                    l1dr_req_thread;
  input  wire [PA_W-1:0]                     l1dr_req_addr;

  // store searches
  input  wire                                sq_rsearch_valid;
  input  wire [TID_W-1:0]                    sq_rsearch_thread;
  input  wire [TAG_W-1:0]                    sq_rsearch_tag;
  input  wire [WORD_ADDR_W-1:0]              sq_rsearch_addr;
  input  wire [MASK_W-1:0]                   sq_rsearch_mask;
  input  wire                                sq_psearch_valid;
  input  wire [TID_W-1:0]                    sq_psearch_thread;
  input  wire [TAG_W-1:0]                    sq_psearch_tag;
  input  wire [WORD_ADDR_W-1:0]              sq_psearch_addr;
  input  wire [MASK_W-1:0]                   sq_psearch_mask;

  // training and ordering-flush handshakes
  input  wire                                pred_train_ready;
  input  wire [NAS_THREADS-1:0]              pred_train_pending;
  input  wire [NAS_THREADS-1:0]              ordf_ready;

  // entry state
  output wire [LQ_ENTRIES-1:0]               lq_valid;
  output wire [LQ_ENTRIES*TID_W-1:0]         lq_thread;
  output wire [LQ_ENTRIES*ROB_TAG_W-1:0]     lq_rob_tag;
  output wire [LQ_ENTRIES*SIZE_W-1:0]        lq_size;
  output wire [LQ_ENTRIES-1:0]               lq_flush_kill;
  output wire [LQ_ENTRIES-1:0]               lq_bound;
  output wire [LQ_ENTRIES-1:0]               lq_issue_ok;

  // issue read ports
  output wire [LD_PIPES-1:0]                 lq_rd_valid_c1;
  output wire [LD_PIPES*LQ_IDX_W-1:0]        lq_rd_idx_c1;
  output wire [LD_PIPES*TID_W-1:0]           lq_rd_thread_c1;
  output wire [LD_PIPES*ROB_TAG_W-1:0]       lq_rd_rob_tag_c1;
  output wire [LD_PIPES*PA_W-1:0]            lq_rd_addr_c1;
  output wire [LD_PIPES*MASK_W-1:0]          lq_rd_mask_c1;
  output wire [LD_PIPES*SIZE_W-1:0]          lq_rd_size_c1;
  output wire [LD_PIPES-1:0]                 lq_rd_signed_c1;
  output wire [LD_PIPES*TAG_W-1:0]           lq_rd_store_tail_c1;
  output wire [LD_PIPES*SQ_ENTRIES-1:0]      lq_rd_fp_c1;
  output wire [LD_PIPES*SQ_ENTRIES-1:0]      lq_rd_fp1_c1;
  output wire [LD_PIPES-1:0]                 lq_rd_trap_c1;
  output wire [LD_PIPES*CAUSE_W-1:0]         lq_rd_cause_c1;

  // pre-commit search report
  output wire                                lq_psearch_done;
  output wire [TID_W-1:0]                    lq_psearch_done_thread;
  output wire [TAG_W-1:0]                    lq_psearch_done_tag;

  // training request
  output wire                                lq_train_valid;
  output wire [TID_W-1:0]                    lq_train_thread;
  output wire [PRED_IDX_W-1:0]               lq_train_pred_idx;
  output wire [DIST_W-1:0]                   lq_train_dist;
  output wire [NAS_THREADS-1:0]              lq_train_hold;

  // filter-wait hints to the predictor, at most one per thread
  output wire [LD_PIPES-1:0]                 lq_wait_hint_valid;
  output wire [LD_PIPES*TID_W-1:0]           lq_wait_hint_thread;
  output wire [LD_PIPES*PRED_IDX_W-1:0]      lq_wait_hint_pred_idx;
  output wire [LD_PIPES*DIST_W-1:0]          lq_wait_hint_dist;

  // ordering-flush requests and events
  output wire [NAS_THREADS-1:0]              ordf_valid;
  output wire [NAS_THREADS*ROB_TAG_W-1:0]    ordf_rob_tag;
  output wire [NAS_THREADS-1:0]              lq_ordf_event;
  output wire                                lq_coh_replay_event;

  // ===========================================================================
  // Entry vectors
  // ===========================================================================
  wire [LQ_ENTRIES-1:0]                      entry_valid;
  wire [LQ_ENTRIES*TID_W-1:0]                entry_thread;
  wire [LQ_ENTRIES*ROB_TAG_W-1:0]            entry_rob_tag;
  wire [LQ_ENTRIES*TAG_W-1:0]                entry_store_tail;
  wire [LQ_ENTRIES*SIZE_W-1:0]               entry_size;
  wire [LQ_ENTRIES-1:0]                      entry_signed;
  wire [LQ_ENTRIES*PRED_IDX_W-1:0]           entry_pred_idx;
  wire [LQ_ENTRIES-1:0]                      entry_row;
  wire [LQ_ENTRIES*SQ_ENTRIES-1:0]           entry_fp;
  wire [LQ_ENTRIES*SQ_ENTRIES-1:0]           entry_fp1;
  wire [LQ_ENTRIES-1:0]                      entry_ag;
  wire [LQ_ENTRIES*PA_W-1:0]                 entry_addr;
  wire [LQ_ENTRIES*MASK_W-1:0]               entry_mask;
  wire [LQ_ENTRIES-1:0]                      entry_trap;
  wire [LQ_ENTRIES*CAUSE_W-1:0]              entry_cause;
  wire [LQ_ENTRIES-1:0]                      entry_issued;
  wire [LQ_ENTRIES-1:0]                      entry_fwd_pending;
  wire [LQ_ENTRIES-1:0]                      entry_bound;
  wire [LQ_ENTRIES-1:0]                      entry_fwd_valid;
  wire [LQ_ENTRIES*TAG_W-1:0]                entry_fwd_tag;
  wire [LQ_ENTRIES-1:0]                      entry_miss_wait;
  wire [LQ_ENTRIES-1:0]                      entry_replay_wait;
  wire [LQ_ENTRIES-1:0]                      entry_store_wait;
  wire [LQ_ENTRIES-1:0]                      entry_kill;
  wire [LQ_ENTRIES-1:0]                      entry_clear;
  wire [LQ_ENTRIES-1:0]                      entry_fwd_done;

  // ===========================================================================
  // Entries
  // ===========================================================================
  nas_lq_entry u_entry (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .disp_thread           (disp_thread),
      .disp_size             (disp_size),
      .disp_signed           (disp_signed),
      .disp_rob_tag          (disp_rob_tag),
      .alloc_lq_wr_d0        (alloc_lq_wr_d0),
      .alloc_lq_idx_d0       (alloc_lq_idx_d0),
      .alloc_store_tag_d0    (alloc_store_tag_d0),
      .pred_hash_d0          (pred_hash_d0),
      .alloc_lq_commit       (alloc_lq_commit),
      .alloc_lq_commit_idx   (alloc_lq_commit_idx),
      .alloc_sq_head_tag     (alloc_sq_head_tag),
      .alloc_flush_f1        (alloc_flush_f1),
      .alloc_flush_thread_f1 (alloc_flush_thread_f1),
      .alloc_flush_rob_tag_f1(alloc_flush_rob_tag_f1),
      .pred_row_wr_d2        (pred_row_wr_d2),
      .pred_row_lq_idx_d2    (pred_row_lq_idx_d2),
      .pred_fp_d2            (pred_fp_d2),
      .pred_fp1_d2           (pred_fp1_d2),
      .lsm_sel_c0            (lsm_sel_c0),
      .lsm_sel_valid_c0      (lsm_sel_valid_c0),
      .ldp_ag_wr_a2          (ldp_ag_wr_a2),
      .ldp_ag_idx_a2         (ldp_ag_idx_a2),
      .ldp_ag_addr_a2        (ldp_ag_addr_a2),
      .ldp_ag_mask_a2        (ldp_ag_mask_a2),
      .ldp_ag_trap_a2        (ldp_ag_trap_a2),
      .ldp_ag_cause_a2       (ldp_ag_cause_a2),
      .ldp_fwd_valid_c2      (ldp_fwd_valid_c2),
      .ldp_fwd_idx_c2        (ldp_fwd_idx_c2),
      .ldp_fwd_hit_c2        (ldp_fwd_hit_c2),
      .ldp_fwd_tag_c2        (ldp_fwd_tag_c2),
      .ldp_res_valid_c3      (ldp_res_valid_c3),
      .ldp_res_idx_c3        (ldp_res_idx_c3),
      .ldp_res_kind_c3       (ldp_res_kind_c3),
      .ldp_res_mshr_c3       (ldp_res_mshr_c3),
      .ldp_res_wait_tag_c3   (ldp_res_wait_tag_c3),
      .l1fill_valid          (l1fill_valid),
      .l1fill_mshr           (l1fill_mshr),
      .entry_valid           (entry_valid),
      .entry_thread          (entry_thread),
      .entry_rob_tag         (entry_rob_tag),
      .entry_store_tail      (entry_store_tail),
      .entry_size            (entry_size),
      .entry_signed          (entry_signed),
      .entry_pred_idx        (entry_pred_idx),
      .entry_row             (entry_row),
      .entry_fp              (entry_fp),
      .entry_fp1             (entry_fp1),
      .entry_ag              (entry_ag),
      .entry_addr            (entry_addr),
      .entry_mask            (entry_mask),
      .entry_trap            (entry_trap),
      .entry_cause           (entry_cause),
      .entry_issued          (entry_issued),
      .entry_fwd_pending     (entry_fwd_pending),
      .entry_bound           (entry_bound),
      .entry_fwd_valid       (entry_fwd_valid),
      .entry_fwd_tag         (entry_fwd_tag),
      .entry_miss_wait       (entry_miss_wait),
      .entry_replay_wait     (entry_replay_wait),
      .entry_store_wait      (entry_store_wait),
      .entry_kill            (entry_kill),
      .entry_clear           (entry_clear),
      .entry_fwd_done        (entry_fwd_done)
  );

  // ===========================================================================
  // Exports
  // ===========================================================================
  assign lq_valid      = entry_valid;
  assign lq_thread     = entry_thread;
  assign lq_rob_tag    = entry_rob_tag;
  assign lq_size       = entry_size;
  assign lq_flush_kill = entry_kill;
  assign lq_bound      = entry_bound;

  assign lq_issue_ok = entry_valid & entry_row & entry_ag & ~entry_issued & ~entry_bound &
                       ~entry_miss_wait & ~entry_replay_wait & ~entry_store_wait & ~entry_kill;

  // ===========================================================================
  // Issue read ports
  // ===========================================================================
  // The grant of pipe p only names entries of parity p, so each port is an
  // AND-OR over half of the queue.
  reg  [LD_PIPES-1:0]                        rd_valid;
  reg  [LD_PIPES*LQ_IDX_W-1:0]               rd_idx;
  reg  [LD_PIPES*TID_W-1:0]                  rd_thread;
  reg  [LD_PIPES*ROB_TAG_W-1:0]              rd_rob_tag;
  reg  [LD_PIPES*PA_W-1:0]                   rd_addr;
  reg  [LD_PIPES*MASK_W-1:0]                 rd_mask;
  reg  [LD_PIPES*SIZE_W-1:0]                 rd_size;
  reg  [LD_PIPES-1:0]                        rd_signed;
  reg  [LD_PIPES*TAG_W-1:0]                  rd_store_tail;
  reg  [LD_PIPES*SQ_ENTRIES-1:0]             rd_fp;
  reg  [LD_PIPES*SQ_ENTRIES-1:0]             rd_fp1;
  reg  [LD_PIPES-1:0]                        rd_trap;
  reg  [LD_PIPES*CAUSE_W-1:0]                rd_cause;
  reg  [LD_PIPES*LQ_ENTRIES-1:0]             unused_grant;
  integer                                    rd_pipe;
  integer                                    rd_entry;

  always @(*) begin
    rd_valid      = {LD_PIPES{1'b0}};
    rd_idx        = {(LD_PIPES * LQ_IDX_W) {1'b0}};
    rd_thread     = {(LD_PIPES * TID_W) {1'b0}};
    rd_rob_tag    = {(LD_PIPES * ROB_TAG_W) {1'b0}};
    rd_addr       = {(LD_PIPES * PA_W) {1'b0}};
    rd_mask       = {(LD_PIPES * MASK_W) {1'b0}};
    rd_size       = {(LD_PIPES * SIZE_W) {1'b0}};
    rd_signed     = {LD_PIPES{1'b0}};
    rd_store_tail = {(LD_PIPES * TAG_W) {1'b0}};
    rd_fp         = {(LD_PIPES * SQ_ENTRIES) {1'b0}};
    rd_fp1        = {(LD_PIPES * SQ_ENTRIES) {1'b0}};
    rd_trap       = {LD_PIPES{1'b0}};
    rd_cause      = {(LD_PIPES * CAUSE_W) {1'b0}};
    unused_grant  = lsm_grant_c1;
    for (rd_pipe = 0; rd_pipe < LD_PIPES; rd_pipe = rd_pipe + 1) begin
      for (rd_entry = rd_pipe; rd_entry < LQ_ENTRIES; rd_entry = rd_entry + LD_PIPES) begin
        unused_grant[rd_pipe*LQ_ENTRIES+rd_entry] = 1'b0;
        if (lsm_grant_c1[rd_pipe*LQ_ENTRIES+rd_entry]) begin
          rd_valid[rd_pipe] = rd_valid[rd_pipe] |
                              (entry_valid[rd_entry] & ~entry_kill[rd_entry]);
          rd_idx[rd_pipe*LQ_IDX_W+:LQ_IDX_W] = rd_idx[rd_pipe*LQ_IDX_W+:LQ_IDX_W] |
                                                rd_entry[LQ_IDX_W-1:0];
          rd_thread[rd_pipe*TID_W+:TID_W] = rd_thread[rd_pipe*TID_W+:TID_W] |
                                            entry_thread[rd_entry*TID_W+:TID_W];
          rd_rob_tag[rd_pipe*ROB_TAG_W+:ROB_TAG_W] = rd_rob_tag[rd_pipe*ROB_TAG_W+:ROB_TAG_W] |
                                                      entry_rob_tag[rd_entry*ROB_TAG_W+:ROB_TAG_W];
          rd_addr[rd_pipe*PA_W+:PA_W] = rd_addr[rd_pipe*PA_W+:PA_W] |
                                        entry_addr[rd_entry*PA_W+:PA_W];
          rd_mask[rd_pipe*MASK_W+:MASK_W] = rd_mask[rd_pipe*MASK_W+:MASK_W] |
                                            entry_mask[rd_entry*MASK_W+:MASK_W];
          rd_size[rd_pipe*SIZE_W+:SIZE_W] = rd_size[rd_pipe*SIZE_W+:SIZE_W] |
                                            entry_size[rd_entry*SIZE_W+:SIZE_W];
          rd_signed[rd_pipe] = rd_signed[rd_pipe] | entry_signed[rd_entry];
          rd_store_tail[rd_pipe*TAG_W+:TAG_W] = rd_store_tail[rd_pipe*TAG_W+:TAG_W] |
                                                entry_store_tail[rd_entry*TAG_W+:TAG_W];
          rd_fp[rd_pipe*SQ_ENTRIES+:SQ_ENTRIES] = rd_fp[rd_pipe*SQ_ENTRIES+:SQ_ENTRIES] |
                                                  entry_fp[rd_entry*SQ_ENTRIES+:SQ_ENTRIES];
          rd_fp1[rd_pipe*SQ_ENTRIES+:SQ_ENTRIES] = rd_fp1[rd_pipe*SQ_ENTRIES+:SQ_ENTRIES] |
                                                   entry_fp1[rd_entry*SQ_ENTRIES+:SQ_ENTRIES];
          rd_trap[rd_pipe] = rd_trap[rd_pipe] | entry_trap[rd_entry];
          rd_cause[rd_pipe*CAUSE_W+:CAUSE_W] = rd_cause[rd_pipe*CAUSE_W+:CAUSE_W] |
                                               entry_cause[rd_entry*CAUSE_W+:CAUSE_W];
        end
      end
    end
  end

  assign lq_rd_valid_c1      = rd_valid & lsm_grant_valid_c1;
  assign lq_rd_idx_c1        = rd_idx;
  assign lq_rd_thread_c1     = rd_thread;
  assign lq_rd_rob_tag_c1    = rd_rob_tag;
  assign lq_rd_addr_c1       = rd_addr;
  assign lq_rd_mask_c1       = rd_mask;
  assign lq_rd_size_c1       = rd_size;
  assign lq_rd_signed_c1     = rd_signed;
  assign lq_rd_store_tail_c1 = rd_store_tail;
  assign lq_rd_fp_c1         = rd_fp;
  assign lq_rd_fp1_c1        = rd_fp1;
  assign lq_rd_trap_c1       = rd_trap;
  assign lq_rd_cause_c1      = rd_cause;

  // ===========================================================================
  // Ordering checker
  // ===========================================================================
  wire [LQ_ENTRIES-1:0]                      coh_flag;
  wire [LQ_ENTRIES-1:0]                      flag_valid;
  wire [LQ_ENTRIES-1:0]                      flag_store;
  wire [LQ_ENTRIES-1:0]                      flag_coh;
  wire [LQ_ENTRIES*TAG_W-1:0]                flag_tag;
  wire [LQ_ENTRIES-1:0]                      mark_valid;
  wire [2*LQ_ENTRIES-1:0]                    search_flag;
  wire [2*LQ_ENTRIES-1:0]                    search_mark;
  wire [2*TID_W-1:0]                         search_thread;
  wire [NAS_THREADS-1:0]                     train_push;
  wire [NAS_THREADS-1:0]                     train_lost;

  nas_lq_search u_search (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sq_rsearch_valid      (sq_rsearch_valid),
      .sq_rsearch_thread     (sq_rsearch_thread),
      .sq_rsearch_tag        (sq_rsearch_tag),
      .sq_rsearch_addr       (sq_rsearch_addr),
      .sq_rsearch_mask       (sq_rsearch_mask),
      .sq_psearch_valid      (sq_psearch_valid),
      .sq_psearch_thread     (sq_psearch_thread),
      .sq_psearch_tag        (sq_psearch_tag),
      .sq_psearch_addr       (sq_psearch_addr),
      .sq_psearch_mask       (sq_psearch_mask),
      .ldp_fwd_hit_c2        (ldp_fwd_hit_c2),
      .ldp_fwd_tag_c2        (ldp_fwd_tag_c2),
      .entry_valid           (entry_valid),
      .entry_thread          (entry_thread),
      .entry_addr            (entry_addr),
      .entry_mask            (entry_mask),
      .entry_ag              (entry_ag),
      .entry_trap            (entry_trap),
      .entry_store_tail      (entry_store_tail),
      .entry_issued          (entry_issued),
      .entry_fwd_pending     (entry_fwd_pending),
      .entry_fwd_valid       (entry_fwd_valid),
      .entry_fwd_tag         (entry_fwd_tag),
      .entry_fwd_done        (entry_fwd_done),
      .entry_kill            (entry_kill),
      .entry_clear           (entry_clear),
      .coh_flag              (coh_flag),
      .flag_valid            (flag_valid),
      .flag_store            (flag_store),
      .flag_coh              (flag_coh),
      .flag_tag              (flag_tag),
      .mark_valid            (mark_valid),
      .search_flag           (search_flag),
      .search_mark           (search_mark),
      .search_thread         (search_thread),
      .lq_psearch_done       (lq_psearch_done),
      .lq_psearch_done_thread(lq_psearch_done_thread),
      .lq_psearch_done_tag   (lq_psearch_done_tag)
  );

  nas_lq_coh u_coh (
      .clk              (clk),
      .rst_n            (rst_n),
      .l1inv_valid      (l1inv_valid),
      .l1inv_line       (l1inv_line),
      .l1dr_req_valid   (l1dr_req_valid),
      .l1dr_req_ready   (l1dr_req_ready),
      .l1dr_req_thread  (l1dr_req_thread),
      .l1dr_req_addr    (l1dr_req_addr),
      .lsm_older        (lsm_older),
      .entry_valid      (entry_valid),
      .entry_thread     (entry_thread),
      .entry_addr       (entry_addr),
      .entry_ag         (entry_ag),
      .entry_trap       (entry_trap),
      .entry_issued     (entry_issued),
      .entry_bound      (entry_bound),
      .entry_kill       (entry_kill),
      .coh_flag         (coh_flag)
  );

  // ===========================================================================
  // Ordering-flush requests and training
  // ===========================================================================
  nas_lq_ordf u_ordf (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .alloc_flush_f1        (alloc_flush_f1),
      .alloc_flush_thread_f1 (alloc_flush_thread_f1),
      .alloc_flush_rob_tag_f1(alloc_flush_rob_tag_f1),
      .lsm_older             (lsm_older),
      .ordf_ready            (ordf_ready),
      .pred_train_ready      (pred_train_ready),
      .pred_train_pending    (pred_train_pending),
      .entry_valid           (entry_valid),
      .entry_thread          (entry_thread),
      .entry_rob_tag         (entry_rob_tag),
      .entry_store_tail      (entry_store_tail),
      .entry_pred_idx        (entry_pred_idx),
      .entry_kill            (entry_kill),
      .flag_valid            (flag_valid),
      .flag_store            (flag_store),
      .flag_coh              (flag_coh),
      .flag_tag              (flag_tag),
      .ordf_valid            (ordf_valid),
      .ordf_rob_tag          (ordf_rob_tag),
      .lq_ordf_event         (lq_ordf_event),
      .lq_coh_replay_event   (lq_coh_replay_event),
      .lq_train_valid        (lq_train_valid),
      .lq_train_thread       (lq_train_thread),
      .lq_train_pred_idx     (lq_train_pred_idx),
      .lq_train_dist         (lq_train_dist),
      .lq_train_hold         (lq_train_hold),
      .train_push            (train_push),
      .train_lost            (train_lost)
  );

  // ===========================================================================
  // Filter-wait hints
  // ===========================================================================
  // A hint is not a violation, so it stays out of the training queue and
  // never holds dispatch. The predictor keeps one hint per thread, so pipe 1
  // passes its hint on only when pipe 0 has none of the same thread.
  reg  [LD_PIPES-1:0]                        hint_valid;
  reg  [LD_PIPES*PRED_IDX_W-1:0]             hint_pred_idx;
  integer                                    hint_pipe;
  integer                                    hint_before;

  always @(*) begin
    for (hint_pipe = 0; hint_pipe < LD_PIPES; hint_pipe = hint_pipe + 1) begin
      hint_valid[hint_pipe] = ldp_wait_hint_valid_c4[hint_pipe];
      for (hint_before = 0; hint_before < hint_pipe; hint_before = hint_before + 1) begin
        if (ldp_wait_hint_valid_c4[hint_before] &&
            (ldp_wait_hint_thread_c4[hint_before*TID_W+:TID_W] ==
             ldp_wait_hint_thread_c4[hint_pipe*TID_W+:TID_W])) begin
          hint_valid[hint_pipe] = 1'b0;
        end
      end
      hint_pred_idx[hint_pipe*PRED_IDX_W+:PRED_IDX_W] =
          entry_pred_idx[ldp_wait_hint_idx_c4[hint_pipe*LQ_IDX_W+:LQ_IDX_W]*PRED_IDX_W+:PRED_IDX_W];
    end
  end

  assign lq_wait_hint_valid    = hint_valid;
  assign lq_wait_hint_thread   = ldp_wait_hint_thread_c4;
  assign lq_wait_hint_pred_idx = hint_pred_idx;
  assign lq_wait_hint_dist     = ldp_wait_hint_dist_c4;

  // ===========================================================================
  // Nets without a use in this unit
  // ===========================================================================
  // The LQ is written only for loads, and ages come from the load age matrix,
  // so the op kind and the load tag are not kept. Marks, search hits and
  // training pushes are read by the bound checker only.
  wire unused_nets;

  assign unused_nets = ^{disp_kind, alloc_load_tag_d0, unused_grant, mark_valid, search_flag,
                         search_mark, search_thread, train_push, train_lost};

endmodule
