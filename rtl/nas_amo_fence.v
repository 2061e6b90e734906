// =============================================================================
// nas_amo_fence.v : FENCE trackers and the loads they hold
// =============================================================================

module nas_amo_fence (
    clk,
    rst_n,
    disp_thread,
    disp_kind,
    disp_rob_tag,
    disp_fence_pred,
    disp_fence_succ,
    alloc_accept_d0,
    alloc_lq_wr_d0,
    alloc_lq_idx_d0,
    alloc_store_tag_d0,
    alloc_sq_head_tag,
    alloc_flush_f1,
    alloc_flush_thread_f1,
    alloc_flush_rob_tag_f1,
    cmt_valid,
    cmt_thread,
    cmt_rob_tag,
    lq_valid,
    lq_thread,
    lq_bound,
    rep_ready,
    rep_valid,
    rep_thread,
    rep_rob_tag,
    fence_hold,
    fence_disp_ready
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
  input  wire [DISP_SLOTS*ROB_TAG_W-1:0]     disp_rob_tag;
  input  wire [DISP_SLOTS*FENCE_W-1:0]       disp_fence_pred;
  input  wire [DISP_SLOTS*FENCE_W-1:0]       disp_fence_succ;
  input  wire [DISP_SLOTS-1:0]               alloc_accept_d0;
  input  wire [DISP_SLOTS-1:0]               alloc_lq_wr_d0;
  input  wire [DISP_SLOTS*LQ_IDX_W-1:0]      alloc_lq_idx_d0;
  input  wire [DISP_SLOTS*TAG_W-1:0]         alloc_store_tag_d0;
  input  wire [NAS_THREADS*TAG_W-1:0]        alloc_sq_head_tag;

  // flush and commit
  input  wire                                alloc_flush_f1;
  input  wire [TID_W-1:0]                    alloc_flush_thread_f1;
  input  wire [ROB_TAG_W-1:0]                alloc_flush_rob_tag_f1;
  input  wire [DISP_SLOTS-1:0]               cmt_valid;
  input  wire [DISP_SLOTS*TID_W-1:0]         cmt_thread;
  input  wire [DISP_SLOTS*ROB_TAG_W-1:0]     cmt_rob_tag;

  // load queue
  input  wire [LQ_ENTRIES-1:0]               lq_valid;
  input  wire [LQ_ENTRIES*TID_W-1:0]         lq_thread;
  input  wire [LQ_ENTRIES-1:0]               lq_bound;

  // completion report
  input  wire                                rep_ready;
  output wire                                rep_valid;
  output wire [TID_W-1:0]                    rep_thread;
  output wire [ROB_TAG_W-1:0]                rep_rob_tag;

  // holds and dispatch ready
  output wire [LQ_ENTRIES-1:0]               fence_hold;
  output wire [NAS_THREADS-1:0]              fence_disp_ready;

  localparam TRACKERS  = NAS_THREADS * FENCE_TRACKERS;
  localparam REPORTS   = 2;
  localparam TRK_IDX_W = 1;

  // ===========================================================================
  // Age compares
  // ===========================================================================
  `include "nas_age_fn.vh"

  // ===========================================================================
  // Dispatch decode
  // ===========================================================================
  // I counts as R and O as W. A group of one thread holds at most two
  // FENCEs with no load between them, so they share one tracker with the
  // union of their sets.
  wire [DISP_SLOTS-1:0]                      slot_fence;
  wire [DISP_SLOTS-1:0]                      slot_pred_r;
  wire [DISP_SLOTS-1:0]                      slot_pred_w;
  wire [DISP_SLOTS-1:0]                      slot_succ_r;

  genvar slot;
  generate
    for (slot = 0; slot < DISP_SLOTS; slot = slot + 1) begin : g_slot
      wire [FENCE_W-1:0] pred = disp_fence_pred[slot*FENCE_W+:FENCE_W];
      wire [FENCE_W-1:0] succ = disp_fence_succ[slot*FENCE_W+:FENCE_W];

      assign slot_fence[slot]  = alloc_accept_d0[slot] &&
                                 (disp_kind[slot*KIND_W+:KIND_W] == KIND_FENCE);
      assign slot_pred_r[slot] = pred[FENCE_BIT_R] || pred[FENCE_BIT_I];
      assign slot_pred_w[slot] = pred[FENCE_BIT_W] || pred[FENCE_BIT_O];
      assign slot_succ_r[slot] = succ[FENCE_BIT_R] || succ[FENCE_BIT_I];
    end
  endgenerate

  // ===========================================================================
  // Tracker state vectors
  // ===========================================================================
  wire [TRACKERS-1:0]                        busy;
  wire [TRACKERS-1:0]                        block;
  wire [TRACKERS-1:0]                        block_next;
  wire [TRACKERS-1:0]                        busy_next;
  wire [TRACKERS*REPORTS-1:0]                pend_live;
  wire [TRACKERS*REPORTS*ROB_TAG_W-1:0]      pend_tag;
  wire [TRACKERS*REPORTS*TID_W-1:0]          pend_thread;
  wire [TRACKERS*REPORTS-1:0]                rep_take;
  wire [TRACKERS-1:0]                        alloc_new;
  wire [NAS_THREADS-1:0]                     group_block;
  wire [NAS_THREADS-1:0]                     group_older;
  wire [LQ_ENTRIES*FENCE_TRACKERS-1:0]       dep_all;

  // ===========================================================================
  // Trackers
  // ===========================================================================
  genvar thread;
  genvar index;
  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_thread
      localparam [TID_W-1:0] THREAD_ID = thread;

      // fences of this thread in the group
      wire [DISP_SLOTS-1:0]                  here;
      wire                                   any;
      wire                                   pred_r;
      wire                                   pred_w;
      wire                                   succ_r;
      wire [TRK_IDX_W-1:0]                   pick;
      wire [LQ_ENTRIES-1:0]                  snapshot;
      wire [LQ_ENTRIES-1:0]                  slot0_load;
      wire [TAG_W-1:0]                       tail;
      wire                                   flush_here;
      wire [TAG_W-1:0]                       head_tag;

      assign here[0]  = slot_fence[0] && (disp_thread[0+:TID_W] == THREAD_ID);
      assign here[1]  = slot_fence[1] && (disp_thread[TID_W+:TID_W] == THREAD_ID);
      assign any      = |here;
      assign pred_r   = |(here & slot_pred_r);
      assign pred_w   = |(here & slot_pred_w);
      assign succ_r   = |(here & slot_succ_r);
      assign pick     = busy[thread*FENCE_TRACKERS] ? 1'b1 : 1'b0;
      assign tail     = here[1] ? alloc_store_tag_d0[TAG_W+:TAG_W] : alloc_store_tag_d0[0+:TAG_W];
      assign head_tag = alloc_sq_head_tag[thread*TAG_W+:TAG_W];

      assign flush_here = alloc_flush_f1 && (alloc_flush_thread_f1 == THREAD_ID);

      assign group_block[thread] = succ_r && (pred_r || pred_w);
      assign group_older[thread] = here[0];

      // unbound older loads, the slot 0 load of the group included
      genvar entry;
      for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin : g_snap
        localparam [LQ_IDX_W-1:0] INDEX = entry;

        assign slot0_load[entry] = alloc_lq_wr_d0[0] && here[1] &&
                                   (disp_thread[0+:TID_W] == THREAD_ID) &&
                                   (alloc_lq_idx_d0[0+:LQ_IDX_W] == INDEX);
        assign snapshot[entry]   = (lq_valid[entry] && !lq_bound[entry] &&
                                    (lq_thread[entry*TID_W+:TID_W] == THREAD_ID)) ||
                                   slot0_load[entry];
      end

      for (index = 0; index < FENCE_TRACKERS; index = index + 1) begin : g_trk
        localparam integer K = thread * FENCE_TRACKERS + index;
        localparam [TRK_IDX_W-1:0] TRK_ID = index;

        reg                                  busy_q;
        reg                                  block_q;
        reg                                  need_r_q;
        reg                                  need_w_q;
        reg                                  committed_q;
        reg  [LQ_ENTRIES-1:0]                mask_q;
        reg  [TAG_W-1:0]                     tail_q;
        reg  [REPORTS-1:0]                   pend_q;
        reg  [REPORTS*ROB_TAG_W-1:0]         tag_q;

        wire                                 take;
        wire [ROB_TAG_W-1:0]                 tag0;
        wire [ROB_TAG_W-1:0]                 tag1;
        wire                                 kill_all;
        wire                                 kill_second;
        wire                                 loads_left;
        wire                                 stores_left;
        wire                                 met;
        wire                                 commit_hit;
        wire [REPORTS-1:0]                   pend_after;

        assign take = any && (pick == TRK_ID);
        assign tag0 = tag_q[0+:ROB_TAG_W];
        assign tag1 = tag_q[ROB_TAG_W+:ROB_TAG_W];

        // A committed FENCE is never flushed. Its tracker may live on long
        // after the ROB tags have wrapped, so the commit is kept in a flop.
        assign kill_all    = busy_q && !committed_q && flush_here &&
                             !rob_older(tag0, alloc_flush_rob_tag_f1);
        assign kill_second = pend_q[1] && flush_here && !rob_older(tag1, alloc_flush_rob_tag_f1);

        assign commit_hit = (cmt_valid[0] && (cmt_thread[0+:TID_W] == THREAD_ID) &&
                             (cmt_rob_tag[0+:ROB_TAG_W] == tag0)) ||
                            (cmt_valid[1] && (cmt_thread[TID_W+:TID_W] == THREAD_ID) &&
                             (cmt_rob_tag[ROB_TAG_W+:ROB_TAG_W] == tag0));

        // predecessor condition
        assign loads_left  = |(mask_q & lq_valid & ~lq_bound);
        assign stores_left = tag_older(head_tag, tail_q);
        assign met         = !(need_r_q && loads_left) && !(need_w_q && stores_left);

        assign pend_after  = pend_q & ~rep_take[K*REPORTS+:REPORTS] & ~{kill_second, 1'b0};

        assign block_next[K] = take ? group_block[thread] : (block_q && !met && !kill_all);
        assign busy_next[K]  = take || (!kill_all && ((|pend_after) || (block_q && !met)));

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            busy_q      <= 1'b0;
            block_q     <= 1'b0;
            need_r_q    <= 1'b0;
            need_w_q    <= 1'b0;
            committed_q <= 1'b0;
            mask_q      <= {LQ_ENTRIES{1'b0}};
            tail_q      <= {TAG_W{1'b0}};
            pend_q      <= {REPORTS{1'b0}};
            tag_q       <= {(REPORTS * ROB_TAG_W) {1'b0}};
          end else if (take) begin
            busy_q      <= 1'b1;
            block_q     <= group_block[thread];
            need_r_q    <= pred_r;
            need_w_q    <= pred_w;
            committed_q <= 1'b0;
            mask_q      <= snapshot;
            tail_q      <= tail;
            pend_q      <= {&here, 1'b1};
            tag_q       <= here[0] ? disp_rob_tag : {disp_rob_tag[ROB_TAG_W+:ROB_TAG_W],
                                                     disp_rob_tag[ROB_TAG_W+:ROB_TAG_W]};
          end else if (kill_all) begin
            busy_q  <= 1'b0;
            block_q <= 1'b0;
            pend_q  <= {REPORTS{1'b0}};
          end else begin
            busy_q  <= busy_next[K];
            block_q <= block_next[K];
            mask_q  <= mask_q & lq_valid & ~lq_bound;
            pend_q  <= pend_after;
            if (commit_hit) begin
              committed_q <= 1'b1;
            end
          end
        end

        assign busy[K]                                    = busy_q;
        assign block[K]                                   = block_q;
        assign alloc_new[K]                               = take;
        assign pend_live[K*REPORTS+:REPORTS]              = pend_q & ~{kill_second || kill_all,
                                                                      kill_all};
        assign pend_tag[K*REPORTS*ROB_TAG_W+:REPORTS*ROB_TAG_W] = tag_q;
        assign pend_thread[K*REPORTS*TID_W+:REPORTS*TID_W] = {REPORTS{THREAD_ID}};
      end
    end
  endgenerate

  // ===========================================================================
  // Completion reports
  // ===========================================================================
  // The lowest pending report goes first. A tracker takes no new report
  // while it is busy, so every report is served within eight grants.
  localparam SLOTS = TRACKERS * REPORTS;

  reg  [SLOTS-1:0]                           first;

  always @(*) begin : p_first
    integer i;
    reg     found;
    found = 1'b0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      first[i] = pend_live[i] && !found;
      found    = found || pend_live[i];
    end
  end

  reg  [TID_W-1:0]                           pick_thread;
  reg  [ROB_TAG_W-1:0]                       pick_tag;

  always @(*) begin : p_pick_read
    integer i;
    pick_thread = {TID_W{1'b0}};
    pick_tag    = {ROB_TAG_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      pick_thread = pick_thread | ({TID_W{first[i]}} & pend_thread[i*TID_W+:TID_W]);
      pick_tag    = pick_tag | ({ROB_TAG_W{first[i]}} & pend_tag[i*ROB_TAG_W+:ROB_TAG_W]);
    end
  end

  assign rep_valid   = |pend_live;
  assign rep_thread  = pick_thread;
  assign rep_rob_tag = pick_tag;
  assign rep_take    = rep_ready ? first : {SLOTS{1'b0}};

  // ===========================================================================
  // Loads held by a tracker
  // ===========================================================================
  // Each load keeps a bit per tracker of its thread that was blocking when it
  // was dispatched. A bit drops with its tracker's block, so a freed tracker
  // never holds a load older than its next FENCE.
  genvar entry;
  generate
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin : g_dep
      localparam [LQ_IDX_W-1:0] INDEX = entry;

      reg  [FENCE_TRACKERS-1:0]              dep_q;

      wire                                   alloc0;
      wire                                   alloc1;
      wire [TID_W-1:0]                       own_thread;
      wire [TID_W-1:0]                       new_thread;
      wire [FENCE_TRACKERS-1:0]              new_block;
      wire [FENCE_TRACKERS-1:0]              new_older;
      wire [FENCE_TRACKERS-1:0]              dep_alloc;

      assign alloc0     = alloc_lq_wr_d0[0] && (alloc_lq_idx_d0[0+:LQ_IDX_W] == INDEX);
      assign alloc1     = alloc_lq_wr_d0[1] && (alloc_lq_idx_d0[LQ_IDX_W+:LQ_IDX_W] == INDEX);
      assign own_thread = lq_thread[entry*TID_W+:TID_W];
      assign new_thread = alloc1 ? disp_thread[TID_W+:TID_W] : disp_thread[0+:TID_W];

      // a tracker taken in this group counts only for the slot 1 load
      assign new_block  = block_next[new_thread*FENCE_TRACKERS+:FENCE_TRACKERS] &
                          ~alloc_new[new_thread*FENCE_TRACKERS+:FENCE_TRACKERS];
      assign new_older  = alloc_new[new_thread*FENCE_TRACKERS+:FENCE_TRACKERS] &
                          {FENCE_TRACKERS{alloc1 && group_older[new_thread] &&
                                          group_block[new_thread]}};
      assign dep_alloc  = new_block | new_older;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dep_q <= {FENCE_TRACKERS{1'b0}};
        end else if (alloc0 || alloc1) begin
          dep_q <= dep_alloc;
        end else begin
          dep_q <= dep_q & block_next[own_thread*FENCE_TRACKERS+:FENCE_TRACKERS];
        end
      end

      assign dep_all[entry*FENCE_TRACKERS+:FENCE_TRACKERS] = dep_q;
      assign fence_hold[entry] = lq_valid[entry] &&
          (|(dep_all[entry*FENCE_TRACKERS+:FENCE_TRACKERS] &
             block[own_thread*FENCE_TRACKERS+:FENCE_TRACKERS]));
    end
  endgenerate

  // ===========================================================================
  // Dispatch ready
  // ===========================================================================
  reg  [NAS_THREADS-1:0]                     ready_q;

  always @(posedge clk or negedge rst_n) begin : p_ready
    integer t;
    if (!rst_n) begin
      ready_q <= {NAS_THREADS{1'b0}};
    end else begin
      for (t = 0; t < NAS_THREADS; t = t + 1) begin
        ready_q[t] <= !(&busy_next[t*FENCE_TRACKERS+:FENCE_TRACKERS]);
      end
    end
  end

  assign fence_disp_ready = ready_q;

endmodule
