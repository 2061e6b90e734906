// =============================================================================
// nas_pred.v : store-vector predictor, row and FP generation
// =============================================================================

module nas_pred (
    clk,
    rst_n,
    disp_thread,
    disp_pc,
    alloc_lq_wr_d0,
    alloc_lq_idx_d0,
    alloc_store_tag_d0,
    alloc_store_count_d0,
    alloc_hold_ack,
    sq_valid,
    sq_thread,
    sq_tag,
    sq_completed,
    lq_train_valid,
    lq_train_thread,
    lq_train_pred_idx,
    lq_train_dist,
    lq_wait_hint_valid,
    lq_wait_hint_thread,
    lq_wait_hint_pred_idx,
    lq_wait_hint_dist,
    csr_epoch_interval,
    csr_epoch_clear,
    csr_train_enable,
    pred_hash_d0,
    pred_row_wr_d2,
    pred_row_lq_idx_d2,
    pred_row_d2,
    pred_fp_d2,
    pred_fp1_d2,
    pred_walk_d2,
    pred_hold_req,
    pred_train_ready,
    pred_train_pending,
    pred_train_event,
    pred_train_drop_event,
    pred_epoch_count
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                               clk;
  input  wire                               rst_n;

  // dispatch
  input  wire [DISP_SLOTS*TID_W-1:0]        disp_thread;
  input  wire [DISP_SLOTS*PC_W-1:0]         disp_pc;
  input  wire [DISP_SLOTS-1:0]              alloc_lq_wr_d0;
  input  wire [DISP_SLOTS*LQ_IDX_W-1:0]     alloc_lq_idx_d0;
  input  wire [DISP_SLOTS*TAG_W-1:0]        alloc_store_tag_d0;
  input  wire [DISP_SLOTS*DIST_W-1:0]       alloc_store_count_d0;
  input  wire                               alloc_hold_ack;

  // store queue state
  input  wire [SQ_ENTRIES-1:0]              sq_valid;
  input  wire [SQ_ENTRIES-1:0]              sq_thread;
  input  wire [SQ_ENTRIES*TAG_W-1:0]        sq_tag;
  input  wire [SQ_ENTRIES-1:0]              sq_completed;

  // training requests
  input  wire                               lq_train_valid;
  input  wire [TID_W-1:0]                   lq_train_thread;
  input  wire [PRED_IDX_W-1:0]              lq_train_pred_idx;
  input  wire [DIST_W-1:0]                  lq_train_dist;

  // filter-wait hints, at most one per thread
  input  wire [LD_PIPES-1:0]                lq_wait_hint_valid;
  input  wire [LD_PIPES*TID_W-1:0]          lq_wait_hint_thread;
  input  wire [LD_PIPES*PRED_IDX_W-1:0]     lq_wait_hint_pred_idx;
  input  wire [LD_PIPES*DIST_W-1:0]         lq_wait_hint_dist;

  // registers
  input  wire [EPOCH_CNT_W-1:0]             csr_epoch_interval;
  input  wire                               csr_epoch_clear;
  input  wire                               csr_train_enable;

  // rows and FP
  output wire [DISP_SLOTS*PRED_IDX_W-1:0]   pred_hash_d0;
  output wire [DISP_SLOTS-1:0]              pred_row_wr_d2;
  output wire [DISP_SLOTS*LQ_IDX_W-1:0]     pred_row_lq_idx_d2;
  output wire [DISP_SLOTS*SQ_ENTRIES-1:0]   pred_row_d2;
  output wire [DISP_SLOTS*SQ_ENTRIES-1:0]   pred_fp_d2;
  output wire [DISP_SLOTS*SQ_ENTRIES-1:0]   pred_fp1_d2;
  output wire [DISP_SLOTS-1:0]              pred_walk_d2;

  // training and epoch
  output wire                               pred_hold_req;
  output wire                               pred_train_ready;
  output wire [NAS_THREADS-1:0]             pred_train_pending;
  output wire                               pred_train_event;
  output wire                               pred_train_drop_event;
  output reg  [EPOCH_CNT_W-1:0]             pred_epoch_count;

  // ===========================================================================
  // Fields, constants and states
  // ===========================================================================

  // table word
  localparam WORD_THREAD_BIT = VEC_W;

  // hash: PC[11:2] ^ PC[21:12] ^ (PC[1] << 9) ^ (thread 1 ? HASH_SALT : 0)
  localparam HASH_LO = 2;
  localparam HASH_HI = HASH_LO + PRED_IDX_W;
  localparam HASH_HALF_BIT = 1;
  localparam [PRED_IDX_W-1:0] HASH_SALT = 10'h2b5;

  // tag space seen by the rotation (tag index bits only)
  localparam ROT_W = TAG_SPAN;

  // levels of the two-deep prefix over the candidate bits
  localparam PREFIX_LEVELS = $clog2(VEC_W);

  // training sequence
  localparam TRAIN_STATE_W = 3;
  localparam [TRAIN_STATE_W-1:0] TRAIN_IDLE   = 3'd0;
  localparam [TRAIN_STATE_W-1:0] TRAIN_READ   = 3'd1;
  localparam [TRAIN_STATE_W-1:0] TRAIN_DECIDE = 3'd2;
  localparam [TRAIN_STATE_W-1:0] TRAIN_WRITE0 = 3'd3;
  localparam [TRAIN_STATE_W-1:0] TRAIN_WRITE1 = 3'd4;

  genvar slot;
  genvar entry;
  genvar thread;

  // ===========================================================================
  // Epoch timer and counter
  // ===========================================================================
  // The interval compare is made one cycle ahead and registered, so that a
  // bump leaves a flop through one gate. The timer therefore works to the
  // interval of the previous cycle, and a new interval takes effect one
  // cycle after the register holds it.
  localparam [EPOCH_CNT_W:0] EPOCH_AHEAD = 2;

  reg  [EPOCH_CNT_W-1:0] epoch_timer_q;
  reg                    epoch_timer_on_q;
  reg                    epoch_timer_expire_q;
  wire                   epoch_timer_on;
  wire                   epoch_timer_restart;
  wire [EPOCH_CNT_W:0]   epoch_timer_ahead;
  wire                   epoch_timer_expire_next;
  wire                   epoch_bump;

  assign epoch_timer_on      = |csr_epoch_interval;
  assign epoch_bump          = csr_epoch_clear || epoch_timer_expire_q;
  assign epoch_timer_restart = epoch_bump || !epoch_timer_on_q;

  // next cycle's timer plus one, against this cycle's interval
  assign epoch_timer_ahead       = {1'b0, epoch_timer_q} + EPOCH_AHEAD;
  assign epoch_timer_expire_next = epoch_timer_on && (epoch_timer_restart ?
      (csr_epoch_interval == {{(EPOCH_CNT_W - 1) {1'b0}}, 1'b1}) :
      (epoch_timer_ahead >= {1'b0, csr_epoch_interval}));

  // A bump from either source restarts the interval.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_timer_q        <= {EPOCH_CNT_W{1'b0}};
      epoch_timer_on_q     <= 1'b0;
      epoch_timer_expire_q <= 1'b0;
    end else begin
      epoch_timer_on_q     <= epoch_timer_on;
      epoch_timer_expire_q <= epoch_timer_expire_next;
      if (epoch_timer_restart) begin
        epoch_timer_q <= {EPOCH_CNT_W{1'b0}};
      end else begin
        epoch_timer_q <= epoch_timer_q + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_epoch_count <= {EPOCH_CNT_W{1'b0}};
    end else if (epoch_bump) begin
      pred_epoch_count <= pred_epoch_count + 1'b1;
    end
  end

  // ===========================================================================
  // Training sequence
  // ===========================================================================
  reg  [TRAIN_STATE_W-1:0] train_state_q;
  reg  [TRAIN_STATE_W-1:0] train_state_next;
  reg  [TID_W-1:0]         train_thread_q;
  reg  [PRED_IDX_W-1:0]    train_idx_q;
  reg  [DIST_W-1:0]        train_dist_q;
  reg  [PRED_WORD_W-1:0]   train_word_q;
  reg                      train_live_q;

  wire                     train_take;
  wire                     train_take_keep;
  wire                     train_take_drop;
  wire                     train_read;
  wire                     train_write0;
  wire                     train_write1;
  wire                     train_set_valid;

  wire [PRED_WORD_W-1:0]   train_old_word;
  wire                     train_entry_valid;
  wire                     train_entry_own;
  wire                     train_conflict;
  wire [VEC_W-1:0]         train_base_vec;
  wire [VEC_W-1:0]         train_dist_bit;
  wire [PRED_WORD_W-1:0]   train_new_word;
  wire [PRED_WORD_W-1:0]   train_wdata0;

  reg  [PRED_ENTRIES-1:0]  entry_valid_q;

  // request port
  assign pred_train_ready = (train_state_q == TRAIN_IDLE) ||
                            ((train_state_q == TRAIN_WRITE1) && alloc_hold_ack);
  assign train_take       = lq_train_valid && pred_train_ready;
  assign train_take_keep  = train_take && csr_train_enable && (lq_train_dist < VEC_W);
  assign train_take_drop  = train_take && !train_take_keep;

  assign pred_hold_req    = (train_state_q != TRAIN_IDLE);

  // table accesses, each only in a held cycle
  assign train_read   = (train_state_q == TRAIN_READ) && alloc_hold_ack;
  assign train_write0 = alloc_hold_ack &&
                        (((train_state_q == TRAIN_DECIDE) && !train_conflict) ||
                         (train_state_q == TRAIN_WRITE0));
  assign train_write1 = (train_state_q == TRAIN_WRITE1) && alloc_hold_ack;

  // decision on the word read from copy 0
  wire [PRED_WORD_W-1:0] ram_rdata0;

  assign train_old_word    = ram_rdata0;
  assign train_entry_valid = entry_valid_q[train_idx_q];
  assign train_entry_own   = (train_old_word[WORD_THREAD_BIT] == train_thread_q);
  assign train_conflict    = (train_state_q == TRAIN_DECIDE) && train_entry_valid &&
                             !train_entry_own;
  assign train_base_vec    = (train_entry_valid && train_entry_own) ?
                             train_old_word[VEC_W-1:0] : {VEC_W{1'b0}};
  assign train_dist_bit    = {{(VEC_W-1){1'b0}}, 1'b1} << train_dist_q;
  assign train_new_word    = {train_thread_q, train_base_vec | train_dist_bit};
  assign train_wdata0      = (train_state_q == TRAIN_DECIDE) ? train_new_word : train_word_q;

  // The valid flop is set with the second copy. A bump after the decision
  // makes the written word stale, so the entry is then left invalid.
  assign train_set_valid = train_write1 && train_live_q;

  // events
  assign pred_train_event      = train_write1;
  assign pred_train_drop_event = train_take_drop || train_conflict;

  // pending per thread, from the request port and the trainer
  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_pending
      localparam [TID_W-1:0] THREAD_ID = thread;

      assign pred_train_pending[thread] =
          (lq_train_valid && (lq_train_thread == THREAD_ID)) ||
          ((train_state_q != TRAIN_IDLE) && (train_thread_q == THREAD_ID));
    end
  endgenerate

  // next state
  always @(*) begin
    train_state_next = train_state_q;
    case (train_state_q)
      TRAIN_IDLE: begin
        if (train_take_keep) begin
          train_state_next = TRAIN_READ;
        end
      end
      TRAIN_READ: begin
        if (alloc_hold_ack) begin
          train_state_next = TRAIN_DECIDE;
        end
      end
      TRAIN_DECIDE: begin
        if (train_conflict) begin
          train_state_next = TRAIN_IDLE;
        end else if (alloc_hold_ack) begin
          train_state_next = TRAIN_WRITE1;
        end else begin
          train_state_next = TRAIN_WRITE0;
        end
      end
      TRAIN_WRITE0: begin
        if (alloc_hold_ack) begin
          train_state_next = TRAIN_WRITE1;
        end
      end
      TRAIN_WRITE1: begin
        if (alloc_hold_ack) begin
          train_state_next = train_take_keep ? TRAIN_READ : TRAIN_IDLE;
        end
      end
      default: begin
        train_state_next = TRAIN_IDLE;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_state_q <= TRAIN_IDLE;
      train_live_q  <= 1'b0;
    end else begin
      train_state_q <= train_state_next;
      if (train_state_q == TRAIN_DECIDE) begin
        train_live_q <= !epoch_bump;
      end else begin
        train_live_q <= train_live_q && !epoch_bump;
      end
    end
  end

  // request and word registers
  always @(posedge clk) begin
    if (train_take_keep) begin
      train_thread_q <= lq_train_thread;
      train_idx_q    <= lq_train_pred_idx;
      train_dist_q   <= lq_train_dist;
    end
    if (train_state_q == TRAIN_DECIDE) begin
      train_word_q <= train_new_word;
    end
  end

  // ===========================================================================
  // Filter-wait hints
  // ===========================================================================
  wire                     train_idle;
  wire                     train_write;
  wire                     hint_entry_valid;
  wire                     hint_read;
  wire                     hint_write;
  wire [PRED_IDX_W-1:0]    hint_idx;
  wire [PRED_WORD_W-1:0]   hint_word;

  assign train_idle       = (train_state_q == TRAIN_IDLE);
  assign train_write      = train_write0 || train_write1;
  assign hint_entry_valid = entry_valid_q[hint_idx];

  nas_pred_hint u_hint (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lq_wait_hint_valid   (lq_wait_hint_valid),
      .lq_wait_hint_thread  (lq_wait_hint_thread),
      .lq_wait_hint_pred_idx(lq_wait_hint_pred_idx),
      .lq_wait_hint_dist    (lq_wait_hint_dist),
      .csr_train_enable     (csr_train_enable),
      .epoch_bump           (epoch_bump),
      .alloc_lq_wr_d0       (alloc_lq_wr_d0),
      .train_idle           (train_idle),
      .lq_train_valid       (lq_train_valid),
      .train_write          (train_write),
      .train_idx            (train_idx_q),
      .ram_rdata0           (ram_rdata0),
      .hint_entry_valid     (hint_entry_valid),
      .hint_read            (hint_read),
      .hint_write           (hint_write),
      .hint_idx             (hint_idx),
      .hint_word            (hint_word)
  );

  // ===========================================================================
  // Entry valid flops
  // ===========================================================================
  // A hint sets its valid flop one cycle after its write, which keeps the
  // dispatch-slot terms of the write off the flop enables. No slot reads the
  // table in the write cycle, so the next D1 check already sees the flop.
  // Training and hints never set a flop in the same cycle, and a bump wins
  // over either.
  reg                      hint_set_q;
  reg  [PRED_IDX_W-1:0]    hint_set_idx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hint_set_q <= 1'b0;
    end else begin
      hint_set_q <= hint_write;
    end
  end

  always @(posedge clk) begin
    if (hint_write) begin
      hint_set_idx_q <= hint_idx;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= {PRED_ENTRIES{1'b0}};
    end else if (epoch_bump) begin
      entry_valid_q <= {PRED_ENTRIES{1'b0}};
    end else if (train_set_valid) begin
      entry_valid_q[train_idx_q] <= 1'b1;
    end else if (hint_set_q) begin
      entry_valid_q[hint_set_idx_q] <= 1'b1;
    end
  end

  // ===========================================================================
  // Table copies
  // ===========================================================================
  wire [DISP_SLOTS-1:0]             ram_ce;
  wire [DISP_SLOTS-1:0]             ram_we;
  wire [DISP_SLOTS*PRED_IDX_W-1:0]  ram_addr;
  wire [DISP_SLOTS*PRED_WORD_W-1:0] ram_wdata;
  wire [DISP_SLOTS*PRED_WORD_W-1:0] ram_rdata;

  // The write data follow the training state rather than the write enables,
  // so the select comes from a flop. Hints write only while training is idle.

  // copy 0 serves slot 0, every training read and every hint read
  assign ram_ce[0]                   = alloc_lq_wr_d0[0] || train_read || train_write0 ||
                                       hint_read || hint_write;
  assign ram_we[0]                   = train_write0 || hint_write;
  assign ram_addr[0+:PRED_IDX_W]     = (train_read || train_write0) ? train_idx_q :
                                       (hint_read || hint_write) ? hint_idx :
                                       pred_hash_d0[0+:PRED_IDX_W];
  assign ram_wdata[0+:PRED_WORD_W]   = train_idle ? hint_word : train_wdata0;

  // copy 1 serves slot 1
  assign ram_ce[1]                           = alloc_lq_wr_d0[1] || train_write1 || hint_write;
  assign ram_we[1]                           = train_write1 || hint_write;
  assign ram_addr[PRED_IDX_W+:PRED_IDX_W]    = train_write1 ? train_idx_q :
                                               hint_write ? hint_idx :
                                               pred_hash_d0[PRED_IDX_W+:PRED_IDX_W];
  assign ram_wdata[PRED_WORD_W+:PRED_WORD_W] = train_idle ? hint_word : train_word_q;

  assign ram_rdata0 = ram_rdata[0+:PRED_WORD_W];

  generate
    for (slot = 0; slot < DISP_SLOTS; slot = slot + 1) begin : g_copy
      nas_pred_ram u_ram (
          .clk  (clk),
          .ce   (ram_ce[slot]),
          .we   (ram_we[slot]),
          .addr (ram_addr[slot*PRED_IDX_W+:PRED_IDX_W]),
          .wdata(ram_wdata[slot*PRED_WORD_W+:PRED_WORD_W]),
          .rdata(ram_rdata[slot*PRED_WORD_W+:PRED_WORD_W])
      );
    end
  endgenerate

  // ===========================================================================
  // Dispatch pipeline, one lane per slot
  // ===========================================================================
  reg [DISP_SLOTS-1:0] ld_valid_d1;
  reg [DISP_SLOTS-1:0] ld_valid_d2;

  assign pred_row_wr_d2 = ld_valid_d2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_valid_d1 <= {DISP_SLOTS{1'b0}};
      ld_valid_d2 <= {DISP_SLOTS{1'b0}};
    end else begin
      ld_valid_d1 <= alloc_lq_wr_d0;
      ld_valid_d2 <= ld_valid_d1;
    end
  end

  generate
    for (slot = 0; slot < DISP_SLOTS; slot = slot + 1) begin : g_lane

      // -----------------------------------------------------------------------
      // D0: hash and table read
      // -----------------------------------------------------------------------
      wire [PC_W-1:0]       pc_d0;
      wire [TID_W-1:0]      thread_d0;

      assign pc_d0     = disp_pc[slot*PC_W+:PC_W];
      assign thread_d0 = disp_thread[slot*TID_W+:TID_W];

      wire unused_pc_bits;
      assign unused_pc_bits = ^{pc_d0[PC_W-1:HASH_HI+PRED_IDX_W], pc_d0[0]};

      assign pred_hash_d0[slot*PRED_IDX_W+:PRED_IDX_W] =
          pc_d0[HASH_LO+:PRED_IDX_W] ^
          pc_d0[HASH_HI+:PRED_IDX_W] ^
          {pc_d0[HASH_HALF_BIT], {(PRED_IDX_W-1){1'b0}}} ^
          (HASH_SALT & {PRED_IDX_W{thread_d0[0]}});

      reg [PRED_IDX_W-1:0]  hash_d1;
      reg [TID_W-1:0]       thread_d1;
      reg [TAG_W-1:0]       tail_d1;
      reg [DIST_W-1:0]      count_d1;
      reg [LQ_IDX_W-1:0]    lq_idx_d1;

      always @(posedge clk) begin
        if (alloc_lq_wr_d0[slot]) begin
          hash_d1   <= pred_hash_d0[slot*PRED_IDX_W+:PRED_IDX_W];
          thread_d1 <= thread_d0;
          tail_d1   <= alloc_store_tag_d0[slot*TAG_W+:TAG_W];
          count_d1  <= alloc_store_count_d0[slot*DIST_W+:DIST_W];
          lq_idx_d1 <= alloc_lq_idx_d0[slot*LQ_IDX_W+:LQ_IDX_W];
        end
      end

      // -----------------------------------------------------------------------
      // D1: entry check and FP distance
      // -----------------------------------------------------------------------
      wire [PRED_WORD_W-1:0] word_d1;
      wire                   hit_d1;
      wire [VEC_W-1:0]       vec_d1;
      reg  [VEC_W-1:0]       below_count_d1;
      wire [VEC_W-1:0]       fp_cand_d1;
      reg  [DIST_W-1:0]      fp_dist_d1;
      wire                   fp_found_d1;

      assign word_d1 = ram_rdata[slot*PRED_WORD_W+:PRED_WORD_W];
      assign hit_d1  = ld_valid_d1[slot] && entry_valid_q[hash_d1] &&
                       (word_d1[WORD_THREAD_BIT] == thread_d1);
      assign vec_d1  = hit_d1 ? word_d1[VEC_W-1:0] : {VEC_W{1'b0}};

      integer below_idx;
      always @(*) begin
        for (below_idx = 0; below_idx < VEC_W; below_idx = below_idx + 1) begin
          below_count_d1[below_idx] = (below_idx < count_d1);
        end
      end

      assign fp_cand_d1  = vec_d1 & below_count_d1;
      assign fp_found_d1 = |fp_cand_d1;

      // lowest candidate bit
      integer cand_idx;
      always @(*) begin
        fp_dist_d1 = {DIST_W{1'b0}};
        for (cand_idx = VEC_W - 1; cand_idx >= 0; cand_idx = cand_idx - 1) begin
          if (fp_cand_d1[cand_idx]) begin
            fp_dist_d1 = cand_idx[DIST_W-1:0];
          end
        end
      end

      // FP1, the second candidate bit. A log-depth prefix tells each position
      // whether one or more and two or more candidates sit at or below it, so
      // FP1 is not searched for behind the FP. The prefix takes the word
      // before the entry check, which only gates fp1_found, so the read of
      // the valid flops stays off the prefix and the FP1 chain is no longer
      // than the FP's.
      wire [VEC_W-1:0]       fp1_cand_d1;
      reg  [VEC_W-1:0]       one_up_d1;
      reg  [VEC_W-1:0]       two_up_d1;
      wire [VEC_W-1:0]       fp1_hot_d1;
      wire                   fp1_found_d1;
      reg  [DIST_W-1:0]      fp1_dist_d1;

      assign fp1_cand_d1 = word_d1[VEC_W-1:0] & below_count_d1;

      integer level;
      always @(*) begin
        one_up_d1 = fp1_cand_d1;
        two_up_d1 = {VEC_W{1'b0}};
        for (level = 0; level < PREFIX_LEVELS; level = level + 1) begin
          two_up_d1 = two_up_d1 | (two_up_d1 << (1 << level)) |
                      (one_up_d1 & (one_up_d1 << (1 << level)));
          one_up_d1 = one_up_d1 | (one_up_d1 << (1 << level));
        end
      end

      assign fp1_hot_d1   = two_up_d1 & ~(two_up_d1 << 1);
      assign fp1_found_d1 = hit_d1 && two_up_d1[VEC_W-1];

      integer hot_idx;
      always @(*) begin
        fp1_dist_d1 = {DIST_W{1'b0}};
        for (hot_idx = 0; hot_idx < VEC_W; hot_idx = hot_idx + 1) begin
          fp1_dist_d1 = fp1_dist_d1 | ({DIST_W{fp1_hot_d1[hot_idx]}} & hot_idx[DIST_W-1:0]);
        end
      end

      // The FP1 tag (tail - 1 - distance) is formed here, where the FP1 chain
      // has room, so the walk flag in D2 is no longer than the FP compare.
      wire [TAG_W-1:0]       fp1_tag_d1;

      assign fp1_tag_d1 = tail_d1 + ~{{(TAG_W-DIST_W){1'b0}}, fp1_dist_d1};

      // Vector and FP-found are reset and loaded every cycle, so an idle lane
      // carries zeros into D2 and its row and FP outputs stay zero.
      reg [VEC_W-1:0]    vec_d2;
      reg                fp_found_d2;
      reg                fp1_found_d2;
      reg [DIST_W-1:0]   fp_dist_d2;
      reg [TAG_W-1:0]    fp1_tag_d2;
      reg [TID_W-1:0]    thread_d2;
      reg [TAG_W-1:0]    tail_d2;
      reg [LQ_IDX_W-1:0] lq_idx_d2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          vec_d2       <= {VEC_W{1'b0}};
          fp_found_d2  <= 1'b0;
          fp1_found_d2 <= 1'b0;
        end else begin
          vec_d2       <= vec_d1;
          fp_found_d2  <= fp_found_d1;
          fp1_found_d2 <= fp1_found_d1;
        end
      end

      always @(posedge clk) begin
        if (ld_valid_d1[slot]) begin
          fp_dist_d2 <= fp_dist_d1;
          fp1_tag_d2 <= fp1_tag_d1;
          thread_d2  <= thread_d1;
          tail_d2    <= tail_d1;
          lq_idx_d2  <= lq_idx_d1;
        end
      end

      assign pred_row_lq_idx_d2[slot*LQ_IDX_W+:LQ_IDX_W] = lq_idx_d2;

      // -----------------------------------------------------------------------
      // D2: rotation into tag positions
      // -----------------------------------------------------------------------
      // Distance k of a load with store tail T sits at tag index (T - 1 - k).
      // Reversing the vector and rotating it left by T puts it there.
      reg  [ROT_W-1:0]   vec_rev_d2;
      reg  [ROT_W-1:0]   rot_d2;
      wire [TAG_W-1:0]   fp_tag_d2;

      integer rev_idx;
      always @(*) begin
        vec_rev_d2 = {ROT_W{1'b0}};
        for (rev_idx = 0; rev_idx < VEC_W; rev_idx = rev_idx + 1) begin
          vec_rev_d2[ROT_W-1-rev_idx] = vec_d2[rev_idx];
        end
      end

      // one fixed rotate per tail bit
      integer rot_stage;
      always @(*) begin
        rot_d2 = vec_rev_d2;
        for (rot_stage = 0; rot_stage < TAG_IDX_W; rot_stage = rot_stage + 1) begin
          if (tail_d2[rot_stage]) begin
            rot_d2 = (rot_d2 << (1 << rot_stage)) | (rot_d2 >> (ROT_W - (1 << rot_stage)));
          end
        end
      end

      // FP tag = tail - 1 - distance
      assign fp_tag_d2 = tail_d2 + ~{{(TAG_W-DIST_W){1'b0}}, fp_dist_d2};

      // -----------------------------------------------------------------------
      // D2: SQ entry map
      // -----------------------------------------------------------------------
      for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin : g_entry
        wire [TAG_W-1:0] entry_tag;
        wire [TAG_W-1:0] entry_age;
        wire             entry_mine;
        wire             entry_older;

        assign entry_tag   = sq_tag[entry*TAG_W+:TAG_W];
        assign entry_age   = entry_tag - tail_d2;
        assign entry_mine  = sq_valid[entry] && (sq_thread[entry] == thread_d2[0]);
        assign entry_older = entry_age[TAG_W-1];

        assign pred_row_d2[slot*SQ_ENTRIES+entry] =
            entry_mine && entry_older && !sq_completed[entry] &&
            rot_d2[entry_tag[TAG_IDX_W-1:0]];

        assign pred_fp_d2[slot*SQ_ENTRIES+entry] =
            entry_mine && fp_found_d2 && (entry_tag == fp_tag_d2);

        assign pred_fp1_d2[slot*SQ_ENTRIES+entry] =
            entry_mine && fp1_found_d2 && (entry_tag == fp1_tag_d2);
      end

      // walk flag, only for an FP1 store still in the SQ
      assign pred_walk_d2[slot] = |pred_fp1_d2[slot*SQ_ENTRIES+:SQ_ENTRIES];

    end
  endgenerate

endmodule
