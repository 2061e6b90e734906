// =============================================================================
// nas_alloc_tags.v : per-thread tags, counts, rings and commit heads
// =============================================================================

module nas_alloc_tags (
    clk,
    rst_n,
    disp_thread,
    slot_lq_wr,
    slot_sq_wr,
    slot_lq_try,
    slot_sq_try,
    lq_pick_idx,
    sq_pick_idx,
    load_commit_count,
    store_commit_one,
    flush_f1,
    flush_thread_f1,
    lq_kill_count,
    sq_kill_count,
    sq_drain,
    sq_drain_thread,
    load_tag,
    store_tag,
    store_count,
    want_parity,
    lq_alloc_count,
    sq_alloc_count,
    lq_count,
    sq_count,
    store_head,
    load_head_entry,
    store_commit_entry,
    have_load0,
    have_load1,
    have_store
);

`include "nas_params.vh"
`include "nas_defs.vh"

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
  localparam LOAD_MAX      = LQ_SIZE - LQ_THREAD_MIN;
  localparam STORE_MAX     = SQ_SIZE - SQ_THREAD_MIN;
  localparam RING_INDEX_W  = $clog2((LOAD_MAX > STORE_MAX) ? LOAD_MAX : STORE_MAX);
  localparam RING_TAG_W    = RING_INDEX_W + 1;
  localparam RING_SPAN     = 1 << RING_INDEX_W;
  localparam STORE_COUNT_W = $clog2(STORE_MAX + 1);

  localparam [LQ_COUNT_W-1:0] LQ_CNT_TWO = 2;
  localparam [RING_TAG_W-1:0] TAG_TWO    = 2;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                                  clk;
  input  wire                                  rst_n;

  input  wire [DISP_SLOTS*TID_W-1:0]           disp_thread;
  input  wire [DISP_SLOTS-1:0]                 slot_lq_wr;
  input  wire [DISP_SLOTS-1:0]                 slot_sq_wr;
  input  wire [DISP_SLOTS-1:0]                 slot_lq_try;
  input  wire [DISP_SLOTS-1:0]                 slot_sq_try;
  input  wire [DISP_SLOTS*LQ_INDEX_W-1:0]      lq_pick_idx;
  input  wire [DISP_SLOTS*SQ_INDEX_W-1:0]      sq_pick_idx;
  input  wire [NAS_THREADS*SLOT_CNT_W-1:0]     load_commit_count;
  input  wire [NAS_THREADS-1:0]                store_commit_one;
  input  wire                                  flush_f1;
  input  wire [TID_W-1:0]                      flush_thread_f1;
  input  wire [LQ_COUNT_W-1:0]                 lq_kill_count;
  input  wire [SQ_COUNT_W-1:0]                 sq_kill_count;
  input  wire                                  sq_drain;
  input  wire [TID_W-1:0]                      sq_drain_thread;

  output wire [DISP_SLOTS*RING_TAG_W-1:0]      load_tag;
  output wire [DISP_SLOTS*RING_TAG_W-1:0]      store_tag;
  output wire [DISP_SLOTS*STORE_COUNT_W-1:0]   store_count;
  output wire [DISP_SLOTS-1:0]                 want_parity;
  output wire [NAS_THREADS*SLOT_CNT_W-1:0]     lq_alloc_count;
  output wire [NAS_THREADS*SLOT_CNT_W-1:0]     sq_alloc_count;
  output wire [NAS_THREADS*LQ_COUNT_W-1:0]     lq_count;
  output wire [NAS_THREADS*SQ_COUNT_W-1:0]     sq_count;
  output wire [NAS_THREADS*RING_TAG_W-1:0]     store_head;
  output wire [NAS_THREADS*CMT_SLOTS*LQ_INDEX_W-1:0] load_head_entry;
  output wire [NAS_THREADS*SQ_INDEX_W-1:0]     store_commit_entry;
  output wire [NAS_THREADS-1:0]                have_load0;
  output wire [NAS_THREADS-1:0]                have_load1;
  output wire [NAS_THREADS-1:0]                have_store;

  // ===========================================================================
  // State
  // ===========================================================================
  reg  [NAS_THREADS*LQ_COUNT_W-1:0]            lq_count_q;
  reg  [NAS_THREADS*SQ_COUNT_W-1:0]            sq_count_q;

  // per-thread tags
  reg  [NAS_THREADS*RING_TAG_W-1:0]            load_head_q;
  reg  [NAS_THREADS*RING_TAG_W-1:0]            load_tail_q;
  reg  [NAS_THREADS*RING_TAG_W-1:0]            store_head_q;
  reg  [NAS_THREADS*RING_TAG_W-1:0]            store_commit_q;
  reg  [NAS_THREADS*RING_TAG_W-1:0]            store_tail_q;
  reg  [NAS_THREADS-1:0]                       load_parity_q;

  // tag index to entry rings and the entries at the commit heads
  reg  [NAS_THREADS*RING_SPAN*LQ_INDEX_W-1:0]  load_ring_q;
  reg  [NAS_THREADS*RING_SPAN*SQ_INDEX_W-1:0]  store_ring_q;
  reg  [NAS_THREADS*CMT_SLOTS*LQ_INDEX_W-1:0]  load_head_entry_q;
  reg  [NAS_THREADS*SQ_INDEX_W-1:0]            store_commit_entry_q;

  // ===========================================================================
  // Slots
  // ===========================================================================
  wire [TID_W-1:0]      thread0;
  wire [TID_W-1:0]      thread1;
  wire                  same_thread;
  wire                  older_load1;
  wire                  older_store1;
  wire [LQ_INDEX_W-1:0] lq_idx0;
  wire [LQ_INDEX_W-1:0] lq_idx1;
  wire [SQ_INDEX_W-1:0] sq_idx0;
  wire [SQ_INDEX_W-1:0] sq_idx1;

  assign thread0      = disp_thread[0+:TID_W];
  assign thread1      = disp_thread[TID_W+:TID_W];
  assign same_thread  = (thread0 == thread1);
  assign older_load1  = slot_lq_wr[0] & same_thread;
  assign older_store1 = slot_sq_wr[0] & same_thread;
  assign lq_idx0      = lq_pick_idx[0+:LQ_INDEX_W];
  assign lq_idx1      = lq_pick_idx[LQ_INDEX_W+:LQ_INDEX_W];
  assign sq_idx0      = sq_pick_idx[0+:SQ_INDEX_W];
  assign sq_idx1      = sq_pick_idx[SQ_INDEX_W+:SQ_INDEX_W];

  // ===========================================================================
  // Tags and older-store counts
  // ===========================================================================
  wire [RING_TAG_W-1:0]    load_tag0;
  wire [RING_TAG_W-1:0]    load_tag1;
  wire [RING_TAG_W-1:0]    store_tag0;
  wire [RING_TAG_W-1:0]    store_tag1;
  wire [STORE_COUNT_W-1:0] store_span0;
  wire [STORE_COUNT_W-1:0] store_span1;

  assign load_tag0   = load_tail_q[thread0*RING_TAG_W+:RING_TAG_W];
  assign load_tag1   = load_tail_q[thread1*RING_TAG_W+:RING_TAG_W] +
      {{(RING_TAG_W - 1) {1'b0}}, older_load1};
  assign store_tag0  = store_tail_q[thread0*RING_TAG_W+:RING_TAG_W];
  assign store_tag1  = store_tail_q[thread1*RING_TAG_W+:RING_TAG_W] +
      {{(RING_TAG_W - 1) {1'b0}}, older_store1};
  // a thread holds at most STORE_MAX stores, so the count fits the low tag bits
  assign store_span0 = store_tag0[STORE_COUNT_W-1:0] - store_head_q[thread0*RING_TAG_W+:STORE_COUNT_W];
  assign store_span1 = store_tag1[STORE_COUNT_W-1:0] - store_head_q[thread1*RING_TAG_W+:STORE_COUNT_W];

  // Slot 1 tag positions without the accept, for the head bypass below.
  // Both slots of one thread are accepted or dropped together, so these equal
  // the real positions whenever slot 1 is accepted.
  wire [RING_INDEX_W-1:0] load_try_pos1;
  wire [RING_INDEX_W-1:0] store_try_pos1;

  assign load_try_pos1  = load_tail_q[thread1*RING_TAG_W+:RING_INDEX_W] +
      {{(RING_INDEX_W - 1) {1'b0}}, slot_lq_try[0] & same_thread};
  assign store_try_pos1 = store_tail_q[thread1*RING_TAG_W+:RING_INDEX_W] +
      {{(RING_INDEX_W - 1) {1'b0}}, slot_sq_try[0] & same_thread};

  // parity half each slot asks for
  assign want_parity[0] = load_parity_q[thread0];
  assign want_parity[1] = load_parity_q[thread1] ^ older_load1;

  // ===========================================================================
  // Per-thread allocation counts
  // ===========================================================================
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
  // Count step
  // ===========================================================================
  // LQ counts move by the allocations less the commits of this cycle. Both
  // come late from the ports, so they only select one of the sums prepared
  // from the flops and the kill count.
  function [LQ_COUNT_W-1:0] lq_count_step;
    input [LQ_COUNT_W-1:0] base;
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
  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_thread
      wire                    kill_here;
      wire                    drain_here;
      wire [SLOT_CNT_W-1:0]   lq_alloc;
      wire [SLOT_CNT_W-1:0]   sq_alloc;
      wire [SLOT_CNT_W-1:0]   load_commit;
      wire [LQ_COUNT_W-1:0]   lq_kill_here;
      wire [SQ_COUNT_W-1:0]   sq_kill_here;
      wire [LQ_COUNT_W-1:0]   lq_held;
      wire [SQ_COUNT_W-1:0]   sq_held;
      wire [RING_TAG_W-1:0]   load_head;
      wire [RING_TAG_W-1:0]   store_commit;

      assign kill_here    = flush_f1 & (flush_thread_f1 == thread);
      assign drain_here   = sq_drain & (sq_drain_thread == thread);
      assign lq_alloc     = lq_alloc_count[thread*SLOT_CNT_W+:SLOT_CNT_W];
      assign sq_alloc     = sq_alloc_count[thread*SLOT_CNT_W+:SLOT_CNT_W];
      assign load_commit  = load_commit_count[thread*SLOT_CNT_W+:SLOT_CNT_W];
      assign lq_kill_here = kill_here ? lq_kill_count : {LQ_COUNT_W{1'b0}};
      assign sq_kill_here = kill_here ? sq_kill_count : {SQ_COUNT_W{1'b0}};
      assign lq_held      = lq_count_q[thread*LQ_COUNT_W+:LQ_COUNT_W];
      assign sq_held      = sq_count_q[thread*SQ_COUNT_W+:SQ_COUNT_W];
      assign load_head    = load_head_q[thread*RING_TAG_W+:RING_TAG_W];
      assign store_commit = store_commit_q[thread*RING_TAG_W+:RING_TAG_W];

      // count and head steps selected by the late commit count
      wire [LQ_COUNT_W-1:0] lq_count_base;
      reg  [RING_TAG_W-1:0] load_head_next;

      assign lq_count_base = lq_held - lq_kill_here;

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
          load_head_q[thread*RING_TAG_W+:RING_TAG_W]    <= {RING_TAG_W{1'b0}};
          load_tail_q[thread*RING_TAG_W+:RING_TAG_W]    <= {RING_TAG_W{1'b0}};
          store_head_q[thread*RING_TAG_W+:RING_TAG_W]   <= {RING_TAG_W{1'b0}};
          store_commit_q[thread*RING_TAG_W+:RING_TAG_W] <= {RING_TAG_W{1'b0}};
          store_tail_q[thread*RING_TAG_W+:RING_TAG_W]   <= {RING_TAG_W{1'b0}};
          lq_count_q[thread*LQ_COUNT_W+:LQ_COUNT_W]     <= {LQ_COUNT_W{1'b0}};
          sq_count_q[thread*SQ_COUNT_W+:SQ_COUNT_W]     <= {SQ_COUNT_W{1'b0}};
          load_parity_q[thread]                         <= 1'b0;
        end else begin
          load_head_q[thread*RING_TAG_W+:RING_TAG_W] <= load_head_next;
          load_tail_q[thread*RING_TAG_W+:RING_TAG_W] <= load_tail_q[thread*RING_TAG_W+:RING_TAG_W] +
              {{(RING_TAG_W - SLOT_CNT_W) {1'b0}}, lq_alloc} - lq_kill_here;
          store_head_q[thread*RING_TAG_W+:RING_TAG_W] <= store_head_q[thread*RING_TAG_W+:RING_TAG_W] +
              {{(RING_TAG_W - 1) {1'b0}}, drain_here};
          store_commit_q[thread*RING_TAG_W+:RING_TAG_W] <= store_commit +
              {{(RING_TAG_W - 1) {1'b0}}, store_commit_one[thread]};
          store_tail_q[thread*RING_TAG_W+:RING_TAG_W] <= store_tail_q[thread*RING_TAG_W+:RING_TAG_W] +
              {{(RING_TAG_W - SLOT_CNT_W) {1'b0}}, sq_alloc} - {1'b0, sq_kill_here};
          lq_count_q[thread*LQ_COUNT_W+:LQ_COUNT_W] <=
              lq_count_step(lq_count_base, lq_alloc, load_commit);
          sq_count_q[thread*SQ_COUNT_W+:SQ_COUNT_W] <= sq_held +
              {{(SQ_COUNT_W - SLOT_CNT_W) {1'b0}}, sq_alloc} -
              {{(SQ_COUNT_W - 1) {1'b0}}, drain_here} - sq_kill_here;
          load_parity_q[thread] <= load_parity_q[thread] ^ lq_alloc[0];
        end
      end

      // -----------------------------------------------------------------------
      // Ring writes
      // -----------------------------------------------------------------------
      wire load_wr0;
      wire load_wr1;
      wire store_wr0;
      wire store_wr1;

      assign load_wr0  = slot_lq_wr[0] & (thread0 == thread);
      assign load_wr1  = slot_lq_wr[1] & (thread1 == thread);
      assign store_wr0 = slot_sq_wr[0] & (thread0 == thread);
      assign store_wr1 = slot_sq_wr[1] & (thread1 == thread);

      genvar position;
      for (position = 0; position < RING_SPAN; position = position + 1) begin : g_ring
        localparam [RING_INDEX_W-1:0] POS = position;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            load_ring_q[(thread*RING_SPAN+position)*LQ_INDEX_W+:LQ_INDEX_W]  <= {LQ_INDEX_W{1'b0}};
            store_ring_q[(thread*RING_SPAN+position)*SQ_INDEX_W+:SQ_INDEX_W] <= {SQ_INDEX_W{1'b0}};
          end else begin
            if (load_wr0 & (load_tag0[RING_INDEX_W-1:0] == POS)) begin
              load_ring_q[(thread*RING_SPAN+position)*LQ_INDEX_W+:LQ_INDEX_W] <= lq_idx0;
            end else if (load_wr1 & (load_tag1[RING_INDEX_W-1:0] == POS)) begin
              load_ring_q[(thread*RING_SPAN+position)*LQ_INDEX_W+:LQ_INDEX_W] <= lq_idx1;
            end
            if (store_wr0 & (store_tag0[RING_INDEX_W-1:0] == POS)) begin
              store_ring_q[(thread*RING_SPAN+position)*SQ_INDEX_W+:SQ_INDEX_W] <= sq_idx0;
            end else if (store_wr1 & (store_tag1[RING_INDEX_W-1:0] == POS)) begin
              store_ring_q[(thread*RING_SPAN+position)*SQ_INDEX_W+:SQ_INDEX_W] <= sq_idx1;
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
      wire [RING_SPAN*LQ_INDEX_W-1:0] load_ring;
      wire [RING_SPAN*SQ_INDEX_W-1:0] store_ring;
      wire [4*LQ_INDEX_W-1:0]         load_cand;
      wire [2*SQ_INDEX_W-1:0]         store_cand;
      wire                            load_try0;
      wire                            load_try1;
      wire                            store_try0;
      wire                            store_try1;

      assign load_ring  = load_ring_q[thread*RING_SPAN*LQ_INDEX_W+:RING_SPAN*LQ_INDEX_W];
      assign store_ring = store_ring_q[thread*RING_SPAN*SQ_INDEX_W+:RING_SPAN*SQ_INDEX_W];

      assign load_try0  = slot_lq_try[0] & (thread0 == thread);
      assign load_try1  = slot_lq_try[1] & (thread1 == thread);
      assign store_try0 = slot_sq_try[0] & (thread0 == thread);
      assign store_try1 = slot_sq_try[1] & (thread1 == thread);

      genvar step;
      for (step = 0; step < 4; step = step + 1) begin : g_load_cand
        localparam [RING_INDEX_W-1:0] STEP = step;

        wire [RING_INDEX_W-1:0] pos;
        wire [LQ_INDEX_W-1:0]   held;

        assign pos = load_head[RING_INDEX_W-1:0] + STEP;
        if (step < CMT_SLOTS) begin : g_flop
          assign held = load_head_entry_q[(thread*CMT_SLOTS+step)*LQ_INDEX_W+:LQ_INDEX_W];
        end else begin : g_ring_read
          assign held = load_ring[pos*LQ_INDEX_W+:LQ_INDEX_W];
        end
        assign load_cand[step*LQ_INDEX_W+:LQ_INDEX_W] =
            (load_try0 & (load_tag0[RING_INDEX_W-1:0] == pos)) ? lq_idx0 :
            (load_try1 & (load_try_pos1 == pos)) ? lq_idx1 : held;
      end

      // next two heads, by loads committed this cycle (0 to 2)
      reg [CMT_SLOTS*LQ_INDEX_W-1:0] load_next;

      always @(*) begin
        case (load_commit)
          2'd0:    load_next = load_cand[0*LQ_INDEX_W+:CMT_SLOTS*LQ_INDEX_W];
          2'd1:    load_next = load_cand[1*LQ_INDEX_W+:CMT_SLOTS*LQ_INDEX_W];
          default: load_next = load_cand[2*LQ_INDEX_W+:CMT_SLOTS*LQ_INDEX_W];
        endcase
      end

      for (step = 0; step < 2; step = step + 1) begin : g_store_cand
        localparam [RING_INDEX_W-1:0] STEP = step;

        wire [RING_INDEX_W-1:0] pos;
        wire [SQ_INDEX_W-1:0]   held;

        assign pos = store_commit[RING_INDEX_W-1:0] + STEP;
        if (step == 0) begin : g_flop
          assign held = store_commit_entry_q[thread*SQ_INDEX_W+:SQ_INDEX_W];
        end else begin : g_ring_read
          assign held = store_ring[pos*SQ_INDEX_W+:SQ_INDEX_W];
        end
        assign store_cand[step*SQ_INDEX_W+:SQ_INDEX_W] =
            (store_try0 & (store_tag0[RING_INDEX_W-1:0] == pos)) ? sq_idx0 :
            (store_try1 & (store_try_pos1 == pos)) ? sq_idx1 : held;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          load_head_entry_q[thread*CMT_SLOTS*LQ_INDEX_W+:CMT_SLOTS*LQ_INDEX_W] <=
              {(CMT_SLOTS * LQ_INDEX_W) {1'b0}};
          store_commit_entry_q[thread*SQ_INDEX_W+:SQ_INDEX_W] <= {SQ_INDEX_W{1'b0}};
        end else begin
          load_head_entry_q[thread*CMT_SLOTS*LQ_INDEX_W+:CMT_SLOTS*LQ_INDEX_W] <= load_next;
          store_commit_entry_q[thread*SQ_INDEX_W+:SQ_INDEX_W] <=
              store_cand[store_commit_one[thread]*SQ_INDEX_W+:SQ_INDEX_W];
        end
      end

      // -----------------------------------------------------------------------
      // Loads and stores left to commit
      // -----------------------------------------------------------------------
      wire [RING_TAG_W-1:0] load_next_head;

      assign load_next_head     = load_head + {{(RING_TAG_W - 1) {1'b0}}, 1'b1};
      assign have_load0[thread] = (load_head != load_tail_q[thread*RING_TAG_W+:RING_TAG_W]);
      assign have_load1[thread] = have_load0[thread] &
          (load_next_head != load_tail_q[thread*RING_TAG_W+:RING_TAG_W]);
      assign have_store[thread] = (store_commit != store_tail_q[thread*RING_TAG_W+:RING_TAG_W]);
    end
  endgenerate

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign load_tag           = {load_tag1, load_tag0};
  assign store_tag          = {store_tag1, store_tag0};
  assign store_count        = {store_span1, store_span0};
  assign lq_count           = lq_count_q;
  assign sq_count           = sq_count_q;
  assign store_head         = store_head_q;
  assign load_head_entry    = load_head_entry_q;
  assign store_commit_entry = store_commit_entry_q;

endmodule
