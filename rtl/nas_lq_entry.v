// =============================================================================
// nas_lq_entry.v : load queue entry state, waits and wake-ups
// =============================================================================

module nas_lq_entry (
    clk,
    rst_n,
    disp_thread,
    disp_size,
    disp_signed,
    disp_rob_tag,
    alloc_lq_wr_d0,
    alloc_lq_idx_d0,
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
    l1fill_valid,
    l1fill_mshr,
    entry_valid,
    entry_thread,
    entry_rob_tag,
    entry_store_tail,
    entry_size,
    entry_signed,
    entry_pred_idx,
    entry_row,
    entry_fp,
    entry_fp1,
    entry_ag,
    entry_addr,
    entry_mask,
    entry_trap,
    entry_cause,
    entry_issued,
    entry_fwd_pending,
    entry_bound,
    entry_fwd_valid,
    entry_fwd_tag,
    entry_miss_wait,
    entry_replay_wait,
    entry_store_wait,
    entry_kill,
    entry_clear,
    entry_fwd_done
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
  input  wire [DISP_SLOTS*SIZE_W-1:0]        disp_size;
  input  wire [DISP_SLOTS-1:0]               disp_signed;
  input  wire [DISP_SLOTS*ROB_TAG_W-1:0]     disp_rob_tag;
  input  wire [DISP_SLOTS-1:0]               alloc_lq_wr_d0;
  input  wire [DISP_SLOTS*LQ_IDX_W-1:0]      alloc_lq_idx_d0;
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

  // select
  input  wire [LD_PIPES*LQ_ENTRIES-1:0]      lsm_sel_c0;
  input  wire [LD_PIPES-1:0]                 lsm_sel_valid_c0;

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

  // L1 fill
  input  wire                                l1fill_valid;
  input  wire [MSHR_W-1:0]                   l1fill_mshr;

  // entry state
  output wire [LQ_ENTRIES-1:0]               entry_valid;
  output wire [LQ_ENTRIES*TID_W-1:0]         entry_thread;
  output wire [LQ_ENTRIES*ROB_TAG_W-1:0]     entry_rob_tag;
  output wire [LQ_ENTRIES*TAG_W-1:0]         entry_store_tail;
  output wire [LQ_ENTRIES*SIZE_W-1:0]        entry_size;
  output wire [LQ_ENTRIES-1:0]               entry_signed;
  output wire [LQ_ENTRIES*PRED_IDX_W-1:0]    entry_pred_idx;
  output wire [LQ_ENTRIES-1:0]               entry_row;
  output wire [LQ_ENTRIES*SQ_ENTRIES-1:0]    entry_fp;
  output wire [LQ_ENTRIES*SQ_ENTRIES-1:0]    entry_fp1;
  output wire [LQ_ENTRIES-1:0]               entry_ag;
  output wire [LQ_ENTRIES*PA_W-1:0]          entry_addr;
  output wire [LQ_ENTRIES*MASK_W-1:0]        entry_mask;
  output wire [LQ_ENTRIES-1:0]               entry_trap;
  output wire [LQ_ENTRIES*CAUSE_W-1:0]       entry_cause;
  output wire [LQ_ENTRIES-1:0]               entry_issued;
  output wire [LQ_ENTRIES-1:0]               entry_fwd_pending;
  output wire [LQ_ENTRIES-1:0]               entry_bound;
  output wire [LQ_ENTRIES-1:0]               entry_fwd_valid;
  output wire [LQ_ENTRIES*TAG_W-1:0]         entry_fwd_tag;
  output wire [LQ_ENTRIES-1:0]               entry_miss_wait;
  output wire [LQ_ENTRIES-1:0]               entry_replay_wait;
  output wire [LQ_ENTRIES-1:0]               entry_store_wait;
  output wire [LQ_ENTRIES-1:0]               entry_kill;
  output wire [LQ_ENTRIES-1:0]               entry_clear;
  output wire [LQ_ENTRIES-1:0]               entry_fwd_done;

  // ===========================================================================
  // Age compares
  // ===========================================================================
  `include "nas_age_fn.vh"

  // ===========================================================================
  // Entries
  // ===========================================================================
  genvar entry;
  generate
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin : g_entry
      localparam [LQ_IDX_W-1:0] INDEX = entry;
      localparam integer PIPE = entry % LD_PIPES;

      // -----------------------------------------------------------------------
      // State
      // -----------------------------------------------------------------------
      reg                                    valid_q;
      reg  [TID_W-1:0]                       thread_q;
      reg  [ROB_TAG_W-1:0]                   rob_tag_q;
      reg  [SIZE_W-1:0]                      size_q;
      reg  [TAG_W-1:0]                       store_tail_q;
      reg                                    signed_q;
      reg  [PRED_IDX_W-1:0]                  pred_idx_q;
      reg                                    row_q;
      reg  [SQ_ENTRIES-1:0]                  fp_q;
      reg  [SQ_ENTRIES-1:0]                  fp1_q;
      reg                                    ag_q;
      reg  [PA_W-1:0]                        addr_q;
      reg  [MASK_W-1:0]                      mask_q;
      reg                                    trap_q;
      reg  [CAUSE_W-1:0]                     cause_q;
      reg                                    issued_q;
      reg                                    fwd_pending_q;
      reg                                    bound_q;
      reg                                    fwd_valid_q;
      reg  [TAG_W-1:0]                       fwd_tag_q;
      reg                                    miss_wait_q;
      reg  [MSHR_W-1:0]                      mshr_q;
      reg  [REPLAY_CNT_W-1:0]                replay_q;
      reg                                    store_wait_q;
      reg  [TAG_W-1:0]                       wait_tag_q;

      // -----------------------------------------------------------------------
      // Write decode
      // -----------------------------------------------------------------------
      reg                                    alloc_hit;
      reg  [TID_W-1:0]                       alloc_thread;
      reg  [ROB_TAG_W-1:0]                   alloc_rob_tag;
      reg  [SIZE_W-1:0]                      alloc_size;
      reg  [TAG_W-1:0]                       alloc_store_tail;
      reg                                    alloc_signed;
      reg  [PRED_IDX_W-1:0]                  alloc_pred_idx;
      reg                                    commit_hit;
      reg                                    row_hit;
      reg  [SQ_ENTRIES-1:0]                  row_fp;
      reg  [SQ_ENTRIES-1:0]                  row_fp1;
      reg                                    ag_hit;
      reg  [PA_W-1:0]                        ag_addr;
      reg  [MASK_W-1:0]                      ag_mask;
      reg                                    ag_trap;
      reg  [CAUSE_W-1:0]                     ag_cause;
      reg                                    sel_hit;
      integer                                slot;
      integer                                pipe;

      always @(*) begin
        alloc_hit        = 1'b0;
        alloc_thread     = {TID_W{1'b0}};
        alloc_rob_tag    = {ROB_TAG_W{1'b0}};
        alloc_size       = {SIZE_W{1'b0}};
        alloc_store_tail = {TAG_W{1'b0}};
        alloc_signed     = 1'b0;
        alloc_pred_idx   = {PRED_IDX_W{1'b0}};
        commit_hit       = 1'b0;
        row_hit          = 1'b0;
        row_fp           = {SQ_ENTRIES{1'b0}};
        row_fp1          = {SQ_ENTRIES{1'b0}};
        for (slot = 0; slot < DISP_SLOTS; slot = slot + 1) begin
          if (alloc_lq_wr_d0[slot] && (alloc_lq_idx_d0[slot*LQ_IDX_W+:LQ_IDX_W] == INDEX)) begin
            alloc_hit        = 1'b1;
            alloc_thread     = disp_thread[slot*TID_W+:TID_W];
            alloc_rob_tag    = disp_rob_tag[slot*ROB_TAG_W+:ROB_TAG_W];
            alloc_size       = disp_size[slot*SIZE_W+:SIZE_W];
            alloc_store_tail = alloc_store_tag_d0[slot*TAG_W+:TAG_W];
            alloc_signed     = disp_signed[slot];
            alloc_pred_idx   = pred_hash_d0[slot*PRED_IDX_W+:PRED_IDX_W];
          end
          if (alloc_lq_commit[slot] &&
              (alloc_lq_commit_idx[slot*LQ_IDX_W+:LQ_IDX_W] == INDEX)) begin
            commit_hit = 1'b1;
          end
          if (pred_row_wr_d2[slot] && (pred_row_lq_idx_d2[slot*LQ_IDX_W+:LQ_IDX_W] == INDEX)) begin
            row_hit = 1'b1;
            row_fp  = pred_fp_d2[slot*SQ_ENTRIES+:SQ_ENTRIES];
            row_fp1 = pred_fp1_d2[slot*SQ_ENTRIES+:SQ_ENTRIES];
          end
        end
      end

      always @(*) begin
        ag_hit   = 1'b0;
        ag_addr  = {PA_W{1'b0}};
        ag_mask  = {MASK_W{1'b0}};
        ag_trap  = 1'b0;
        ag_cause = {CAUSE_W{1'b0}};
        sel_hit  = 1'b0;
        for (pipe = 0; pipe < LD_PIPES; pipe = pipe + 1) begin
          if (ldp_ag_wr_a2[pipe] && (ldp_ag_idx_a2[pipe*LQ_IDX_W+:LQ_IDX_W] == INDEX)) begin
            ag_hit   = 1'b1;
            ag_addr  = ldp_ag_addr_a2[pipe*PA_W+:PA_W];
            ag_mask  = ldp_ag_mask_a2[pipe*MASK_W+:MASK_W];
            ag_trap  = ldp_ag_trap_a2[pipe];
            ag_cause = ldp_ag_cause_a2[pipe*CAUSE_W+:CAUSE_W];
          end
          if (lsm_sel_valid_c0[pipe] && lsm_sel_c0[pipe*LQ_ENTRIES+entry]) begin
            sel_hit = 1'b1;
          end
        end
      end

      // -----------------------------------------------------------------------
      // Pipe outcomes, flush and wake-ups
      // -----------------------------------------------------------------------
      // Pipe p only carries entries of index parity p.
      wire                                   fwd_here;
      wire                                   fwd_hit;
      wire [TAG_W-1:0]                       fwd_tag;
      wire                                   res_here;
      wire [RES_KIND_W-1:0]                  res_kind;
      wire [MSHR_W-1:0]                      res_mshr;
      wire [TAG_W-1:0]                       res_wait_tag;
      wire                                   res_retry;
      wire                                   res_fill_now;
      wire                                   kill;
      wire                                   free;
      wire                                   fill_wake;
      wire [TAG_W-1:0]                       head_tag;
      wire                                   head_reached;

      assign fwd_here     = ldp_fwd_valid_c2[PIPE] && fwd_pending_q &&
                            (ldp_fwd_idx_c2[PIPE*LQ_IDX_W+:LQ_IDX_W] == INDEX);
      assign fwd_hit      = ldp_fwd_hit_c2[PIPE];
      assign fwd_tag      = ldp_fwd_tag_c2[PIPE*TAG_W+:TAG_W];

      assign res_here     = ldp_res_valid_c3[PIPE] && issued_q &&
                            (ldp_res_idx_c3[PIPE*LQ_IDX_W+:LQ_IDX_W] == INDEX);
      assign res_kind     = ldp_res_kind_c3[PIPE*RES_KIND_W+:RES_KIND_W];
      assign res_mshr     = ldp_res_mshr_c3[PIPE*MSHR_W+:MSHR_W];
      assign res_wait_tag = ldp_res_wait_tag_c3[PIPE*TAG_W+:TAG_W];
      assign res_retry    = res_here && (res_kind != RES_BOUND) && (res_kind != RES_TRAP);
      assign res_fill_now = l1fill_valid && (l1fill_mshr == res_mshr);

      assign kill = valid_q && alloc_flush_f1 && (thread_q == alloc_flush_thread_f1) &&
                    !rob_older(rob_tag_q, alloc_flush_rob_tag_f1);
      assign free = kill || commit_hit;

      assign fill_wake    = l1fill_valid && (l1fill_mshr == mshr_q);
      assign head_tag     = alloc_sq_head_tag[thread_q*TAG_W+:TAG_W];
      assign head_reached = !tag_older(head_tag, wait_tag_q);

      // -----------------------------------------------------------------------
      // Control flops
      // -----------------------------------------------------------------------
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q       <= 1'b0;
          thread_q      <= {TID_W{1'b0}};
          rob_tag_q     <= {ROB_TAG_W{1'b0}};
          size_q        <= {SIZE_W{1'b0}};
          row_q         <= 1'b0;
          ag_q          <= 1'b0;
          trap_q        <= 1'b0;
          issued_q      <= 1'b0;
          fwd_pending_q <= 1'b0;
          bound_q       <= 1'b0;
          fwd_valid_q   <= 1'b0;
          miss_wait_q   <= 1'b0;
          replay_q      <= {REPLAY_CNT_W{1'b0}};
          store_wait_q  <= 1'b0;
        end else if (alloc_hit) begin
          valid_q       <= 1'b1;
          thread_q      <= alloc_thread;
          rob_tag_q     <= alloc_rob_tag;
          size_q        <= alloc_size;
          row_q         <= 1'b0;
          ag_q          <= 1'b0;
          trap_q        <= 1'b0;
          issued_q      <= 1'b0;
          fwd_pending_q <= 1'b0;
          bound_q       <= 1'b0;
          fwd_valid_q   <= 1'b0;
          miss_wait_q   <= 1'b0;
          replay_q      <= {REPLAY_CNT_W{1'b0}};
          store_wait_q  <= 1'b0;
        end else if (free) begin
          valid_q       <= 1'b0;
          row_q         <= 1'b0;
          ag_q          <= 1'b0;
          trap_q        <= 1'b0;
          issued_q      <= 1'b0;
          fwd_pending_q <= 1'b0;
          bound_q       <= 1'b0;
          fwd_valid_q   <= 1'b0;
          miss_wait_q   <= 1'b0;
          replay_q      <= {REPLAY_CNT_W{1'b0}};
          store_wait_q  <= 1'b0;
        end else begin
          // dispatch D2 and address
          if (valid_q && row_hit) begin
            row_q <= 1'b1;
          end
          if (valid_q && ag_hit) begin
            ag_q   <= 1'b1;
            trap_q <= ag_trap;
          end

          // select in C0
          if (sel_hit) begin
            issued_q      <= 1'b1;
            fwd_pending_q <= 1'b1;
          end

          // forward outcome of the deciding compare
          if (fwd_here) begin
            fwd_pending_q <= 1'b0;
            fwd_valid_q   <= fwd_hit;
          end

          // wake-ups
          if (fill_wake) begin
            miss_wait_q <= 1'b0;
          end
          if (replay_q != {REPLAY_CNT_W{1'b0}}) begin
            replay_q <= replay_q - 1'b1;
          end
          if (head_reached) begin
            store_wait_q <= 1'b0;
          end

          // outcome in C3
          if (res_here && ((res_kind == RES_BOUND) || (res_kind == RES_TRAP))) begin
            bound_q <= 1'b1;
          end
          if (res_retry) begin
            issued_q    <= 1'b0;
            fwd_valid_q <= 1'b0;
          end
          if (res_here && (res_kind == RES_MISS)) begin
            miss_wait_q <= !res_fill_now;
          end
          if (res_here && (res_kind == RES_REPLAY)) begin
            replay_q <= REPLAY_DELAY[REPLAY_CNT_W-1:0];
          end
          if (res_here && ((res_kind == RES_WAIT_STORE) || (res_kind == RES_WAIT_DRAIN))) begin
            store_wait_q <= 1'b1;
          end
        end
      end

      // -----------------------------------------------------------------------
      // Data flops
      // -----------------------------------------------------------------------
      always @(posedge clk) begin
        if (alloc_hit) begin
          store_tail_q <= alloc_store_tail;
          signed_q     <= alloc_signed;
          pred_idx_q   <= alloc_pred_idx;
        end
        if (row_hit) begin
          fp_q  <= row_fp;
          fp1_q <= row_fp1;
        end
        if (ag_hit) begin
          addr_q  <= ag_addr;
          mask_q  <= ag_mask;
          cause_q <= ag_cause;
        end
        if (fwd_here && fwd_hit) begin
          fwd_tag_q <= fwd_tag;
        end
        if (res_here && (res_kind == RES_MISS)) begin
          mshr_q <= res_mshr;
        end
        if (res_here) begin
          wait_tag_q <= res_wait_tag;
        end
      end

      // -----------------------------------------------------------------------
      // Vectors
      // -----------------------------------------------------------------------
      assign entry_valid[entry]                                = valid_q;
      assign entry_thread[entry*TID_W+:TID_W]                  = thread_q;
      assign entry_rob_tag[entry*ROB_TAG_W+:ROB_TAG_W]         = rob_tag_q;
      assign entry_store_tail[entry*TAG_W+:TAG_W]              = store_tail_q;
      assign entry_size[entry*SIZE_W+:SIZE_W]                  = size_q;
      assign entry_signed[entry]                               = signed_q;
      assign entry_pred_idx[entry*PRED_IDX_W+:PRED_IDX_W]      = pred_idx_q;
      assign entry_row[entry]                                  = row_q;
      assign entry_fp[entry*SQ_ENTRIES+:SQ_ENTRIES]            = fp_q;
      assign entry_fp1[entry*SQ_ENTRIES+:SQ_ENTRIES]           = fp1_q;
      assign entry_ag[entry]                                   = ag_q;
      assign entry_addr[entry*PA_W+:PA_W]                      = addr_q;
      assign entry_mask[entry*MASK_W+:MASK_W]                  = mask_q;
      assign entry_trap[entry]                                 = trap_q;
      assign entry_cause[entry*CAUSE_W+:CAUSE_W]               = cause_q;
      assign entry_issued[entry]                               = issued_q;
      assign entry_fwd_pending[entry]                          = fwd_pending_q;
      assign entry_bound[entry]                                = bound_q;
      assign entry_fwd_valid[entry]                            = fwd_valid_q;
      assign entry_fwd_tag[entry*TAG_W+:TAG_W]                 = fwd_tag_q;
      assign entry_miss_wait[entry]                            = miss_wait_q;
      assign entry_replay_wait[entry]                          = (replay_q != {REPLAY_CNT_W{1'b0}});
      assign entry_store_wait[entry]                           = store_wait_q;
      assign entry_kill[entry]                                 = kill;
      assign entry_clear[entry]                                = free || alloc_hit;
      assign entry_fwd_done[entry]                             = fwd_here;
    end
  endgenerate

endmodule
