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

  // The LQ size must be a power of two, and each minimum must leave a pool.
  parameter LQ_SIZE       = LQ_ENTRIES;
  parameter SQ_SIZE       = SQ_ENTRIES;
  parameter LQ_THREAD_MIN = LQ_MIN;
  parameter SQ_THREAD_MIN = SQ_MIN;

  // ===========================================================================
  // Local sizes
  // ===========================================================================
  localparam CMT_SLOTS     = DISP_SLOTS;
  localparam SLOT_CNT_W    = 2;
  localparam LQ_INDEX_W    = $clog2(LQ_SIZE);
  localparam SQ_INDEX_W    = $clog2(SQ_SIZE);
  localparam LQ_COUNT_W    = $clog2(LQ_SIZE + 1);
  localparam SQ_COUNT_W    = $clog2(SQ_SIZE + 1);
  localparam LQ_SHARED     = LQ_SIZE - NAS_THREADS * LQ_THREAD_MIN;
  localparam SQ_SHARED     = SQ_SIZE - NAS_THREADS * SQ_THREAD_MIN;
  localparam LOAD_MAX      = LQ_SIZE - LQ_THREAD_MIN;
  localparam STORE_MAX     = SQ_SIZE - SQ_THREAD_MIN;
  localparam RING_INDEX_W  = $clog2((LOAD_MAX > STORE_MAX) ? LOAD_MAX : STORE_MAX);
  localparam RING_TAG_W    = RING_INDEX_W + 1;
  localparam STORE_COUNT_W = $clog2(STORE_MAX + 1);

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
  output wire [DISP_SLOTS*LQ_INDEX_W-1:0]    disp_resp_lq_idx;
  output wire [DISP_SLOTS*SQ_INDEX_W-1:0]    disp_resp_sq_idx;

  input  wire [CMT_SLOTS-1:0]                cmt_valid;
  input  wire [CMT_SLOTS*TID_W-1:0]          cmt_thread;
  input  wire [CMT_SLOTS*ROB_TAG_W-1:0]      cmt_rob_tag;
  input  wire                                flush_valid;
  input  wire [TID_W-1:0]                    flush_thread;
  input  wire [ROB_TAG_W-1:0]                flush_rob_tag;

  input  wire [LQ_SIZE*ROB_TAG_W-1:0]        lq_rob_tag;
  input  wire [LQ_SIZE-1:0]                  lq_flush_kill;
  input  wire [SQ_SIZE*ROB_TAG_W-1:0]        sq_rob_tag;
  input  wire [SQ_SIZE-1:0]                  sq_flush_kill;
  input  wire                                sq_free;
  input  wire [TID_W-1:0]                    sq_free_thread;
  input  wire [SQ_INDEX_W-1:0]               sq_free_idx;
  input  wire                                pred_hold_req;
  input  wire [NAS_THREADS-1:0]              pred_train_pending;
  input  wire [NAS_THREADS-1:0]              sq_flush_busy;
  input  wire [NAS_THREADS-1:0]              amo_disp_ready;

  output wire [DISP_SLOTS-1:0]               alloc_accept_d0;
  output wire [DISP_SLOTS-1:0]               alloc_lq_wr_d0;
  output wire [DISP_SLOTS*LQ_INDEX_W-1:0]    alloc_lq_idx_d0;
  output wire [DISP_SLOTS*RING_TAG_W-1:0]    alloc_load_tag_d0;
  output wire [DISP_SLOTS-1:0]               alloc_sq_wr_d0;
  output wire [DISP_SLOTS*SQ_INDEX_W-1:0]    alloc_sq_idx_d0;
  output wire [DISP_SLOTS*RING_TAG_W-1:0]    alloc_store_tag_d0;
  output wire [DISP_SLOTS*STORE_COUNT_W-1:0] alloc_store_count_d0;
  output wire [CMT_SLOTS-1:0]                alloc_lq_commit;
  output wire [CMT_SLOTS*LQ_INDEX_W-1:0]     alloc_lq_commit_idx;
  output wire                                alloc_sq_commit;
  output wire [SQ_INDEX_W-1:0]               alloc_sq_commit_idx;
  output wire [NAS_THREADS*RING_TAG_W-1:0]   alloc_sq_head_tag;
  output wire                                alloc_flush_f1;
  output wire [TID_W-1:0]                    alloc_flush_thread_f1;
  output wire [ROB_TAG_W-1:0]                alloc_flush_rob_tag_f1;
  output wire                                alloc_hold_ack;

  // ===========================================================================
  // State
  // ===========================================================================
  // dispatch control
  reg  [NAS_THREADS-1:0]                     ready_q;
  reg                                        hold_q;
  reg  [DISP_SLOTS-1:0]                      resp_valid_q;
  reg  [DISP_SLOTS*LQ_INDEX_W-1:0]           resp_lq_idx_q;
  reg  [DISP_SLOTS*SQ_INDEX_W-1:0]           resp_sq_idx_q;

  // registered flush
  reg                                        flush_f1_q;
  reg  [TID_W-1:0]                           flush_thread_f1_q;
  reg  [ROB_TAG_W-1:0]                       flush_rob_tag_f1_q;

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

  // ===========================================================================
  // Free lists and entry picks
  // ===========================================================================
  wire [DISP_SLOTS-1:0]               want_parity;
  wire [DISP_SLOTS*LQ_INDEX_W-1:0]    lq_pick_idx;
  wire [DISP_SLOTS*SQ_INDEX_W-1:0]    sq_pick_idx;
  wire [LQ_COUNT_W-1:0]               lq_kill_count;
  wire [SQ_COUNT_W-1:0]               sq_kill_count;
  wire [CMT_SLOTS-1:0]                lq_commit;
  wire [CMT_SLOTS*LQ_INDEX_W-1:0]     lq_commit_idx;

  nas_alloc_free #(
      .LQ_SIZE(LQ_SIZE),
      .SQ_SIZE(SQ_SIZE)
  ) u_free (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_lq_wr   (slot_lq_wr),
      .slot_sq_wr   (slot_sq_wr),
      .want_parity  (want_parity),
      .lq_commit    (lq_commit),
      .lq_commit_idx(lq_commit_idx),
      .sq_drain     (sq_free),
      .sq_drain_idx (sq_free_idx),
      .flush_f1     (flush_f1_q),
      .lq_flush_kill(lq_flush_kill),
      .sq_flush_kill(sq_flush_kill),
      .lq_pick_idx  (lq_pick_idx),
      .sq_pick_idx  (sq_pick_idx),
      .lq_kill_count(lq_kill_count),
      .sq_kill_count(sq_kill_count)
  );

  // ===========================================================================
  // Tags, counts and commit heads
  // ===========================================================================
  wire [DISP_SLOTS*RING_TAG_W-1:0]             load_tag;
  wire [DISP_SLOTS*RING_TAG_W-1:0]             store_tag;
  wire [DISP_SLOTS*STORE_COUNT_W-1:0]          store_count;
  wire [NAS_THREADS*SLOT_CNT_W-1:0]            lq_alloc_count;
  wire [NAS_THREADS*SLOT_CNT_W-1:0]            sq_alloc_count;
  wire [NAS_THREADS*LQ_COUNT_W-1:0]            lq_count;
  wire [NAS_THREADS*SQ_COUNT_W-1:0]            sq_count;
  wire [NAS_THREADS*RING_TAG_W-1:0]            store_head;
  wire [NAS_THREADS*CMT_SLOTS*LQ_INDEX_W-1:0]  load_head_entry;
  wire [NAS_THREADS*SQ_INDEX_W-1:0]            store_commit_entry;
  wire [NAS_THREADS-1:0]                       have_load0;
  wire [NAS_THREADS-1:0]                       have_load1;
  wire [NAS_THREADS-1:0]                       have_store;
  wire [NAS_THREADS*SLOT_CNT_W-1:0]            load_commit_count;
  wire [NAS_THREADS-1:0]                       store_commit_one;

  nas_alloc_tags #(
      .LQ_SIZE      (LQ_SIZE),
      .SQ_SIZE      (SQ_SIZE),
      .LQ_THREAD_MIN(LQ_THREAD_MIN),
      .SQ_THREAD_MIN(SQ_THREAD_MIN)
  ) u_tags (
      .clk               (clk),
      .rst_n             (rst_n),
      .disp_thread       (disp_thread),
      .slot_lq_wr        (slot_lq_wr),
      .slot_sq_wr        (slot_sq_wr),
      .slot_lq_try       (slot_lq_try),
      .slot_sq_try       (slot_sq_try),
      .lq_pick_idx       (lq_pick_idx),
      .sq_pick_idx       (sq_pick_idx),
      .load_commit_count (load_commit_count),
      .store_commit_one  (store_commit_one),
      .flush_f1          (flush_f1_q),
      .flush_thread_f1   (flush_thread_f1_q),
      .lq_kill_count     (lq_kill_count),
      .sq_kill_count     (sq_kill_count),
      .sq_drain          (sq_free),
      .sq_drain_thread   (sq_free_thread),
      .load_tag          (load_tag),
      .store_tag         (store_tag),
      .store_count       (store_count),
      .want_parity       (want_parity),
      .lq_alloc_count    (lq_alloc_count),
      .sq_alloc_count    (sq_alloc_count),
      .lq_count          (lq_count),
      .sq_count          (sq_count),
      .store_head        (store_head),
      .load_head_entry   (load_head_entry),
      .store_commit_entry(store_commit_entry),
      .have_load0        (have_load0),
      .have_load1        (have_load1),
      .have_store        (have_store)
  );

  // ===========================================================================
  // Commit matching
  // ===========================================================================
  wire                  sq_commit;
  wire [SQ_INDEX_W-1:0] sq_commit_idx;

  nas_alloc_commit #(
      .LQ_SIZE(LQ_SIZE),
      .SQ_SIZE(SQ_SIZE)
  ) u_commit (
      .cmt_valid         (cmt_valid),
      .cmt_thread        (cmt_thread),
      .cmt_rob_tag       (cmt_rob_tag),
      .lq_rob_tag        (lq_rob_tag),
      .sq_rob_tag        (sq_rob_tag),
      .load_head_entry   (load_head_entry),
      .store_commit_entry(store_commit_entry),
      .have_load0        (have_load0),
      .have_load1        (have_load1),
      .have_store        (have_store),
      .load_commit_count (load_commit_count),
      .store_commit_one  (store_commit_one),
      .lq_commit         (lq_commit),
      .lq_commit_idx     (lq_commit_idx),
      .sq_commit         (sq_commit),
      .sq_commit_idx     (sq_commit_idx)
  );

  // ===========================================================================
  // Ready
  // ===========================================================================
  // Queue space is not part of ready, because room limits the loads and
  // stores and the other kinds take no entry.
  wire [NAS_THREADS-1:0] ready_next;
  wire [NAS_THREADS-1:0] room_hold;
  wire [NAS_THREADS-1:0] room_flush;

  genvar thread;
  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_ready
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
      .MIN  (LQ_THREAD_MIN),
      .POOL (LQ_SHARED),
      .CNT_W(LQ_COUNT_W)
  ) u_room_lq (
      .clk  (clk),
      .rst_n(rst_n),
      .count(lq_count),
      .alloc(lq_alloc_count),
      .hold (room_hold),
      .flush(room_flush),
      .room (lq_room)
  );

  nas_alloc_room #(
      .MIN  (SQ_THREAD_MIN),
      .POOL (SQ_SHARED),
      .CNT_W(SQ_COUNT_W)
  ) u_room_sq (
      .clk  (clk),
      .rst_n(rst_n),
      .count(sq_count),
      .alloc(sq_alloc_count),
      .hold (room_hold),
      .flush(room_flush),
      .room (sq_room)
  );

  // ===========================================================================
  // Ready, hold, response and registered flush
  // ===========================================================================
  wire [LQ_INDEX_W-1:0] lq_idx0;
  wire [LQ_INDEX_W-1:0] lq_idx1;
  wire [SQ_INDEX_W-1:0] sq_idx0;
  wire [SQ_INDEX_W-1:0] sq_idx1;

  assign lq_idx0 = lq_pick_idx[0+:LQ_INDEX_W];
  assign lq_idx1 = lq_pick_idx[LQ_INDEX_W+:LQ_INDEX_W];
  assign sq_idx0 = sq_pick_idx[0+:SQ_INDEX_W];
  assign sq_idx1 = sq_pick_idx[SQ_INDEX_W+:SQ_INDEX_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q            <= {NAS_THREADS{1'b0}};
      hold_q             <= 1'b0;
      resp_valid_q       <= {DISP_SLOTS{1'b0}};
      resp_lq_idx_q      <= {(DISP_SLOTS * LQ_INDEX_W) {1'b0}};
      resp_sq_idx_q      <= {(DISP_SLOTS * SQ_INDEX_W) {1'b0}};
      flush_f1_q         <= 1'b0;
      flush_thread_f1_q  <= {TID_W{1'b0}};
      flush_rob_tag_f1_q <= {ROB_TAG_W{1'b0}};
    end else begin
      ready_q            <= ready_next;
      hold_q             <= pred_hold_req;
      resp_valid_q       <= slot_accept;
      resp_lq_idx_q      <= {slot_lq_wr[1] ? lq_idx1 : {LQ_INDEX_W{1'b0}},
                             slot_lq_wr[0] ? lq_idx0 : {LQ_INDEX_W{1'b0}}};
      resp_sq_idx_q      <= {slot_sq_wr[1] ? sq_idx1 : {SQ_INDEX_W{1'b0}},
                             slot_sq_wr[0] ? sq_idx0 : {SQ_INDEX_W{1'b0}}};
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
  assign alloc_lq_idx_d0        = lq_pick_idx;
  assign alloc_load_tag_d0      = load_tag;
  assign alloc_sq_wr_d0         = slot_sq_wr;
  assign alloc_sq_idx_d0        = sq_pick_idx;
  assign alloc_store_tag_d0     = store_tag;
  assign alloc_store_count_d0   = store_count;

  assign alloc_lq_commit        = lq_commit;
  assign alloc_lq_commit_idx    = lq_commit_idx;
  assign alloc_sq_commit        = sq_commit;
  assign alloc_sq_commit_idx    = sq_commit_idx;
  assign alloc_sq_head_tag      = store_head;

  assign alloc_flush_f1         = flush_f1_q;
  assign alloc_flush_thread_f1  = flush_thread_f1_q;
  assign alloc_flush_rob_tag_f1 = flush_rob_tag_f1_q;
  assign alloc_hold_ack         = hold_q;

endmodule
