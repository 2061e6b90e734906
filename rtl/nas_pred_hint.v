// =============================================================================
// nas_pred_hint.v : predictor writes of filter-wait hints
// =============================================================================

module nas_pred_hint (
    clk,
    rst_n,
    lq_wait_hint_valid,
    lq_wait_hint_thread,
    lq_wait_hint_pred_idx,
    lq_wait_hint_dist,
    csr_train_enable,
    epoch_bump,
    alloc_lq_wr_d0,
    train_idle,
    lq_train_valid,
    train_write,
    train_idx,
    ram_rdata0,
    hint_entry_valid,
    hint_read,
    hint_write,
    hint_idx,
    hint_word
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                             clk;
  input  wire                             rst_n;

  // hints from the LQ, at most one per thread
  input  wire [LD_PIPES-1:0]              lq_wait_hint_valid;
  input  wire [LD_PIPES*TID_W-1:0]        lq_wait_hint_thread;
  input  wire [LD_PIPES*PRED_IDX_W-1:0]   lq_wait_hint_pred_idx;
  input  wire [LD_PIPES*DIST_W-1:0]       lq_wait_hint_dist;

  // registers and epoch
  input  wire                             csr_train_enable;
  input  wire                             epoch_bump;

  // table users
  input  wire [DISP_SLOTS-1:0]            alloc_lq_wr_d0;
  input  wire                             train_idle;
  input  wire                             lq_train_valid;
  input  wire                             train_write;
  input  wire [PRED_IDX_W-1:0]            train_idx;

  // word read from copy 0 and the valid flop of hint_idx
  input  wire [PRED_WORD_W-1:0]           ram_rdata0;
  input  wire                             hint_entry_valid;

  // table access
  output wire                             hint_read;
  output wire                             hint_write;
  output wire [PRED_IDX_W-1:0]            hint_idx;
  output wire [PRED_WORD_W-1:0]           hint_word;

  // ===========================================================================
  // Fields and states
  // ===========================================================================
  localparam WORD_THREAD_BIT = VEC_W;

  localparam HINT_STATE_W = 2;
  localparam [HINT_STATE_W-1:0] HINT_IDLE   = 2'd0;
  localparam [HINT_STATE_W-1:0] HINT_DECIDE = 2'd1;
  localparam [HINT_STATE_W-1:0] HINT_WRITE  = 2'd2;

  // ===========================================================================
  // Arrivals
  // ===========================================================================
  // Lane 0 is taken first when both lanes carry a hint of one thread. A hint
  // that training could not keep is dropped here, and so is every hint that
  // meets an epoch bump, because its bit predates the clear.
  reg  [NAS_THREADS-1:0]            arrive;
  reg  [NAS_THREADS*PRED_IDX_W-1:0] arrive_idx;
  reg  [NAS_THREADS*DIST_W-1:0]     arrive_dist;
  wire [NAS_THREADS-1:0]            arrive_keep;
  integer                           arrive_thread;
  integer                           arrive_lane;

  always @(*) begin
    arrive      = {NAS_THREADS{1'b0}};
    arrive_idx  = {(NAS_THREADS * PRED_IDX_W) {1'b0}};
    arrive_dist = {(NAS_THREADS * DIST_W) {1'b0}};
    for (arrive_thread = 0; arrive_thread < NAS_THREADS; arrive_thread = arrive_thread + 1) begin
      for (arrive_lane = LD_PIPES - 1; arrive_lane >= 0; arrive_lane = arrive_lane - 1) begin
        if (lq_wait_hint_valid[arrive_lane] &&
            (lq_wait_hint_thread[arrive_lane*TID_W+:TID_W] == arrive_thread[TID_W-1:0])) begin
          arrive[arrive_thread] = 1'b1;
          arrive_idx[arrive_thread*PRED_IDX_W+:PRED_IDX_W] =
              lq_wait_hint_pred_idx[arrive_lane*PRED_IDX_W+:PRED_IDX_W];
          arrive_dist[arrive_thread*DIST_W+:DIST_W] =
              lq_wait_hint_dist[arrive_lane*DIST_W+:DIST_W];
        end
      end
    end
  end

  genvar thread;
  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_keep
      assign arrive_keep[thread] = arrive[thread] && csr_train_enable && !epoch_bump &&
                                   (arrive_dist[thread*DIST_W+:DIST_W] < VEC_W);
    end
  endgenerate

  // ===========================================================================
  // Pending hint per thread
  // ===========================================================================
  // A newer hint of the thread replaces the pending one. The slot is emptied
  // when the engine reads the hint's entry, so a hint that arrives during a
  // write waits behind it instead of cancelling it. A flush leaves the slot
  // alone, because a hint is predictor content and names no op.
  reg  [NAS_THREADS-1:0]            pend_valid_q;
  reg  [NAS_THREADS*PRED_IDX_W-1:0] pend_idx_q;
  reg  [NAS_THREADS*DIST_W-1:0]     pend_dist_q;
  reg  [TID_W-1:0]                  turn_q;
  wire [TID_W-1:0]                  turn_other;
  wire [TID_W-1:0]                  pick_thread;
  wire [NAS_THREADS-1:0]            take;

  // threads take turns when both wait
  assign turn_other  = ~turn_q;
  assign pick_thread = pend_valid_q[turn_q] ? turn_q : turn_other;

  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_pend
      localparam [TID_W-1:0] THREAD_ID = thread;

      assign take[thread] = hint_read && (pick_thread == THREAD_ID);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_valid_q[thread] <= 1'b0;
        end else begin
          pend_valid_q[thread] <= !epoch_bump &&
                                  (arrive_keep[thread] || (pend_valid_q[thread] && !take[thread]));
        end
      end

      always @(posedge clk) begin
        if (arrive_keep[thread]) begin
          pend_idx_q[thread*PRED_IDX_W+:PRED_IDX_W] <= arrive_idx[thread*PRED_IDX_W+:PRED_IDX_W];
          pend_dist_q[thread*DIST_W+:DIST_W]        <= arrive_dist[thread*DIST_W+:DIST_W];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= {TID_W{1'b0}};
    end else if (hint_read) begin
      turn_q <= ~pick_thread;
    end
  end

  // ===========================================================================
  // Write engine
  // ===========================================================================
  // The engine reads copy 0, decides on the word and writes both copies, as
  // training does, but only in cycles that no dispatch slot, training or
  // waiting training request uses. A training write to the hint's entry or
  // an epoch bump between the read and the write drops the hint, so no hint
  // writes a stale word or a bit older than a clear.
  reg  [HINT_STATE_W-1:0]           state_q;
  reg  [HINT_STATE_W-1:0]           state_next;
  reg  [TID_W-1:0]                  hint_thread_q;
  reg  [PRED_IDX_W-1:0]             hint_idx_q;
  reg  [DIST_W-1:0]                 hint_dist_q;
  reg  [PRED_WORD_W-1:0]            hint_word_q;

  wire                              table_free;
  wire                              hint_stale;
  wire                              hint_conflict;
  wire                              entry_own;
  wire [VEC_W-1:0]                  base_vec;
  wire [VEC_W-1:0]                  dist_bit;
  wire [PRED_WORD_W-1:0]            new_word;

  assign table_free = train_idle && !lq_train_valid && !epoch_bump;

  assign hint_read  = (state_q == HINT_IDLE) && (|pend_valid_q) && table_free &&
                      !alloc_lq_wr_d0[0];
  assign hint_write = (state_q == HINT_WRITE) && table_free &&
                      (alloc_lq_wr_d0 == {DISP_SLOTS{1'b0}});

  assign hint_stale = (state_q != HINT_IDLE) &&
                      (epoch_bump || (train_write && (train_idx == hint_idx_q)));

  // decision on the word read from copy 0
  assign entry_own     = (ram_rdata0[WORD_THREAD_BIT] == hint_thread_q);
  assign hint_conflict = (state_q == HINT_DECIDE) && hint_entry_valid && !entry_own;
  assign base_vec      = (hint_entry_valid && entry_own) ? ram_rdata0[VEC_W-1:0] : {VEC_W{1'b0}};
  assign dist_bit      = {{(VEC_W - 1) {1'b0}}, 1'b1} << hint_dist_q;
  assign new_word      = {hint_thread_q, base_vec | dist_bit};

  always @(*) begin
    state_next = state_q;
    case (state_q)
      HINT_IDLE: begin
        if (hint_read) begin
          state_next = HINT_DECIDE;
        end
      end
      HINT_DECIDE: begin
        if (hint_stale || hint_conflict) begin
          state_next = HINT_IDLE;
        end else begin
          state_next = HINT_WRITE;
        end
      end
      HINT_WRITE: begin
        if (hint_stale || hint_write) begin
          state_next = HINT_IDLE;
        end
      end
      default: begin
        state_next = HINT_IDLE;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= HINT_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  always @(posedge clk) begin
    if (hint_read) begin
      hint_thread_q <= pick_thread;
      hint_idx_q    <= pend_idx_q[pick_thread*PRED_IDX_W+:PRED_IDX_W];
      hint_dist_q   <= pend_dist_q[pick_thread*DIST_W+:DIST_W];
    end
    if (state_q == HINT_DECIDE) begin
      hint_word_q <= new_word;
    end
  end

  assign hint_idx  = (state_q == HINT_IDLE) ? pend_idx_q[pick_thread*PRED_IDX_W+:PRED_IDX_W] :
                                              hint_idx_q;
  assign hint_word = hint_word_q;

endmodule
