// =============================================================================
// nas_alloc_lists_formal.sv : proof harness of the allocator free lists
// =============================================================================

module nas_alloc_lists_formal (
    clk,
    rst_n,
    disp_valid,
    disp_thread,
    disp_kind,
    cmt_valid,
    cmt_thread,
    cmt_rob_tag,
    flush_valid,
    flush_thread,
    flush_rob_tag,
    lq_rob_tag,
    sq_rob_tag,
    lq_cut,
    sq_cut,
    sq_free,
    sq_free_thread,
    pred_hold_req,
    pred_train_pending,
    sq_flush_busy,
    amo_disp_ready
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ===========================================================================
  // Proof size
  // ===========================================================================
  localparam LQ_SIZE       = 8;
  localparam SQ_SIZE       = 6;
  localparam LQ_THREAD_MIN = 2;
  localparam SQ_THREAD_MIN = 2;

  localparam CMT_SLOTS     = DISP_SLOTS;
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
  localparam RING_SPAN     = 1 << RING_INDEX_W;
  localparam STORE_COUNT_W = $clog2(STORE_MAX + 1);
  localparam LOAD_N_W      = $clog2(LOAD_MAX + 1);
  localparam STORE_N_W     = $clog2(STORE_MAX + 1);

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire                           clk;
  input wire                           rst_n;
  input wire [DISP_SLOTS-1:0]          disp_valid;
  input wire [DISP_SLOTS*TID_W-1:0]    disp_thread;
  input wire [DISP_SLOTS*KIND_W-1:0]   disp_kind;
  input wire [CMT_SLOTS-1:0]           cmt_valid;
  input wire [CMT_SLOTS*TID_W-1:0]     cmt_thread;
  input wire [CMT_SLOTS*ROB_TAG_W-1:0] cmt_rob_tag;
  input wire                           flush_valid;
  input wire [TID_W-1:0]               flush_thread;
  input wire [ROB_TAG_W-1:0]           flush_rob_tag;
  input wire [LQ_SIZE*ROB_TAG_W-1:0]   lq_rob_tag;
  input wire [SQ_SIZE*ROB_TAG_W-1:0]   sq_rob_tag;
  input wire [LOAD_N_W-1:0]            lq_cut;
  input wire [STORE_N_W-1:0]           sq_cut;
  input wire                           sq_free;
  input wire [TID_W-1:0]               sq_free_thread;
  input wire                           pred_hold_req;
  input wire [NAS_THREADS-1:0]         pred_train_pending;
  input wire [NAS_THREADS-1:0]         sq_flush_busy;
  input wire [NAS_THREADS-1:0]         amo_disp_ready;

  // ===========================================================================
  // Design
  // ===========================================================================
  wire [NAS_THREADS-1:0]              disp_ready;
  wire [NAS_THREADS*ROOM_W-1:0]       disp_lq_room;
  wire [NAS_THREADS*ROOM_W-1:0]       disp_sq_room;
  wire [DISP_SLOTS-1:0]               disp_resp_valid;
  wire [DISP_SLOTS*LQ_INDEX_W-1:0]    disp_resp_lq_idx;
  wire [DISP_SLOTS*SQ_INDEX_W-1:0]    disp_resp_sq_idx;
  wire [LQ_SIZE-1:0]                  lq_flush_kill;
  wire [SQ_SIZE-1:0]                  sq_flush_kill;
  wire [SQ_INDEX_W-1:0]               sq_free_idx;
  wire [DISP_SLOTS-1:0]               alloc_accept_d0;
  wire [DISP_SLOTS-1:0]               alloc_lq_wr_d0;
  wire [DISP_SLOTS*LQ_INDEX_W-1:0]    alloc_lq_idx_d0;
  wire [DISP_SLOTS*RING_TAG_W-1:0]    alloc_load_tag_d0;
  wire [DISP_SLOTS-1:0]               alloc_sq_wr_d0;
  wire [DISP_SLOTS*SQ_INDEX_W-1:0]    alloc_sq_idx_d0;
  wire [DISP_SLOTS*RING_TAG_W-1:0]    alloc_store_tag_d0;
  wire [DISP_SLOTS*STORE_COUNT_W-1:0] alloc_store_count_d0;
  wire [CMT_SLOTS-1:0]                alloc_lq_commit;
  wire [CMT_SLOTS*LQ_INDEX_W-1:0]     alloc_lq_commit_idx;
  wire                                alloc_sq_commit;
  wire [SQ_INDEX_W-1:0]               alloc_sq_commit_idx;
  wire [NAS_THREADS*RING_TAG_W-1:0]   alloc_sq_head_tag;
  wire                                alloc_flush_f1;
  wire [TID_W-1:0]                    alloc_flush_thread_f1;
  wire [ROB_TAG_W-1:0]                alloc_flush_rob_tag_f1;
  wire                                alloc_hold_ack;

  nas_alloc #(
      .LQ_SIZE      (LQ_SIZE),
      .SQ_SIZE      (SQ_SIZE),
      .LQ_THREAD_MIN(LQ_THREAD_MIN),
      .SQ_THREAD_MIN(SQ_THREAD_MIN)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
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
      .pred_train_pending    (pred_train_pending),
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
  // Held entries in program order
  // ===========================================================================
  // Each thread's loads and stores, oldest first, as the harness saw them
  // given, committed, drained and killed. The first stores of a thread are
  // committed. An SQ entry drained in the previous cycle is still held.
  logic [NAS_THREADS-1:0][LOAD_MAX-1:0][LQ_INDEX_W-1:0]  lq_order_q;
  logic [NAS_THREADS-1:0][LOAD_N_W-1:0]                  lq_n_q;
  logic [NAS_THREADS-1:0][STORE_MAX-1:0][SQ_INDEX_W-1:0] sq_order_q;
  logic [NAS_THREADS-1:0][STORE_N_W-1:0]                 sq_n_q;
  logic [NAS_THREADS-1:0][STORE_N_W-1:0]                 sq_done_q;
  logic                                                  held_q;
  logic [SQ_INDEX_W-1:0]                                 held_idx_q;

  logic [NAS_THREADS-1:0][LOAD_MAX-1:0][LQ_INDEX_W-1:0]  lq_order_next;
  logic [NAS_THREADS-1:0][LOAD_N_W-1:0]                  lq_n_next;
  logic [NAS_THREADS-1:0][STORE_MAX-1:0][SQ_INDEX_W-1:0] sq_order_next;
  logic [NAS_THREADS-1:0][STORE_N_W-1:0]                 sq_n_next;
  logic [NAS_THREADS-1:0][STORE_N_W-1:0]                 sq_done_next;

  logic [LQ_SIZE-1:0]                lq_owned;
  logic [SQ_SIZE-1:0]                sq_owned;
  logic [LQ_SIZE-1:0]                lq_kill_mask;
  logic [SQ_SIZE-1:0]                sq_kill_mask;
  logic [NAS_THREADS-1:0][1:0]       lq_done_now;
  logic [NAS_THREADS-1:0][1:0]       lq_given;
  logic [NAS_THREADS-1:0][1:0]       sq_given;
  logic [CMT_SLOTS-1:0][LQ_INDEX_W-1:0] lq_commit_expect;
  logic [CMT_SLOTS-1:0]              lq_commit_there;
  logic [NAS_THREADS-1:0]            store_commit_one;
  logic [NAS_THREADS-1:0]            kill_here;
  logic [NAS_THREADS-1:0]            drain_here;

  assign store_commit_one = u_dut.u_commit.store_commit_one;
  assign lq_flush_kill    = lq_kill_mask;
  assign sq_flush_kill    = sq_kill_mask;
  assign sq_free_idx      = sq_order_q[sq_free_thread][0];

  // oldest uncommitted store of each thread
  logic [NAS_THREADS-1:0][SQ_INDEX_W-1:0] store_next;

  always_comb begin
    store_next = '0;
    for (int t = 0; t < NAS_THREADS; t++) begin
      for (int k = 0; k < STORE_MAX; k++) begin
        if (k == int'(sq_done_q[t])) store_next[t] = sq_order_q[t][k];
      end
    end
  end

  function automatic logic sq_bit(input logic [SQ_SIZE-1:0] bits, input logic [SQ_INDEX_W-1:0] idx);
    logic found;
    found = 1'b0;
    for (int k = 0; k < SQ_SIZE; k++) begin
      if (k == int'(idx)) found = bits[k];
    end
    return found;
  endfunction

  always_comb begin
    lq_owned         = '0;
    sq_owned         = '0;
    lq_kill_mask     = '0;
    sq_kill_mask     = '0;
    lq_done_now      = '0;
    lq_given         = '0;
    sq_given         = '0;
    lq_commit_expect = '0;
    lq_commit_there  = '0;
    lq_order_next    = lq_order_q;
    sq_order_next    = sq_order_q;
    lq_n_next        = lq_n_q;
    sq_n_next        = sq_n_q;
    sq_done_next     = sq_done_q;

    for (int t = 0; t < NAS_THREADS; t++) begin
      kill_here[t]  = alloc_flush_f1 && alloc_flush_thread_f1 == TID_W'(t);
      drain_here[t] = sq_free && sq_free_thread == TID_W'(t);

      // held entries and the killed suffix
      for (int k = 0; k < LOAD_MAX; k++) begin
        if (k < int'(lq_n_q[t])) begin
          lq_owned[lq_order_q[t][k]] = 1'b1;
          if (kill_here[t] && k >= int'(lq_cut)) lq_kill_mask[lq_order_q[t][k]] = 1'b1;
        end
      end
      for (int k = 0; k < STORE_MAX; k++) begin
        if (k < int'(sq_n_q[t])) begin
          sq_owned[sq_order_q[t][k]] = 1'b1;
          if (kill_here[t] && k >= int'(sq_cut)) sq_kill_mask[sq_order_q[t][k]] = 1'b1;
        end
      end

      // load commits take the oldest loads, slot 0 first
      for (int s = 0; s < CMT_SLOTS; s++) begin
        if (alloc_lq_commit[s] && cmt_thread[s*TID_W+:TID_W] == TID_W'(t)) begin
          for (int k = 0; k < CMT_SLOTS; k++) begin
            if (k == int'(lq_done_now[t])) lq_commit_expect[s] = lq_order_q[t][k];
          end
          lq_commit_there[s]  = int'(lq_done_now[t]) < int'(lq_n_q[t]);
          lq_done_now[t]      = lq_done_now[t] + 2'd1;
        end
        if (alloc_lq_wr_d0[s] && disp_thread[s*TID_W+:TID_W] == TID_W'(t)) begin
          lq_given[t] = lq_given[t] + 2'd1;
        end
        if (alloc_sq_wr_d0[s] && disp_thread[s*TID_W+:TID_W] == TID_W'(t)) begin
          sq_given[t] = sq_given[t] + 2'd1;
        end
      end

      // loads: commits leave the front, a kill cuts the back, new loads join
      lq_n_next[t] = kill_here[t] ? lq_cut : lq_n_q[t];
      for (int k = 0; k < LOAD_MAX; k++) begin
        for (int d = 1; d <= CMT_SLOTS; d++) begin
          if (k + d < LOAD_MAX && d == int'(lq_done_now[t])) lq_order_next[t][k] = lq_order_q[t][k+d];
        end
      end
      lq_n_next[t] = lq_n_next[t] - LOAD_N_W'(lq_done_now[t]);
      for (int s = 0; s < DISP_SLOTS; s++) begin
        if (alloc_lq_wr_d0[s] && disp_thread[s*TID_W+:TID_W] == TID_W'(t)) begin
          for (int k = 0; k < LOAD_MAX; k++) begin
            if (k == int'(lq_n_next[t])) lq_order_next[t][k] = alloc_lq_idx_d0[s*LQ_INDEX_W+:LQ_INDEX_W];
          end
          lq_n_next[t] = lq_n_next[t] + LOAD_N_W'(1);
        end
      end

      // stores: a drain leaves the front, commits move the done count, a kill
      // cuts the back, new stores join
      sq_n_next[t] = kill_here[t] ? sq_cut : sq_n_q[t];
      if (drain_here[t]) begin
        for (int k = 0; k + 1 < STORE_MAX; k++) sq_order_next[t][k] = sq_order_q[t][k+1];
        sq_n_next[t] = sq_n_next[t] - STORE_N_W'(1);
      end
      sq_done_next[t] = sq_done_q[t] + STORE_N_W'(store_commit_one[t]) - STORE_N_W'(drain_here[t]);
      for (int s = 0; s < DISP_SLOTS; s++) begin
        if (alloc_sq_wr_d0[s] && disp_thread[s*TID_W+:TID_W] == TID_W'(t)) begin
          for (int k = 0; k < STORE_MAX; k++) begin
            if (k == int'(sq_n_next[t])) sq_order_next[t][k] = alloc_sq_idx_d0[s*SQ_INDEX_W+:SQ_INDEX_W];
          end
          sq_n_next[t] = sq_n_next[t] + STORE_N_W'(1);
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lq_order_q <= '0;
      lq_n_q     <= '0;
      sq_order_q <= '0;
      sq_n_q     <= '0;
      sq_done_q  <= '0;
      held_q     <= 1'b0;
      held_idx_q <= '0;
    end else begin
      lq_order_q <= lq_order_next;
      lq_n_q     <= lq_n_next;
      sq_order_q <= sq_order_next;
      sq_n_q     <= sq_n_next;
      sq_done_q  <= sq_done_next;
      held_q     <= sq_free;
      held_idx_q <= sq_free_idx;
    end
  end

  // ===========================================================================
  // Input assumptions
  // ===========================================================================
  // Dispatch stays within the room of each thread. A flush removes the
  // youngest loads and stores of its thread, never a committed store and
  // never an op committed in the same cycle. Only a committed store drains,
  // the oldest of its thread first.
  reg started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  function automatic int presented(input int thread, input bit store_queue);
    int count;
    count = 0;
    for (int s = 0; s < DISP_SLOTS; s++) begin
      if (disp_valid[s] && int'(disp_thread[s*TID_W+:TID_W]) == thread) begin
        if (store_queue ? (disp_kind[s*KIND_W+:KIND_W] == KIND_STORE ||
                           disp_kind[s*KIND_W+:KIND_W] == KIND_SC ||
                           disp_kind[s*KIND_W+:KIND_W] == KIND_AMO) :
                          (disp_kind[s*KIND_W+:KIND_W] == KIND_LOAD ||
                           disp_kind[s*KIND_W+:KIND_W] == KIND_LR)) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  always @(*) begin
    if (!started_q) assume (!rst_n);
    for (int t = 0; t < NAS_THREADS; t++) begin
      assume (presented(t, 1'b0) <= int'(disp_lq_room[t*ROOM_W+:ROOM_W]));
      assume (presented(t, 1'b1) <= int'(disp_sq_room[t*ROOM_W+:ROOM_W]));
      if (kill_here[t]) begin
        assume (LOAD_N_W'(lq_done_now[t]) <= lq_cut && lq_cut <= lq_n_q[t]);
        assume (sq_done_q[t] + STORE_N_W'(store_commit_one[t]) <= sq_cut && sq_cut <= sq_n_q[t]);
      end
      if (drain_here[t]) assume (sq_done_q[t] != '0);
    end
  end

  // ===========================================================================
  // Entries given, committed and free
  // ===========================================================================
  function automatic int ones(input logic [LQ_SIZE-1:0] bits);
    int count;
    count = 0;
    for (int k = 0; k < LQ_SIZE; k++) count += int'(bits[k]);
    return count;
  endfunction

  for (genvar s = 0; s < DISP_SLOTS; s++) begin : g_slot
    wire [LQ_INDEX_W-1:0] lq_idx     = alloc_lq_idx_d0[s*LQ_INDEX_W+:LQ_INDEX_W];
    wire [SQ_INDEX_W-1:0] sq_idx     = alloc_sq_idx_d0[s*SQ_INDEX_W+:SQ_INDEX_W];
    wire [LQ_INDEX_W-1:0] commit_idx = alloc_lq_commit_idx[s*LQ_INDEX_W+:LQ_INDEX_W];

    always @(*) begin
      if (rst_n && alloc_lq_wr_d0[s]) begin
        a_lq_give_free : assert (!lq_owned[lq_idx]);
      end
      if (rst_n && alloc_sq_wr_d0[s]) begin
        a_sq_give_free : assert (int'(sq_idx) < SQ_SIZE && !sq_bit(sq_owned, sq_idx) &&
                                 !(held_q && held_idx_q == sq_idx));
      end
      if (rst_n && alloc_lq_commit[s]) begin
        a_lq_commit_head : assert (lq_commit_there[s] && commit_idx == lq_commit_expect[s]);
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      if (&alloc_lq_wr_d0) begin
        a_lq_give_two : assert (alloc_lq_idx_d0[0+:LQ_INDEX_W] != alloc_lq_idx_d0[LQ_INDEX_W+:LQ_INDEX_W]);
      end
      if (&alloc_sq_wr_d0) begin
        a_sq_give_two : assert (alloc_sq_idx_d0[0+:SQ_INDEX_W] != alloc_sq_idx_d0[SQ_INDEX_W+:SQ_INDEX_W]);
      end
      a_sq_commit_one : assert (alloc_sq_commit == |store_commit_one && !(&store_commit_one));
      a_lq_free_exact : assert (u_dut.u_free.lq_free_q == ~lq_owned);
      a_sq_free_exact : assert (u_dut.u_free.sq_free_q == ~(sq_owned | (SQ_SIZE'(held_q) << held_idx_q)));
      a_lq_distinct : assert (ones(lq_owned) == int'(lq_n_q[0]) + int'(lq_n_q[1]));
      a_sq_distinct : assert (ones(LQ_SIZE'(sq_owned)) == int'(sq_n_q[0]) + int'(sq_n_q[1]) &&
                              !(held_q && (sq_bit(sq_owned, held_idx_q) || int'(held_idx_q) >= SQ_SIZE)));
      a_drained : assert (u_dut.u_free.sq_drained_q == held_q &&
                          u_dut.u_free.sq_drained_idx_q == held_idx_q);
    end
  end

  // ===========================================================================
  // Counts, rings and head entries
  // ===========================================================================
  // The allocator's own record of each thread matches the harness: counts,
  // tag distances, ring contents from the head and the flopped head entries.
  for (genvar t = 0; t < NAS_THREADS; t++) begin : g_thread
    wire [RING_TAG_W-1:0] load_head    = u_dut.u_tags.load_head_q[t*RING_TAG_W+:RING_TAG_W];
    wire [RING_TAG_W-1:0] load_tail    = u_dut.u_tags.load_tail_q[t*RING_TAG_W+:RING_TAG_W];
    wire [RING_TAG_W-1:0] store_head   = u_dut.u_tags.store_head_q[t*RING_TAG_W+:RING_TAG_W];
    wire [RING_TAG_W-1:0] store_commit = u_dut.u_tags.store_commit_q[t*RING_TAG_W+:RING_TAG_W];
    wire [RING_TAG_W-1:0] store_tail   = u_dut.u_tags.store_tail_q[t*RING_TAG_W+:RING_TAG_W];
    wire [LQ_COUNT_W-1:0] lq_count     = u_dut.u_tags.lq_count_q[t*LQ_COUNT_W+:LQ_COUNT_W];
    wire [SQ_COUNT_W-1:0] sq_count     = u_dut.u_tags.sq_count_q[t*SQ_COUNT_W+:SQ_COUNT_W];

    always @(*) begin
      if (rst_n) begin
        if (store_commit_one[t]) begin
          a_sq_commit_head : assert (sq_done_q[t] < sq_n_q[t] && alloc_sq_commit_idx == store_next[t]);
        end
        if (kill_here[t]) begin
          a_no_alloc_in_f1 : assert (lq_given[t] == 2'd0 && sq_given[t] == 2'd0);
          a_ready_in_f1 : assert (!u_dut.ready_q[t]);
        end
        a_lq_count : assert (int'(lq_count) == int'(lq_n_q[t]) &&
                             load_tail - load_head == RING_TAG_W'(lq_n_q[t]) &&
                             int'(lq_n_q[t]) <= LOAD_MAX);
        a_sq_count : assert (int'(sq_count) == int'(sq_n_q[t]) &&
                             store_tail - store_head == RING_TAG_W'(sq_n_q[t]) &&
                             store_commit - store_head == RING_TAG_W'(sq_done_q[t]) &&
                             sq_done_q[t] <= sq_n_q[t] && int'(sq_n_q[t]) <= STORE_MAX);
      end
    end

    for (genvar k = 0; k < LOAD_MAX; k++) begin : g_load
      wire [RING_INDEX_W-1:0] pos = load_head[RING_INDEX_W-1:0] + RING_INDEX_W'(k);
      logic [LQ_INDEX_W-1:0]  ring_entry;

      always @(*) begin
        ring_entry = '0;
        for (int p = 0; p < RING_SPAN; p++) begin
          if (p == int'(pos)) ring_entry = u_dut.u_tags.load_ring_q[(t*RING_SPAN+p)*LQ_INDEX_W+:LQ_INDEX_W];
        end
      end

      always @(*) begin
        if (rst_n && k < int'(lq_n_q[t])) begin
          a_lq_ring : assert (ring_entry == lq_order_q[t][k]);
        end
      end

      if (k < CMT_SLOTS) begin : g_head
        always @(*) begin
          if (rst_n && k < int'(lq_n_q[t])) begin
            a_lq_head_entry : assert (
                u_dut.u_tags.load_head_entry_q[(t*CMT_SLOTS+k)*LQ_INDEX_W+:LQ_INDEX_W] ==
                lq_order_q[t][k]);
          end
        end
      end
    end

    for (genvar k = 0; k < STORE_MAX; k++) begin : g_store
      wire [RING_INDEX_W-1:0] pos = store_head[RING_INDEX_W-1:0] + RING_INDEX_W'(k);
      logic [SQ_INDEX_W-1:0]  ring_entry;

      always @(*) begin
        ring_entry = '0;
        for (int p = 0; p < RING_SPAN; p++) begin
          if (p == int'(pos)) ring_entry = u_dut.u_tags.store_ring_q[(t*RING_SPAN+p)*SQ_INDEX_W+:SQ_INDEX_W];
        end
      end

      always @(*) begin
        if (rst_n && k < int'(sq_n_q[t])) begin
          a_sq_ring : assert (ring_entry == sq_order_q[t][k] && int'(sq_order_q[t][k]) < SQ_SIZE);
          if (k == int'(sq_done_q[t])) begin
            a_sq_head_entry : assert (
                u_dut.u_tags.store_commit_entry_q[t*SQ_INDEX_W+:SQ_INDEX_W] == sq_order_q[t][k]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Minimums and room
  // ===========================================================================
  // Neither thread ever holds entries of the other's minimum. A ready thread
  // that is not capped is offered at least its unused minimum up to two plus
  // half the free pool up to four, worked out from the previous cycle's
  // counts after its allocations, and room never exceeds the free entries or
  // the free pool.
  localparam WINDOW_CYCLES = 128;
  localparam WINDOW_W      = $clog2(WINDOW_CYCLES);
  localparam LQ_HALF       = LQ_THREAD_MIN + LQ_SHARED / 2;
  localparam SQ_HALF       = SQ_THREAD_MIN + SQ_SHARED / 2;

  logic [NAS_THREADS-1:0][LOAD_N_W-1:0]  lq_prev_q;
  logic [NAS_THREADS-1:0][STORE_N_W-1:0] sq_prev_q;
  logic                                  prev_valid_q;
  logic [NAS_THREADS-1:0][WINDOW_W-1:0]  lq_contend_q;
  logic [NAS_THREADS-1:0][WINDOW_W-1:0]  sq_contend_q;
  logic [NAS_THREADS-1:0]                lq_contend_prev_q;
  logic [NAS_THREADS-1:0]                sq_contend_prev_q;
  logic [NAS_THREADS-1:0]                lq_counted;
  logic [NAS_THREADS-1:0]                sq_counted;
  logic [NAS_THREADS-1:0]                lq_contending;
  logic [NAS_THREADS-1:0]                sq_contending;

  // A thread contends for a queue in the room worked out in a cycle when it
  // makes a counted take in that cycle or made one in the 127 before, which
  // the countdown covers. A take counts when the thread holds at least its
  // minimum less one after it (1 of each queue at this size).
  function automatic logic [WINDOW_W-1:0] contend_next(input logic [WINDOW_W-1:0] left,
                                                       input logic              counted);
    if (counted) return WINDOW_W'(WINDOW_CYCLES - 1);
    if (left != '0) return left - 1'b1;
    return left;
  endfunction

  always_comb begin
    for (int t = 0; t < NAS_THREADS; t++) begin
      lq_counted[t]    = (lq_given[t] != '0) &&
          (int'(lq_n_q[t]) + int'(lq_given[t]) >= LQ_THREAD_MIN - 1);
      sq_counted[t]    = (sq_given[t] != '0) &&
          (int'(sq_n_q[t]) + int'(sq_given[t]) >= SQ_THREAD_MIN - 1);
      lq_contending[t] = lq_counted[t] || (lq_contend_q[t] != '0);
      sq_contending[t] = sq_counted[t] || (sq_contend_q[t] != '0);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lq_prev_q         <= '0;
      sq_prev_q         <= '0;
      prev_valid_q      <= 1'b0;
      lq_contend_q      <= '0;
      sq_contend_q      <= '0;
      lq_contend_prev_q <= '0;
      sq_contend_prev_q <= '0;
    end else begin
      prev_valid_q      <= 1'b1;
      lq_contend_prev_q <= lq_contending;
      sq_contend_prev_q <= sq_contending;
      for (int t = 0; t < NAS_THREADS; t++) begin
        lq_prev_q[t]    <= lq_n_q[t] + LOAD_N_W'(lq_given[t]);
        sq_prev_q[t]    <= sq_n_q[t] + STORE_N_W'(sq_given[t]);
        lq_contend_q[t] <= contend_next(lq_contend_q[t], lq_counted[t]);
        sq_contend_q[t] <= contend_next(sq_contend_q[t], sq_counted[t]);
      end
    end
  end

  // The window of the allocator is not a parameter of the unit, so it stays
  // at 128 here. The induction of depth 1 needs the countdowns of both room
  // units, read by name, to equal those of the harness.
  always @(*) begin
    if (rst_n) begin
      a_lq_contend : assert (u_dut.u_room_lq.contend_q == lq_contend_q);
      a_sq_contend : assert (u_dut.u_room_sq.contend_q == sq_contend_q);
    end
  end

  function automatic int at_least(input int value, input int floor);
    return (value < floor) ? floor : value;
  endfunction

  function automatic int unused_min(input int count, input int minimum);
    return (count < minimum) ? minimum - count : 0;
  endfunction

  function automatic int pool_held(input int count, input int minimum);
    return (count > minimum) ? count - minimum : 0;
  endfunction

  function automatic logic capped(input int own_count, input int other_count,
                                  input logic other_contends, input int half);
    return (own_count >= half) && (other_count < half) && other_contends;
  endfunction

  function automatic int room_floor(input int own_count, input int other_count, input int minimum,
                                    input int pool);
    int own;
    int free;
    int floor;
    own   = unused_min(own_count, minimum);
    free  = pool - pool_held(own_count, minimum) - pool_held(other_count, minimum);
    own   = (own > 2) ? 2 : own;
    free  = (free > 4) ? 4 : free;
    floor = own + free / 2;
    return (floor > 2) ? 2 : floor;
  endfunction

  always @(*) begin
    if (rst_n) begin
      int lq_room_sum;
      int sq_room_sum;
      int lq_room_pool;
      int sq_room_pool;
      int lq_pool_free;
      int sq_pool_free;
      lq_room_sum  = 0;
      sq_room_sum  = 0;
      lq_room_pool = 0;
      sq_room_pool = 0;
      lq_pool_free = LQ_SHARED;
      sq_pool_free = SQ_SHARED;

      a_lq_reserve : assert (
          at_least(int'(lq_n_q[0]), LQ_THREAD_MIN) + at_least(int'(lq_n_q[1]), LQ_THREAD_MIN) <= LQ_SIZE);
      a_sq_reserve : assert (
          at_least(int'(sq_n_q[0]), SQ_THREAD_MIN) + at_least(int'(sq_n_q[1]), SQ_THREAD_MIN) <= SQ_SIZE);

      for (int t = 0; t < NAS_THREADS; t++) begin
        int lq_offer;
        int sq_offer;
        lq_offer      = int'(disp_lq_room[t*ROOM_W+:ROOM_W]);
        sq_offer      = int'(disp_sq_room[t*ROOM_W+:ROOM_W]);
        lq_room_sum  += lq_offer;
        sq_room_sum  += sq_offer;
        lq_pool_free -= pool_held(int'(lq_n_q[t]), LQ_THREAD_MIN);
        sq_pool_free -= pool_held(int'(sq_n_q[t]), SQ_THREAD_MIN);
        if (lq_offer > unused_min(int'(lq_n_q[t]), LQ_THREAD_MIN)) begin
          lq_room_pool += lq_offer - unused_min(int'(lq_n_q[t]), LQ_THREAD_MIN);
        end
        if (sq_offer > unused_min(int'(sq_n_q[t]), SQ_THREAD_MIN)) begin
          sq_room_pool += sq_offer - unused_min(int'(sq_n_q[t]), SQ_THREAD_MIN);
        end
      end

      a_lq_room_free : assert (lq_room_sum <= LQ_SIZE - int'(lq_n_q[0]) - int'(lq_n_q[1]));
      a_sq_room_free : assert (sq_room_sum <= SQ_SIZE - int'(sq_n_q[0]) - int'(sq_n_q[1]) - int'(held_q));
      a_lq_room_pool : assert (lq_room_pool <= lq_pool_free);
      a_sq_room_pool : assert (sq_room_pool <= sq_pool_free);
    end
  end

  for (genvar t = 0; t < NAS_THREADS; t++) begin : g_floor
    wire [ROOM_W-1:0] lq_offer = disp_lq_room[t*ROOM_W+:ROOM_W];
    wire [ROOM_W-1:0] sq_offer = disp_sq_room[t*ROOM_W+:ROOM_W];

    wire lq_capped = capped(int'(lq_prev_q[t]), int'(lq_prev_q[1-t]), lq_contend_prev_q[1-t],
                            LQ_HALF);
    wire sq_capped = capped(int'(sq_prev_q[t]), int'(sq_prev_q[1-t]), sq_contend_prev_q[1-t],
                            SQ_HALF);

    always @(*) begin
      if (rst_n && prev_valid_q && disp_ready[t]) begin
        if (!lq_capped) begin
          a_lq_room_floor : assert (int'(lq_offer) >= room_floor(
              int'(lq_prev_q[t]), int'(lq_prev_q[1-t]), LQ_THREAD_MIN, LQ_SHARED));
        end
        if (!sq_capped) begin
          a_sq_room_floor : assert (int'(sq_offer) >= room_floor(
              int'(sq_prev_q[t]), int'(sq_prev_q[1-t]), SQ_THREAD_MIN, SQ_SHARED));
        end
      end
    end
  end

endmodule
