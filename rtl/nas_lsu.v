// =============================================================================
// nas_lsu.v : Nasturtium load-store unit top level
// =============================================================================

module nas_lsu (
    clk,
    rst_n,
    disp_valid,
    disp_thread,
    disp_kind,
    disp_size,
    disp_signed,
    disp_pc,
    disp_rob_tag,
    disp_amo_op,
    disp_aq,
    disp_rl,
    disp_fence_pred,
    disp_fence_succ,
    disp_ready,
    disp_lq_room,
    disp_sq_room,
    disp_resp_valid,
    disp_resp_lq_idx,
    disp_resp_sq_idx,
    ldop_valid,
    ldop_lq_idx,
    ldop_thread,
    ldop_rob_tag,
    ldop_base,
    ldop_imm,
    stop_valid,
    stop_sq_idx,
    stop_thread,
    stop_rob_tag,
    stop_base,
    stop_imm,
    stdata_valid,
    stdata_sq_idx,
    stdata_thread,
    stdata_rob_tag,
    stdata_data,
    wb_valid,
    wb_thread,
    wb_rob_tag,
    wb_data,
    wb_trap,
    wb_cause,
    cmpl_valid,
    cmpl_thread,
    cmpl_rob_tag,
    cmpl_trap,
    cmpl_cause,
    cmpl_data,
    head_valid,
    head_rob_tag,
    cmt_valid,
    cmt_thread,
    cmt_rob_tag,
    flush_valid,
    flush_thread,
    flush_rob_tag,
    ordf_valid,
    ordf_rob_tag,
    ordf_ready,
    l1ld_req_valid,
    l1ld_req_addr,
    l1ld_req_thread,
    l1ld_req_lock,
    l1ld_resp_valid,
    l1ld_resp_status,
    l1ld_resp_data,
    l1ld_resp_mshr,
    l1fill_valid,
    l1fill_mshr,
    l1dr_req_valid,
    l1dr_req_ready,
    l1dr_req_thread,
    l1dr_req_kind,
    l1dr_req_addr,
    l1dr_req_data,
    l1dr_req_mask,
    l1dr_resp_valid,
    l1dr_resp_status,
    l1dr_resp_mshr,
    l1inv_valid,
    l1inv_line,
    reg_req_valid,
    reg_req_ready,
    reg_req_write,
    reg_req_addr,
    reg_req_wdata,
    reg_resp_valid,
    reg_resp_rdata
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                                clk;
  input  wire                                rst_n;

  // dispatch
  input  wire [DISP_SLOTS-1:0]               disp_valid;
  input  wire [DISP_SLOTS*TID_W-1:0]         disp_thread;
  input  wire [DISP_SLOTS*KIND_W-1:0]        disp_kind;
  input  wire [DISP_SLOTS*SIZE_W-1:0]        disp_size;
  input  wire [DISP_SLOTS-1:0]               disp_signed;
  input  wire [DISP_SLOTS*PC_W-1:0]          disp_pc;
  input  wire [DISP_SLOTS*ROB_TAG_W-1:0]     disp_rob_tag;
  input  wire [DISP_SLOTS*AMO_OP_W-1:0]      disp_amo_op;
  input  wire [DISP_SLOTS-1:0]               disp_aq;
  input  wire [DISP_SLOTS-1:0]               disp_rl;
  input  wire [DISP_SLOTS*FENCE_W-1:0]       disp_fence_pred;
  input  wire [DISP_SLOTS*FENCE_W-1:0]       disp_fence_succ;
  output wire [NAS_THREADS-1:0]              disp_ready;
  output wire [NAS_THREADS*ROOM_W-1:0]       disp_lq_room;
  output wire [NAS_THREADS*ROOM_W-1:0]       disp_sq_room;
  output wire [DISP_SLOTS-1:0]               disp_resp_valid;
  output wire [DISP_SLOTS*LQ_IDX_W-1:0]      disp_resp_lq_idx;
  output wire [DISP_SLOTS*SQ_IDX_W-1:0]      disp_resp_sq_idx;

  // load operands
  input  wire [LD_PIPES-1:0]                 ldop_valid;
  input  wire [LD_PIPES*LQ_IDX_W-1:0]        ldop_lq_idx;
  input  wire [LD_PIPES*TID_W-1:0]           ldop_thread;
  input  wire [LD_PIPES*ROB_TAG_W-1:0]       ldop_rob_tag;
  input  wire [LD_PIPES*VA_W-1:0]            ldop_base;
  input  wire [LD_PIPES*IMM_W-1:0]           ldop_imm;

  // store operands
  input  wire                                stop_valid;
  input  wire [SQ_IDX_W-1:0]                 stop_sq_idx;
  input  wire [TID_W-1:0]                    stop_thread;
  input  wire [ROB_TAG_W-1:0]                stop_rob_tag;
  input  wire [VA_W-1:0]                     stop_base;
  input  wire [IMM_W-1:0]                    stop_imm;

  // store data
  input  wire                                stdata_valid;
  input  wire [SQ_IDX_W-1:0]                 stdata_sq_idx;
  input  wire [TID_W-1:0]                    stdata_thread;
  input  wire [ROB_TAG_W-1:0]                stdata_rob_tag;
  input  wire [DATA_W-1:0]                   stdata_data;

  // load writeback
  output wire [LD_PIPES-1:0]                 wb_valid;
  output wire [LD_PIPES*TID_W-1:0]           wb_thread;
  output wire [LD_PIPES*ROB_TAG_W-1:0]       wb_rob_tag;
  output wire [LD_PIPES*DATA_W-1:0]          wb_data;
  output wire [LD_PIPES-1:0]                 wb_trap;
  output wire [LD_PIPES*CAUSE_W-1:0]         wb_cause;

  // completion
  output wire                                cmpl_valid;
  output wire [TID_W-1:0]                    cmpl_thread;
  output wire [ROB_TAG_W-1:0]                cmpl_rob_tag;
  output wire                                cmpl_trap;
  output wire [CAUSE_W-1:0]                  cmpl_cause;
  output wire [DATA_W-1:0]                   cmpl_data;

  // ROB head, commit and flush
  input  wire [NAS_THREADS-1:0]              head_valid;
  input  wire [NAS_THREADS*ROB_TAG_W-1:0]    head_rob_tag;
  input  wire [DISP_SLOTS-1:0]               cmt_valid;
  input  wire [DISP_SLOTS*TID_W-1:0]         cmt_thread;
  input  wire [DISP_SLOTS*ROB_TAG_W-1:0]     cmt_rob_tag;
  input  wire                                flush_valid;
  input  wire [TID_W-1:0]                    flush_thread;
  input  wire [ROB_TAG_W-1:0]                flush_rob_tag;

  // ordering-flush requests
  output wire [NAS_THREADS-1:0]              ordf_valid;
  output wire [NAS_THREADS*ROB_TAG_W-1:0]    ordf_rob_tag;
  input  wire [NAS_THREADS-1:0]              ordf_ready;

  // L1 load ports
  output wire [LD_PIPES-1:0]                 l1ld_req_valid;
  output wire [LD_PIPES*PA_W-1:0]            l1ld_req_addr;
  output wire [LD_PIPES*TID_W-1:0]           l1ld_req_thread;
  output wire [LD_PIPES-1:0]                 l1ld_req_lock;
  input  wire [LD_PIPES-1:0]                 l1ld_resp_valid;
  input  wire [LD_PIPES*L1_STATUS_W-1:0]     l1ld_resp_status;
  input  wire [LD_PIPES*DATA_W-1:0]          l1ld_resp_data;
  input  wire [LD_PIPES*MSHR_W-1:0]          l1ld_resp_mshr;

  // L1 fill
  input  wire                                l1fill_valid;
  input  wire [MSHR_W-1:0]                   l1fill_mshr;

  // L1 drain
  output wire                                l1dr_req_valid;
  input  wire                                l1dr_req_ready;
  output wire [TID_W-1:0]                    l1dr_req_thread;
  output wire [DRAIN_KIND_W-1:0]             l1dr_req_kind;
  output wire [PA_W-1:0]                     l1dr_req_addr;
  output wire [DATA_W-1:0]                   l1dr_req_data;
  output wire [MASK_W-1:0]                   l1dr_req_mask;
  input  wire                                l1dr_resp_valid;
  input  wire [L1_STATUS_W-1:0]              l1dr_resp_status;
  input  wire [MSHR_W-1:0]                   l1dr_resp_mshr;

  // L1 invalidation
  input  wire                                l1inv_valid;
  input  wire [LINE_ADDR_W-1:0]              l1inv_line;

  // register port
  input  wire                                reg_req_valid;
  output wire                                reg_req_ready;
  input  wire                                reg_req_write;
  input  wire [REG_ADDR_W-1:0]               reg_req_addr;
  input  wire [REG_DATA_W-1:0]               reg_req_wdata;
  output wire                                reg_resp_valid;
  output wire [REG_DATA_W-1:0]               reg_resp_rdata;


  // ===========================================================================
  // Reset
  // ===========================================================================
  wire rst_sync_n;

  nas_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // ===========================================================================
  // Inter-unit nets
  // ===========================================================================

  // allocation
  wire [DISP_SLOTS-1:0]                 alloc_accept_d0;
  wire [DISP_SLOTS-1:0]                 alloc_lq_wr_d0;
  wire [DISP_SLOTS*LQ_IDX_W-1:0]        alloc_lq_idx_d0;
  wire [DISP_SLOTS*TAG_W-1:0]           alloc_load_tag_d0;
  wire [DISP_SLOTS-1:0]                 alloc_sq_wr_d0;
  wire [DISP_SLOTS*SQ_IDX_W-1:0]        alloc_sq_idx_d0;
  wire [DISP_SLOTS*TAG_W-1:0]           alloc_store_tag_d0;
  wire [DISP_SLOTS*DIST_W-1:0]          alloc_store_count_d0;
  wire [DISP_SLOTS-1:0]                 alloc_lq_commit;
  wire [DISP_SLOTS*LQ_IDX_W-1:0]        alloc_lq_commit_idx;
  wire                                  alloc_sq_commit;
  wire [SQ_IDX_W-1:0]                   alloc_sq_commit_idx;
  wire [NAS_THREADS*TAG_W-1:0]          alloc_sq_head_tag;
  wire                                  alloc_flush_f1;
  wire [TID_W-1:0]                      alloc_flush_thread_f1;
  wire [ROB_TAG_W-1:0]                  alloc_flush_rob_tag_f1;
  wire                                  alloc_hold_ack;

  // predictor
  wire [DISP_SLOTS*PRED_IDX_W-1:0]      pred_hash_d0;
  wire [DISP_SLOTS-1:0]                 pred_row_wr_d2;
  wire [DISP_SLOTS*LQ_IDX_W-1:0]        pred_row_lq_idx_d2;
  wire [DISP_SLOTS*SQ_ENTRIES-1:0]      pred_row_d2;
  wire [DISP_SLOTS*SQ_ENTRIES-1:0]      pred_fp_d2;
  wire [DISP_SLOTS*SQ_ENTRIES-1:0]      pred_fp1_d2;
  wire [DISP_SLOTS-1:0]                 pred_walk_d2;
  wire                                  pred_hold_req;
  wire [NAS_THREADS-1:0]                pred_train_pending;
  wire                                  pred_train_ready;
  wire                                  pred_train_event;
  wire                                  pred_train_drop_event;
  wire [EPOCH_CNT_W-1:0]                pred_epoch_count;

  // scheduling matrix
  wire [LD_PIPES*LQ_ENTRIES-1:0]        lsm_sel_c0;
  wire [LD_PIPES-1:0]                   lsm_sel_valid_c0;
  wire [LD_PIPES*LQ_ENTRIES-1:0]        lsm_grant_c1;
  wire [LD_PIPES-1:0]                   lsm_grant_valid_c1;
  wire [LQ_ENTRIES*LQ_ENTRIES-1:0]      lsm_older;

  // load queue
  wire [LQ_ENTRIES-1:0]                 lq_valid;
  wire [LQ_ENTRIES-1:0]                 lq_thread;
  wire [LQ_ENTRIES*ROB_TAG_W-1:0]       lq_rob_tag;
  wire [LQ_ENTRIES*SIZE_W-1:0]          lq_size;
  wire [LQ_ENTRIES-1:0]                 lq_flush_kill;
  wire [LQ_ENTRIES-1:0]                 lq_bound;
  wire [LQ_ENTRIES-1:0]                 lq_issue_ok;
  wire [LD_PIPES-1:0]                   lq_rd_valid_c1;
  wire [LD_PIPES*LQ_IDX_W-1:0]          lq_rd_idx_c1;
  wire [LD_PIPES-1:0]                   lq_rd_thread_c1;
  wire [LD_PIPES*ROB_TAG_W-1:0]         lq_rd_rob_tag_c1;
  wire [LD_PIPES*PA_W-1:0]              lq_rd_addr_c1;
  wire [LD_PIPES*MASK_W-1:0]            lq_rd_mask_c1;
  wire [LD_PIPES*SIZE_W-1:0]            lq_rd_size_c1;
  wire [LD_PIPES-1:0]                   lq_rd_signed_c1;
  wire [LD_PIPES*TAG_W-1:0]             lq_rd_store_tail_c1;
  wire [LD_PIPES*SQ_ENTRIES-1:0]        lq_rd_fp_c1;
  wire [LD_PIPES*SQ_ENTRIES-1:0]        lq_rd_fp1_c1;
  wire [LD_PIPES-1:0]                   lq_rd_trap_c1;
  wire [LD_PIPES*CAUSE_W-1:0]           lq_rd_cause_c1;
  wire                                  lq_psearch_done;
  wire [TID_W-1:0]                      lq_psearch_done_thread;
  wire [TAG_W-1:0]                      lq_psearch_done_tag;
  wire                                  lq_train_valid;
  wire [TID_W-1:0]                      lq_train_thread;
  wire [PRED_IDX_W-1:0]                 lq_train_pred_idx;
  wire [DIST_W-1:0]                     lq_train_dist;
  wire [NAS_THREADS-1:0]                lq_train_hold;
  wire [LD_PIPES-1:0]                   lq_wait_hint_valid;
  wire [LD_PIPES*TID_W-1:0]             lq_wait_hint_thread;
  wire [LD_PIPES*PRED_IDX_W-1:0]        lq_wait_hint_pred_idx;
  wire [LD_PIPES*DIST_W-1:0]            lq_wait_hint_dist;
  wire [NAS_THREADS-1:0]                lq_ordf_event;
  wire                                  lq_coh_replay_event;

  // load pipes
  wire [LD_PIPES-1:0]                   ldp_ag_wr_a2;
  wire [LD_PIPES*LQ_IDX_W-1:0]          ldp_ag_idx_a2;
  wire [LD_PIPES*PA_W-1:0]              ldp_ag_addr_a2;
  wire [LD_PIPES*MASK_W-1:0]            ldp_ag_mask_a2;
  wire [LD_PIPES-1:0]                   ldp_ag_trap_a2;
  wire [LD_PIPES*CAUSE_W-1:0]           ldp_ag_cause_a2;
  wire [LD_PIPES-1:0]                   ldp_filt_rd_c1;
  wire [LD_PIPES-1:0]                   ldp_filt_thread_c1;
  wire [LD_PIPES*WORD_ADDR_W-1:0]       ldp_filt_addr_c1;
  wire [LD_PIPES*SQ_ENTRIES-1:0]        ldp_fp_c2;
  wire [LD_PIPES-1:0]                   ldp_fwd_valid_c2;
  wire [LD_PIPES*LQ_IDX_W-1:0]          ldp_fwd_idx_c2;
  wire [LD_PIPES-1:0]                   ldp_fwd_hit_c2;
  wire [LD_PIPES*TAG_W-1:0]             ldp_fwd_tag_c2;
  wire [LD_PIPES-1:0]                   ldp_res_valid_c3;
  wire [LD_PIPES*LQ_IDX_W-1:0]          ldp_res_idx_c3;
  wire [LD_PIPES*RES_KIND_W-1:0]        ldp_res_kind_c3;
  wire [LD_PIPES*MSHR_W-1:0]            ldp_res_mshr_c3;
  wire [LD_PIPES*TAG_W-1:0]             ldp_res_wait_tag_c3;
  wire [LD_PIPES-1:0]                   ldp_wait_hint_valid_c4;
  wire [LD_PIPES*LQ_IDX_W-1:0]          ldp_wait_hint_idx_c4;
  wire [LD_PIPES*TID_W-1:0]             ldp_wait_hint_thread_c4;
  wire [LD_PIPES*DIST_W-1:0]            ldp_wait_hint_dist_c4;
  wire [LD_PIPES-1:0]                   ldp_sq_cmp_event;
  wire [LD_PIPES-1:0]                   ldp_fwd_event;
  wire [LD_PIPES-1:0]                   ldp_ld_req_valid;
  wire [LD_PIPES*PA_W-1:0]              ldp_ld_req_addr;
  wire [LD_PIPES*TID_W-1:0]             ldp_ld_req_thread;
  wire [LD_PIPES-1:0]                   ldp_ld_req_lock;
  wire [LD_PIPES-1:0]                   ldp_walk_event;
  wire [LD_PIPES-1:0]                   ldp_hint_event;

  // store queue
  wire [SQ_ENTRIES-1:0]                 sq_valid;
  wire [SQ_ENTRIES-1:0]                 sq_thread;
  wire [SQ_ENTRIES*TAG_W-1:0]           sq_tag;
  wire [SQ_ENTRIES-1:0]                 sq_completed;
  wire [SQ_ENTRIES*ROB_TAG_W-1:0]       sq_rob_tag;
  wire [SQ_ENTRIES-1:0]                 sq_flush_kill;
  wire [SQ_ENTRIES-1:0]                 sq_committed;
  wire [SQ_ENTRIES-1:0]                 sq_done;
  wire [SQ_ENTRIES*WORD_ADDR_W-1:0]     sq_word_addr;
  wire [SQ_ENTRIES*DATA_W-1:0]          sq_data;
  wire [SQ_ENTRIES*MASK_W-1:0]          sq_mask;
  wire [LD_PIPES-1:0]                   sq_fp_valid_c2;
  wire [LD_PIPES-1:0]                   sq_fp_thread_c2;
  wire [LD_PIPES*TAG_W-1:0]             sq_fp_tag_c2;
  wire [LD_PIPES*WORD_ADDR_W-1:0]       sq_fp_addr_c2;
  wire [LD_PIPES*MASK_W-1:0]            sq_fp_mask_c2;
  wire [LD_PIPES*DATA_W-1:0]            sq_fp_data_c2;
  wire [LD_PIPES-1:0]                   sq_fp_completed_c2;
  wire [LD_PIPES-1:0]                   sq_fp_searched_c2;
  wire [LD_PIPES*FILTER_CNT_W-1:0]      sq_filt_cnt_c2;
  wire [LD_PIPES*SIT_WAYS-1:0]          sq_sit_valid_c2;
  wire [LD_PIPES*SIT_WAYS*SQ_IDX_W-1:0] sq_sit_idx_c2;
  wire [LD_PIPES*SIT_WAYS*TAG_W-1:0]    sq_sit_tag_c2;
  wire [LD_PIPES*SIT_WAYS*MASK_W-1:0]   sq_sit_mask_c2;
  wire [LD_PIPES*SIT_WAYS*SIT_PTAG_W-1:0] sq_sit_ptag_c2;
  wire [LD_PIPES-1:0]                   sq_sit_floor_c2;
  wire [NAS_THREADS*TAG_W-1:0]          sq_search_ptr;
  wire                                  sq_rsearch_valid;
  wire [TID_W-1:0]                      sq_rsearch_thread;
  wire [TAG_W-1:0]                      sq_rsearch_tag;
  wire [WORD_ADDR_W-1:0]                sq_rsearch_addr;
  wire [MASK_W-1:0]                     sq_rsearch_mask;
  wire                                  sq_psearch_valid;
  wire [TID_W-1:0]                      sq_psearch_thread;
  wire [TAG_W-1:0]                      sq_psearch_tag;
  wire [WORD_ADDR_W-1:0]                sq_psearch_addr;
  wire [MASK_W-1:0]                     sq_psearch_mask;
  wire                                  sq_dr_valid;
  wire [TID_W-1:0]                      sq_dr_thread;
  wire [DRAIN_KIND_W-1:0]               sq_dr_kind;
  wire [PA_W-1:0]                       sq_dr_addr;
  wire [DATA_W-1:0]                     sq_dr_data;
  wire [MASK_W-1:0]                     sq_dr_mask;
  wire                                  sq_free;
  wire [TID_W-1:0]                      sq_free_thread;
  wire [SQ_IDX_W-1:0]                   sq_free_idx;
  wire [NAS_THREADS-1:0]                sq_flush_busy;
  wire                                  sq_cmpl_valid;
  wire [TID_W-1:0]                      sq_cmpl_thread;
  wire [ROB_TAG_W-1:0]                  sq_cmpl_rob_tag;
  wire                                  sq_cmpl_trap;
  wire [CAUSE_W-1:0]                    sq_cmpl_cause;

  // atomics
  wire                                  amo_dr_ready;
  wire                                  amo_dr_resp_valid;
  wire [L1_STATUS_W-1:0]                amo_dr_resp_status;
  wire [MSHR_W-1:0]                     amo_dr_resp_mshr;
  wire                                  amo_sq_cmpl_ready;
  wire [NAS_THREADS-1:0]                amo_disp_ready;
  wire [LQ_ENTRIES-1:0]                 amo_load_hold;
  wire [LD_PIPES-1:0]                   amo_sel_block;
  wire [LQ_ENTRIES-1:0]                 amo_lq_lr;
  wire [LD_PIPES-1:0]                   amo_fp_atomic_c2;
  wire [SQ_ENTRIES-1:0]                 amo_sq_atomic;
  wire [SQ_ENTRIES-1:0]                 amo_sq_performed;
  wire [SQ_ENTRIES-1:0]                 amo_sq_release;
  // SQ head tag with a performed SC or AMO at the head counted as drained
  wire [NAS_THREADS*TAG_W-1:0]          amo_sq_drain_tag;
  wire [NAS_THREADS-1:0]                amo_thread_atomic;
  wire [LD_PIPES-1:0]                   amo_ld_resp_valid;

  // registers
  wire [EPOCH_CNT_W-1:0]                csr_epoch_interval;
  wire                                  csr_epoch_clear;
  wire                                  csr_train_enable;

  // ===========================================================================
  // Allocation
  // ===========================================================================
  nas_alloc u_alloc (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .disp_valid            (disp_valid),
      .disp_thread           (disp_thread),
      .disp_kind             (disp_kind),
      .disp_ready            (disp_ready),
      .disp_lq_room          (disp_lq_room),
      .disp_sq_room          (disp_sq_room),
      .disp_resp_valid       (disp_resp_valid),
      .disp_resp_lq_idx      (disp_resp_lq_idx),
      .disp_resp_sq_idx      (disp_resp_sq_idx),
      .cmt_valid             (cmt_valid),
      .cmt_thread            (cmt_thread),
      .cmt_rob_tag           (cmt_rob_tag),
      .flush_valid           (flush_valid),
      .flush_thread          (flush_thread),
      .flush_rob_tag         (flush_rob_tag),
      .lq_rob_tag            (lq_rob_tag),
      .lq_flush_kill         (lq_flush_kill),
      .sq_rob_tag            (sq_rob_tag),
      .sq_flush_kill         (sq_flush_kill),
      .sq_free               (sq_free),
      .sq_free_thread        (sq_free_thread),
      .sq_free_idx           (sq_free_idx),
      .pred_hold_req         (pred_hold_req),
      .pred_train_pending    (lq_train_hold),
      .sq_flush_busy         (sq_flush_busy),
      .amo_disp_ready        (amo_disp_ready),
      .alloc_accept_d0       (alloc_accept_d0),
      .alloc_lq_wr_d0        (alloc_lq_wr_d0),
      .alloc_lq_idx_d0       (alloc_lq_idx_d0),
      .alloc_load_tag_d0     (alloc_load_tag_d0),
      .alloc_sq_wr_d0        (alloc_sq_wr_d0),
      .alloc_sq_idx_d0       (alloc_sq_idx_d0),
      .alloc_store_tag_d0    (alloc_store_tag_d0),
      .alloc_store_count_d0  (alloc_store_count_d0),
      .alloc_lq_commit       (alloc_lq_commit),
      .alloc_lq_commit_idx   (alloc_lq_commit_idx),
      .alloc_sq_commit       (alloc_sq_commit),
      .alloc_sq_commit_idx   (alloc_sq_commit_idx),
      .alloc_sq_head_tag     (alloc_sq_head_tag),
      .alloc_flush_f1        (alloc_flush_f1),
      .alloc_flush_thread_f1 (alloc_flush_thread_f1),
      .alloc_flush_rob_tag_f1(alloc_flush_rob_tag_f1),
      .alloc_hold_ack        (alloc_hold_ack)
  );

  // ===========================================================================
  // Predictor and registers
  // ===========================================================================
  nas_pred u_pred (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .disp_thread           (disp_thread),
      .disp_pc               (disp_pc),
      .alloc_lq_wr_d0        (alloc_lq_wr_d0),
      .alloc_lq_idx_d0       (alloc_lq_idx_d0),
      .alloc_store_tag_d0    (alloc_store_tag_d0),
      .alloc_store_count_d0  (alloc_store_count_d0),
      .alloc_hold_ack        (alloc_hold_ack),
      .sq_valid              (sq_valid),
      .sq_thread             (sq_thread),
      .sq_tag                (sq_tag),
      .sq_completed          (sq_completed),
      .lq_train_valid        (lq_train_valid),
      .lq_train_thread       (lq_train_thread),
      .lq_train_pred_idx     (lq_train_pred_idx),
      .lq_train_dist         (lq_train_dist),
      .lq_wait_hint_valid    (lq_wait_hint_valid),
      .lq_wait_hint_thread   (lq_wait_hint_thread),
      .lq_wait_hint_pred_idx (lq_wait_hint_pred_idx),
      .lq_wait_hint_dist     (lq_wait_hint_dist),
      .csr_epoch_interval    (csr_epoch_interval),
      .csr_epoch_clear       (csr_epoch_clear),
      .csr_train_enable      (csr_train_enable),
      .pred_hash_d0          (pred_hash_d0),
      .pred_row_wr_d2        (pred_row_wr_d2),
      .pred_row_lq_idx_d2    (pred_row_lq_idx_d2),
      .pred_row_d2           (pred_row_d2),
      .pred_fp_d2            (pred_fp_d2),
      .pred_fp1_d2           (pred_fp1_d2),
      .pred_walk_d2          (pred_walk_d2),
      .pred_hold_req         (pred_hold_req),
      .pred_train_ready      (pred_train_ready),
      .pred_train_pending    (pred_train_pending),
      .pred_train_event      (pred_train_event),
      .pred_train_drop_event (pred_train_drop_event),
      .pred_epoch_count      (pred_epoch_count)
  );

  nas_csr u_csr (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .reg_req_valid         (reg_req_valid),
      .reg_req_ready         (reg_req_ready),
      .reg_req_write         (reg_req_write),
      .reg_req_addr          (reg_req_addr),
      .reg_req_wdata         (reg_req_wdata),
      .reg_resp_valid        (reg_resp_valid),
      .reg_resp_rdata        (reg_resp_rdata),
      .pred_epoch_count      (pred_epoch_count),
      .ldp_fwd_event         (ldp_fwd_event),
      .ldp_sq_cmp_event      (ldp_sq_cmp_event),
      .lq_ordf_event         (lq_ordf_event),
      .lq_coh_replay_event   (lq_coh_replay_event),
      .pred_train_event      (pred_train_event),
      .pred_train_drop_event (pred_train_drop_event),
      .csr_epoch_interval    (csr_epoch_interval),
      .csr_epoch_clear       (csr_epoch_clear),
      .csr_train_enable      (csr_train_enable)
  );

  // ===========================================================================
  // Scheduling matrix
  // ===========================================================================
  nas_lsm u_lsm (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .disp_thread           (disp_thread),
      .alloc_lq_wr_d0        (alloc_lq_wr_d0),
      .alloc_lq_idx_d0       (alloc_lq_idx_d0),
      .lq_valid              (lq_valid),
      .lq_thread             (lq_thread),
      .lq_issue_ok           (lq_issue_ok),
      .pred_row_wr_d2        (pred_row_wr_d2),
      .pred_row_lq_idx_d2    (pred_row_lq_idx_d2),
      .pred_row_d2           (pred_row_d2),
      .pred_walk_d2          (pred_walk_d2),
      .sq_valid              (sq_valid),
      .sq_completed          (sq_completed),
      .amo_load_hold         (amo_load_hold),
      .amo_sel_block         (amo_sel_block),
      .lsm_sel_c0            (lsm_sel_c0),
      .lsm_sel_valid_c0      (lsm_sel_valid_c0),
      .lsm_grant_c1          (lsm_grant_c1),
      .lsm_grant_valid_c1    (lsm_grant_valid_c1),
      .lsm_older             (lsm_older)
  );

  // ===========================================================================
  // Load queue and ordering checker
  // ===========================================================================
  nas_lq u_lq (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .disp_thread           (disp_thread),
      .disp_kind             (disp_kind),
      .disp_size             (disp_size),
      .disp_signed           (disp_signed),
      .disp_rob_tag          (disp_rob_tag),
      .alloc_lq_wr_d0        (alloc_lq_wr_d0),
      .alloc_lq_idx_d0       (alloc_lq_idx_d0),
      .alloc_load_tag_d0     (alloc_load_tag_d0),
      .alloc_store_tag_d0    (alloc_store_tag_d0),
      .pred_hash_d0          (pred_hash_d0),
      .alloc_lq_commit       (alloc_lq_commit),
      .alloc_lq_commit_idx   (alloc_lq_commit_idx),
      .alloc_sq_head_tag     (amo_sq_drain_tag),
      .alloc_flush_f1        (alloc_flush_f1),
      .alloc_flush_thread_f1 (alloc_flush_thread_f1),
      .alloc_flush_rob_tag_f1(alloc_flush_rob_tag_f1),
      .pred_row_wr_d2        (pred_row_wr_d2),
      .pred_row_lq_idx_d2    (pred_row_lq_idx_d2),
      .pred_fp_d2            (pred_fp_d2),
      .pred_fp1_d2           (pred_fp1_d2),
      .lsm_sel_c0            (lsm_sel_c0),
      .lsm_sel_valid_c0      (lsm_sel_valid_c0),
      .lsm_grant_c1          (lsm_grant_c1),
      .lsm_grant_valid_c1    (lsm_grant_valid_c1),
      .lsm_older             (lsm_older),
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
      .ldp_wait_hint_valid_c4    (ldp_wait_hint_valid_c4),
      .ldp_wait_hint_idx_c4      (ldp_wait_hint_idx_c4),
      .ldp_wait_hint_thread_c4   (ldp_wait_hint_thread_c4),
      .ldp_wait_hint_dist_c4     (ldp_wait_hint_dist_c4),
      .l1fill_valid          (l1fill_valid),
      .l1fill_mshr           (l1fill_mshr),
      .l1inv_valid           (l1inv_valid),
      .l1inv_line            (l1inv_line),
      .l1dr_req_valid        (l1dr_req_valid),
      .l1dr_req_ready        (l1dr_req_ready),
      .l1dr_req_thread       (l1dr_req_thread),
      .l1dr_req_addr         (l1dr_req_addr),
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
      .pred_train_ready      (pred_train_ready),
      .pred_train_pending    (pred_train_pending),
      .ordf_ready            (ordf_ready),
      .lq_valid              (lq_valid),
      .lq_thread             (lq_thread),
      .lq_rob_tag            (lq_rob_tag),
      .lq_size               (lq_size),
      .lq_flush_kill         (lq_flush_kill),
      .lq_bound              (lq_bound),
      .lq_issue_ok           (lq_issue_ok),
      .lq_rd_valid_c1        (lq_rd_valid_c1),
      .lq_rd_idx_c1          (lq_rd_idx_c1),
      .lq_rd_thread_c1       (lq_rd_thread_c1),
      .lq_rd_rob_tag_c1      (lq_rd_rob_tag_c1),
      .lq_rd_addr_c1         (lq_rd_addr_c1),
      .lq_rd_mask_c1         (lq_rd_mask_c1),
      .lq_rd_size_c1         (lq_rd_size_c1),
      .lq_rd_signed_c1       (lq_rd_signed_c1),
      .lq_rd_store_tail_c1   (lq_rd_store_tail_c1),
      .lq_rd_fp_c1           (lq_rd_fp_c1),
      .lq_rd_fp1_c1          (lq_rd_fp1_c1),
      .lq_rd_trap_c1         (lq_rd_trap_c1),
      .lq_rd_cause_c1        (lq_rd_cause_c1),
      .lq_psearch_done       (lq_psearch_done),
      .lq_psearch_done_thread(lq_psearch_done_thread),
      .lq_psearch_done_tag   (lq_psearch_done_tag),
      .lq_train_valid        (lq_train_valid),
      .lq_train_thread       (lq_train_thread),
      .lq_train_pred_idx     (lq_train_pred_idx),
      .lq_train_dist         (lq_train_dist),
      .lq_train_hold         (lq_train_hold),
      .lq_wait_hint_valid    (lq_wait_hint_valid),
      .lq_wait_hint_thread   (lq_wait_hint_thread),
      .lq_wait_hint_pred_idx (lq_wait_hint_pred_idx),
      .lq_wait_hint_dist     (lq_wait_hint_dist),
      .ordf_valid            (ordf_valid),
      .ordf_rob_tag          (ordf_rob_tag),
      .lq_ordf_event         (lq_ordf_event),
      .lq_coh_replay_event   (lq_coh_replay_event)
  );

  // ===========================================================================
  // Load pipes
  // ===========================================================================
  genvar pipe;
  generate
    for (pipe = 0; pipe < LD_PIPES; pipe = pipe + 1) begin : g_ldpipe
      nas_ldpipe #(
          .PIPE_ID(pipe)
      ) u_ldpipe (
          .clk                   (clk),
          .rst_n                 (rst_sync_n),
          .ldop_valid            (ldop_valid[pipe]),
          .ldop_lq_idx           (ldop_lq_idx[pipe*LQ_IDX_W+:LQ_IDX_W]),
          .ldop_thread           (ldop_thread[pipe]),
          .ldop_rob_tag          (ldop_rob_tag[pipe*ROB_TAG_W+:ROB_TAG_W]),
          .ldop_base             (ldop_base[pipe*VA_W+:VA_W]),
          .ldop_imm              (ldop_imm[pipe*IMM_W+:IMM_W]),
          .lq_valid              (lq_valid),
          .lq_thread             (lq_thread),
          .lq_rob_tag            (lq_rob_tag),
          .lq_size               (lq_size),
          .alloc_flush_f1        (alloc_flush_f1),
          .alloc_flush_thread_f1 (alloc_flush_thread_f1),
          .alloc_flush_rob_tag_f1(alloc_flush_rob_tag_f1),
          .alloc_sq_head_tag     (amo_sq_drain_tag),
          .lq_rd_valid_c1        (lq_rd_valid_c1[pipe]),
          .lq_rd_idx_c1          (lq_rd_idx_c1[pipe*LQ_IDX_W+:LQ_IDX_W]),
          .lq_rd_thread_c1       (lq_rd_thread_c1[pipe]),
          .lq_rd_rob_tag_c1      (lq_rd_rob_tag_c1[pipe*ROB_TAG_W+:ROB_TAG_W]),
          .lq_rd_addr_c1         (lq_rd_addr_c1[pipe*PA_W+:PA_W]),
          .lq_rd_mask_c1         (lq_rd_mask_c1[pipe*MASK_W+:MASK_W]),
          .lq_rd_size_c1         (lq_rd_size_c1[pipe*SIZE_W+:SIZE_W]),
          .lq_rd_signed_c1       (lq_rd_signed_c1[pipe]),
          .lq_rd_store_tail_c1   (lq_rd_store_tail_c1[pipe*TAG_W+:TAG_W]),
          .lq_rd_fp_c1           (lq_rd_fp_c1[pipe*SQ_ENTRIES+:SQ_ENTRIES]),
          .lq_rd_fp1_c1          (lq_rd_fp1_c1[pipe*SQ_ENTRIES+:SQ_ENTRIES]),
          .lq_rd_trap_c1         (lq_rd_trap_c1[pipe]),
          .lq_rd_cause_c1        (lq_rd_cause_c1[pipe*CAUSE_W+:CAUSE_W]),
          .sq_fp_valid_c2        (sq_fp_valid_c2[pipe]),
          .sq_fp_thread_c2       (sq_fp_thread_c2[pipe]),
          .sq_fp_tag_c2          (sq_fp_tag_c2[pipe*TAG_W+:TAG_W]),
          .sq_fp_addr_c2         (sq_fp_addr_c2[pipe*WORD_ADDR_W+:WORD_ADDR_W]),
          .sq_fp_mask_c2         (sq_fp_mask_c2[pipe*MASK_W+:MASK_W]),
          .sq_fp_data_c2         (sq_fp_data_c2[pipe*DATA_W+:DATA_W]),
          .sq_fp_completed_c2    (sq_fp_completed_c2[pipe]),
          .sq_fp_searched_c2     (sq_fp_searched_c2[pipe]),
          .sq_filt_cnt_c2        (sq_filt_cnt_c2[pipe*FILTER_CNT_W+:FILTER_CNT_W]),
          .sq_sit_valid_c2       (sq_sit_valid_c2[pipe*SIT_WAYS+:SIT_WAYS]),
          .sq_sit_idx_c2         (sq_sit_idx_c2[pipe*SIT_WAYS*SQ_IDX_W+:SIT_WAYS*SQ_IDX_W]),
          .sq_sit_tag_c2         (sq_sit_tag_c2[pipe*SIT_WAYS*TAG_W+:SIT_WAYS*TAG_W]),
          .sq_sit_mask_c2        (sq_sit_mask_c2[pipe*SIT_WAYS*MASK_W+:SIT_WAYS*MASK_W]),
          .sq_sit_ptag_c2        (sq_sit_ptag_c2[pipe*SIT_WAYS*SIT_PTAG_W+:SIT_WAYS*SIT_PTAG_W]),
          .sq_sit_floor_c2       (sq_sit_floor_c2[pipe]),
          .sq_search_ptr         (sq_search_ptr),
          .amo_lq_lr             (amo_lq_lr),
          .amo_fp_atomic_c2      (amo_fp_atomic_c2[pipe]),
          .amo_thread_atomic     (amo_thread_atomic),
          .l1ld_resp_valid       (amo_ld_resp_valid[pipe]),
          .l1ld_resp_status      (l1ld_resp_status[pipe*L1_STATUS_W+:L1_STATUS_W]),
          .l1ld_resp_data        (l1ld_resp_data[pipe*DATA_W+:DATA_W]),
          .l1ld_resp_mshr        (l1ld_resp_mshr[pipe*MSHR_W+:MSHR_W]),
          .l1ld_req_valid        (ldp_ld_req_valid[pipe]),
          .l1ld_req_addr         (ldp_ld_req_addr[pipe*PA_W+:PA_W]),
          .l1ld_req_thread       (ldp_ld_req_thread[pipe]),
          .l1ld_req_lock         (ldp_ld_req_lock[pipe]),
          .ldp_ag_wr_a2          (ldp_ag_wr_a2[pipe]),
          .ldp_ag_idx_a2         (ldp_ag_idx_a2[pipe*LQ_IDX_W+:LQ_IDX_W]),
          .ldp_ag_addr_a2        (ldp_ag_addr_a2[pipe*PA_W+:PA_W]),
          .ldp_ag_mask_a2        (ldp_ag_mask_a2[pipe*MASK_W+:MASK_W]),
          .ldp_ag_trap_a2        (ldp_ag_trap_a2[pipe]),
          .ldp_ag_cause_a2       (ldp_ag_cause_a2[pipe*CAUSE_W+:CAUSE_W]),
          .ldp_filt_rd_c1        (ldp_filt_rd_c1[pipe]),
          .ldp_filt_thread_c1    (ldp_filt_thread_c1[pipe]),
          .ldp_filt_addr_c1      (ldp_filt_addr_c1[pipe*WORD_ADDR_W+:WORD_ADDR_W]),
          .ldp_fp_c2             (ldp_fp_c2[pipe*SQ_ENTRIES+:SQ_ENTRIES]),
          .ldp_fwd_valid_c2      (ldp_fwd_valid_c2[pipe]),
          .ldp_fwd_idx_c2        (ldp_fwd_idx_c2[pipe*LQ_IDX_W+:LQ_IDX_W]),
          .ldp_fwd_hit_c2        (ldp_fwd_hit_c2[pipe]),
          .ldp_fwd_tag_c2        (ldp_fwd_tag_c2[pipe*TAG_W+:TAG_W]),
          .ldp_res_valid_c3      (ldp_res_valid_c3[pipe]),
          .ldp_res_idx_c3        (ldp_res_idx_c3[pipe*LQ_IDX_W+:LQ_IDX_W]),
          .ldp_res_kind_c3       (ldp_res_kind_c3[pipe*RES_KIND_W+:RES_KIND_W]),
          .ldp_res_mshr_c3       (ldp_res_mshr_c3[pipe*MSHR_W+:MSHR_W]),
          .ldp_res_wait_tag_c3   (ldp_res_wait_tag_c3[pipe*TAG_W+:TAG_W]),
          .wb_valid              (wb_valid[pipe]),
          .wb_thread             (wb_thread[pipe]),
          .wb_rob_tag            (wb_rob_tag[pipe*ROB_TAG_W+:ROB_TAG_W]),
          .wb_data               (wb_data[pipe*DATA_W+:DATA_W]),
          .wb_trap               (wb_trap[pipe]),
          .wb_cause              (wb_cause[pipe*CAUSE_W+:CAUSE_W]),
          .ldp_wait_hint_valid_c4    (ldp_wait_hint_valid_c4[pipe]),
          .ldp_wait_hint_idx_c4      (ldp_wait_hint_idx_c4[pipe*LQ_IDX_W+:LQ_IDX_W]),
          .ldp_wait_hint_thread_c4   (ldp_wait_hint_thread_c4[pipe*TID_W+:TID_W]),
          .ldp_wait_hint_dist_c4     (ldp_wait_hint_dist_c4[pipe*DIST_W+:DIST_W]),
          .ldp_sq_cmp_event      (ldp_sq_cmp_event[pipe]),
          .ldp_fwd_event         (ldp_fwd_event[pipe]),
          .ldp_walk_event        (ldp_walk_event[pipe]),
          .ldp_hint_event        (ldp_hint_event[pipe])
      );
    end
  endgenerate

  // ===========================================================================
  // Store queue, store-address pipe and drain
  // ===========================================================================
  nas_sq u_sq (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .disp_thread           (disp_thread),
      .disp_kind             (disp_kind),
      .disp_size             (disp_size),
      .disp_rob_tag          (disp_rob_tag),
      .alloc_sq_wr_d0        (alloc_sq_wr_d0),
      .alloc_sq_idx_d0       (alloc_sq_idx_d0),
      .alloc_store_tag_d0    (alloc_store_tag_d0),
      .alloc_sq_commit       (alloc_sq_commit),
      .alloc_sq_commit_idx   (alloc_sq_commit_idx),
      .alloc_flush_f1        (alloc_flush_f1),
      .alloc_flush_thread_f1 (alloc_flush_thread_f1),
      .alloc_flush_rob_tag_f1(alloc_flush_rob_tag_f1),
      .alloc_sq_head_tag     (alloc_sq_head_tag),
      .stop_valid            (stop_valid),
      .stop_sq_idx           (stop_sq_idx),
      .stop_thread           (stop_thread),
      .stop_rob_tag          (stop_rob_tag),
      .stop_base             (stop_base),
      .stop_imm              (stop_imm),
      .stdata_valid          (stdata_valid),
      .stdata_sq_idx         (stdata_sq_idx),
      .stdata_thread         (stdata_thread),
      .stdata_rob_tag        (stdata_rob_tag),
      .stdata_data           (stdata_data),
      .ldp_filt_rd_c1        (ldp_filt_rd_c1),
      .ldp_filt_thread_c1    (ldp_filt_thread_c1),
      .ldp_filt_addr_c1      (ldp_filt_addr_c1),
      .ldp_fp_c2             (ldp_fp_c2),
      .ldp_walk_event        (ldp_walk_event),
      .lq_psearch_done       (lq_psearch_done),
      .lq_psearch_done_thread(lq_psearch_done_thread),
      .lq_psearch_done_tag   (lq_psearch_done_tag),
      .amo_dr_ready          (amo_dr_ready),
      .amo_dr_resp_valid     (amo_dr_resp_valid),
      .amo_dr_resp_status    (amo_dr_resp_status),
      .amo_dr_resp_mshr      (amo_dr_resp_mshr),
      .l1fill_valid          (l1fill_valid),
      .l1fill_mshr           (l1fill_mshr),
      .amo_sq_cmpl_ready     (amo_sq_cmpl_ready),
      .amo_sq_atomic         (amo_sq_atomic),
      .amo_sq_performed      (amo_sq_performed),
      .amo_sq_release        (amo_sq_release),
      .sq_valid              (sq_valid),
      .sq_thread             (sq_thread),
      .sq_tag                (sq_tag),
      .sq_completed          (sq_completed),
      .sq_rob_tag            (sq_rob_tag),
      .sq_flush_kill         (sq_flush_kill),
      .sq_committed          (sq_committed),
      .sq_done               (sq_done),
      .sq_word_addr          (sq_word_addr),
      .sq_data               (sq_data),
      .sq_mask               (sq_mask),
      .sq_fp_valid_c2        (sq_fp_valid_c2),
      .sq_fp_thread_c2       (sq_fp_thread_c2),
      .sq_fp_tag_c2          (sq_fp_tag_c2),
      .sq_fp_addr_c2         (sq_fp_addr_c2),
      .sq_fp_mask_c2         (sq_fp_mask_c2),
      .sq_fp_data_c2         (sq_fp_data_c2),
      .sq_fp_completed_c2    (sq_fp_completed_c2),
      .sq_fp_searched_c2     (sq_fp_searched_c2),
      .sq_filt_cnt_c2        (sq_filt_cnt_c2),
      .sq_sit_valid_c2       (sq_sit_valid_c2),
      .sq_sit_idx_c2         (sq_sit_idx_c2),
      .sq_sit_tag_c2         (sq_sit_tag_c2),
      .sq_sit_mask_c2        (sq_sit_mask_c2),
      .sq_sit_ptag_c2        (sq_sit_ptag_c2),
      .sq_sit_floor_c2       (sq_sit_floor_c2),
      .sq_search_ptr         (sq_search_ptr),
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
      .sq_dr_valid           (sq_dr_valid),
      .sq_dr_thread          (sq_dr_thread),
      .sq_dr_kind            (sq_dr_kind),
      .sq_dr_addr            (sq_dr_addr),
      .sq_dr_data            (sq_dr_data),
      .sq_dr_mask            (sq_dr_mask),
      .sq_free               (sq_free),
      .sq_free_thread        (sq_free_thread),
      .sq_free_idx           (sq_free_idx),
      .sq_flush_busy         (sq_flush_busy),
      .sq_cmpl_valid         (sq_cmpl_valid),
      .sq_cmpl_thread        (sq_cmpl_thread),
      .sq_cmpl_rob_tag       (sq_cmpl_rob_tag),
      .sq_cmpl_trap          (sq_cmpl_trap),
      .sq_cmpl_cause         (sq_cmpl_cause)
  );

  // ===========================================================================
  // Atomics, fences, drain and completion ports
  // ===========================================================================
  nas_amo u_amo (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .disp_thread           (disp_thread),
      .disp_kind             (disp_kind),
      .disp_rob_tag          (disp_rob_tag),
      .disp_amo_op           (disp_amo_op),
      .disp_aq               (disp_aq),
      .disp_rl               (disp_rl),
      .disp_fence_pred       (disp_fence_pred),
      .disp_fence_succ       (disp_fence_succ),
      .alloc_accept_d0       (alloc_accept_d0),
      .alloc_lq_wr_d0        (alloc_lq_wr_d0),
      .alloc_lq_idx_d0       (alloc_lq_idx_d0),
      .alloc_sq_wr_d0        (alloc_sq_wr_d0),
      .alloc_sq_idx_d0       (alloc_sq_idx_d0),
      .alloc_store_tag_d0    (alloc_store_tag_d0),
      .alloc_sq_head_tag     (alloc_sq_head_tag),
      .alloc_flush_f1        (alloc_flush_f1),
      .alloc_flush_thread_f1 (alloc_flush_thread_f1),
      .alloc_flush_rob_tag_f1(alloc_flush_rob_tag_f1),
      .cmt_valid             (cmt_valid),
      .cmt_thread            (cmt_thread),
      .cmt_rob_tag           (cmt_rob_tag),
      .head_valid            (head_valid),
      .head_rob_tag          (head_rob_tag),
      .l1inv_valid           (l1inv_valid),
      .l1inv_line            (l1inv_line),
      .l1fill_valid          (l1fill_valid),
      .l1fill_mshr           (l1fill_mshr),
      .lq_valid              (lq_valid),
      .lq_thread             (lq_thread),
      .lq_rob_tag            (lq_rob_tag),
      .lq_flush_kill         (lq_flush_kill),
      .lq_bound              (lq_bound),
      .lq_rd_valid_c1        (lq_rd_valid_c1),
      .lq_rd_idx_c1          (lq_rd_idx_c1),
      .ldp_fp_c2             (ldp_fp_c2),
      .ldp_res_valid_c3      (ldp_res_valid_c3),
      .ldp_res_idx_c3        (ldp_res_idx_c3),
      .ldp_res_kind_c3       (ldp_res_kind_c3),
      .ldp_ld_req_valid      (ldp_ld_req_valid),
      .ldp_ld_req_addr       (ldp_ld_req_addr),
      .ldp_ld_req_thread     (ldp_ld_req_thread),
      .ldp_ld_req_lock       (ldp_ld_req_lock),
      .l1ld_resp_valid       (l1ld_resp_valid),
      .l1ld_resp0_status     (l1ld_resp_status[0+:L1_STATUS_W]),
      .l1ld_resp0_data       (l1ld_resp_data[0+:DATA_W]),
      .l1ld_resp0_mshr       (l1ld_resp_mshr[0+:MSHR_W]),
      .sq_valid              (sq_valid),
      .sq_thread             (sq_thread),
      .sq_rob_tag            (sq_rob_tag),
      .sq_committed          (sq_committed),
      .sq_done               (sq_done),
      .sq_flush_kill         (sq_flush_kill),
      .sq_word_addr          (sq_word_addr),
      .sq_data               (sq_data),
      .sq_mask               (sq_mask),
      .sq_dr_valid           (sq_dr_valid),
      .sq_dr_thread          (sq_dr_thread),
      .sq_dr_kind            (sq_dr_kind),
      .sq_dr_addr            (sq_dr_addr),
      .sq_dr_data            (sq_dr_data),
      .sq_dr_mask            (sq_dr_mask),
      .sq_cmpl_valid         (sq_cmpl_valid),
      .sq_cmpl_thread        (sq_cmpl_thread),
      .sq_cmpl_rob_tag       (sq_cmpl_rob_tag),
      .sq_cmpl_trap          (sq_cmpl_trap),
      .sq_cmpl_cause         (sq_cmpl_cause),
      .l1dr_req_ready        (l1dr_req_ready),
      .l1dr_resp_valid       (l1dr_resp_valid),
      .l1dr_resp_status      (l1dr_resp_status),
      .l1dr_resp_mshr        (l1dr_resp_mshr),
      .l1ld_req_valid        (l1ld_req_valid),
      .l1ld_req_addr         (l1ld_req_addr),
      .l1ld_req_thread       (l1ld_req_thread),
      .l1ld_req_lock         (l1ld_req_lock),
      .amo_ld_resp_valid     (amo_ld_resp_valid),
      .l1dr_req_valid        (l1dr_req_valid),
      .l1dr_req_thread       (l1dr_req_thread),
      .l1dr_req_kind         (l1dr_req_kind),
      .l1dr_req_addr         (l1dr_req_addr),
      .l1dr_req_data         (l1dr_req_data),
      .l1dr_req_mask         (l1dr_req_mask),
      .amo_dr_ready          (amo_dr_ready),
      .amo_dr_resp_valid     (amo_dr_resp_valid),
      .amo_dr_resp_status    (amo_dr_resp_status),
      .amo_dr_resp_mshr      (amo_dr_resp_mshr),
      .amo_sq_cmpl_ready     (amo_sq_cmpl_ready),
      .cmpl_valid            (cmpl_valid),
      .cmpl_thread           (cmpl_thread),
      .cmpl_rob_tag          (cmpl_rob_tag),
      .cmpl_trap             (cmpl_trap),
      .cmpl_cause            (cmpl_cause),
      .cmpl_data             (cmpl_data),
      .amo_disp_ready        (amo_disp_ready),
      .amo_load_hold         (amo_load_hold),
      .amo_sel_block         (amo_sel_block),
      .amo_lq_lr             (amo_lq_lr),
      .amo_fp_atomic_c2      (amo_fp_atomic_c2),
      .amo_sq_atomic         (amo_sq_atomic),
      .amo_sq_performed      (amo_sq_performed),
      .amo_sq_release        (amo_sq_release),
      .amo_sq_drain_tag      (amo_sq_drain_tag),
      .amo_thread_atomic     (amo_thread_atomic)
  );

endmodule
