// =============================================================================
// nas_alloc_commit.v : commit slots matched against the queue heads
// =============================================================================

module nas_alloc_commit (
    cmt_valid,
    cmt_thread,
    cmt_rob_tag,
    lq_rob_tag,
    sq_rob_tag,
    load_head_entry,
    store_commit_entry,
    have_load0,
    have_load1,
    have_store,
    load_commit_count,
    store_commit_one,
    lq_commit,
    lq_commit_idx,
    sq_commit,
    sq_commit_idx
);

`include "nas_params.vh"
`include "nas_defs.vh"

  parameter LQ_SIZE = LQ_ENTRIES;
  parameter SQ_SIZE = SQ_ENTRIES;

  // ===========================================================================
  // Local sizes
  // ===========================================================================
  localparam CMT_SLOTS  = DISP_SLOTS;
  localparam SLOT_CNT_W = 2;
  localparam LQ_INDEX_W = $clog2(LQ_SIZE);
  localparam SQ_INDEX_W = $clog2(SQ_SIZE);
  localparam SQ_SPAN    = 1 << SQ_INDEX_W;
  localparam SQ_PAD     = SQ_SPAN - SQ_SIZE;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire [CMT_SLOTS-1:0]                    cmt_valid;
  input  wire [CMT_SLOTS*TID_W-1:0]              cmt_thread;
  input  wire [CMT_SLOTS*ROB_TAG_W-1:0]          cmt_rob_tag;
  input  wire [LQ_SIZE*ROB_TAG_W-1:0]            lq_rob_tag;
  input  wire [SQ_SIZE*ROB_TAG_W-1:0]            sq_rob_tag;
  input  wire [NAS_THREADS*CMT_SLOTS*LQ_INDEX_W-1:0] load_head_entry;
  input  wire [NAS_THREADS*SQ_INDEX_W-1:0]       store_commit_entry;
  input  wire [NAS_THREADS-1:0]                  have_load0;
  input  wire [NAS_THREADS-1:0]                  have_load1;
  input  wire [NAS_THREADS-1:0]                  have_store;

  output wire [NAS_THREADS*SLOT_CNT_W-1:0]       load_commit_count;
  output wire [NAS_THREADS-1:0]                  store_commit_one;
  output wire [CMT_SLOTS-1:0]                    lq_commit;
  output wire [CMT_SLOTS*LQ_INDEX_W-1:0]         lq_commit_idx;
  output wire                                    sq_commit;
  output wire [SQ_INDEX_W-1:0]                   sq_commit_idx;

  // SQ ROB tags padded to the index range, so a read never leaves the vector
  wire [SQ_SPAN*ROB_TAG_W-1:0] sq_rob_tag_span;

  generate
    if (SQ_PAD > 0) begin : g_sq_pad
      assign sq_rob_tag_span = {{(SQ_PAD * ROB_TAG_W) {1'b0}}, sq_rob_tag};
    end else begin : g_sq_full
      assign sq_rob_tag_span = sq_rob_tag;
    end
  endgenerate

  // ===========================================================================
  // Head ROB tags
  // ===========================================================================
  // The entries at the heads of the rings are kept in flops, so a commit
  // reads one ROB tag per candidate straight from the queue.
  wire [NAS_THREADS*ROB_TAG_W-1:0] head_rob_tag0;
  wire [NAS_THREADS*ROB_TAG_W-1:0] head_rob_tag1;
  wire [NAS_THREADS*ROB_TAG_W-1:0] store_rob_tag;

  genvar thread;
  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_heads
      wire [LQ_INDEX_W-1:0] entry0;
      wire [LQ_INDEX_W-1:0] entry1;
      wire [SQ_INDEX_W-1:0] store_entry;

      assign entry0      = load_head_entry[(thread*CMT_SLOTS+0)*LQ_INDEX_W+:LQ_INDEX_W];
      assign entry1      = load_head_entry[(thread*CMT_SLOTS+1)*LQ_INDEX_W+:LQ_INDEX_W];
      assign store_entry = store_commit_entry[thread*SQ_INDEX_W+:SQ_INDEX_W];

      assign head_rob_tag0[thread*ROB_TAG_W+:ROB_TAG_W] = lq_rob_tag[entry0*ROB_TAG_W+:ROB_TAG_W];
      assign head_rob_tag1[thread*ROB_TAG_W+:ROB_TAG_W] = lq_rob_tag[entry1*ROB_TAG_W+:ROB_TAG_W];
      assign store_rob_tag[thread*ROB_TAG_W+:ROB_TAG_W] = sq_rob_tag_span[store_entry*ROB_TAG_W+:ROB_TAG_W];
    end
  endgenerate

  // ===========================================================================
  // Tag matches
  // ===========================================================================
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
  wire [NAS_THREADS-1:0] load0_here;
  wire [NAS_THREADS-1:0] load1_here;
  wire [NAS_THREADS-1:0] store0_here;
  wire [NAS_THREADS-1:0] store1_here;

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

  // ===========================================================================
  // Committed entries
  // ===========================================================================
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

  wire [LQ_INDEX_W-1:0] cmt_lq_idx0;
  wire [LQ_INDEX_W-1:0] cmt_lq_idx1;
  wire [SQ_INDEX_W-1:0] cmt_sq_idx;

  assign cmt_lq_idx0 = load_head_entry[(cmt_thread0*CMT_SLOTS+0)*LQ_INDEX_W+:LQ_INDEX_W];
  assign cmt_lq_idx1 = cmt_shift1 ?
      load_head_entry[(cmt_thread1*CMT_SLOTS+1)*LQ_INDEX_W+:LQ_INDEX_W] :
      load_head_entry[(cmt_thread1*CMT_SLOTS+0)*LQ_INDEX_W+:LQ_INDEX_W];
  assign cmt_sq_idx = cmt_store0 ?
      store_commit_entry[cmt_thread0*SQ_INDEX_W+:SQ_INDEX_W] :
      store_commit_entry[cmt_thread1*SQ_INDEX_W+:SQ_INDEX_W];

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign lq_commit     = {cmt_load1, cmt_load0};
  assign lq_commit_idx = {cmt_lq_idx1, cmt_lq_idx0};
  assign sq_commit     = cmt_store0 | cmt_store1;
  assign sq_commit_idx = cmt_sq_idx;

endmodule
