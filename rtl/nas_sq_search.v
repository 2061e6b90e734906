// =============================================================================
// nas_sq_search.v : pre-commit search order and commit pointers
// =============================================================================

module nas_sq_search (
    clk,
    rst_n,
    entry_valid,
    entry_thread,
    entry_tag,
    entry_rob_tag,
    entry_addr,
    entry_mask,
    entry_bucket,
    entry_resolved,
    entry_searched,
    entry_done,
    sq_flush_kill,
    commit_valid,
    commit_thread,
    alloc_flush_f1,
    alloc_flush_thread_f1,
    alloc_flush_rob_tag_f1,
    lq_psearch_done,
    lq_psearch_done_thread,
    lq_psearch_done_tag,
    search_set,
    done_set,
    sq_search_ptr,
    sq_psearch_valid,
    sq_psearch_thread,
    sq_psearch_tag,
    sq_psearch_addr,
    sq_psearch_mask,
    filt_inc_valid,
    filt_inc_thread,
    filt_inc_bucket,
    filt_dec_valid,
    filt_dec_thread,
    filt_dec_count
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ---------------------------------------------------------------------------
  // Local sizes
  // ---------------------------------------------------------------------------
  // The window holds the searched, uncommitted stores of a thread, one slot
  // per store tag modulo SLOTS, the power of two at or above SEARCH_AHEAD.
  localparam SLOTS      = 16;
  localparam SLOT_IDX_W = 4;

  // A flush that removes a searched store whose report is still due holds the
  // thread's next search for this many cycles, so that a late report of the
  // removed store cannot be taken for a new store of the same tag.
  localparam DONE_GUARD   = 6;
  localparam GUARD_W      = 3;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                                   clk;
  input  wire                                   rst_n;

  // entry state
  input  wire [SQ_ENTRIES-1:0]                  entry_valid;
  input  wire [SQ_ENTRIES*TID_W-1:0]            entry_thread;
  input  wire [SQ_ENTRIES*TAG_W-1:0]            entry_tag;
  input  wire [SQ_ENTRIES*ROB_TAG_W-1:0]        entry_rob_tag;
  input  wire [SQ_ENTRIES*WORD_ADDR_W-1:0]      entry_addr;
  input  wire [SQ_ENTRIES*MASK_W-1:0]           entry_mask;
  input  wire [SQ_ENTRIES*FILTER_IDX_W-1:0]     entry_bucket;
  input  wire [SQ_ENTRIES-1:0]                  entry_resolved;
  input  wire [SQ_ENTRIES-1:0]                  entry_searched;
  input  wire [SQ_ENTRIES-1:0]                  entry_done;
  input  wire [SQ_ENTRIES-1:0]                  sq_flush_kill;

  // commit and flush
  input  wire                                   commit_valid;
  input  wire [TID_W-1:0]                       commit_thread;
  input  wire                                   alloc_flush_f1;
  input  wire [TID_W-1:0]                       alloc_flush_thread_f1;
  input  wire [ROB_TAG_W-1:0]                   alloc_flush_rob_tag_f1;

  // search reports
  input  wire                                   lq_psearch_done;
  input  wire [TID_W-1:0]                       lq_psearch_done_thread;
  input  wire [TAG_W-1:0]                       lq_psearch_done_tag;

  // entry flag updates
  output wire [SQ_ENTRIES-1:0]                  search_set;
  output wire [SQ_ENTRIES-1:0]                  done_set;

  // pointers
  output wire [NAS_THREADS*TAG_W-1:0]           sq_search_ptr;

  // pre-commit search
  output wire                                   sq_psearch_valid;
  output wire [TID_W-1:0]                       sq_psearch_thread;
  output wire [TAG_W-1:0]                       sq_psearch_tag;
  output wire [WORD_ADDR_W-1:0]                 sq_psearch_addr;
  output wire [MASK_W-1:0]                      sq_psearch_mask;

  // filter updates
  output wire                                   filt_inc_valid;
  output wire [TID_W-1:0]                       filt_inc_thread;
  output wire [FILTER_IDX_W-1:0]                filt_inc_bucket;
  output wire                                   filt_dec_valid;
  output wire [TID_W-1:0]                       filt_dec_thread;
  output wire [FILTER_BUCKETS*FILTER_DEC_W-1:0] filt_dec_count;

  `include "nas_age_fn.vh"

  // ===========================================================================
  // Stage registers
  // ===========================================================================
  // p0 picks the store, p1 reads its fields, p2 drives the search port
  reg                      p1_valid_q;
  reg  [SQ_ENTRIES-1:0]    p1_sel_q;
  reg  [TID_W-1:0]         p1_thread_q;
  reg  [TAG_W-1:0]         p1_tag_q;

  reg                      p2_valid_q;
  reg  [TID_W-1:0]         p2_thread_q;
  reg  [TAG_W-1:0]         p2_tag_q;
  reg  [ROB_TAG_W-1:0]     p2_rob_tag_q;
  reg  [WORD_ADDR_W-1:0]   p2_addr_q;
  reg  [MASK_W-1:0]        p2_mask_q;

  reg                      last_grant_q;

  // ===========================================================================
  // p1 field read
  // ===========================================================================
  reg  [WORD_ADDR_W-1:0]   p1_addr;
  reg  [MASK_W-1:0]        p1_mask;
  reg  [FILTER_IDX_W-1:0]  p1_bucket;
  reg  [ROB_TAG_W-1:0]     p1_rob_tag;
  wire                     p1_killed;
  wire                     p1_keep;

  always @(*) begin : p_p1_read
    integer e;
    p1_addr    = {WORD_ADDR_W{1'b0}};
    p1_mask    = {MASK_W{1'b0}};
    p1_bucket  = {FILTER_IDX_W{1'b0}};
    p1_rob_tag = {ROB_TAG_W{1'b0}};
    for (e = 0; e < SQ_ENTRIES; e = e + 1) begin
      p1_addr    = p1_addr | ({WORD_ADDR_W{p1_sel_q[e]}} & entry_addr[e*WORD_ADDR_W+:WORD_ADDR_W]);
      p1_mask    = p1_mask | ({MASK_W{p1_sel_q[e]}} & entry_mask[e*MASK_W+:MASK_W]);
      p1_bucket  = p1_bucket |
          ({FILTER_IDX_W{p1_sel_q[e]}} & entry_bucket[e*FILTER_IDX_W+:FILTER_IDX_W]);
      p1_rob_tag = p1_rob_tag | ({ROB_TAG_W{p1_sel_q[e]}} & entry_rob_tag[e*ROB_TAG_W+:ROB_TAG_W]);
    end
  end

  assign p1_killed = |(p1_sel_q & sq_flush_kill);
  assign p1_keep   = p1_valid_q & ~p1_killed;

  // ===========================================================================
  // Per-thread pointers, candidates and window
  // ===========================================================================
  // A flush marks the window slots that it removes in f1, and f2 rolls the
  // search pointer back and takes the counts of those stores out of the
  // filter. The thread's new stores reach the window several cycles later.
  wire [NAS_THREADS-1:0]                    eligible;
  wire [NAS_THREADS*SQ_ENTRIES-1:0]         candidate;
  wire [NAS_THREADS-1:0]                    flush_pending_done;
  wire [NAS_THREADS*SLOTS-1:0]              thread_kill;
  wire [NAS_THREADS*SLOTS-1:0]              thread_counted;
  wire [NAS_THREADS*SLOTS*FILTER_IDX_W-1:0] thread_slot_bucket;
  wire                                      grant_valid;
  wire [TID_W-1:0]                          grant_thread;
  wire                                      flush_pending_any;

  // flush marks registered for f2
  reg                                       dec_valid_q;
  reg  [TID_W-1:0]                          dec_thread_q;
  reg  [SLOTS-1:0]                          dec_kill_q;
  reg  [SLOTS-1:0]                          dec_counted_q;

  assign flush_pending_any = |(sq_flush_kill & entry_searched & ~entry_done);

  genvar thread;
  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_thread
      localparam [TID_W-1:0] THREAD_ID = thread;

      reg  [TAG_W-1:0]                    search_ptr_q;
      reg  [TAG_W-1:0]                    commit_ptr_q;
      reg  [GUARD_W-1:0]                  guard_q;
      reg  [SLOTS*FILTER_IDX_W-1:0]       slot_bucket_q;
      reg  [SLOTS*ROB_TAG_W-1:0]          slot_rob_tag_q;

      wire [TAG_W-1:0]                    ahead;
      wire                                ahead_ok;
      wire                                flush_here;
      wire                                dec_here;
      reg  [SQ_ENTRIES-1:0]               match;
      wire                                ready_here;
      reg  [SLOTS-1:0]                    slot_killed;
      reg  [SLOTS-1:0]                    slot_counted;
      reg  [SLOT_IDX_W-1:0]               rollback;

      // candidate at the search pointer
      // A trapped store never resolves, so the pointer stays on it until the
      // flush that follows its report removes it.
      always @(*) begin : p_match
        integer e;
        for (e = 0; e < SQ_ENTRIES; e = e + 1) begin
          match[e] = entry_valid[e] & (entry_thread[e*TID_W+:TID_W] == THREAD_ID) &
              (entry_tag[e*TAG_W+:TAG_W] == search_ptr_q);
        end
      end

      assign ready_here = |(match & entry_resolved);
      assign ahead      = search_ptr_q - commit_ptr_q;
      assign ahead_ok   = (ahead < SEARCH_AHEAD[TAG_W-1:0]);
      assign flush_here = alloc_flush_f1 & (alloc_flush_thread_f1 == THREAD_ID);
      assign dec_here   = dec_valid_q & (dec_thread_q == THREAD_ID);

      assign eligible[thread] = ready_here & ahead_ok & (guard_q == {GUARD_W{1'b0}}) &
          ~flush_here & ~dec_here;
      assign candidate[thread*SQ_ENTRIES+:SQ_ENTRIES] = match;

      // window slots removed by the flush
      // Slots already removed by a flush of the previous cycle are still
      // inside the window until f2, so they are left out here.
      always @(*) begin : p_window
        integer                  slot;
        reg     [SLOT_IDX_W-1:0] offset;
        reg                      in_window;
        reg                      is_p1;
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          offset    = slot[SLOT_IDX_W-1:0] - commit_ptr_q[SLOT_IDX_W-1:0];
          in_window = ({{(TAG_W - SLOT_IDX_W) {1'b0}}, offset} < ahead) &
              ~(dec_here & dec_kill_q[slot]);
          is_p1     = p1_valid_q & (p1_thread_q == THREAD_ID) &
              (p1_tag_q[SLOT_IDX_W-1:0] == slot[SLOT_IDX_W-1:0]);
          slot_killed[slot]  = flush_here & in_window &
              (is_p1 ? p1_killed :
                       !rob_older(slot_rob_tag_q[slot*ROB_TAG_W+:ROB_TAG_W], alloc_flush_rob_tag_f1));
          slot_counted[slot] = slot_killed[slot] & ~is_p1;
        end
      end

      assign thread_kill[thread*SLOTS+:SLOTS]    = slot_killed;
      assign thread_counted[thread*SLOTS+:SLOTS] = slot_counted;
      assign thread_slot_bucket[thread*SLOTS*FILTER_IDX_W+:SLOTS*FILTER_IDX_W] = slot_bucket_q;
      assign flush_pending_done[thread] = flush_here & flush_pending_any;

      // f2 rollback
      always @(*) begin : p_rollback
        integer slot;
        rollback = {SLOT_IDX_W{1'b0}};
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          rollback = rollback + {{(SLOT_IDX_W - 1) {1'b0}}, dec_kill_q[slot]};
        end
      end

      // pointers
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          search_ptr_q <= {TAG_W{1'b0}};
          commit_ptr_q <= {TAG_W{1'b0}};
          guard_q      <= {GUARD_W{1'b0}};
        end else begin
          if (dec_here) begin
            search_ptr_q <= search_ptr_q - {{(TAG_W - SLOT_IDX_W) {1'b0}}, rollback};
          end else if (grant_valid && (grant_thread == THREAD_ID)) begin
            search_ptr_q <= search_ptr_q + {{(TAG_W - 1) {1'b0}}, 1'b1};
          end

          if (commit_valid && (commit_thread == THREAD_ID)) begin
            commit_ptr_q <= commit_ptr_q + {{(TAG_W - 1) {1'b0}}, 1'b1};
          end

          if (flush_pending_done[thread]) begin
            guard_q <= DONE_GUARD[GUARD_W-1:0];
          end else if (guard_q != {GUARD_W{1'b0}}) begin
            guard_q <= guard_q - {{(GUARD_W - 1) {1'b0}}, 1'b1};
          end
        end
      end

      // window slot fill at p1
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_bucket_q  <= {(SLOTS * FILTER_IDX_W) {1'b0}};
          slot_rob_tag_q <= {(SLOTS * ROB_TAG_W) {1'b0}};
        end else if (p1_keep && (p1_thread_q == THREAD_ID)) begin
          slot_bucket_q[p1_tag_q[SLOT_IDX_W-1:0]*FILTER_IDX_W+:FILTER_IDX_W] <= p1_bucket;
          slot_rob_tag_q[p1_tag_q[SLOT_IDX_W-1:0]*ROB_TAG_W+:ROB_TAG_W]      <= p1_rob_tag;
        end
      end

      assign sq_search_ptr[thread*TAG_W+:TAG_W] = search_ptr_q;
    end
  endgenerate

  // ===========================================================================
  // Flush marks
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_q   <= 1'b0;
      dec_thread_q  <= {TID_W{1'b0}};
      dec_kill_q    <= {SLOTS{1'b0}};
      dec_counted_q <= {SLOTS{1'b0}};
    end else begin
      dec_valid_q   <= alloc_flush_f1;
      dec_thread_q  <= alloc_flush_thread_f1;
      dec_kill_q    <= thread_kill[alloc_flush_thread_f1*SLOTS+:SLOTS];
      dec_counted_q <= thread_counted[alloc_flush_thread_f1*SLOTS+:SLOTS];
    end
  end

  // ===========================================================================
  // p0 thread arbitration
  // ===========================================================================
  // Threads take turns when both can search.
  assign grant_valid  = |eligible;
  assign grant_thread = (eligible[1] && (!eligible[0] || (last_grant_q == 1'b0))) ? 1'b1 : 1'b0;

  wire [TAG_W-1:0]      grant_tag = sq_search_ptr[grant_thread*TAG_W+:TAG_W];
  wire [SQ_ENTRIES-1:0] grant_sel = grant_valid ?
      candidate[grant_thread*SQ_ENTRIES+:SQ_ENTRIES] : {SQ_ENTRIES{1'b0}};

  assign search_set = grant_sel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_grant_q <= 1'b0;
      p1_valid_q   <= 1'b0;
      p1_sel_q     <= {SQ_ENTRIES{1'b0}};
      p1_thread_q  <= {TID_W{1'b0}};
      p1_tag_q     <= {TAG_W{1'b0}};
    end else begin
      if (grant_valid) begin
        last_grant_q <= grant_thread;
      end
      p1_valid_q  <= grant_valid;
      p1_sel_q    <= grant_sel;
      p1_thread_q <= grant_thread;
      p1_tag_q    <= grant_tag;
    end
  end

  // ===========================================================================
  // p2 search port
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_q   <= 1'b0;
      p2_thread_q  <= {TID_W{1'b0}};
      p2_tag_q     <= {TAG_W{1'b0}};
      p2_rob_tag_q <= {ROB_TAG_W{1'b0}};
      p2_mask_q    <= {MASK_W{1'b0}};
    end else begin
      p2_valid_q   <= p1_keep;
      p2_thread_q  <= p1_thread_q;
      p2_tag_q     <= p1_tag_q;
      p2_rob_tag_q <= p1_rob_tag;
      p2_mask_q    <= p1_mask;
    end
  end

  always @(posedge clk) begin
    if (p1_keep) begin
      p2_addr_q <= p1_addr;
    end
  end

  wire                 p2_killed = flush_hit(alloc_flush_f1, alloc_flush_thread_f1,
                                         alloc_flush_rob_tag_f1, p2_thread_q, p2_rob_tag_q);

  assign sq_psearch_valid  = p2_valid_q & ~p2_killed;
  assign sq_psearch_thread = p2_thread_q;
  assign sq_psearch_tag    = p2_tag_q;
  assign sq_psearch_addr   = p2_addr_q;
  assign sq_psearch_mask   = p2_mask_q;

  // ===========================================================================
  // Filter updates
  // ===========================================================================
  // The count of a store is added at p1. A store removed in p1 is never
  // counted, so its window slot is left out of the flush decrement.
  wire [SLOTS*FILTER_IDX_W-1:0]          dec_bucket;
  reg  [FILTER_BUCKETS*FILTER_DEC_W-1:0] bucket_dec;

  assign dec_bucket = thread_slot_bucket[dec_thread_q*SLOTS*FILTER_IDX_W+:SLOTS*FILTER_IDX_W];

  always @(*) begin : p_bucket_dec
    integer b;
    integer slot;
    reg     hit;
    for (b = 0; b < FILTER_BUCKETS; b = b + 1) begin
      bucket_dec[b*FILTER_DEC_W+:FILTER_DEC_W] = {FILTER_DEC_W{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        hit = dec_counted_q[slot] &
            (dec_bucket[slot*FILTER_IDX_W+:FILTER_IDX_W] == b[FILTER_IDX_W-1:0]);
        bucket_dec[b*FILTER_DEC_W+:FILTER_DEC_W] =
            bucket_dec[b*FILTER_DEC_W+:FILTER_DEC_W] + {{(FILTER_DEC_W - 1) {1'b0}}, hit};
      end
    end
  end

  assign filt_inc_valid  = p1_keep;
  assign filt_inc_thread = p1_thread_q;
  assign filt_inc_bucket = p1_bucket;
  assign filt_dec_valid  = dec_valid_q;
  assign filt_dec_thread = dec_thread_q;
  assign filt_dec_count  = bucket_dec;

  // ===========================================================================
  // Search reports
  // ===========================================================================
  // A report counts only for a store whose search has left p2.
  wire done_in_p1 = p1_valid_q & (p1_thread_q == lq_psearch_done_thread) &
      (p1_tag_q == lq_psearch_done_tag);
  wire done_in_p2 = p2_valid_q & (p2_thread_q == lq_psearch_done_thread) &
      (p2_tag_q == lq_psearch_done_tag);
  wire done_take = lq_psearch_done & ~done_in_p1 & ~done_in_p2;

  genvar e;
  generate
    for (e = 0; e < SQ_ENTRIES; e = e + 1) begin : g_done
      assign done_set[e] = done_take & entry_valid[e] & entry_searched[e] & ~entry_done[e] &
          ~sq_flush_kill[e] & (entry_thread[e*TID_W+:TID_W] == lq_psearch_done_thread) &
          (entry_tag[e*TAG_W+:TAG_W] == lq_psearch_done_tag);
    end
  endgenerate

endmodule
