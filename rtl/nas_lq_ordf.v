// =============================================================================
// nas_lq_ordf.v : ordering-flush requests and training queue
// =============================================================================

module nas_lq_ordf (
    clk,
    rst_n,
    alloc_flush_f1,
    alloc_flush_thread_f1,
    alloc_flush_rob_tag_f1,
    lsm_older,
    ordf_ready,
    pred_train_ready,
    pred_train_pending,
    entry_valid,
    entry_thread,
    entry_rob_tag,
    entry_store_tail,
    entry_pred_idx,
    entry_kill,
    flag_valid,
    flag_store,
    flag_coh,
    flag_tag,
    ordf_valid,
    ordf_rob_tag,
    lq_ordf_event,
    lq_coh_replay_event,
    lq_train_valid,
    lq_train_thread,
    lq_train_pred_idx,
    lq_train_dist,
    lq_train_hold,
    train_push,
    train_lost
);

`include "nas_params.vh"
`include "nas_defs.vh"

  localparam integer TRAIN_DEPTH = 4;
  localparam integer TRAIN_PTR_W = 2;
  localparam integer TRAIN_CNT_W = 3;
  localparam integer BACKLOG_W   = 2;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                                clk;
  input  wire                                rst_n;

  // registered flush
  input  wire                                alloc_flush_f1;
  input  wire [TID_W-1:0]                    alloc_flush_thread_f1;
  input  wire [ROB_TAG_W-1:0]                alloc_flush_rob_tag_f1;

  // load age
  input  wire [LQ_ENTRIES*LQ_ENTRIES-1:0]    lsm_older;

  // handshakes
  input  wire [NAS_THREADS-1:0]              ordf_ready;
  input  wire                                pred_train_ready;
  input  wire [NAS_THREADS-1:0]              pred_train_pending;

  // entry state
  input  wire [LQ_ENTRIES-1:0]               entry_valid;
  input  wire [LQ_ENTRIES*TID_W-1:0]         entry_thread;
  input  wire [LQ_ENTRIES*ROB_TAG_W-1:0]     entry_rob_tag;
  input  wire [LQ_ENTRIES*TAG_W-1:0]         entry_store_tail;
  input  wire [LQ_ENTRIES*PRED_IDX_W-1:0]    entry_pred_idx;
  input  wire [LQ_ENTRIES-1:0]               entry_kill;
  input  wire [LQ_ENTRIES-1:0]               flag_valid;
  input  wire [LQ_ENTRIES-1:0]               flag_store;
  input  wire [LQ_ENTRIES-1:0]               flag_coh;
  input  wire [LQ_ENTRIES*TAG_W-1:0]         flag_tag;

  // ordering-flush requests and events
  output wire [NAS_THREADS-1:0]              ordf_valid;
  output wire [NAS_THREADS*ROB_TAG_W-1:0]    ordf_rob_tag;
  output wire [NAS_THREADS-1:0]              lq_ordf_event;
  output wire                                lq_coh_replay_event;

  // training request
  output wire                                lq_train_valid;
  output wire [TID_W-1:0]                    lq_train_thread;
  output wire [PRED_IDX_W-1:0]               lq_train_pred_idx;
  output wire [DIST_W-1:0]                   lq_train_dist;

  // dispatch hold and queue pushes
  output wire [NAS_THREADS-1:0]              lq_train_hold;
  output wire [NAS_THREADS-1:0]              train_push;
  output wire [NAS_THREADS-1:0]              train_lost;

  // ===========================================================================
  // Age compare
  // ===========================================================================
  `include "nas_age_fn.vh"

  // ===========================================================================
  // Oldest flagged load per thread
  // ===========================================================================
  // The age matrix only relates loads of one thread, so one pass over both
  // threads leaves the oldest flagged load of each. Entries killed in this
  // cycle are not removed here, to keep the flush compare off this path. When
  // the oldest flagged load is killed, so is every younger one of its thread,
  // and the request register then names a freed entry and stays low.
  wire [LQ_ENTRIES-1:0]                      eligible;
  wire [LQ_ENTRIES-1:0]                      oldest;

  assign eligible = flag_valid & entry_valid;

  genvar entry;
  generate
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin : g_entry
      assign oldest[entry] = eligible[entry] &&
                             !(|(lsm_older[entry*LQ_ENTRIES+:LQ_ENTRIES] & eligible));
    end
  endgenerate

  reg  [NAS_THREADS*LQ_ENTRIES-1:0]          pick;
  reg  [NAS_THREADS*ROB_TAG_W-1:0]           pick_rob_tag;
  reg  [NAS_THREADS-1:0]                     pick_store;
  reg  [NAS_THREADS-1:0]                     pick_coh;
  reg  [NAS_THREADS*PRED_IDX_W-1:0]          pick_pred_idx;
  reg  [NAS_THREADS*TAG_W-1:0]               pick_store_tail;
  reg  [NAS_THREADS*TAG_W-1:0]               pick_flag_tag;
  reg  [NAS_THREADS*DIST_W-1:0]              pick_dist;
  integer                                    pick_thread;
  integer                                    pick_entry;

  always @(*) begin
    pick            = {(NAS_THREADS * LQ_ENTRIES) {1'b0}};
    pick_rob_tag    = {(NAS_THREADS * ROB_TAG_W) {1'b0}};
    pick_store      = {NAS_THREADS{1'b0}};
    pick_coh        = {NAS_THREADS{1'b0}};
    pick_pred_idx   = {(NAS_THREADS * PRED_IDX_W) {1'b0}};
    pick_store_tail = {(NAS_THREADS * TAG_W) {1'b0}};
    pick_flag_tag   = {(NAS_THREADS * TAG_W) {1'b0}};
    for (pick_thread = 0; pick_thread < NAS_THREADS; pick_thread = pick_thread + 1) begin
      for (pick_entry = 0; pick_entry < LQ_ENTRIES; pick_entry = pick_entry + 1) begin
        if (oldest[pick_entry] &&
            (entry_thread[pick_entry*TID_W+:TID_W] == pick_thread[TID_W-1:0])) begin
          pick[pick_thread*LQ_ENTRIES+pick_entry] = 1'b1;
          pick_rob_tag[pick_thread*ROB_TAG_W+:ROB_TAG_W] =
              pick_rob_tag[pick_thread*ROB_TAG_W+:ROB_TAG_W] |
              entry_rob_tag[pick_entry*ROB_TAG_W+:ROB_TAG_W];
          pick_store[pick_thread] = pick_store[pick_thread] | flag_store[pick_entry];
          pick_coh[pick_thread] = pick_coh[pick_thread] | flag_coh[pick_entry];
          pick_pred_idx[pick_thread*PRED_IDX_W+:PRED_IDX_W] =
              pick_pred_idx[pick_thread*PRED_IDX_W+:PRED_IDX_W] |
              entry_pred_idx[pick_entry*PRED_IDX_W+:PRED_IDX_W];
          pick_store_tail[pick_thread*TAG_W+:TAG_W] =
              pick_store_tail[pick_thread*TAG_W+:TAG_W] |
              entry_store_tail[pick_entry*TAG_W+:TAG_W];
          pick_flag_tag[pick_thread*TAG_W+:TAG_W] =
              pick_flag_tag[pick_thread*TAG_W+:TAG_W] | flag_tag[pick_entry*TAG_W+:TAG_W];
        end
      end
      // store distance (store tail - 1 - store tag) mod 64
      pick_dist[pick_thread*DIST_W+:DIST_W] =
          pick_store_tail[pick_thread*TAG_W+:DIST_W] - {{(DIST_W - 1) {1'b0}}, 1'b1} -
          pick_flag_tag[pick_thread*TAG_W+:DIST_W];
    end
  end

  // ===========================================================================
  // Request registers
  // ===========================================================================
  reg  [NAS_THREADS*LQ_ENTRIES-1:0]          req_entry_q;
  reg  [NAS_THREADS*ROB_TAG_W-1:0]           req_rob_tag_q;
  reg  [NAS_THREADS-1:0]                     req_train_q;
  reg  [NAS_THREADS*TAG_W-1:0]               req_flag_tag_q;
  reg  [NAS_THREADS-1:0]                     req_coh_q;
  reg  [NAS_THREADS-1:0]                     blocked_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_entry_q   <= {(NAS_THREADS * LQ_ENTRIES) {1'b0}};
      req_rob_tag_q <= {(NAS_THREADS * ROB_TAG_W) {1'b0}};
      req_train_q    <= {NAS_THREADS{1'b0}};
      req_flag_tag_q <= {(NAS_THREADS * TAG_W) {1'b0}};
      req_coh_q      <= {NAS_THREADS{1'b0}};
    end else begin
      req_entry_q    <= pick;
      req_rob_tag_q  <= pick_rob_tag;
      req_train_q    <= pick_store;
      req_flag_tag_q <= pick_flag_tag;
      req_coh_q      <= pick_coh;
    end
  end

  // ===========================================================================
  // Request outputs
  // ===========================================================================
  // The named load must still be in the queue and must survive a flush of
  // this cycle. After a transfer the thread stays quiet until the flush that
  // answers it, one from the transferred tag or older, and may ask again in
  // that flush cycle for a load it spares. A younger flush is not an answer.
  reg  [NAS_THREADS*ROB_TAG_W-1:0]           sent_rob_tag_q;
  wire [NAS_THREADS-1:0]                     answered;
  wire [NAS_THREADS-1:0]                     flush_here;
  wire [NAS_THREADS-1:0]                     req_killed;
  wire [NAS_THREADS-1:0]                     req_live;
  wire [NAS_THREADS-1:0]                     transfer;

  genvar thread;
  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_thread
      localparam [TID_W-1:0] THREAD_ID = thread;

      assign flush_here[thread] = alloc_flush_f1 && (alloc_flush_thread_f1 == THREAD_ID);
      assign req_killed[thread] = flush_here[thread] &&
                                  !rob_older(req_rob_tag_q[thread*ROB_TAG_W+:ROB_TAG_W],
                                             alloc_flush_rob_tag_f1);
      assign req_live[thread]   = |(req_entry_q[thread*LQ_ENTRIES+:LQ_ENTRIES] & entry_valid);
      assign answered[thread]   = flush_here[thread] &&
                                  !rob_older(sent_rob_tag_q[thread*ROB_TAG_W+:ROB_TAG_W],
                                             alloc_flush_rob_tag_f1);

      always @(posedge clk) begin
        if (transfer[thread]) begin
          sent_rob_tag_q[thread*ROB_TAG_W+:ROB_TAG_W] <= req_rob_tag_q[thread*ROB_TAG_W+:ROB_TAG_W];
        end
      end
    end
  endgenerate

  assign ordf_valid = req_live & ~req_killed & (~blocked_q | answered);
  assign transfer   = ordf_valid & ordf_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_q <= {NAS_THREADS{1'b0}};
    end else begin
      blocked_q <= transfer | (blocked_q & ~answered);
    end
  end

  assign ordf_rob_tag  = req_rob_tag_q;
  assign lq_ordf_event = transfer;

  // ===========================================================================
  // Coherence re-execution event
  // ===========================================================================
  // Both threads can transfer in one cycle, so a second event waits in a
  // small backlog.
  reg  [BACKLOG_W-1:0]                       backlog_q;
  reg  [BACKLOG_W:0]                         coh_total;
  reg  [BACKLOG_W:0]                         coh_left;
  integer                                    coh_thread;

  always @(*) begin
    coh_total = {1'b0, backlog_q};
    for (coh_thread = 0; coh_thread < NAS_THREADS; coh_thread = coh_thread + 1) begin
      coh_total = coh_total + {{BACKLOG_W{1'b0}}, transfer[coh_thread] && req_coh_q[coh_thread]};
    end
    coh_left = coh_total - {{BACKLOG_W{1'b0}}, (coh_total != {(BACKLOG_W + 1) {1'b0}})};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog_q <= {BACKLOG_W{1'b0}};
    end else if (coh_left[BACKLOG_W]) begin
      backlog_q <= {BACKLOG_W{1'b1}};
    end else begin
      backlog_q <= coh_left[BACKLOG_W-1:0];
    end
  end

  assign lq_coh_replay_event = (coh_total != {(BACKLOG_W + 1) {1'b0}});

  // ===========================================================================
  // Training queue
  // ===========================================================================
  // A load flagged by a store pushes one request in the cycle it is picked,
  // so the request reaches the head no later than the cycle in which its
  // ordering-flush request is raised, when the queue was empty. A load that
  // is killed in that cycle trains nothing. A push that finds the queue full
  // is dropped.
  reg  [TRAIN_DEPTH*TID_W-1:0]               train_thread_q;
  reg  [TRAIN_DEPTH*PRED_IDX_W-1:0]          train_pred_idx_q;
  reg  [TRAIN_DEPTH*DIST_W-1:0]              train_dist_q;
  reg  [TRAIN_PTR_W-1:0]                     train_wr_q;
  reg  [TRAIN_PTR_W-1:0]                     train_rd_q;
  reg  [TRAIN_CNT_W-1:0]                     train_count_q;

  localparam [TRAIN_CNT_W-1:0] TRAIN_FULL = TRAIN_DEPTH[TRAIN_CNT_W-1:0];

  reg  [NAS_THREADS-1:0]                     train_new;
  reg  [NAS_THREADS-1:0]                     push;
  reg  [NAS_THREADS-1:0]                     lost;
  reg  [NAS_THREADS*TRAIN_PTR_W-1:0]         push_slot;
  reg  [TRAIN_CNT_W-1:0]                     push_fill;
  reg  [TRAIN_PTR_W-1:0]                     push_ptr;
  wire                                       pop;
  integer                                    push_thread;

  // store-flagged pick, new to the request register, newly store-flagged or
  // flagged again by a younger store
  always @(*) begin
    for (push_thread = 0; push_thread < NAS_THREADS; push_thread = push_thread + 1) begin
      train_new[push_thread] =
          pick_store[push_thread] &&
          (!req_train_q[push_thread] ||
           (|(pick[push_thread*LQ_ENTRIES+:LQ_ENTRIES] &
              ~req_entry_q[push_thread*LQ_ENTRIES+:LQ_ENTRIES])) ||
           (pick_flag_tag[push_thread*TAG_W+:TAG_W] !=
            req_flag_tag_q[push_thread*TAG_W+:TAG_W])) &&
          !(|(pick[push_thread*LQ_ENTRIES+:LQ_ENTRIES] & entry_kill));
    end
  end

  always @(*) begin
    push      = {NAS_THREADS{1'b0}};
    lost      = {NAS_THREADS{1'b0}};
    push_slot = {(NAS_THREADS * TRAIN_PTR_W) {1'b0}};
    push_fill = train_count_q;
    push_ptr  = train_wr_q;
    for (push_thread = 0; push_thread < NAS_THREADS; push_thread = push_thread + 1) begin
      push_slot[push_thread*TRAIN_PTR_W+:TRAIN_PTR_W] = push_ptr;
      if (train_new[push_thread] && (push_fill != TRAIN_FULL)) begin
        push[push_thread] = 1'b1;
        push_fill         = push_fill + 1'b1;
        push_ptr          = push_ptr + 1'b1;
      end else if (train_new[push_thread]) begin
        lost[push_thread] = 1'b1;
      end
    end
  end

  assign pop = lq_train_valid && pred_train_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_wr_q    <= {TRAIN_PTR_W{1'b0}};
      train_rd_q    <= {TRAIN_PTR_W{1'b0}};
      train_count_q <= {TRAIN_CNT_W{1'b0}};
    end else begin
      train_wr_q    <= push_ptr;
      train_rd_q    <= train_rd_q + {{(TRAIN_PTR_W - 1) {1'b0}}, pop};
      train_count_q <= push_fill - {{(TRAIN_CNT_W - 1) {1'b0}}, pop};
    end
  end

  integer wr_thread;

  always @(posedge clk) begin
    for (wr_thread = 0; wr_thread < NAS_THREADS; wr_thread = wr_thread + 1) begin
      if (push[wr_thread]) begin
        train_thread_q[push_slot[wr_thread*TRAIN_PTR_W+:TRAIN_PTR_W]*TID_W+:TID_W] <=
            wr_thread[TID_W-1:0];
        train_pred_idx_q[push_slot[wr_thread*TRAIN_PTR_W+:TRAIN_PTR_W]*PRED_IDX_W+:PRED_IDX_W] <=
            pick_pred_idx[wr_thread*PRED_IDX_W+:PRED_IDX_W];
        train_dist_q[push_slot[wr_thread*TRAIN_PTR_W+:TRAIN_PTR_W]*DIST_W+:DIST_W] <=
            pick_dist[wr_thread*DIST_W+:DIST_W];
      end
    end
  end

  assign lq_train_valid    = (train_count_q != {TRAIN_CNT_W{1'b0}});
  assign lq_train_thread   = train_thread_q[train_rd_q*TID_W+:TID_W];
  assign lq_train_pred_idx = train_pred_idx_q[train_rd_q*PRED_IDX_W+:PRED_IDX_W];
  assign lq_train_dist     = train_dist_q[train_rd_q*DIST_W+:DIST_W];

  assign train_push = push;
  assign train_lost = lost;

  // ===========================================================================
  // Dispatch hold
  // ===========================================================================
  // A thread's dispatch is held while a training request of the thread waits
  // in the queue or is with the predictor. The queue is counted per thread,
  // because only its head is presented and the predictor sees that one alone.
  reg  [NAS_THREADS*TRAIN_CNT_W-1:0]         queued_q;

  genvar hold_thread;
  generate
    for (hold_thread = 0; hold_thread < NAS_THREADS; hold_thread = hold_thread + 1) begin : g_hold
      localparam [TID_W-1:0] THREAD_ID = hold_thread;

      wire                                   popped;
      wire [TRAIN_CNT_W-1:0]                 queued;

      assign popped = pop && (lq_train_thread == THREAD_ID);
      assign queued = queued_q[hold_thread*TRAIN_CNT_W+:TRAIN_CNT_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          queued_q[hold_thread*TRAIN_CNT_W+:TRAIN_CNT_W] <= {TRAIN_CNT_W{1'b0}};
        end else begin
          queued_q[hold_thread*TRAIN_CNT_W+:TRAIN_CNT_W] <=
              queued + {{(TRAIN_CNT_W - 1) {1'b0}}, push[hold_thread]} -
              {{(TRAIN_CNT_W - 1) {1'b0}}, popped};
        end
      end

      assign lq_train_hold[hold_thread] = pred_train_pending[hold_thread] ||
                                          (queued != {TRAIN_CNT_W{1'b0}});
    end
  endgenerate

endmodule
