// =============================================================================
// nas_alloc.v : LQ and SQ allocation, commit matching, flush reclaim
// =============================================================================

module nas_alloc (
    clk,
    rst_n,
    disp_valid,
    disp_thread,
    disp_kind,
    disp_ready,
    disp_lq_room,
    disp_sq_room,
    disp_resp_valid,
    disp_resp_lq_idx,
    disp_resp_sq_idx,
    cmt_valid,
    cmt_thread,
    cmt_rob_tag,
    flush_valid,
    flush_thread,
    flush_rob_tag,
    lq_rob_tag,
    lq_flush_kill,
    sq_rob_tag,
    sq_flush_kill,
    sq_free,
    sq_free_thread,
    sq_free_idx,
    pred_hold_req,
    pred_train_pending,
    sq_flush_busy,
    amo_disp_ready,
    alloc_accept_d0,
    alloc_lq_wr_d0,
    alloc_lq_idx_d0,
    alloc_load_tag_d0,
    alloc_sq_wr_d0,
    alloc_sq_idx_d0,
    alloc_store_tag_d0,
    alloc_store_count_d0,
    alloc_lq_commit,
    alloc_lq_commit_idx,
    alloc_sq_commit,
    alloc_sq_commit_idx,
    alloc_sq_head_tag,
    alloc_flush_f1,
    alloc_flush_thread_f1,
    alloc_flush_rob_tag_f1,
    alloc_hold_ack
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ===========================================================================
  // Local sizes
  // ===========================================================================
  localparam CMT_SLOTS       = DISP_SLOTS;
  localparam SLOT_CNT_W      = 2;
  localparam LQ_HALF_W       = LQ_IDX_W - 1;
  localparam SQ_PICK_W       = 1 << SQ_IDX_W;
  localparam SQ_LOW_W        = 32;
  localparam SQ_HIGH_W       = SQ_ENTRIES - SQ_LOW_W;

  localparam [LQ_CNT_W-1:0] LQ_CNT_TWO = 2;
  localparam [TAG_W-1:0]    TAG_TWO    = 2;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                                clk;
  input  wire                                rst_n;

  input  wire [DISP_SLOTS-1:0]               disp_valid;
  input  wire [DISP_SLOTS*TID_W-1:0]         disp_thread;
  input  wire [DISP_SLOTS*KIND_W-1:0]        disp_kind;
  output wire [NAS_THREADS-1:0]              disp_ready;
  output wire [NAS_THREADS*ROOM_W-1:0]       disp_lq_room;
  output wire [NAS_THREADS*ROOM_W-1:0]       disp_sq_room;
  output wire [DISP_SLOTS-1:0]               disp_resp_valid;
  output wire [DISP_SLOTS*LQ_IDX_W-1:0]      disp_resp_lq_idx;
  output wire [DISP_SLOTS*SQ_IDX_W-1:0]      disp_resp_sq_idx;

  input  wire [CMT_SLOTS-1:0]                cmt_valid;
  input  wire [CMT_SLOTS*TID_W-1:0]          cmt_thread;
  input  wire [CMT_SLOTS*ROB_TAG_W-1:0]      cmt_rob_tag;
  input  wire                                flush_valid;
  input  wire [TID_W-1:0]                    flush_thread;
  input  wire [ROB_TAG_W-1:0]                flush_rob_tag;

  input  wire [LQ_ENTRIES*ROB_TAG_W-1:0]     lq_rob_tag;
  input  wire [LQ_ENTRIES-1:0]               lq_flush_kill;
  input  wire [SQ_ENTRIES*ROB_TAG_W-1:0]     sq_rob_tag;
  input  wire [SQ_ENTRIES-1:0]               sq_flush_kill;
  input  wire                                sq_free;
  input  wire [TID_W-1:0]                    sq_free_thread;
  input  wire [SQ_IDX_W-1:0]                 sq_free_idx;
  input  wire                                pred_hold_req;
  input  wire [NAS_THREADS-1:0]              pred_train_pending;
  input  wire [NAS_THREADS-1:0]              sq_flush_busy;
  input  wire [NAS_THREADS-1:0]              amo_disp_ready;

  output wire [DISP_SLOTS-1:0]               alloc_accept_d0;
  output wire [DISP_SLOTS-1:0]               alloc_lq_wr_d0;
  output wire [DISP_SLOTS*LQ_IDX_W-1:0]      alloc_lq_idx_d0;
  output wire [DISP_SLOTS*TAG_W-1:0]         alloc_load_tag_d0;
  output wire [DISP_SLOTS-1:0]               alloc_sq_wr_d0;
  output wire [DISP_SLOTS*SQ_IDX_W-1:0]      alloc_sq_idx_d0;
  output wire [DISP_SLOTS*TAG_W-1:0]         alloc_store_tag_d0;
  output wire [DISP_SLOTS*DIST_W-1:0]        alloc_store_count_d0;
  output wire [CMT_SLOTS-1:0]                alloc_lq_commit;
  output wire [CMT_SLOTS*LQ_IDX_W-1:0]       alloc_lq_commit_idx;
  output wire                                alloc_sq_commit;
  output wire [SQ_IDX_W-1:0]                 alloc_sq_commit_idx;
  output wire [NAS_THREADS*TAG_W-1:0]        alloc_sq_head_tag;
  output wire                                alloc_flush_f1;
  output wire [TID_W-1:0]                    alloc_flush_thread_f1;
  output wire [ROB_TAG_W-1:0]                alloc_flush_rob_tag_f1;
  output wire                                alloc_hold_ack;

  // ===========================================================================
  // State
  // ===========================================================================
  reg  [LQ_ENTRIES-1:0]                      lq_free_q;
  reg  [SQ_ENTRIES-1:0]                      sq_free_q;
  reg  [NAS_THREADS*LQ_CNT_W-1:0]            lq_count_q;
  reg  [NAS_THREADS*SQ_CNT_W-1:0]            sq_count_q;

  // per-thread tags
  reg  [NAS_THREADS*TAG_W-1:0]               load_head_q;
  reg  [NAS_THREADS*TAG_W-1:0]               load_tail_q;
  reg  [NAS_THREADS*TAG_W-1:0]               store_head_q;
  reg  [NAS_THREADS*TAG_W-1:0]               store_commit_q;
  reg  [NAS_THREADS*TAG_W-1:0]               store_tail_q;
  reg  [NAS_THREADS-1:0]                     load_parity_q;

  // tag index to entry rings and the entries at the commit heads
  reg  [NAS_THREADS*TAG_SPAN*LQ_IDX_W-1:0]   load_ring_q;
  reg  [NAS_THREADS*TAG_SPAN*SQ_IDX_W-1:0]   store_ring_q;
  reg  [NAS_THREADS*CMT_SLOTS*LQ_IDX_W-1:0]  load_head_entry_q;
  reg  [NAS_THREADS*SQ_IDX_W-1:0]            store_commit_entry_q;

  // dispatch control
  reg  [NAS_THREADS-1:0]                     ready_q;
  reg                                        hold_q;
  reg  [DISP_SLOTS-1:0]                      resp_valid_q;
  reg  [DISP_SLOTS*LQ_IDX_W-1:0]             resp_lq_idx_q;
  reg  [DISP_SLOTS*SQ_IDX_W-1:0]             resp_sq_idx_q;

  // registered flush
  reg                                        flush_f1_q;
  reg  [TID_W-1:0]                           flush_thread_f1_q;
  reg  [ROB_TAG_W-1:0]                       flush_rob_tag_f1_q;

  // SQ ROB tags padded to the index range, so a read never leaves the vector
  wire [TAG_SPAN*ROB_TAG_W-1:0]              sq_rob_tag_span;

  assign sq_rob_tag_span = {{((TAG_SPAN - SQ_ENTRIES) * ROB_TAG_W) {1'b0}}, sq_rob_tag};

  // ===========================================================================
  // Dispatch acceptance
  // ===========================================================================
  wire [DISP_SLOTS-1:0]                      slot_load;
  wire [DISP_SLOTS-1:0]                      slot_store;
  wire [DISP_SLOTS-1:0]                      slot_flushed;
  wire [DISP_SLOTS-1:0]                      slot_accept;
  wire [DISP_SLOTS-1:0]                      slot_lq_wr;
  wire [DISP_SLOTS-1:0]                      slot_sq_wr;
  wire [DISP_SLOTS-1:0]                      slot_lq_try;
  wire [DISP_SLOTS-1:0]                      slot_sq_try;

  genvar slot;
  generate
    for (slot = 0; slot < DISP_SLOTS; slot = slot + 1) begin : g_accept
      wire [TID_W-1:0]  slot_thread;
      wire [KIND_W-1:0] kind;

      assign slot_thread        = disp_thread[slot*TID_W+:TID_W];
      assign kind               = disp_kind[slot*KIND_W+:KIND_W];
      assign slot_load[slot]    = (kind == KIND_LOAD) | (kind == KIND_LR);
      assign slot_store[slot]   = (kind == KIND_STORE) | (kind == KIND_SC) | (kind == KIND_AMO);
      assign slot_flushed[slot] = flush_valid & (flush_thread == slot_thread);
      assign slot_accept[slot]  = disp_valid[slot] & disp_ready[slot_thread] & ~slot_flushed[slot];
      assign slot_lq_wr[slot]   = slot_accept[slot] & slot_load[slot];
      assign slot_sq_wr[slot]   = slot_accept[slot] & slot_store[slot];
      assign slot_lq_try[slot]  = disp_valid[slot] & slot_load[slot];
      assign slot_sq_try[slot]  = disp_valid[slot] & slot_store[slot];
    end
  endgenerate

  wire [TID_W-1:0] thread0;
  wire [TID_W-1:0] thread1;
  wire             same_thread;
  wire             older_load1;
  wire             older_store1;

  assign thread0      = disp_thread[0+:TID_W];
  assign thread1      = disp_thread[TID_W+:TID_W];
  assign same_thread  = (thread0 == thread1);
  assign older_load1  = slot_lq_wr[0] & same_thread;
  assign older_store1 = slot_sq_wr[0] & same_thread;

  // ===========================================================================
  // Tags and older-store counts
  // ===========================================================================
  wire [TAG_W-1:0] load_tag0;
  wire [TAG_W-1:0] load_tag1;
  wire [TAG_W-1:0] store_tag0;
  wire [TAG_W-1:0] store_tag1;
  wire [DIST_W-1:0] store_span0;
  wire [DIST_W-1:0] store_span1;

  assign load_tag0   = load_tail_q[thread0*TAG_W+:TAG_W];
  assign load_tag1   = load_tail_q[thread1*TAG_W+:TAG_W] + {{(TAG_W - 1) {1'b0}}, older_load1};
  assign store_tag0  = store_tail_q[thread0*TAG_W+:TAG_W];
  assign store_tag1  = store_tail_q[thread1*TAG_W+:TAG_W] + {{(TAG_W - 1) {1'b0}}, older_store1};
  // at most 36 stores are held, so the count fits the low tag bits
  assign store_span0 = store_tag0[DIST_W-1:0] - store_head_q[thread0*TAG_W+:DIST_W];
  assign store_span1 = store_tag1[DIST_W-1:0] - store_head_q[thread1*TAG_W+:DIST_W];

  // Slot 1 tag positions without the accept, for the head bypass below.
  // Both slots of one thread are accepted or dropped together, so these equal
  // the real positions whenever slot 1 is accepted.
  wire [TAG_IDX_W-1:0] load_try_pos1;
  wire [TAG_IDX_W-1:0] store_try_pos1;

  assign load_try_pos1  = load_tail_q[thread1*TAG_W+:TAG_IDX_W] +
      {{(TAG_IDX_W - 1) {1'b0}}, slot_lq_try[0] & same_thread};
  assign store_try_pos1 = store_tail_q[thread1*TAG_W+:TAG_IDX_W] +
      {{(TAG_IDX_W - 1) {1'b0}}, slot_sq_try[0] & same_thread};

  // ===========================================================================
  // LQ entry pick
  // ===========================================================================
  // Each parity half has a low and a high picker. Slot 0 takes the low pick
  // and slot 1 the high pick, so the two never collide within a half.
  wire [LQ_ENTRIES/2-1:0] lq_free_even;
  wire [LQ_ENTRIES/2-1:0] lq_free_odd;

  genvar entry;
  generate
    for (entry = 0; entry < LQ_ENTRIES / 2; entry = entry + 1) begin : g_lq_half
      assign lq_free_even[entry] = lq_free_q[2*entry];
      assign lq_free_odd[entry]  = lq_free_q[2*entry+1];
    end
  endgenerate

  wire [1:0]             half_found;
  wire [1:0]             half_found_two;
  wire [2*LQ_HALF_W-1:0] half_low;
  wire [2*LQ_HALF_W-1:0] half_high;

  nas_alloc_pick #(
      .IDX_W(LQ_HALF_W)
  ) u_pick_even (
      .bits    (lq_free_even),
      .low_idx (half_low[0+:LQ_HALF_W]),
      .high_idx(half_high[0+:LQ_HALF_W])
  );

  nas_alloc_pick #(
      .IDX_W(LQ_HALF_W)
  ) u_pick_odd (
      .bits    (lq_free_odd),
      .low_idx (half_low[LQ_HALF_W+:LQ_HALF_W]),
      .high_idx(half_high[LQ_HALF_W+:LQ_HALF_W])
  );

  assign half_found[0]     = |lq_free_even;
  assign half_found[1]     = |lq_free_odd;
  assign half_found_two[0] = half_found[0] & (half_low[0+:LQ_HALF_W] != half_high[0+:LQ_HALF_W]);
  assign half_found_two[1] = half_found[1] &
      (half_low[LQ_HALF_W+:LQ_HALF_W] != half_high[LQ_HALF_W+:LQ_HALF_W]);

  wire want_parity0;
  wire want_parity1;
  wire take_parity0;
  wire take_parity1;
  wire room_parity1;

  assign want_parity0 = load_parity_q[thread0];
  assign want_parity1 = load_parity_q[thread1] ^ older_load1;
  assign take_parity0 = half_found[want_parity0] ? want_parity0 : ~want_parity0;

  // the wanted half must still hold an entry after slot 0 took one from it
  assign room_parity1 = (slot_lq_wr[0] & (take_parity0 == want_parity1)) ?
      half_found_two[want_parity1] : half_found[want_parity1];
  assign take_parity1 = room_parity1 ? want_parity1 : ~want_parity1;

  wire [LQ_IDX_W-1:0] lq_idx0;
  wire [LQ_IDX_W-1:0] lq_idx1;

  assign lq_idx0 = {half_low[take_parity0*LQ_HALF_W+:LQ_HALF_W], take_parity0};
  assign lq_idx1 = {half_high[take_parity1*LQ_HALF_W+:LQ_HALF_W], take_parity1};

  // ===========================================================================
  // SQ entry pick
  // ===========================================================================
  wire [SQ_PICK_W-1:0] sq_pick_bits;
  wire [SQ_IDX_W-1:0]  sq_idx0;
  wire [SQ_IDX_W-1:0]  sq_idx1;

  assign sq_pick_bits = {{(SQ_PICK_W - SQ_ENTRIES) {1'b0}}, sq_free_q};

  nas_alloc_pick #(
      .IDX_W(SQ_IDX_W)
  ) u_pick_sq (
      .bits    (sq_pick_bits),
      .low_idx (sq_idx0),
      .high_idx(sq_idx1)
  );

  // ===========================================================================
  // Per-thread allocation counts
  // ===========================================================================
  wire [NAS_THREADS*SLOT_CNT_W-1:0] lq_alloc_count;
  wire [NAS_THREADS*SLOT_CNT_W-1:0] sq_alloc_count;

  genvar thread;
  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_alloc_count
      wire lq_take0;
      wire lq_take1;
      wire sq_take0;
      wire sq_take1;

      assign lq_take0 = slot_lq_wr[0] & (thread0 == thread);
      assign lq_take1 = slot_lq_wr[1] & (thread1 == thread);
      assign sq_take0 = slot_sq_wr[0] & (thread0 == thread);
      assign sq_take1 = slot_sq_wr[1] & (thread1 == thread);

      assign lq_alloc_count[thread*SLOT_CNT_W+:SLOT_CNT_W] = {lq_take0 & lq_take1, lq_take0 ^ lq_take1};
      assign sq_alloc_count[thread*SLOT_CNT_W+:SLOT_CNT_W] = {sq_take0 & sq_take1, sq_take0 ^ sq_take1};
    end
  endgenerate

  // ===========================================================================
  // Commit matching
  // ===========================================================================
  // The entries at the heads of the rings are kept in flops, so a commit
  // reads one ROB tag per candidate straight from the queue.
  wire [NAS_THREADS-1:0]           have_load0;
  wire [NAS_THREADS-1:0]           have_load1;
  wire [NAS_THREADS-1:0]           have_store;
  wire [NAS_THREADS*ROB_TAG_W-1:0] head_rob_tag0;
  wire [NAS_THREADS*ROB_TAG_W-1:0] head_rob_tag1;
  wire [NAS_THREADS*ROB_TAG_W-1:0] store_rob_tag;

  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_heads
      wire [TAG_W-1:0]    head0;
      wire [TAG_W-1:0]    head1;
      wire [LQ_IDX_W-1:0] entry0;
      wire [LQ_IDX_W-1:0] entry1;
      wire [SQ_IDX_W-1:0] store_entry;

      assign head0       = load_head_q[thread*TAG_W+:TAG_W];
      assign head1       = head0 + {{(TAG_W - 1) {1'b0}}, 1'b1};
      assign entry0      = load_head_entry_q[(thread*CMT_SLOTS+0)*LQ_IDX_W+:LQ_IDX_W];
      assign entry1      = load_head_entry_q[(thread*CMT_SLOTS+1)*LQ_IDX_W+:LQ_IDX_W];
      assign store_entry = store_commit_entry_q[thread*SQ_IDX_W+:SQ_IDX_W];

      assign have_load0[thread] = (head0 != load_tail_q[thread*TAG_W+:TAG_W]);
      assign have_load1[thread] = have_load0[thread] & (head1 != load_tail_q[thread*TAG_W+:TAG_W]);
      assign have_store[thread] = (store_commit_q[thread*TAG_W+:TAG_W] != store_tail_q[thread*TAG_W+:TAG_W]);

      assign head_rob_tag0[thread*ROB_TAG_W+:ROB_TAG_W] = lq_rob_tag[entry0*ROB_TAG_W+:ROB_TAG_W];
      assign head_rob_tag1[thread*ROB_TAG_W+:ROB_TAG_W] = lq_rob_tag[entry1*ROB_TAG_W+:ROB_TAG_W];
      assign store_rob_tag[thread*ROB_TAG_W+:ROB_TAG_W] = sq_rob_tag_span[store_entry*ROB_TAG_W+:ROB_TAG_W];
    end
  endgenerate

  wire [TID_W-1:0]     cmt_thread0;
  wire [TID_W-1:0]     cmt_thread1;
  wire [ROB_TAG_W-1:0] cmt_tag0;
  wire [ROB_TAG_W-1:0] cmt_tag1;

  assign cmt_thread0 = cmt_thread[0+:TID_W];
  assign cmt_thread1 = cmt_thread[TID_W+:TID_W];
  assign cmt_tag0    = cmt_rob_tag[0+:ROB_TAG_W];
  assign cmt_tag1    = cmt_rob_tag[ROB_TAG_W+:ROB_TAG_W];

  // Both slots are compared against the heads of both threads, and the slot
  // threads only steer the results. The thread select then follows the tag
  // compares instead of sitting in front of the ROB tag reads.
  wire [NAS_THREADS-1:0]            load0_here;
  wire [NAS_THREADS-1:0]            load1_here;
  wire [NAS_THREADS-1:0]            store0_here;
  wire [NAS_THREADS-1:0]            store1_here;
  wire [NAS_THREADS*SLOT_CNT_W-1:0] load_commit_count;
  wire [NAS_THREADS-1:0]            store_commit_one;

  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_match
      wire [ROB_TAG_W-1:0] head_tag0;
      wire [ROB_TAG_W-1:0] head_tag1;
      wire [ROB_TAG_W-1:0] store_tag;
      wire                 slot0_here;
      wire                 slot1_here;
      wire                 slot0_load;
      wire                 slot1_load_head0;
      wire                 slot1_load_head1;
      wire                 slot0_store;
      wire                 slot1_store;

      assign head_tag0  = head_rob_tag0[thread*ROB_TAG_W+:ROB_TAG_W];
      assign head_tag1  = head_rob_tag1[thread*ROB_TAG_W+:ROB_TAG_W];
      assign store_tag  = store_rob_tag[thread*ROB_TAG_W+:ROB_TAG_W];

      assign slot0_here = cmt_valid[0] & (cmt_thread0 == thread);
      assign slot1_here = cmt_valid[1] & (cmt_thread1 == thread);

      // tag matches
      assign slot0_load       = have_load0[thread] & (cmt_tag0 == head_tag0);
      assign slot1_load_head0 = have_load0[thread] & (cmt_tag1 == head_tag0);
      assign slot1_load_head1 = have_load1[thread] & (cmt_tag1 == head_tag1);
      assign slot0_store      = have_store[thread] & (cmt_tag0 == store_tag);
      assign slot1_store      = have_store[thread] & (cmt_tag1 == store_tag);

      // slot 1 looks one load further when slot 0 took a load of this thread
      assign load0_here[thread]  = slot0_here & slot0_load;
      assign load1_here[thread]  = slot1_here &
          (load0_here[thread] ? slot1_load_head1 : slot1_load_head0);
      assign store0_here[thread] = slot0_here & slot0_store & ~slot0_load;
      assign store1_here[thread] = slot1_here & slot1_store & ~load1_here[thread];

      assign load_commit_count[thread*SLOT_CNT_W+:SLOT_CNT_W] =
          {load0_here[thread] & load1_here[thread], load0_here[thread] ^ load1_here[thread]};
    end
  endgenerate

  wire cmt_load0;
  wire cmt_load1;
  wire cmt_shift1;
  wire cmt_store0;
  wire cmt_store1_raw;
  wire cmt_store1;

  assign cmt_load0      = |load0_here;
  assign cmt_load1      = |load1_here;
  assign cmt_shift1     = cmt_load0 & (cmt_thread0 == cmt_thread1);
  assign cmt_store0     = |store0_here;
  assign cmt_store1_raw = |store1_here;

  // one store per cycle, and slot 0 has it when both would match
  assign cmt_store1 = cmt_store1_raw & ~cmt_store0;

  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_store_commit
      assign store_commit_one[thread] = store0_here[thread] | (store1_here[thread] & ~cmt_store0);
    end
  endgenerate

  wire [LQ_IDX_W-1:0] cmt_lq_idx0;
  wire [LQ_IDX_W-1:0] cmt_lq_idx1;
  wire [SQ_IDX_W-1:0] cmt_sq_idx;

  assign cmt_lq_idx0 = load_head_entry_q[(cmt_thread0*CMT_SLOTS+0)*LQ_IDX_W+:LQ_IDX_W];
  assign cmt_lq_idx1 = cmt_shift1 ?
      load_head_entry_q[(cmt_thread1*CMT_SLOTS+1)*LQ_IDX_W+:LQ_IDX_W] :
      load_head_entry_q[(cmt_thread1*CMT_SLOTS+0)*LQ_IDX_W+:LQ_IDX_W];
  assign cmt_sq_idx = cmt_store0 ?
      store_commit_entry_q[cmt_thread0*SQ_IDX_W+:SQ_IDX_W] :
      store_commit_entry_q[cmt_thread1*SQ_IDX_W+:SQ_IDX_W];

  // ===========================================================================
  // Flush reclaim
  // ===========================================================================
  wire [LQ_ENTRIES-1:0] lq_kill;
  wire [SQ_ENTRIES-1:0] sq_kill;
  wire [LQ_CNT_W-1:0]   lq_kill_count;
  wire [SQ_CNT_W-1:0]   sq_kill_count;
  wire [SQ_CNT_W-1:0]   sq_kill_count_low;
  wire [SQ_CNT_W-2:0]   sq_kill_count_high;

  assign lq_kill = flush_f1_q ? lq_flush_kill : {LQ_ENTRIES{1'b0}};
  assign sq_kill = flush_f1_q ? sq_flush_kill : {SQ_ENTRIES{1'b0}};

  nas_alloc_count #(
      .LEVELS(LQ_IDX_W)
  ) u_count_lq_kill (
      .bits (lq_kill),
      .count(lq_kill_count)
  );

  nas_alloc_count #(
      .LEVELS(SQ_CNT_W - 1)
  ) u_count_sq_kill_low (
      .bits (sq_kill[0+:SQ_LOW_W]),
      .count(sq_kill_count_low)
  );

  nas_alloc_count #(
      .LEVELS(SQ_CNT_W - 2)
  ) u_count_sq_kill_high (
      .bits (sq_kill[SQ_LOW_W+:SQ_HIGH_W]),
      .count(sq_kill_count_high)
  );

  assign sq_kill_count = sq_kill_count_low + {1'b0, sq_kill_count_high};

  // ===========================================================================
  // Free lists
  // ===========================================================================
  // A drained SQ entry is held out of the pick for one cycle, because the
  // second-store compare of a load may still read it two cycles after its
  // ack. Room counts it only from the same cycle, so room and pick agree.
  reg                   sq_drained_q;
  reg  [SQ_IDX_W-1:0]   sq_drained_idx_q;
  wire [LQ_ENTRIES-1:0] lq_free_next;
  wire [SQ_ENTRIES-1:0] sq_free_next;

  generate
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin : g_lq_free
      localparam [LQ_IDX_W-1:0] IDX = entry;

      assign lq_free_next[entry] = (lq_free_q[entry] &
          ~(slot_lq_wr[0] & (lq_idx0 == IDX)) &
          ~(slot_lq_wr[1] & (lq_idx1 == IDX))) |
          (cmt_load0 & (cmt_lq_idx0 == IDX)) |
          (cmt_load1 & (cmt_lq_idx1 == IDX)) |
          lq_kill[entry];
    end

    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin : g_sq_free
      localparam [SQ_IDX_W-1:0] IDX = entry;

      assign sq_free_next[entry] = (sq_free_q[entry] &
          ~(slot_sq_wr[0] & (sq_idx0 == IDX)) &
          ~(slot_sq_wr[1] & (sq_idx1 == IDX))) |
          (sq_drained_q & (sq_drained_idx_q == IDX)) |
          sq_kill[entry];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lq_free_q        <= {LQ_ENTRIES{1'b1}};
      sq_free_q        <= {SQ_ENTRIES{1'b1}};
      sq_drained_q     <= 1'b0;
      sq_drained_idx_q <= {SQ_IDX_W{1'b0}};
    end else begin
      lq_free_q        <= lq_free_next;
      sq_free_q        <= sq_free_next;
      sq_drained_q     <= sq_free;
      sq_drained_idx_q <= sq_free_idx;
    end
  end

  // ===========================================================================
  // Count step
  // ===========================================================================
  // LQ counts move by the allocations less the commits of this cycle. Both
  // come late from the ports, so they only select one of the sums prepared
  // from the flops and the kill count.
  function [LQ_CNT_W-1:0] lq_count_step;
    input [LQ_CNT_W-1:0]   base;
    input [SLOT_CNT_W-1:0] up;
    input [SLOT_CNT_W-1:0] down;
    begin
      case ({up, down})
        4'b0100, 4'b1001: lq_count_step = base + 1'b1;
        4'b1000:          lq_count_step = base + LQ_CNT_TWO;
        4'b0001, 4'b0110: lq_count_step = base - 1'b1;
        4'b0010:          lq_count_step = base - LQ_CNT_TWO;
        default:          lq_count_step = base;
      endcase
    end
  endfunction

  // ===========================================================================
  // Per-thread tags, counts and rings
  // ===========================================================================
  wire [NAS_THREADS-1:0] ready_next;
  wire [NAS_THREADS-1:0] room_hold;
  wire [NAS_THREADS-1:0] room_flush;

  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_thread
      wire                  kill_here;
      wire                  drain_here;
      wire [SLOT_CNT_W-1:0] lq_alloc;
      wire [SLOT_CNT_W-1:0] sq_alloc;
      wire [SLOT_CNT_W-1:0] load_commit;
      wire [LQ_CNT_W-1:0]   lq_kill_here;
      wire [SQ_CNT_W-1:0]   sq_kill_here;
      wire [LQ_CNT_W-1:0]   lq_count;
      wire [SQ_CNT_W-1:0]   sq_count;
      wire [TAG_W-1:0]      load_head;
      wire [TAG_W-1:0]      store_commit;

      assign kill_here    = flush_f1_q & (flush_thread_f1_q == thread);
      assign drain_here   = sq_free & (sq_free_thread == thread);
      assign lq_alloc     = lq_alloc_count[thread*SLOT_CNT_W+:SLOT_CNT_W];
      assign sq_alloc     = sq_alloc_count[thread*SLOT_CNT_W+:SLOT_CNT_W];
      assign load_commit  = load_commit_count[thread*SLOT_CNT_W+:SLOT_CNT_W];
      assign lq_kill_here = kill_here ? lq_kill_count : {LQ_CNT_W{1'b0}};
      assign sq_kill_here = kill_here ? sq_kill_count : {SQ_CNT_W{1'b0}};
      assign lq_count     = lq_count_q[thread*LQ_CNT_W+:LQ_CNT_W];
      assign sq_count     = sq_count_q[thread*SQ_CNT_W+:SQ_CNT_W];
      assign load_head    = load_head_q[thread*TAG_W+:TAG_W];
      assign store_commit = store_commit_q[thread*TAG_W+:TAG_W];

      // count and head steps selected by the late commit count
      wire [LQ_CNT_W-1:0] lq_count_base;
      reg  [TAG_W-1:0]    load_head_next;

      assign lq_count_base = lq_count - lq_kill_here;

      always @(*) begin
        case (load_commit)
          2'd0:    load_head_next = load_head;
          2'd1:    load_head_next = load_head + 1'b1;
          default: load_head_next = load_head + TAG_TWO;
        endcase
      end

      // -----------------------------------------------------------------------
      // Tags and counts
      // -----------------------------------------------------------------------
      // The flushed thread takes no entry in the f1 cycle, so a kill and an
      // allocation never meet in one thread.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          load_head_q[thread*TAG_W+:TAG_W]      <= {TAG_W{1'b0}};
          load_tail_q[thread*TAG_W+:TAG_W]      <= {TAG_W{1'b0}};
          store_head_q[thread*TAG_W+:TAG_W]     <= {TAG_W{1'b0}};
          store_commit_q[thread*TAG_W+:TAG_W]   <= {TAG_W{1'b0}};
          store_tail_q[thread*TAG_W+:TAG_W]     <= {TAG_W{1'b0}};
          lq_count_q[thread*LQ_CNT_W+:LQ_CNT_W] <= {LQ_CNT_W{1'b0}};
          sq_count_q[thread*SQ_CNT_W+:SQ_CNT_W] <= {SQ_CNT_W{1'b0}};
          load_parity_q[thread]                 <= 1'b0;
        end else begin
          load_head_q[thread*TAG_W+:TAG_W] <= load_head_next;
          load_tail_q[thread*TAG_W+:TAG_W] <= load_tail_q[thread*TAG_W+:TAG_W] +
              {{(TAG_W - SLOT_CNT_W) {1'b0}}, lq_alloc} - lq_kill_here;
          store_head_q[thread*TAG_W+:TAG_W] <= store_head_q[thread*TAG_W+:TAG_W] +
              {{(TAG_W - 1) {1'b0}}, drain_here};
          store_commit_q[thread*TAG_W+:TAG_W] <= store_commit +
              {{(TAG_W - 1) {1'b0}}, store_commit_one[thread]};
          store_tail_q[thread*TAG_W+:TAG_W] <= store_tail_q[thread*TAG_W+:TAG_W] +
              {{(TAG_W - SLOT_CNT_W) {1'b0}}, sq_alloc} - {1'b0, sq_kill_here};
          lq_count_q[thread*LQ_CNT_W+:LQ_CNT_W] <=
              lq_count_step(lq_count_base, lq_alloc, load_commit);
          sq_count_q[thread*SQ_CNT_W+:SQ_CNT_W] <= sq_count +
              {{(SQ_CNT_W - SLOT_CNT_W) {1'b0}}, sq_alloc} -
              {{(SQ_CNT_W - 1) {1'b0}}, drain_here} - sq_kill_here;
          load_parity_q[thread] <= load_parity_q[thread] ^ lq_alloc[0];
        end
      end

      // -----------------------------------------------------------------------
      // Ring writes
      // -----------------------------------------------------------------------
      wire                 load_wr0;
      wire                 load_wr1;
      wire                 store_wr0;
      wire                 store_wr1;

      assign load_wr0  = slot_lq_wr[0] & (thread0 == thread);
      assign load_wr1  = slot_lq_wr[1] & (thread1 == thread);
      assign store_wr0 = slot_sq_wr[0] & (thread0 == thread);
      assign store_wr1 = slot_sq_wr[1] & (thread1 == thread);

      genvar position;
      for (position = 0; position < TAG_SPAN; position = position + 1) begin : g_ring
        localparam [TAG_IDX_W-1:0] POS = position;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            load_ring_q[(thread*TAG_SPAN+position)*LQ_IDX_W+:LQ_IDX_W]  <= {LQ_IDX_W{1'b0}};
            store_ring_q[(thread*TAG_SPAN+position)*SQ_IDX_W+:SQ_IDX_W] <= {SQ_IDX_W{1'b0}};
          end else begin
            if (load_wr0 & (load_tag0[TAG_IDX_W-1:0] == POS)) begin
              load_ring_q[(thread*TAG_SPAN+position)*LQ_IDX_W+:LQ_IDX_W] <= lq_idx0;
            end else if (load_wr1 & (load_tag1[TAG_IDX_W-1:0] == POS)) begin
              load_ring_q[(thread*TAG_SPAN+position)*LQ_IDX_W+:LQ_IDX_W] <= lq_idx1;
            end
            if (store_wr0 & (store_tag0[TAG_IDX_W-1:0] == POS)) begin
              store_ring_q[(thread*TAG_SPAN+position)*SQ_IDX_W+:SQ_IDX_W] <= sq_idx0;
            end else if (store_wr1 & (store_tag1[TAG_IDX_W-1:0] == POS)) begin
              store_ring_q[(thread*TAG_SPAN+position)*SQ_IDX_W+:SQ_IDX_W] <= sq_idx1;
            end
          end
        end
      end

      // -----------------------------------------------------------------------
      // Head entries
      // -----------------------------------------------------------------------
      // Candidates for the next heads are the entries at load head + 0 to 3
      // and store commit head + 0 to 1, each bypassed from a ring write of
      // this cycle because the ring flops only see it next cycle.
      //
      // The bypass takes the presented loads and stores without the accept,
      // which arrives late from the flush port. An op that is not accepted
      // bypasses only a position at or past the tail, and the head entry of
      // such a position is never read before a later write sets it.
      wire [4*LQ_IDX_W-1:0] load_cand;
      wire [2*SQ_IDX_W-1:0] store_cand;
      wire                  load_try0;
      wire                  load_try1;
      wire                  store_try0;
      wire                  store_try1;

      assign load_try0  = slot_lq_try[0] & (thread0 == thread);
      assign load_try1  = slot_lq_try[1] & (thread1 == thread);
      assign store_try0 = slot_sq_try[0] & (thread0 == thread);
      assign store_try1 = slot_sq_try[1] & (thread1 == thread);

      genvar step;
      for (step = 0; step < 4; step = step + 1) begin : g_load_cand
        localparam [TAG_IDX_W-1:0] STEP = step;

        wire [TAG_IDX_W-1:0] pos;
        wire [LQ_IDX_W-1:0]  held;

        assign pos = load_head[TAG_IDX_W-1:0] + STEP;
        if (step < CMT_SLOTS) begin : g_flop
          assign held = load_head_entry_q[(thread*CMT_SLOTS+step)*LQ_IDX_W+:LQ_IDX_W];
        end else begin : g_ring_read
          assign held = load_ring_q[(thread*TAG_SPAN+pos)*LQ_IDX_W+:LQ_IDX_W];
        end
        assign load_cand[step*LQ_IDX_W+:LQ_IDX_W] =
            (load_try0 & (load_tag0[TAG_IDX_W-1:0] == pos)) ? lq_idx0 :
            (load_try1 & (load_try_pos1 == pos)) ? lq_idx1 : held;
      end

      // next two heads, by loads committed this cycle (0 to 2)
      reg [CMT_SLOTS*LQ_IDX_W-1:0] load_next;

      always @(*) begin
        case (load_commit)
          2'd0:    load_next = load_cand[0*LQ_IDX_W+:CMT_SLOTS*LQ_IDX_W];
          2'd1:    load_next = load_cand[1*LQ_IDX_W+:CMT_SLOTS*LQ_IDX_W];
          default: load_next = load_cand[2*LQ_IDX_W+:CMT_SLOTS*LQ_IDX_W];
        endcase
      end

      for (step = 0; step < 2; step = step + 1) begin : g_store_cand
        localparam [TAG_IDX_W-1:0] STEP = step;

        wire [TAG_IDX_W-1:0] pos;
        wire [SQ_IDX_W-1:0]  held;

        assign pos = store_commit[TAG_IDX_W-1:0] + STEP;
        if (step == 0) begin : g_flop
          assign held = store_commit_entry_q[thread*SQ_IDX_W+:SQ_IDX_W];
        end else begin : g_ring_read
          assign held = store_ring_q[(thread*TAG_SPAN+pos)*SQ_IDX_W+:SQ_IDX_W];
        end
        assign store_cand[step*SQ_IDX_W+:SQ_IDX_W] =
            (store_try0 & (store_tag0[TAG_IDX_W-1:0] == pos)) ? sq_idx0 :
            (store_try1 & (store_try_pos1 == pos)) ? sq_idx1 : held;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          load_head_entry_q[thread*CMT_SLOTS*LQ_IDX_W+:CMT_SLOTS*LQ_IDX_W] <=
              {(CMT_SLOTS * LQ_IDX_W) {1'b0}};
          store_commit_entry_q[thread*SQ_IDX_W+:SQ_IDX_W] <= {SQ_IDX_W{1'b0}};
        end else begin
          load_head_entry_q[thread*CMT_SLOTS*LQ_IDX_W+:CMT_SLOTS*LQ_IDX_W] <= load_next;
          store_commit_entry_q[thread*SQ_IDX_W+:SQ_IDX_W] <=
              store_cand[store_commit_one[thread]*SQ_IDX_W+:SQ_IDX_W];
        end
      end

      // -----------------------------------------------------------------------
      // Ready
      // -----------------------------------------------------------------------
      // Queue space is not part of ready, because room limits the loads and
      // stores and the other kinds take no entry.
      assign room_hold[thread]  = pred_hold_req | pred_train_pending[thread] | sq_flush_busy[thread];
      assign room_flush[thread] = flush_valid & (flush_thread == thread);
      assign ready_next[thread] = ~room_hold[thread] & ~room_flush[thread];
    end
  endgenerate

  // ===========================================================================
  // Dispatch room
  // ===========================================================================
  // Room is worked out from the counts after this cycle's allocations and
  // before its commits, drains and kills, so it can only lag the free entries.
  // A thread whose ready falls is offered nothing, and its share of the pool
  // goes to the other thread.
  wire [NAS_THREADS*ROOM_W-1:0] lq_room;
  wire [NAS_THREADS*ROOM_W-1:0] sq_room;

  nas_alloc_room #(
      .MIN  (LQ_MIN),
      .POOL (LQ_POOL),
      .CNT_W(LQ_CNT_W)
  ) u_room_lq (
      .clk  (clk),
      .rst_n(rst_n),
      .count(lq_count_q),
      .alloc(lq_alloc_count),
      .hold (room_hold),
      .flush(room_flush),
      .room (lq_room)
  );

  nas_alloc_room #(
      .MIN  (SQ_MIN),
      .POOL (SQ_POOL),
      .CNT_W(SQ_CNT_W)
  ) u_room_sq (
      .clk  (clk),
      .rst_n(rst_n),
      .count(sq_count_q),
      .alloc(sq_alloc_count),
      .hold (room_hold),
      .flush(room_flush),
      .room (sq_room)
  );

  // ===========================================================================
  // Ready, hold, response and registered flush
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q            <= {NAS_THREADS{1'b0}};
      hold_q             <= 1'b0;
      resp_valid_q       <= {DISP_SLOTS{1'b0}};
      resp_lq_idx_q      <= {(DISP_SLOTS * LQ_IDX_W) {1'b0}};
      resp_sq_idx_q      <= {(DISP_SLOTS * SQ_IDX_W) {1'b0}};
      flush_f1_q         <= 1'b0;
      flush_thread_f1_q  <= {TID_W{1'b0}};
      flush_rob_tag_f1_q <= {ROB_TAG_W{1'b0}};
    end else begin
      ready_q            <= ready_next;
      hold_q             <= pred_hold_req;
      resp_valid_q       <= slot_accept;
      resp_lq_idx_q      <= {slot_lq_wr[1] ? lq_idx1 : {LQ_IDX_W{1'b0}},
                             slot_lq_wr[0] ? lq_idx0 : {LQ_IDX_W{1'b0}}};
      resp_sq_idx_q      <= {slot_sq_wr[1] ? sq_idx1 : {SQ_IDX_W{1'b0}},
                             slot_sq_wr[0] ? sq_idx0 : {SQ_IDX_W{1'b0}}};
      flush_f1_q         <= flush_valid;
      flush_thread_f1_q  <= flush_thread;
      flush_rob_tag_f1_q <= flush_rob_tag;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  // amo_disp_ready and sq_flush_busy come from flops in nas_amo and nas_sq,
  // so ready and room stay one gate behind flops.
  assign disp_ready             = ready_q & amo_disp_ready & ~sq_flush_busy;
  assign disp_resp_valid        = resp_valid_q;
  assign disp_resp_lq_idx       = resp_lq_idx_q;
  assign disp_resp_sq_idx       = resp_sq_idx_q;

  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_room_out
      assign disp_lq_room[thread*ROOM_W+:ROOM_W] =
          sq_flush_busy[thread] ? ROOM_NONE : lq_room[thread*ROOM_W+:ROOM_W];
      assign disp_sq_room[thread*ROOM_W+:ROOM_W] =
          sq_flush_busy[thread] ? ROOM_NONE : sq_room[thread*ROOM_W+:ROOM_W];
    end
  endgenerate

  assign alloc_accept_d0        = slot_accept;
  assign alloc_lq_wr_d0         = slot_lq_wr;
  assign alloc_lq_idx_d0        = {lq_idx1, lq_idx0};
  assign alloc_load_tag_d0      = {load_tag1, load_tag0};
  assign alloc_sq_wr_d0         = slot_sq_wr;
  assign alloc_sq_idx_d0        = {sq_idx1, sq_idx0};
  assign alloc_store_tag_d0     = {store_tag1, store_tag0};
  assign alloc_store_count_d0   = {store_span1, store_span0};

  assign alloc_lq_commit        = {cmt_load1, cmt_load0};
  assign alloc_lq_commit_idx    = {cmt_lq_idx1, cmt_lq_idx0};
  assign alloc_sq_commit        = cmt_store0 | cmt_store1;
  assign alloc_sq_commit_idx    = cmt_sq_idx;
  assign alloc_sq_head_tag      = store_head_q;

  assign alloc_flush_f1         = flush_f1_q;
  assign alloc_flush_thread_f1  = flush_thread_f1_q;
  assign alloc_flush_rob_tag_f1 = flush_rob_tag_f1_q;
  assign alloc_hold_ack         = hold_q;

endmodule
