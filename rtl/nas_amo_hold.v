// =============================================================================
// nas_amo_hold.v : loads held behind atomics, fences and LR
// =============================================================================

module nas_amo_hold (
    clk,
    rst_n,
    disp_thread,
    disp_kind,
    disp_aq,
    alloc_accept_d0,
    alloc_lq_wr_d0,
    alloc_lq_idx_d0,
    alloc_flush_f1,
    alloc_flush_thread_f1,
    head_valid,
    head_rob_tag,
    drained,
    lq_valid,
    lq_thread,
    lq_rob_tag,
    lq_flush_kill,
    ldp_res_valid_c3,
    ldp_res_idx_c3,
    ldp_res_kind_c3,
    sq_hold_kill,
    sq_finish,
    fence_hold,
    hold_lr,
    amo_load_hold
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
  input  wire [DISP_SLOTS-1:0]               disp_aq;
  input  wire [DISP_SLOTS-1:0]               alloc_accept_d0;
  input  wire [DISP_SLOTS-1:0]               alloc_lq_wr_d0;
  input  wire [DISP_SLOTS*LQ_IDX_W-1:0]      alloc_lq_idx_d0;
  input  wire                                alloc_flush_f1;
  input  wire [TID_W-1:0]                    alloc_flush_thread_f1;

  // ROB head and older stores
  input  wire [NAS_THREADS-1:0]              head_valid;
  input  wire [NAS_THREADS*ROB_TAG_W-1:0]    head_rob_tag;
  input  wire [NAS_THREADS-1:0]              drained;

  // load queue and load pipe outcomes
  input  wire [LQ_ENTRIES-1:0]               lq_valid;
  input  wire [LQ_ENTRIES*TID_W-1:0]         lq_thread;
  input  wire [LQ_ENTRIES*ROB_TAG_W-1:0]     lq_rob_tag;
  input  wire [LQ_ENTRIES-1:0]               lq_flush_kill;
  input  wire [LD_PIPES-1:0]                 ldp_res_valid_c3;
  input  wire [LD_PIPES*LQ_IDX_W-1:0]        ldp_res_idx_c3;
  input  wire [LD_PIPES*RES_KIND_W-1:0]      ldp_res_kind_c3;

  // SC and AMO holds
  input  wire [SQ_ENTRIES-1:0]               sq_hold_kill;
  input  wire [NAS_THREADS-1:0]              sq_finish;

  // fences
  input  wire [LQ_ENTRIES-1:0]               fence_hold;

  // outputs
  output wire [LQ_ENTRIES-1:0]               hold_lr;
  output wire [LQ_ENTRIES-1:0]               amo_load_hold;

  localparam COUNT_LEVELS = 6;
  localparam COUNT_SPAN   = 1 << COUNT_LEVELS;

  // ===========================================================================
  // Hold ops at dispatch
  // ===========================================================================
  // An AMO, an SC with aq and an LR with aq hold every younger load of their
  // thread. They end in program order at the ROB head, so each thread counts
  // the hold ops dispatched and ended, and a load is held while the count of
  // ended ops is below the count it saw at dispatch.
  wire [DISP_SLOTS-1:0]                      slot_hold;
  wire [DISP_SLOTS-1:0]                      slot_lr;

  genvar slot;
  generate
    for (slot = 0; slot < DISP_SLOTS; slot = slot + 1) begin : g_slot
      wire [KIND_W-1:0] kind = disp_kind[slot*KIND_W+:KIND_W];

      assign slot_hold[slot] = alloc_accept_d0[slot] &&
                               ((kind == KIND_AMO) ||
                                (((kind == KIND_SC) || (kind == KIND_LR)) && disp_aq[slot]));
      assign slot_lr[slot]   = (kind == KIND_LR);
    end
  endgenerate

  wire                                       same_thread;

  assign same_thread = (disp_thread[0+:TID_W] == disp_thread[TID_W+:TID_W]);

  // ===========================================================================
  // Kill count of the registered flush
  // ===========================================================================
  wire [LQ_ENTRIES-1:0]                      lq_pend;
  wire [COUNT_LEVELS:0]                      lq_kill_count;
  wire [COUNT_LEVELS:0]                      sq_kill_count;
  wire [HOLD_SEQ_W-1:0]                      kill_count;

  nas_alloc_count #(
      .LEVELS(COUNT_LEVELS)
  ) u_count_lq (
      .bits (lq_pend & lq_flush_kill),
      .count(lq_kill_count)
  );

  nas_alloc_count #(
      .LEVELS(COUNT_LEVELS)
  ) u_count_sq (
      .bits ({{(COUNT_SPAN - SQ_ENTRIES) {1'b0}}, sq_hold_kill}),
      .count(sq_kill_count)
  );

  // a thread holds at most 84 hold ops, so the sum fits the count width
  assign kill_count = lq_kill_count + sq_kill_count;

  // ===========================================================================
  // LR.aq ends at its outcome
  // ===========================================================================
  reg  [LQ_ENTRIES-1:0]                      lr_end;

  always @(*) begin : p_lr_end
    integer p;
    integer i;
    reg     [RES_KIND_W-1:0] kind;
    lr_end = {LQ_ENTRIES{1'b0}};
    for (p = 0; p < LD_PIPES; p = p + 1) begin
      kind = ldp_res_kind_c3[p*RES_KIND_W+:RES_KIND_W];
      for (i = 0; i < LQ_ENTRIES; i = i + 1) begin
        if (ldp_res_valid_c3[p] && (ldp_res_idx_c3[p*LQ_IDX_W+:LQ_IDX_W] == i[LQ_IDX_W-1:0]) &&
            ((kind == RES_BOUND) || (kind == RES_TRAP))) begin
          lr_end[i] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Counts per thread
  // ===========================================================================
  wire [NAS_THREADS*HOLD_SEQ_W-1:0]          disp_count;
  wire [NAS_THREADS*HOLD_SEQ_W-1:0]          done_count;
  wire [NAS_THREADS-1:0]                     lr_finish;

  genvar thread;
  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_thread
      localparam [TID_W-1:0] THREAD_ID = thread;

      reg  [HOLD_SEQ_W-1:0]                  disp_q;
      reg  [HOLD_SEQ_W-1:0]                  done_q;

      wire                                   take0;
      wire                                   take1;
      wire                                   flush_here;
      wire [LQ_ENTRIES-1:0]                  mine;

      genvar entry;
      for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin : g_mine
        assign mine[entry] = (lq_thread[entry*TID_W+:TID_W] == THREAD_ID);
      end

      assign take0      = slot_hold[0] && (disp_thread[0+:TID_W] == THREAD_ID);
      assign take1      = slot_hold[1] && (disp_thread[TID_W+:TID_W] == THREAD_ID);
      assign flush_here = alloc_flush_f1 && (alloc_flush_thread_f1 == THREAD_ID);

      assign lr_finish[thread] = |(lr_end & lq_pend & mine);

      // the flushed thread dispatches nothing in the flush cycle
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          disp_q <= {HOLD_SEQ_W{1'b0}};
          done_q <= {HOLD_SEQ_W{1'b0}};
        end else begin
          disp_q <= disp_q + {{(HOLD_SEQ_W - 1) {1'b0}}, take0} +
                    {{(HOLD_SEQ_W - 1) {1'b0}}, take1} -
                    (flush_here ? kill_count : {HOLD_SEQ_W{1'b0}});
          done_q <= done_q + {{(HOLD_SEQ_W - 1) {1'b0}}, lr_finish[thread]} +
                    {{(HOLD_SEQ_W - 1) {1'b0}}, sq_finish[thread]};
        end
      end

      assign disp_count[thread*HOLD_SEQ_W+:HOLD_SEQ_W] = disp_q;
      assign done_count[thread*HOLD_SEQ_W+:HOLD_SEQ_W] = done_q;
    end
  endgenerate

  // ===========================================================================
  // Loads
  // ===========================================================================
  wire [TID_W-1:0]                           thread0;
  wire [TID_W-1:0]                           thread1;
  wire [HOLD_SEQ_W-1:0]                      need0;
  wire [HOLD_SEQ_W-1:0]                      need1;

  assign thread0 = disp_thread[0+:TID_W];
  assign thread1 = disp_thread[TID_W+:TID_W];
  assign need0   = disp_count[thread0*HOLD_SEQ_W+:HOLD_SEQ_W];
  assign need1   = disp_count[thread1*HOLD_SEQ_W+:HOLD_SEQ_W] +
                   {{(HOLD_SEQ_W - 1) {1'b0}}, slot_hold[0] && same_thread};

  reg  [LQ_ENTRIES-1:0]                      hold_q;

  genvar entry;
  generate
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin : g_entry
      localparam [LQ_IDX_W-1:0] INDEX = entry;

      reg                                    lr_q;
      reg                                    pend_q;
      reg  [HOLD_SEQ_W-1:0]                  need_q;

      wire                                   alloc0;
      wire                                   alloc1;
      wire [TID_W-1:0]                       own_thread;
      wire                                   at_head;
      wire [HOLD_SEQ_W-1:0]                  seq_gap;
      wire                                   seq_hold;
      wire                                   lr_hold;

      assign alloc0     = alloc_lq_wr_d0[0] && (alloc_lq_idx_d0[0+:LQ_IDX_W] == INDEX);
      assign alloc1     = alloc_lq_wr_d0[1] && (alloc_lq_idx_d0[LQ_IDX_W+:LQ_IDX_W] == INDEX);
      assign own_thread = lq_thread[entry*TID_W+:TID_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lr_q   <= 1'b0;
          pend_q <= 1'b0;
          need_q <= {HOLD_SEQ_W{1'b0}};
        end else if (alloc0) begin
          lr_q   <= slot_lr[0];
          pend_q <= slot_lr[0] && slot_hold[0];
          need_q <= need0;
        end else if (alloc1) begin
          lr_q   <= slot_lr[1];
          pend_q <= slot_lr[1] && slot_hold[1];
          need_q <= need1;
        end else if (lr_end[entry] || lq_flush_kill[entry]) begin
          pend_q <= 1'b0;
        end
      end

      // An LR waits until it is the oldest op of its thread and the older
      // stores have drained.
      assign at_head  = head_valid[own_thread] &&
                        (lq_rob_tag[entry*ROB_TAG_W+:ROB_TAG_W] ==
                         head_rob_tag[own_thread*ROB_TAG_W+:ROB_TAG_W]);
      // Held while the ended count is below the load's count. An LR.aq ends
      // with its own outcome and then counts past itself, which frees it.
      assign seq_gap  = need_q - done_count[own_thread*HOLD_SEQ_W+:HOLD_SEQ_W];
      assign seq_hold = (seq_gap != {HOLD_SEQ_W{1'b0}}) && !seq_gap[HOLD_SEQ_W-1];
      assign lr_hold  = lr_q && !(at_head && drained[own_thread]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hold_q[entry] <= 1'b0;
        end else begin
          hold_q[entry] <= lq_valid[entry] && (seq_hold || lr_hold || fence_hold[entry]);
        end
      end

      assign lq_pend[entry] = pend_q;
      assign hold_lr[entry] = lr_q;
    end
  endgenerate

  assign amo_load_hold = hold_q;

endmodule
