// =============================================================================
// nas_alloc_sva.sv : bound checker for nas_alloc
// =============================================================================

module nas_alloc_sva (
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
    flush_valid,
    flush_thread,
    flush_rob_tag,
    lq_flush_kill,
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
    alloc_hold_ack,
    lq_free_q,
    sq_free_q,
    lq_count_q,
    sq_count_q,
    load_head_q,
    load_tail_q,
    store_head_q,
    store_commit_q,
    store_tail_q,
    load_ring_q,
    store_ring_q,
    load_head_entry_q,
    store_commit_entry_q,
    ready_q,
    lq_alloc_count,
    sq_alloc_count,
    lq_room,
    sq_room,
    cmt_store0,
    cmt_store1_raw,
    store_commit_one,
    sq_drained_q,
    sq_drained_idx_q
);

`include "nas_params.vh"
`include "nas_defs.vh"

  parameter LQ_SIZE       = LQ_ENTRIES;
  parameter SQ_SIZE       = SQ_ENTRIES;
  parameter LQ_THREAD_MIN = LQ_MIN;
  parameter SQ_THREAD_MIN = SQ_MIN;

  localparam CMT_SLOTS     = DISP_SLOTS;
  localparam SLOT_CNT_W    = 2;
  localparam LQ_INDEX_W    = $clog2(LQ_SIZE);
  localparam SQ_INDEX_W    = $clog2(SQ_SIZE);
  localparam LQ_COUNT_W    = $clog2(LQ_SIZE + 1);
  localparam SQ_COUNT_W    = $clog2(SQ_SIZE + 1);
  localparam LQ_SHARED     = LQ_SIZE - NAS_THREADS * LQ_THREAD_MIN;
  localparam SQ_SHARED     = SQ_SIZE - NAS_THREADS * SQ_THREAD_MIN;
  localparam LQ_HALF       = LQ_THREAD_MIN + LQ_SHARED / 2;
  localparam SQ_HALF       = SQ_THREAD_MIN + SQ_SHARED / 2;
  localparam LOAD_MAX      = LQ_SIZE - LQ_THREAD_MIN;
  localparam STORE_MAX     = SQ_SIZE - SQ_THREAD_MIN;
  localparam RING_INDEX_W  = $clog2((LOAD_MAX > STORE_MAX) ? LOAD_MAX : STORE_MAX);
  localparam RING_TAG_W    = RING_INDEX_W + 1;
  localparam RING_SPAN     = 1 << RING_INDEX_W;
  localparam STORE_COUNT_W = $clog2(STORE_MAX + 1);

  input wire                                clk;
  input wire                                rst_n;
  input wire [DISP_SLOTS-1:0]               disp_valid;
  input wire [DISP_SLOTS*TID_W-1:0]         disp_thread;
  input wire [DISP_SLOTS*KIND_W-1:0]        disp_kind;
  input wire [NAS_THREADS-1:0]              disp_ready;
  input wire [NAS_THREADS*ROOM_W-1:0]       disp_lq_room;
  input wire [NAS_THREADS*ROOM_W-1:0]       disp_sq_room;
  input wire [DISP_SLOTS-1:0]               disp_resp_valid;
  input wire [DISP_SLOTS*LQ_INDEX_W-1:0]      disp_resp_lq_idx;
  input wire [DISP_SLOTS*SQ_INDEX_W-1:0]      disp_resp_sq_idx;
  input wire [CMT_SLOTS-1:0]                cmt_valid;
  input wire [CMT_SLOTS*TID_W-1:0]          cmt_thread;
  input wire                                flush_valid;
  input wire [TID_W-1:0]                    flush_thread;
  input wire [ROB_TAG_W-1:0]                flush_rob_tag;
  input wire [LQ_SIZE-1:0]               lq_flush_kill;
  input wire [SQ_SIZE-1:0]               sq_flush_kill;
  input wire                                sq_free;
  input wire [TID_W-1:0]                    sq_free_thread;
  input wire [SQ_INDEX_W-1:0]                 sq_free_idx;
  input wire                                pred_hold_req;
  input wire [NAS_THREADS-1:0]              pred_train_pending;
  input wire [NAS_THREADS-1:0]              sq_flush_busy;
  input wire [NAS_THREADS-1:0]              amo_disp_ready;
  input wire [DISP_SLOTS-1:0]               alloc_accept_d0;
  input wire [DISP_SLOTS-1:0]               alloc_lq_wr_d0;
  input wire [DISP_SLOTS*LQ_INDEX_W-1:0]      alloc_lq_idx_d0;
  input wire [DISP_SLOTS*RING_TAG_W-1:0]         alloc_load_tag_d0;
  input wire [DISP_SLOTS-1:0]               alloc_sq_wr_d0;
  input wire [DISP_SLOTS*SQ_INDEX_W-1:0]      alloc_sq_idx_d0;
  input wire [DISP_SLOTS*RING_TAG_W-1:0]         alloc_store_tag_d0;
  input wire [DISP_SLOTS*STORE_COUNT_W-1:0]        alloc_store_count_d0;
  input wire [CMT_SLOTS-1:0]                alloc_lq_commit;
  input wire [CMT_SLOTS*LQ_INDEX_W-1:0]       alloc_lq_commit_idx;
  input wire                                alloc_sq_commit;
  input wire [SQ_INDEX_W-1:0]                 alloc_sq_commit_idx;
  input wire [NAS_THREADS*RING_TAG_W-1:0]        alloc_sq_head_tag;
  input wire                                alloc_flush_f1;
  input wire [TID_W-1:0]                    alloc_flush_thread_f1;
  input wire [ROB_TAG_W-1:0]                alloc_flush_rob_tag_f1;
  input wire                                alloc_hold_ack;
  input wire [LQ_SIZE-1:0]               lq_free_q;
  input wire [SQ_SIZE-1:0]               sq_free_q;
  input wire [NAS_THREADS*LQ_COUNT_W-1:0]     lq_count_q;
  input wire [NAS_THREADS*SQ_COUNT_W-1:0]     sq_count_q;
  input wire [NAS_THREADS*RING_TAG_W-1:0]        load_head_q;
  input wire [NAS_THREADS*RING_TAG_W-1:0]        load_tail_q;
  input wire [NAS_THREADS*RING_TAG_W-1:0]        store_head_q;
  input wire [NAS_THREADS*RING_TAG_W-1:0]        store_commit_q;
  input wire [NAS_THREADS*RING_TAG_W-1:0]        store_tail_q;
  input wire [NAS_THREADS*RING_SPAN*LQ_INDEX_W-1:0] load_ring_q;
  input wire [NAS_THREADS*RING_SPAN*SQ_INDEX_W-1:0] store_ring_q;
  input wire [NAS_THREADS*CMT_SLOTS*LQ_INDEX_W-1:0] load_head_entry_q;
  input wire [NAS_THREADS*SQ_INDEX_W-1:0]     store_commit_entry_q;
  input wire [NAS_THREADS-1:0]              ready_q;
  input wire [NAS_THREADS*SLOT_CNT_W-1:0]   lq_alloc_count;
  input wire [NAS_THREADS*SLOT_CNT_W-1:0]   sq_alloc_count;
  input wire [NAS_THREADS*ROOM_W-1:0]       lq_room;
  input wire [NAS_THREADS*ROOM_W-1:0]       sq_room;
  input wire                                cmt_store0;
  input wire                                cmt_store1_raw;
  input wire [NAS_THREADS-1:0]              store_commit_one;
  input wire                                sq_drained_q;
  input wire [SQ_INDEX_W-1:0]               sq_drained_idx_q;

  // Loop bound held in a variable, so the simulator keeps the loops rolled
  int loop_span = RING_SPAN;

  // ===========================================================================
  // Shadow views
  // ===========================================================================
  // Every live ring position of both threads is mapped back to its entry.
  // The union must equal the allocated set, and the number of live positions
  // must equal its size, so no entry is leaked, duplicated or shared. An SQ
  // entry drained in the previous cycle is held out of the free list for one
  // more cycle, so it counts as allocated and unmapped.
  logic [SQ_SIZE-1:0] sq_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_held_q <= '0;
    end else begin
      sq_held_q <= sq_free ? (SQ_SIZE'(1) << sq_free_idx) : '0;
    end
  end

  logic [LQ_SIZE-1:0] lq_mapped;
  logic [SQ_SIZE-1:0] sq_mapped;
  logic [LQ_SIZE-1:0] lq_mapped_flushed;
  logic [SQ_SIZE-1:0] sq_mapped_flushed;
  int unsigned           lq_live;
  int unsigned           sq_live;
  int unsigned           lq_used;
  int unsigned           sq_used;
  logic                  head_entry_error;
  logic                  lq_suffix_error;
  logic                  sq_suffix_error;
  logic                  count_error;
  logic                  reserve_error;

  function automatic int unsigned tag_dist(input logic [RING_TAG_W-1:0] younger,
                                           input logic [RING_TAG_W-1:0] older);
    logic [RING_TAG_W-1:0] diff;
    diff = younger - older;
    return int'(diff);
  endfunction

  function automatic int unsigned at_least(input int unsigned value, input int unsigned floor);
    return (value < floor) ? floor : value;
  endfunction

  always_comb begin
    logic [RING_TAG_W-1:0]  pos;
    logic [LQ_INDEX_W-1:0] lq_entry;
    logic [SQ_INDEX_W-1:0] sq_entry;
    logic              seen_kill;
    int unsigned       span;

    pos              = '0;
    lq_entry         = '0;
    sq_entry         = '0;
    lq_mapped        = '0;
    sq_mapped        = '0;
    lq_mapped_flushed = '0;
    sq_mapped_flushed = '0;
    lq_live          = 0;
    sq_live          = 0;
    lq_used          = $countones(~lq_free_q);
    sq_used          = $countones(~sq_free_q & ~sq_held_q);
    head_entry_error = 1'b0;
    lq_suffix_error  = 1'b0;
    sq_suffix_error  = 1'b0;
    count_error      = 1'b0;
    reserve_error    = 1'b0;

    for (int t = 0; t < NAS_THREADS; t++) begin
      // loads, oldest first
      span      = tag_dist(load_tail_q[t*RING_TAG_W+:RING_TAG_W], load_head_q[t*RING_TAG_W+:RING_TAG_W]);
      seen_kill = 1'b0;
      if (span != 32'(lq_count_q[t*LQ_COUNT_W+:LQ_COUNT_W])) count_error = 1'b1;
      if (span > LQ_SIZE - LQ_THREAD_MIN) count_error = 1'b1;
      for (int k = 0; k < loop_span; k++) begin
        if (k < span) begin
          pos      = load_head_q[t*RING_TAG_W+:RING_TAG_W] + RING_TAG_W'(k);
          lq_entry = load_ring_q[(t*RING_SPAN+int'(pos[RING_INDEX_W-1:0]))*LQ_INDEX_W+:LQ_INDEX_W];
          lq_mapped[lq_entry] = 1'b1;
          lq_live++;
          if (k < CMT_SLOTS &&
              load_head_entry_q[(t*CMT_SLOTS+k)*LQ_INDEX_W+:LQ_INDEX_W] != lq_entry) begin
            head_entry_error = 1'b1;
          end
          if (alloc_flush_f1 && int'(alloc_flush_thread_f1) == t) begin
            lq_mapped_flushed[lq_entry] = 1'b1;
            if (seen_kill && !lq_flush_kill[lq_entry]) lq_suffix_error = 1'b1;
            seen_kill = seen_kill | lq_flush_kill[lq_entry];
          end
        end
      end

      // stores, oldest first; committed ones are never killed
      span      = tag_dist(store_tail_q[t*RING_TAG_W+:RING_TAG_W], store_head_q[t*RING_TAG_W+:RING_TAG_W]);
      seen_kill = 1'b0;
      if (span != 32'(sq_count_q[t*SQ_COUNT_W+:SQ_COUNT_W])) count_error = 1'b1;
      if (span > SQ_SIZE - SQ_THREAD_MIN) count_error = 1'b1;
      if (tag_dist(store_commit_q[t*RING_TAG_W+:RING_TAG_W], store_head_q[t*RING_TAG_W+:RING_TAG_W]) > span) begin
        count_error = 1'b1;
      end
      for (int k = 0; k < loop_span; k++) begin
        if (k < span) begin
          pos      = store_head_q[t*RING_TAG_W+:RING_TAG_W] + RING_TAG_W'(k);
          sq_entry = store_ring_q[(t*RING_SPAN+int'(pos[RING_INDEX_W-1:0]))*SQ_INDEX_W+:SQ_INDEX_W];
          sq_mapped[sq_entry] = 1'b1;
          sq_live++;
          if (pos == store_commit_q[t*RING_TAG_W+:RING_TAG_W] &&
              store_commit_entry_q[t*SQ_INDEX_W+:SQ_INDEX_W] != sq_entry) begin
            head_entry_error = 1'b1;
          end
          if (alloc_flush_f1 && int'(alloc_flush_thread_f1) == t) begin
            sq_mapped_flushed[sq_entry] = 1'b1;
            if (seen_kill && !sq_flush_kill[sq_entry]) sq_suffix_error = 1'b1;
            if (sq_flush_kill[sq_entry] &&
                tag_dist(pos, store_head_q[t*RING_TAG_W+:RING_TAG_W]) <
                tag_dist(store_commit_q[t*RING_TAG_W+:RING_TAG_W], store_head_q[t*RING_TAG_W+:RING_TAG_W])) begin
              sq_suffix_error = 1'b1;
            end
            seen_kill = seen_kill | sq_flush_kill[sq_entry];
          end
        end
      end
    end

    // each thread keeps its minimum: max(c0, MIN) + max(c1, MIN) <= entries
    if (at_least(32'(lq_count_q[0+:LQ_COUNT_W]), LQ_THREAD_MIN) +
        at_least(32'(lq_count_q[LQ_COUNT_W+:LQ_COUNT_W]), LQ_THREAD_MIN)
        > LQ_SIZE) begin
      reserve_error = 1'b1;
    end
    if (at_least(32'(sq_count_q[0+:SQ_COUNT_W]), SQ_THREAD_MIN) +
        at_least(32'(sq_count_q[SQ_COUNT_W+:SQ_COUNT_W]), SQ_THREAD_MIN)
        > SQ_SIZE) begin
      reserve_error = 1'b1;
    end
  end

  // ===========================================================================
  // Free lists, counts and rings
  // ===========================================================================
  a_lq_no_leak: assert property (@(posedge clk) disable iff (!rst_n)
      lq_mapped == ~lq_free_q && lq_live == lq_used &&
      lq_used == 32'(lq_count_q[0+:LQ_COUNT_W]) + 32'(lq_count_q[LQ_COUNT_W+:LQ_COUNT_W]));
  a_sq_no_leak: assert property (@(posedge clk) disable iff (!rst_n)
      (sq_mapped | sq_held_q) == ~sq_free_q && (sq_mapped & sq_held_q) == '0 &&
      sq_live == sq_used &&
      sq_used == 32'(sq_count_q[0+:SQ_COUNT_W]) + 32'(sq_count_q[SQ_COUNT_W+:SQ_COUNT_W]));
  a_counts: assert property (@(posedge clk) disable iff (!rst_n) !count_error);
  a_reserve: assert property (@(posedge clk) disable iff (!rst_n) !reserve_error);
  a_head_entries: assert property (@(posedge clk) disable iff (!rst_n) !head_entry_error);
  a_head_tag: assert property (@(posedge clk) disable iff (!rst_n)
      alloc_sq_head_tag == store_head_q);

  // ===========================================================================
  // Dispatch room
  // ===========================================================================
  // Offered room is judged against the state seen in the same cycle. Room
  // from the unused minimum comes first and the rest is pool. The pool parts
  // of both threads must fit the free pool, and both rooms the free entries.
  logic [NAS_THREADS*LQ_COUNT_W-1:0] prev_lq_count_q;
  logic [NAS_THREADS*LQ_COUNT_W-1:0] prev_sq_count_q;
  logic                            prev_valid_q;
  logic [NAS_THREADS-1:0]          prev_lq_contend_q;
  logic [NAS_THREADS-1:0]          prev_sq_contend_q;
  int unsigned                     lq_since_q [NAS_THREADS];
  int unsigned                     sq_since_q [NAS_THREADS];
  logic [NAS_THREADS-1:0]          lq_counted;
  logic [NAS_THREADS-1:0]          sq_counted;
  logic [NAS_THREADS-1:0]          lq_contend;
  logic [NAS_THREADS-1:0]          sq_contend;
  int unsigned                     lq_room_pool;
  int unsigned                     sq_room_pool;
  int unsigned                     lq_pool_free;
  int unsigned                     sq_pool_free;
  int unsigned                     lq_room_sum;
  int unsigned                     sq_room_sum;

  function automatic int unsigned room_of(input logic [NAS_THREADS*ROOM_W-1:0] room,
                                          input int thread);
    return int'(room[thread*ROOM_W+:ROOM_W]);
  endfunction

  function automatic int unsigned unused_min(input int unsigned count, input int unsigned minimum);
    return (count < minimum) ? minimum - count : 0;
  endfunction

  function automatic int unsigned pool_held(input int unsigned count, input int unsigned minimum);
    return (count > minimum) ? count - minimum : 0;
  endfunction

  function automatic int unsigned room_floor(input logic [NAS_THREADS*LQ_COUNT_W-1:0] counts,
                                             input int thread, input int unsigned minimum,
                                             input int unsigned pool);
    int unsigned own;
    int unsigned free;
    int unsigned floor;
    own   = unused_min(int'(counts[thread*LQ_COUNT_W+:LQ_COUNT_W]), minimum);
    free  = pool - pool_held(int'(counts[0+:LQ_COUNT_W]), minimum) -
        pool_held(int'(counts[LQ_COUNT_W+:LQ_COUNT_W]), minimum);
    own   = (own > 2) ? 2 : own;
    free  = (free > 4) ? 4 : free;
    floor = own + free / 2;
    return (floor > 2) ? 2 : floor;
  endfunction

  // A thread at half the queue or more beside a contending thread below half
  function automatic bit at_half_capped(input logic [NAS_THREADS*LQ_COUNT_W-1:0] counts,
                                        input logic [NAS_THREADS-1:0] contend, input int thread,
                                        input int unsigned half);
    return int'(counts[thread*LQ_COUNT_W+:LQ_COUNT_W]) >= half && contend[1-thread] &&
        int'(counts[(1-thread)*LQ_COUNT_W+:LQ_COUNT_W]) < half;
  endfunction

  // Ops of a thread presented for one queue: an LR counts as a load, an SC
  // or AMO as a store
  function automatic int unsigned presented(input int thread, input bit store_queue);
    int unsigned count;
    logic [DISP_SLOTS-1:0]        valid;
    logic [DISP_SLOTS*TID_W-1:0]  threads;
    logic [DISP_SLOTS*KIND_W-1:0] kinds;
    logic [KIND_W-1:0]            kind;
    bit                           takes;
    valid   = $sampled(disp_valid);
    threads = $sampled(disp_thread);
    kinds   = $sampled(disp_kind);
    count   = 0;
    for (int s = 0; s < DISP_SLOTS; s++) begin
      kind  = kinds[s*KIND_W+:KIND_W];
      takes = store_queue ? (kind == KIND_STORE || kind == KIND_SC || kind == KIND_AMO) :
                            (kind == KIND_LOAD || kind == KIND_LR);
      if (valid[s] && int'(threads[s*TID_W+:TID_W]) == thread && takes) begin
        count++;
      end
    end
    return count;
  endfunction

  always_comb begin
    lq_room_pool = 0;
    sq_room_pool = 0;
    lq_room_sum  = 0;
    sq_room_sum  = 0;
    lq_pool_free = LQ_SHARED;
    sq_pool_free = SQ_SHARED;
    for (int t = 0; t < NAS_THREADS; t++) begin
      int unsigned lq_count;
      int unsigned sq_count;
      int unsigned lq_offer;
      int unsigned sq_offer;
      lq_count     = int'(lq_count_q[t*LQ_COUNT_W+:LQ_COUNT_W]);
      sq_count     = int'(sq_count_q[t*SQ_COUNT_W+:SQ_COUNT_W]);
      lq_offer     = room_of(disp_lq_room, t);
      sq_offer     = room_of(disp_sq_room, t);
      lq_room_sum  += lq_offer;
      sq_room_sum  += sq_offer;
      lq_pool_free -= pool_held(lq_count, LQ_THREAD_MIN);
      sq_pool_free -= pool_held(sq_count, SQ_THREAD_MIN);
      if (lq_offer > unused_min(lq_count, LQ_THREAD_MIN)) begin
        lq_room_pool += lq_offer - unused_min(lq_count, LQ_THREAD_MIN);
      end
      if (sq_offer > unused_min(sq_count, SQ_THREAD_MIN)) begin
        sq_room_pool += sq_offer - unused_min(sq_count, SQ_THREAD_MIN);
      end
    end
  end

  // A take counts when it leaves the thread at its minimum less one or more.
  // A thread contends in the room worked out in a cycle when it makes a
  // counted take of the queue in that cycle or made one in the 127 before.
  // The counters hold the cycles since the last counted take, up to the
  // window.
  always_comb begin
    for (int t = 0; t < NAS_THREADS; t++) begin
      lq_counted[t] = lq_alloc_count[t*SLOT_CNT_W+:SLOT_CNT_W] != '0 &&
          int'(lq_count_q[t*LQ_COUNT_W+:LQ_COUNT_W]) +
          int'(lq_alloc_count[t*SLOT_CNT_W+:SLOT_CNT_W]) >= LQ_THREAD_MIN - 1;
      sq_counted[t] = sq_alloc_count[t*SLOT_CNT_W+:SLOT_CNT_W] != '0 &&
          int'(sq_count_q[t*SQ_COUNT_W+:SQ_COUNT_W]) +
          int'(sq_alloc_count[t*SLOT_CNT_W+:SLOT_CNT_W]) >= SQ_THREAD_MIN - 1;
      lq_contend[t] = lq_counted[t] || lq_since_q[t] < CONTEND_CYCLES;
      sq_contend[t] = sq_counted[t] || sq_since_q[t] < CONTEND_CYCLES;
    end
  end

  // counts and contention after the allocations of the previous cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q      <= 1'b0;
      prev_lq_count_q   <= '0;
      prev_sq_count_q   <= '0;
      prev_lq_contend_q <= '0;
      prev_sq_contend_q <= '0;
      for (int t = 0; t < NAS_THREADS; t++) begin
        lq_since_q[t] <= CONTEND_CYCLES;
        sq_since_q[t] <= CONTEND_CYCLES;
      end
    end else begin
      prev_valid_q      <= 1'b1;
      prev_lq_contend_q <= lq_contend;
      prev_sq_contend_q <= sq_contend;
      for (int t = 0; t < NAS_THREADS; t++) begin
        lq_since_q[t] <= lq_counted[t] ? 1 :
            (lq_since_q[t] < CONTEND_CYCLES) ? lq_since_q[t] + 1 : CONTEND_CYCLES;
        sq_since_q[t] <= sq_counted[t] ? 1 :
            (sq_since_q[t] < CONTEND_CYCLES) ? sq_since_q[t] + 1 : CONTEND_CYCLES;
        prev_lq_count_q[t*LQ_COUNT_W+:LQ_COUNT_W] <= lq_count_q[t*LQ_COUNT_W+:LQ_COUNT_W] +
            LQ_COUNT_W'(lq_alloc_count[t*SLOT_CNT_W+:SLOT_CNT_W]);
        prev_sq_count_q[t*LQ_COUNT_W+:LQ_COUNT_W] <= LQ_COUNT_W'(sq_count_q[t*SQ_COUNT_W+:SQ_COUNT_W]) +
            LQ_COUNT_W'(sq_alloc_count[t*SLOT_CNT_W+:SLOT_CNT_W]);
      end
    end
  end

  a_lq_room_pool: assert property (@(posedge clk) disable iff (!rst_n)
      lq_room_pool <= lq_pool_free);
  a_sq_room_pool: assert property (@(posedge clk) disable iff (!rst_n)
      sq_room_pool <= sq_pool_free);
  a_lq_room_free: assert property (@(posedge clk) disable iff (!rst_n)
      lq_room_sum <= $countones(lq_free_q));
  a_sq_room_free: assert property (@(posedge clk) disable iff (!rst_n)
      sq_room_sum <= $countones(sq_free_q));

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  // Flops are reset at the first edge when the reset starts low without a
  // falling edge, so that edge is not checked.
  logic past_first_edge_q;

  initial past_first_edge_q = 1'b0;

  always @(posedge clk) past_first_edge_q <= 1'b1;

  a_ready_low_in_reset: assert property (@(posedge clk)
      past_first_edge_q && !rst_n |-> disp_ready == '0);
  a_hold_ack: assert property (@(posedge clk) disable iff (!rst_n)
      alloc_hold_ack == $past(pred_hold_req));
  a_hold_blocks: assert property (@(posedge clk) disable iff (!rst_n)
      alloc_hold_ack |-> ready_q == '0 && alloc_accept_d0 == '0);

  genvar slot;
  genvar thread;
  generate
    for (thread = 0; thread < NAS_THREADS; thread++) begin : g_thread
      a_ready_next: assert property (@(posedge clk) disable iff (!rst_n)
          $past(rst_n) |->
          ready_q[thread] == $past(!pred_hold_req && !(flush_valid && flush_thread == thread) &&
                                   !pred_train_pending[thread] && !sq_flush_busy[thread]));
      a_ready_out: assert property (@(posedge clk) disable iff (!rst_n)
          disp_ready[thread] ==
          (ready_q[thread] && amo_disp_ready[thread] && !sq_flush_busy[thread]));
      a_ready_amo: assert property (@(posedge clk) disable iff (!rst_n)
          !amo_disp_ready[thread] |-> !disp_ready[thread]);
      a_train_hold: assert property (@(posedge clk) disable iff (!rst_n)
          pred_train_pending[thread] |=>
          !disp_ready[thread] && room_of(disp_lq_room, thread) == 0 &&
          room_of(disp_sq_room, thread) == 0);
      a_flush_busy: assert property (@(posedge clk) disable iff (!rst_n)
          sq_flush_busy[thread] |->
          !disp_ready[thread] && room_of(disp_lq_room, thread) == 0 &&
          room_of(disp_sq_room, thread) == 0);
      a_room_blocked: assert property (@(posedge clk) disable iff (!rst_n)
          !ready_q[thread] |-> room_of(lq_room, thread) == 0 && room_of(sq_room, thread) == 0);
      a_room_code: assert property (@(posedge clk) disable iff (!rst_n)
          lq_room[thread*ROOM_W+:ROOM_W] != 2'd3 && sq_room[thread*ROOM_W+:ROOM_W] != 2'd3);

      // The floor is worked out from the previous cycle's counts after its
      // allocations: the unused minimum up to two, plus half the free pool
      // that is left. A thread at half the queue or more is offered no pool
      // entry while the other thread contends below half, and its unused
      // minimum is zero then, so the floor is only claimed for a thread
      // that is not capped. The other thread's floor still holds, because
      // a capped thread needs nothing from the pool.
      a_lq_room_floor: assert property (@(posedge clk) disable iff (!rst_n)
          prev_valid_q && ready_q[thread] &&
          !at_half_capped(prev_lq_count_q, prev_lq_contend_q, thread, LQ_HALF) |->
          room_of(lq_room, thread) >= room_floor(prev_lq_count_q, thread, LQ_THREAD_MIN, LQ_SHARED));
      a_sq_room_floor: assert property (@(posedge clk) disable iff (!rst_n)
          prev_valid_q && ready_q[thread] &&
          !at_half_capped(prev_sq_count_q, prev_sq_contend_q, thread, SQ_HALF) |->
          room_of(sq_room, thread) >= room_floor(prev_sq_count_q, thread, SQ_THREAD_MIN, SQ_SHARED));

      // Dispatch presents no more loads or stores of a thread than its room
      m_lq_room_obeyed: assume property (@(posedge clk) disable iff (!rst_n)
          presented(thread, 1'b0) <= room_of(disp_lq_room, thread));
      m_sq_room_obeyed: assume property (@(posedge clk) disable iff (!rst_n)
          presented(thread, 1'b1) <= room_of(disp_sq_room, thread));
      a_ready_after_flush: assert property (@(posedge clk) disable iff (!rst_n)
          flush_valid && flush_thread == thread |=> !ready_q[thread]);
      a_no_alloc_in_f1: assert property (@(posedge clk) disable iff (!rst_n)
          alloc_flush_f1 && alloc_flush_thread_f1 == thread |-> !ready_q[thread]);
    end

    for (slot = 0; slot < DISP_SLOTS; slot++) begin : g_slot
      a_accept_all: assert property (@(posedge clk) disable iff (!rst_n)
          disp_valid[slot] && disp_ready[disp_thread[slot*TID_W+:TID_W]] &&
          !(flush_valid && flush_thread == disp_thread[slot*TID_W+:TID_W]) |->
          alloc_accept_d0[slot]);
      a_accept_ready: assert property (@(posedge clk) disable iff (!rst_n)
          alloc_accept_d0[slot] |->
          disp_valid[slot] && disp_ready[disp_thread[slot*TID_W+:TID_W]] &&
          !(flush_valid && flush_thread == disp_thread[slot*TID_W+:TID_W]));
      a_wr_accepted: assert property (@(posedge clk) disable iff (!rst_n)
          (alloc_lq_wr_d0[slot] || alloc_sq_wr_d0[slot]) |-> alloc_accept_d0[slot]);
      a_lq_one_kind: assert property (@(posedge clk) disable iff (!rst_n)
          !(alloc_lq_wr_d0[slot] && alloc_sq_wr_d0[slot]));
      a_lq_take_free: assert property (@(posedge clk) disable iff (!rst_n)
          alloc_lq_wr_d0[slot] |-> lq_free_q[alloc_lq_idx_d0[slot*LQ_INDEX_W+:LQ_INDEX_W]]);
      a_sq_take_free: assert property (@(posedge clk) disable iff (!rst_n)
          alloc_sq_wr_d0[slot] |->
          alloc_sq_idx_d0[slot*SQ_INDEX_W+:SQ_INDEX_W] < SQ_SIZE &&
          sq_free_q[alloc_sq_idx_d0[slot*SQ_INDEX_W+:SQ_INDEX_W]]);
      a_store_count: assert property (@(posedge clk) disable iff (!rst_n)
          alloc_lq_wr_d0[slot] |->
          alloc_store_count_d0[slot*STORE_COUNT_W+:STORE_COUNT_W] <= SQ_SIZE - SQ_THREAD_MIN);
      a_resp: assert property (@(posedge clk) disable iff (!rst_n)
          alloc_accept_d0[slot] |=> disp_resp_valid[slot] &&
          (!$past(alloc_lq_wr_d0[slot]) ||
           disp_resp_lq_idx[slot*LQ_INDEX_W+:LQ_INDEX_W] ==
           $past(alloc_lq_idx_d0[slot*LQ_INDEX_W+:LQ_INDEX_W])) &&
          (!$past(alloc_sq_wr_d0[slot]) ||
           disp_resp_sq_idx[slot*SQ_INDEX_W+:SQ_INDEX_W] ==
           $past(alloc_sq_idx_d0[slot*SQ_INDEX_W+:SQ_INDEX_W])));
      a_resp_only: assert property (@(posedge clk) disable iff (!rst_n)
          disp_resp_valid[slot] |-> $past(alloc_accept_d0[slot]));
      a_commit_allocated: assert property (@(posedge clk) disable iff (!rst_n)
          alloc_lq_commit[slot] |->
          !lq_free_q[alloc_lq_commit_idx[slot*LQ_INDEX_W+:LQ_INDEX_W]] &&
          !(alloc_flush_f1 && lq_flush_kill[alloc_lq_commit_idx[slot*LQ_INDEX_W+:LQ_INDEX_W]]));
      a_commit_slot_valid: assert property (@(posedge clk) disable iff (!rst_n)
          alloc_lq_commit[slot] |-> cmt_valid[slot]);
    end
  endgenerate

  a_lq_two_distinct: assert property (@(posedge clk) disable iff (!rst_n)
      &alloc_lq_wr_d0 |-> alloc_lq_idx_d0[0+:LQ_INDEX_W] != alloc_lq_idx_d0[LQ_INDEX_W+:LQ_INDEX_W]);
  a_sq_two_distinct: assert property (@(posedge clk) disable iff (!rst_n)
      &alloc_sq_wr_d0 |-> alloc_sq_idx_d0[0+:SQ_INDEX_W] != alloc_sq_idx_d0[SQ_INDEX_W+:SQ_INDEX_W]);
  a_slot1_tags: assert property (@(posedge clk) disable iff (!rst_n)
      &alloc_accept_d0 && disp_thread[0+:TID_W] == disp_thread[TID_W+:TID_W] |->
      alloc_load_tag_d0[RING_TAG_W+:RING_TAG_W] == alloc_load_tag_d0[0+:RING_TAG_W] + RING_TAG_W'(alloc_lq_wr_d0[0]) &&
      alloc_store_tag_d0[RING_TAG_W+:RING_TAG_W] == alloc_store_tag_d0[0+:RING_TAG_W] + RING_TAG_W'(alloc_sq_wr_d0[0]));

  // ===========================================================================
  // Commit, drain and flush
  // ===========================================================================
  a_lq_commit_distinct: assert property (@(posedge clk) disable iff (!rst_n)
      &alloc_lq_commit |->
      alloc_lq_commit_idx[0+:LQ_INDEX_W] != alloc_lq_commit_idx[LQ_INDEX_W+:LQ_INDEX_W]);
  a_one_store_commit: assert property (@(posedge clk) disable iff (!rst_n)
      !(cmt_store0 && cmt_store1_raw));
  a_sq_commit_allocated: assert property (@(posedge clk) disable iff (!rst_n)
      alloc_sq_commit |-> !sq_free_q[alloc_sq_commit_idx]);
  a_drain_in_order: assert property (@(posedge clk) disable iff (!rst_n)
      sq_free |->
      !sq_free_q[sq_free_idx] &&
      store_head_q[sq_free_thread*RING_TAG_W+:RING_TAG_W] !=
      store_commit_q[sq_free_thread*RING_TAG_W+:RING_TAG_W] &&
      store_ring_q[(int'(sq_free_thread) * RING_SPAN +
                    int'(store_head_q[sq_free_thread*RING_TAG_W+:RING_INDEX_W]))*SQ_INDEX_W+:SQ_INDEX_W] ==
      sq_free_idx);
  a_flush_reg: assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> alloc_flush_f1 == $past(flush_valid) &&
      (!alloc_flush_f1 || (alloc_flush_thread_f1 == $past(flush_thread) &&
                           alloc_flush_rob_tag_f1 == $past(flush_rob_tag))));
  a_kill_only_f1: assert property (@(posedge clk) disable iff (!rst_n)
      !alloc_flush_f1 |-> lq_flush_kill == '0 && sq_flush_kill == '0);
  a_kill_allocated: assert property (@(posedge clk) disable iff (!rst_n)
      (lq_flush_kill & lq_free_q) == '0 && (sq_flush_kill & sq_free_q) == '0);
  a_lq_kill_suffix: assert property (@(posedge clk) disable iff (!rst_n) !lq_suffix_error);
  a_sq_kill_suffix: assert property (@(posedge clk) disable iff (!rst_n) !sq_suffix_error);
  a_kill_thread: assert property (@(posedge clk) disable iff (!rst_n)
      alloc_flush_f1 |->
      (lq_flush_kill & ~lq_mapped_flushed) == '0 && (sq_flush_kill & ~sq_mapped_flushed) == '0);

  // ===========================================================================
  // Held entries in program order
  // ===========================================================================
  // The checker keeps its own record of each thread's loads and stores,
  // oldest first, from the entries given, committed, drained and killed. The
  // first stores of a thread are committed. These properties are the ones of
  // the free-list proof, checked here at full size.
  localparam LOAD_N_W  = $clog2(LOAD_MAX + 1);
  localparam STORE_N_W = $clog2(STORE_MAX + 1);

  logic [NAS_THREADS-1:0][LOAD_MAX-1:0][LQ_INDEX_W-1:0]  lq_order_q;
  logic [NAS_THREADS-1:0][LOAD_N_W-1:0]                  lq_n_q;
  logic [NAS_THREADS-1:0][STORE_MAX-1:0][SQ_INDEX_W-1:0] sq_order_q;
  logic [NAS_THREADS-1:0][STORE_N_W-1:0]                 sq_n_q;
  logic [NAS_THREADS-1:0][STORE_N_W-1:0]                 sq_done_q;
  logic [NAS_THREADS-1:0][LOAD_MAX-1:0][LQ_INDEX_W-1:0]  lq_order_next;
  logic [NAS_THREADS-1:0][LOAD_N_W-1:0]                  lq_n_next;
  logic [NAS_THREADS-1:0][STORE_MAX-1:0][SQ_INDEX_W-1:0] sq_order_next;
  logic [NAS_THREADS-1:0][STORE_N_W-1:0]                 sq_n_next;
  logic [NAS_THREADS-1:0][STORE_N_W-1:0]                 sq_done_next;
  logic [LQ_SIZE-1:0]                                    lq_owned;
  logic [SQ_SIZE-1:0]                                    sq_owned;
  logic [NAS_THREADS-1:0][1:0]                           lq_done_now;
  logic [NAS_THREADS-1:0][1:0]                           lq_given;
  logic [NAS_THREADS-1:0][1:0]                           sq_given;
  logic [CMT_SLOTS-1:0][LQ_INDEX_W-1:0]                  lq_commit_expect;
  logic [CMT_SLOTS-1:0]                                  lq_commit_there;
  logic [NAS_THREADS-1:0]                                shadow_error;
  logic [NAS_THREADS-1:0]                                drain_error;

  always_comb begin
    lq_owned         = '0;
    sq_owned         = '0;
    lq_done_now      = '0;
    lq_given         = '0;
    sq_given         = '0;
    lq_commit_expect = '0;
    lq_commit_there  = '0;
    shadow_error     = '0;
    drain_error      = '0;
    lq_order_next    = lq_order_q;
    sq_order_next    = sq_order_q;
    lq_n_next        = lq_n_q;
    sq_n_next        = sq_n_q;
    sq_done_next     = sq_done_q;

    for (int t = 0; t < NAS_THREADS; t++) begin
      logic          kill_here;
      logic          drain_here;
      int unsigned   lq_cut;
      int unsigned   sq_cut;
      kill_here  = alloc_flush_f1 && int'(alloc_flush_thread_f1) == t;
      drain_here = sq_free && int'(sq_free_thread) == t;
      lq_cut     = int'(lq_n_q[t]);
      sq_cut     = int'(sq_n_q[t]);

      // held entries, and the first killed position of the flushed thread
      for (int k = 0; k < LOAD_MAX; k++) begin
        if (k < int'(lq_n_q[t])) begin
          lq_owned[lq_order_q[t][k]] = 1'b1;
          if (kill_here && lq_flush_kill[lq_order_q[t][k]] && lq_cut == int'(lq_n_q[t])) lq_cut = k;
        end
      end
      for (int k = 0; k < STORE_MAX; k++) begin
        if (k < int'(sq_n_q[t])) begin
          sq_owned[sq_order_q[t][k]] = 1'b1;
          if (kill_here && sq_flush_kill[sq_order_q[t][k]] && sq_cut == int'(sq_n_q[t])) sq_cut = k;
        end
      end

      // load commits take the oldest loads, slot 0 first
      for (int s = 0; s < CMT_SLOTS; s++) begin
        if (alloc_lq_commit[s] && int'(cmt_thread[s*TID_W+:TID_W]) == t) begin
          lq_commit_expect[s] = lq_order_q[t][lq_done_now[t]];
          lq_commit_there[s]  = int'(lq_done_now[t]) < int'(lq_n_q[t]);
          lq_done_now[t]      = lq_done_now[t] + 2'd1;
        end
        if (alloc_lq_wr_d0[s] && int'(disp_thread[s*TID_W+:TID_W]) == t) lq_given[t] = lq_given[t] + 2'd1;
        if (alloc_sq_wr_d0[s] && int'(disp_thread[s*TID_W+:TID_W]) == t) sq_given[t] = sq_given[t] + 2'd1;
      end
      if (lq_cut < int'(lq_done_now[t]) || sq_cut < int'(sq_done_q[t]) + int'(store_commit_one[t])) begin
        shadow_error[t] = 1'b1;
      end
      if (drain_here && (sq_done_q[t] == '0 || sq_free_idx != sq_order_q[t][0])) drain_error[t] = 1'b1;

      // loads: commits leave the front, a kill cuts the back, new loads join
      for (int k = 0; k < LOAD_MAX; k++) begin
        if (k + int'(lq_done_now[t]) < LOAD_MAX) lq_order_next[t][k] = lq_order_q[t][k+int'(lq_done_now[t])];
      end
      lq_n_next[t] = LOAD_N_W'(lq_cut) - LOAD_N_W'(lq_done_now[t]);
      for (int s = 0; s < DISP_SLOTS; s++) begin
        if (alloc_lq_wr_d0[s] && int'(disp_thread[s*TID_W+:TID_W]) == t && int'(lq_n_next[t]) < LOAD_MAX) begin
          lq_order_next[t][lq_n_next[t]] = alloc_lq_idx_d0[s*LQ_INDEX_W+:LQ_INDEX_W];
          lq_n_next[t] = lq_n_next[t] + LOAD_N_W'(1);
        end
      end

      // stores: a drain leaves the front, commits move the done count, a kill
      // cuts the back, new stores join
      sq_n_next[t] = STORE_N_W'(sq_cut);
      if (drain_here) begin
        for (int k = 0; k + 1 < STORE_MAX; k++) sq_order_next[t][k] = sq_order_q[t][k+1];
        sq_n_next[t] = sq_n_next[t] - STORE_N_W'(1);
      end
      sq_done_next[t] = sq_done_q[t] + STORE_N_W'(store_commit_one[t]) - STORE_N_W'(drain_here);
      for (int s = 0; s < DISP_SLOTS; s++) begin
        if (alloc_sq_wr_d0[s] && int'(disp_thread[s*TID_W+:TID_W]) == t && int'(sq_n_next[t]) < STORE_MAX) begin
          sq_order_next[t][sq_n_next[t]] = alloc_sq_idx_d0[s*SQ_INDEX_W+:SQ_INDEX_W];
          sq_n_next[t] = sq_n_next[t] + STORE_N_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lq_order_q <= '0;
      lq_n_q     <= '0;
      sq_order_q <= '0;
      sq_n_q     <= '0;
      sq_done_q  <= '0;
    end else begin
      lq_order_q <= lq_order_next;
      lq_n_q     <= lq_n_next;
      sq_order_q <= sq_order_next;
      sq_n_q     <= sq_n_next;
      sq_done_q  <= sq_done_next;
    end
  end

  // Loads and stores are given only when not held, committed oldest first,
  // and the free lists hold exactly the entries not held
  a_shadow_kill_after_commit: assert property (@(posedge clk) disable iff (!rst_n) shadow_error == '0);
  a_drain_oldest: assert property (@(posedge clk) disable iff (!rst_n) drain_error == '0);
  a_lq_free_exact: assert property (@(posedge clk) disable iff (!rst_n) lq_free_q == ~lq_owned);
  a_sq_free_exact: assert property (@(posedge clk) disable iff (!rst_n)
      sq_free_q == ~(sq_owned | sq_held_q));
  a_lq_distinct: assert property (@(posedge clk) disable iff (!rst_n)
      $countones(lq_owned) == int'(lq_n_q[0]) + int'(lq_n_q[1]));
  a_sq_distinct: assert property (@(posedge clk) disable iff (!rst_n)
      $countones(sq_owned) == int'(sq_n_q[0]) + int'(sq_n_q[1]) && (sq_owned & sq_held_q) == '0);
  a_drained: assert property (@(posedge clk) disable iff (!rst_n)
      (sq_drained_q ? (SQ_SIZE'(1) << sq_drained_idx_q) : '0) == sq_held_q);
  a_sq_commit_one: assert property (@(posedge clk) disable iff (!rst_n)
      alloc_sq_commit == |store_commit_one && !(&store_commit_one));

  generate
    for (slot = 0; slot < DISP_SLOTS; slot++) begin : g_shadow_slot
      a_lq_give_free: assert property (@(posedge clk) disable iff (!rst_n)
          alloc_lq_wr_d0[slot] |-> !lq_owned[alloc_lq_idx_d0[slot*LQ_INDEX_W+:LQ_INDEX_W]]);
      a_sq_give_free: assert property (@(posedge clk) disable iff (!rst_n)
          alloc_sq_wr_d0[slot] |->
          alloc_sq_idx_d0[slot*SQ_INDEX_W+:SQ_INDEX_W] < SQ_SIZE &&
          !sq_owned[alloc_sq_idx_d0[slot*SQ_INDEX_W+:SQ_INDEX_W]] &&
          !sq_held_q[alloc_sq_idx_d0[slot*SQ_INDEX_W+:SQ_INDEX_W]]);
      a_lq_commit_head: assert property (@(posedge clk) disable iff (!rst_n)
          alloc_lq_commit[slot] |->
          lq_commit_there[slot] &&
          alloc_lq_commit_idx[slot*LQ_INDEX_W+:LQ_INDEX_W] == lq_commit_expect[slot]);
    end

    for (thread = 0; thread < NAS_THREADS; thread++) begin : g_shadow_thread
      a_sq_commit_head: assert property (@(posedge clk) disable iff (!rst_n)
          store_commit_one[thread] |->
          sq_done_q[thread] < sq_n_q[thread] &&
          alloc_sq_commit_idx == sq_order_q[thread][sq_done_q[thread]]);
      a_no_take_in_f1: assert property (@(posedge clk) disable iff (!rst_n)
          alloc_flush_f1 && alloc_flush_thread_f1 == thread |->
          lq_given[thread] == 2'd0 && sq_given[thread] == 2'd0);
      a_lq_count: assert property (@(posedge clk) disable iff (!rst_n)
          int'(lq_count_q[thread*LQ_COUNT_W+:LQ_COUNT_W]) == int'(lq_n_q[thread]) &&
          load_tail_q[thread*RING_TAG_W+:RING_TAG_W] - load_head_q[thread*RING_TAG_W+:RING_TAG_W] ==
          RING_TAG_W'(lq_n_q[thread]) && int'(lq_n_q[thread]) <= LOAD_MAX);
      a_sq_count: assert property (@(posedge clk) disable iff (!rst_n)
          int'(sq_count_q[thread*SQ_COUNT_W+:SQ_COUNT_W]) == int'(sq_n_q[thread]) &&
          store_tail_q[thread*RING_TAG_W+:RING_TAG_W] - store_head_q[thread*RING_TAG_W+:RING_TAG_W] ==
          RING_TAG_W'(sq_n_q[thread]) &&
          store_commit_q[thread*RING_TAG_W+:RING_TAG_W] - store_head_q[thread*RING_TAG_W+:RING_TAG_W] ==
          RING_TAG_W'(sq_done_q[thread]) &&
          sq_done_q[thread] <= sq_n_q[thread] && int'(sq_n_q[thread]) <= STORE_MAX);
    end
  endgenerate

  // rings and head entries against the record, oldest first
  logic ring_error;

  always_comb begin
    ring_error = 1'b0;
    for (int t = 0; t < NAS_THREADS; t++) begin
      for (int k = 0; k < LOAD_MAX; k++) begin
        logic [RING_INDEX_W-1:0] pos;
        pos = load_head_q[t*RING_TAG_W+:RING_INDEX_W] + RING_INDEX_W'(k);
        if (k < int'(lq_n_q[t])) begin
          if (load_ring_q[(t*RING_SPAN+int'(pos))*LQ_INDEX_W+:LQ_INDEX_W] != lq_order_q[t][k]) ring_error = 1'b1;
          if (k < CMT_SLOTS &&
              load_head_entry_q[(t*CMT_SLOTS+k)*LQ_INDEX_W+:LQ_INDEX_W] != lq_order_q[t][k]) ring_error = 1'b1;
        end
      end
      for (int k = 0; k < STORE_MAX; k++) begin
        logic [RING_INDEX_W-1:0] pos;
        pos = store_head_q[t*RING_TAG_W+:RING_INDEX_W] + RING_INDEX_W'(k);
        if (k < int'(sq_n_q[t])) begin
          if (store_ring_q[(t*RING_SPAN+int'(pos))*SQ_INDEX_W+:SQ_INDEX_W] != sq_order_q[t][k] ||
              int'(sq_order_q[t][k]) >= SQ_SIZE) ring_error = 1'b1;
          if (k == int'(sq_done_q[t]) &&
              store_commit_entry_q[t*SQ_INDEX_W+:SQ_INDEX_W] != sq_order_q[t][k]) ring_error = 1'b1;
        end
      end
    end
  end

  a_ring_order: assert property (@(posedge clk) disable iff (!rst_n) !ring_error);

endmodule


bind nas_alloc nas_alloc_sva #(
    .LQ_SIZE      (LQ_SIZE),
    .SQ_SIZE      (SQ_SIZE),
    .LQ_THREAD_MIN(LQ_THREAD_MIN),
    .SQ_THREAD_MIN(SQ_THREAD_MIN)
) u_sva (
    .*,
    .lq_free_q           (u_free.lq_free_q),
    .sq_free_q           (u_free.sq_free_q),
    .lq_count_q          (u_tags.lq_count_q),
    .sq_count_q          (u_tags.sq_count_q),
    .load_head_q         (u_tags.load_head_q),
    .load_tail_q         (u_tags.load_tail_q),
    .store_head_q        (u_tags.store_head_q),
    .store_commit_q      (u_tags.store_commit_q),
    .store_tail_q        (u_tags.store_tail_q),
    .load_ring_q         (u_tags.load_ring_q),
    .store_ring_q        (u_tags.store_ring_q),
    .load_head_entry_q   (u_tags.load_head_entry_q),
    .store_commit_entry_q(u_tags.store_commit_entry_q),
    .cmt_store0          (u_commit.cmt_store0),
    .cmt_store1_raw      (u_commit.cmt_store1_raw),
    .store_commit_one    (u_commit.store_commit_one),
    .sq_drained_q        (u_free.sq_drained_q),
    .sq_drained_idx_q    (u_free.sq_drained_idx_q)
);
