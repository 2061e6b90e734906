// =============================================================================
// nas_pred_sva.sv : predictor rows, FP, training, hint and hold checks
// =============================================================================

module nas_pred_sva (
    clk,
    rst_n,
    disp_thread,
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
    pred_epoch_count,
    csr_epoch_interval,
    epoch_bump,
    epoch_timer_q,
    epoch_timer_expire_q,
    entry_valid_q,
    train_read,
    train_write0,
    train_write1,
    train_set_valid,
    train_idx_q,
    train_idle,
    hint_read,
    hint_write,
    hint_idx,
    hint_word,
    hint_set_q,
    hint_set_idx_q,
    ram_ce,
    ram_we,
    ram_addr,
    ram_wdata
);

`include "nas_params.vh"

  input logic                             clk;
  input logic                             rst_n;
  input logic [DISP_SLOTS*TID_W-1:0]      disp_thread;
  input logic [DISP_SLOTS-1:0]            alloc_lq_wr_d0;
  input logic [DISP_SLOTS*LQ_IDX_W-1:0]   alloc_lq_idx_d0;
  input logic [DISP_SLOTS*TAG_W-1:0]      alloc_store_tag_d0;
  input logic [DISP_SLOTS*DIST_W-1:0]     alloc_store_count_d0;
  input logic                             alloc_hold_ack;
  input logic [SQ_ENTRIES-1:0]            sq_valid;
  input logic [SQ_ENTRIES-1:0]            sq_thread;
  input logic [SQ_ENTRIES*TAG_W-1:0]      sq_tag;
  input logic [SQ_ENTRIES-1:0]            sq_completed;
  input logic                             lq_train_valid;
  input logic [TID_W-1:0]                 lq_train_thread;
  input logic [PRED_IDX_W-1:0]            lq_train_pred_idx;
  input logic [DIST_W-1:0]                lq_train_dist;
  input logic                             csr_train_enable;
  input logic [DISP_SLOTS*PRED_IDX_W-1:0] pred_hash_d0;
  input logic [DISP_SLOTS-1:0]            pred_row_wr_d2;
  input logic [DISP_SLOTS*LQ_IDX_W-1:0]   pred_row_lq_idx_d2;
  input logic [DISP_SLOTS*SQ_ENTRIES-1:0] pred_row_d2;
  input logic [DISP_SLOTS*SQ_ENTRIES-1:0] pred_fp_d2;
  input logic [DISP_SLOTS*SQ_ENTRIES-1:0] pred_fp1_d2;
  input logic [DISP_SLOTS-1:0]            pred_walk_d2;
  input logic                             pred_hold_req;
  input logic                             pred_train_ready;
  input logic [NAS_THREADS-1:0]           pred_train_pending;
  input logic                             pred_train_event;
  input logic                             pred_train_drop_event;
  input logic [EPOCH_CNT_W-1:0]           pred_epoch_count;
  input logic [EPOCH_CNT_W-1:0]           csr_epoch_interval;
  input logic                             epoch_bump;
  input logic [EPOCH_CNT_W-1:0]           epoch_timer_q;
  input logic                             epoch_timer_expire_q;
  input logic [PRED_ENTRIES-1:0]          entry_valid_q;
  input logic                             train_read;
  input logic                             train_write0;
  input logic                             train_write1;
  input logic                             train_set_valid;
  input logic [PRED_IDX_W-1:0]            train_idx_q;
  input logic                             train_idle;
  input logic                             hint_read;
  input logic                             hint_write;
  input logic [PRED_IDX_W-1:0]            hint_idx;
  input logic [PRED_WORD_W-1:0]           hint_word;
  input logic                             hint_set_q;
  input logic [PRED_IDX_W-1:0]            hint_set_idx_q;
  input logic [DISP_SLOTS-1:0]            ram_ce;
  input logic [DISP_SLOTS-1:0]            ram_we;
  input logic [DISP_SLOTS*PRED_IDX_W-1:0] ram_addr;
  input logic [DISP_SLOTS*PRED_WORD_W-1:0] ram_wdata;

  // ===========================================================================
  // Bounds and helpers
  // ===========================================================================
  localparam WORD_THREAD_BIT = VEC_W;
  localparam HOLD_WAIT_MAX   = 8;
  localparam WAIT_W          = 4;

  logic [1:0] settle_q;
  logic       settled1;
  logic       settled2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= 2'd0;
    end else if (settle_q != 2'd3) begin
      settle_q <= settle_q + 2'd1;
    end
  end

  assign settled1 = (settle_q >= 2'd1);
  assign settled2 = (settle_q >= 2'd2);

  // ===========================================================================
  // Shadow of each dispatch lane
  // ===========================================================================
  logic [DISP_SLOTS-1:0]            wr_d1;
  logic [DISP_SLOTS-1:0]            wr_d2;
  logic [DISP_SLOTS*TID_W-1:0]      thread_d1;
  logic [DISP_SLOTS*TID_W-1:0]      thread_d2;
  logic [DISP_SLOTS*TAG_W-1:0]      tail_d1;
  logic [DISP_SLOTS*TAG_W-1:0]      tail_d2;
  logic [DISP_SLOTS*DIST_W-1:0]     count_d1;
  logic [DISP_SLOTS*DIST_W-1:0]     count_d2;
  logic [DISP_SLOTS*LQ_IDX_W-1:0]   idx_d1;
  logic [DISP_SLOTS*LQ_IDX_W-1:0]   idx_d2;
  logic [DISP_SLOTS*PRED_IDX_W-1:0] hash_d1;
  logic [DISP_SLOTS-1:0]            entry_used_d2;

  always_ff @(posedge clk) begin
    wr_d1     <= alloc_lq_wr_d0;
    wr_d2     <= wr_d1;
    thread_d1 <= disp_thread;
    thread_d2 <= thread_d1;
    tail_d1   <= alloc_store_tag_d0;
    tail_d2   <= tail_d1;
    count_d1  <= alloc_store_count_d0;
    count_d2  <= count_d1;
    idx_d1    <= alloc_lq_idx_d0;
    idx_d2    <= idx_d1;
    hash_d1   <= pred_hash_d0;
    for (int s = 0; s < DISP_SLOTS; s++) begin
      entry_used_d2[s] <= entry_valid_q[hash_d1[s*PRED_IDX_W+:PRED_IDX_W]];
    end
  end

  // ===========================================================================
  // Rows and FP
  // ===========================================================================
  genvar slot;
  genvar entry;

  generate
    for (slot = 0; slot < DISP_SLOTS; slot = slot + 1) begin : g_slot
      wire [SQ_ENTRIES-1:0] row;
      wire [SQ_ENTRIES-1:0] fp;
      wire [SQ_ENTRIES-1:0] fp1;
      logic [TAG_W-1:0]     fp_dist;
      logic [TAG_W-1:0]     fp1_dist;
      wire [TAG_W-1:0]      tail;
      wire [TID_W-1:0]      thread;
      wire [DIST_W-1:0]     count;

      assign row    = pred_row_d2[slot*SQ_ENTRIES+:SQ_ENTRIES];
      assign fp     = pred_fp_d2[slot*SQ_ENTRIES+:SQ_ENTRIES];
      assign fp1    = pred_fp1_d2[slot*SQ_ENTRIES+:SQ_ENTRIES];
      assign tail   = tail_d2[slot*TAG_W+:TAG_W];
      assign thread = thread_d2[slot*TID_W+:TID_W];
      assign count  = count_d2[slot*DIST_W+:DIST_W];

      // distances of the FP and FP1 stores from the load's store tail
      always_comb begin
        fp_dist  = '0;
        fp1_dist = '0;
        for (int e = 0; e < SQ_ENTRIES; e++) begin
          if (fp[e]) fp_dist |= tail - 1'b1 - sq_tag[e*TAG_W+:TAG_W];
          if (fp1[e]) fp1_dist |= tail - 1'b1 - sq_tag[e*TAG_W+:TAG_W];
        end
      end

      a_fp_onehot :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fp));

      a_fp1_onehot :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fp1));

      a_fp1_not_fp :
      assert property (@(posedge clk) disable iff (!rst_n) (fp1 & fp) == '0);

      a_fp1_older :
      assert property (@(posedge clk) disable iff (!rst_n)
          (fp != '0) && (fp1 != '0) |-> (fp1_dist > fp_dist));

      a_walk_flag :
      assert property (@(posedge clk) disable iff (!rst_n)
          pred_walk_d2[slot] == (fp1 != '0));

      a_idle_quiet :
      assert property (@(posedge clk) disable iff (!rst_n)
          !pred_row_wr_d2[slot] |-> (row == '0) && (fp == '0) && (fp1 == '0));

      a_row_wr_timing :
      assert property (@(posedge clk) disable iff (!rst_n)
          settled2 |-> (pred_row_wr_d2[slot] == wr_d2[slot]));

      a_row_idx :
      assert property (@(posedge clk) disable iff (!rst_n)
          pred_row_wr_d2[slot] |->
          (pred_row_lq_idx_d2[slot*LQ_IDX_W+:LQ_IDX_W] == idx_d2[slot*LQ_IDX_W+:LQ_IDX_W]));

      a_invalid_entry_empty :
      assert property (@(posedge clk) disable iff (!rst_n)
          pred_row_wr_d2[slot] && !entry_used_d2[slot] |-> (row == '0) && (fp == '0) && (fp1 == '0));

      for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin : g_entry
        wire [TAG_W-1:0] entry_tag;
        wire [TAG_W-1:0] entry_age;
        wire [TAG_W-1:0] entry_dist;
        wire             entry_mine;

        assign entry_tag  = sq_tag[entry*TAG_W+:TAG_W];
        assign entry_age  = entry_tag - tail;
        assign entry_dist = tail - 1'b1 - entry_tag;
        assign entry_mine = sq_valid[entry] && (sq_thread[entry] == thread[0]);

        a_fp_target :
        assert property (@(posedge clk) disable iff (!rst_n)
            fp[entry] |-> entry_mine && (entry_dist < {1'b0, count}));

        a_fp1_target :
        assert property (@(posedge clk) disable iff (!rst_n)
            fp1[entry] |-> entry_mine && entry_age[TAG_W-1] && (entry_dist < {1'b0, count}));

        // the FP1 store is predicted, so it is in the row until it completes
        a_fp1_in_row :
        assert property (@(posedge clk) disable iff (!rst_n)
            fp1[entry] && !sq_completed[entry] |-> row[entry]);

        a_row_target :
        assert property (@(posedge clk) disable iff (!rst_n)
            row[entry] |-> entry_mine && !sq_completed[entry] && entry_age[TAG_W-1] &&
                           (entry_dist < VEC_W));
      end
    end
  endgenerate

  // ===========================================================================
  // Table port sharing and hold protocol
  // ===========================================================================
  wire train_access;
  assign train_access = train_read || train_write0 || train_write1;

  a_no_meet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(train_access && (alloc_lq_wr_d0 != '0)));

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      train_access |-> alloc_hold_ack && pred_hold_req);

  a_ack_no_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_hold_ack |-> (alloc_lq_wr_d0 == '0));

  a_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled1 && alloc_hold_ack |-> $past(pred_hold_req));

  a_hold_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled1 && $fell(pred_hold_req) |-> $past(pred_train_event || pred_train_drop_event));

  logic [WAIT_W-1:0] hold_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_wait_q <= '0;
    end else if (pred_hold_req && !alloc_hold_ack) begin
      hold_wait_q <= hold_wait_q + 1'b1;
    end else begin
      hold_wait_q <= '0;
    end
  end

  a_hold_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hold_wait_q < HOLD_WAIT_MAX);

  // ===========================================================================
  // Training requests
  // ===========================================================================
  wire train_take;
  wire train_keep;
  assign train_take = lq_train_valid && pred_train_ready;
  assign train_keep = train_take && csr_train_enable && (lq_train_dist < VEC_W);

  // A waiting request may be withdrawn or replaced, because a flush cancels
  // the training of the flushed load, so only the taken fields are used.

  a_req_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_train_valid |-> (lq_train_dist < VEC_W));

  a_disabled_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      train_take && !csr_train_enable |-> pred_train_drop_event);

  // Every taken request ends in exactly one write or drop event.
  logic [1:0] pending_q;
  logic [2:0] pending_next;

  assign pending_next = {1'b0, pending_q} + {2'b0, train_take} -
                        {2'b0, pred_train_event} - {2'b0, pred_train_drop_event};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 2'd0;
    end else begin
      pending_q <= pending_next[1:0];
    end
  end

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) pending_next <= 3'd1);

  a_hold_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      pred_hold_req |-> (pending_q == 2'd1));

  // ===========================================================================
  // Training pending per thread
  // ===========================================================================
  // A taken request is with the trainer until its write or drop event. A
  // request dropped when taken has its drop event in the taking cycle.
  logic             busy_q;
  logic [TID_W-1:0] busy_thread_q;
  wire              busy_end;

  assign busy_end = busy_q &&
                    (pred_train_event || (pred_train_drop_event && !(train_take && !train_keep)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      busy_thread_q <= '0;
    end else begin
      busy_q <= (busy_q && !busy_end) || train_keep;
      if (train_keep) busy_thread_q <= lq_train_thread;
    end
  end

  a_pending_presented :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_train_valid |-> pred_train_pending[lq_train_thread]);

  a_pending_trainer :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_q |-> pred_train_pending[busy_thread_q]);

  genvar thread;
  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_thread
      a_pending_only :
      assert property (@(posedge clk) disable iff (!rst_n)
          pred_train_pending[thread] |->
          (lq_train_valid && (lq_train_thread == thread)) || (busy_q && (busy_thread_q == thread)));
    end
  endgenerate

  // request fields seen at the table writes
  logic [TID_W-1:0]      req_thread_q;
  logic [PRED_IDX_W-1:0] req_idx_q;
  logic [DIST_W-1:0]     req_dist_q;

  always_ff @(posedge clk) begin
    if (train_keep) begin
      req_thread_q <= lq_train_thread;
      req_idx_q    <= lq_train_pred_idx;
      req_dist_q   <= lq_train_dist;
    end
  end

  wire [PRED_IDX_W-1:0]  addr0;
  wire [PRED_IDX_W-1:0]  addr1;
  wire [PRED_WORD_W-1:0] wdata0;
  wire [PRED_WORD_W-1:0] wdata1;

  assign addr0  = ram_addr[0+:PRED_IDX_W];
  assign addr1  = ram_addr[PRED_IDX_W+:PRED_IDX_W];
  assign wdata0 = ram_wdata[0+:PRED_WORD_W];
  assign wdata1 = ram_wdata[PRED_WORD_W+:PRED_WORD_W];

  a_train_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      train_access |-> (train_idx_q == req_idx_q));

  a_write0_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      train_write0 |-> (addr0 == req_idx_q) && (wdata0[WORD_THREAD_BIT] == req_thread_q[0]) &&
                       wdata0[req_dist_q]);

  // copy 1 takes exactly the word written to copy 0
  logic [PRED_WORD_W-1:0] last_word0_q;
  logic [PRED_IDX_W-1:0]  last_addr0_q;

  always_ff @(posedge clk) begin
    if (train_write0) begin
      last_word0_q <= wdata0;
      last_addr0_q <= addr0;
    end
  end

  a_copies_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      train_write1 |-> (addr1 == last_addr0_q) && (wdata1 == last_word0_q));

  // An entry held by the other thread is never written, by training or hint.
  logic [PRED_ENTRIES-1:0] shadow_thread_q;

  always_ff @(posedge clk) begin
    if (ram_ce[0] && ram_we[0]) begin
      shadow_thread_q[addr0] <= wdata0[WORD_THREAD_BIT];
    end
  end

  a_foreign_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_we[0] && entry_valid_q[addr0] |-> (shadow_thread_q[addr0] == wdata0[WORD_THREAD_BIT]));

  // A newly valid entry starts from a zero vector.
  a_fresh_single_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
      train_set_valid && !entry_valid_q[train_idx_q] |-> $onehot(wdata1[VEC_W-1:0]));

  a_set_with_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      train_set_valid |-> train_write1);

  // ===========================================================================
  // Epoch
  // ===========================================================================
  a_epoch_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      epoch_bump |=> (entry_valid_q == '0));

  a_epoch_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled1 |-> (pred_epoch_count == $past(pred_epoch_count) + ($past(epoch_bump) ? 1 : 0)));

  // The compare made a cycle ahead matches a direct compare of the timer with
  // the interval of the previous cycle.
  a_epoch_expire :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled1 |-> (epoch_timer_expire_q ==
                    (($past(csr_epoch_interval) != '0) &&
                     ({1'b0, epoch_timer_q} + 1 >= {1'b0, $past(csr_epoch_interval)}))));

  a_valid_only_by_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled1 && !$past(train_set_valid) && !$past(hint_set_q) |->
      ((entry_valid_q & ~$past(entry_valid_q)) == '0));

  // a hint's valid flop is set in the cycle after its write, unless a bump
  // comes first
  a_hint_set_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      hint_write |=> hint_set_q && (hint_set_idx_q == $past(hint_idx)));

  a_hint_set_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled1 && hint_set_q |-> $past(hint_write));

  a_valid_by_hint :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled1 && $past(hint_set_q) && !$past(epoch_bump) |->
      ((entry_valid_q & ~$past(entry_valid_q) & ~(PRED_ENTRIES'(1) << $past(hint_set_idx_q))) == '0) &&
      entry_valid_q[$past(hint_set_idx_q)]);

  // ===========================================================================
  // Hint accesses
  // ===========================================================================
  // A hint reads copy 0 only when slot 0 does not read it, and writes both
  // copies only when no slot reads either. Neither happens while a training
  // runs or waits on the request port, so a hint takes no dispatch cycle and
  // never goes ahead of a violation's training. The exact hold and pending
  // checks above leave no room for a hint in either.
  a_hint_read_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      hint_read |-> !alloc_lq_wr_d0[0] && ram_ce[0] && !ram_we[0] && (addr0 == hint_idx) &&
                    !train_access && !pred_hold_req && train_idle && !lq_train_valid && !busy_q);

  a_hint_write_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      hint_write |-> (alloc_lq_wr_d0 == '0) && (ram_ce == '1) && (ram_we == '1) &&
                     (addr0 == hint_idx) && (addr1 == hint_idx) &&
                     (wdata0 == hint_word) && (wdata1 == hint_word) &&
                     !train_access && !pred_hold_req && train_idle && !lq_train_valid && !busy_q &&
                     !epoch_bump);

  a_hint_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(hint_read && hint_write));

  // Every table write comes from a training or a hint write.
  a_write_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ram_we[0] -> (train_write0 || hint_write)) && (ram_we[1] -> (train_write1 || hint_write)));

endmodule

bind nas_pred nas_pred_sva u_sva (.*);

// =============================================================================
// Hint engine
// =============================================================================
// The hint checker is bound into the hint unit and shares this file, so that
// every list that reads the predictor checker reads it too, hence the lint
// waiver.
// verilator lint_off DECLFILENAME
module nas_pred_hint_sva (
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
    hint_word,
    pend_valid_q,
    pend_idx_q,
    pend_dist_q,
    pick_thread
);

`include "nas_params.vh"

  input logic                             clk;
  input logic                             rst_n;
  input logic [LD_PIPES-1:0]              lq_wait_hint_valid;
  input logic [LD_PIPES*TID_W-1:0]        lq_wait_hint_thread;
  input logic [LD_PIPES*PRED_IDX_W-1:0]   lq_wait_hint_pred_idx;
  input logic [LD_PIPES*DIST_W-1:0]       lq_wait_hint_dist;
  input logic                             csr_train_enable;
  input logic                             epoch_bump;
  input logic [DISP_SLOTS-1:0]            alloc_lq_wr_d0;
  input logic                             train_idle;
  input logic                             lq_train_valid;
  input logic                             train_write;
  input logic [PRED_IDX_W-1:0]            train_idx;
  input logic [PRED_WORD_W-1:0]           ram_rdata0;
  input logic                             hint_entry_valid;
  input logic                             hint_read;
  input logic                             hint_write;
  input logic [PRED_IDX_W-1:0]            hint_idx;
  input logic [PRED_WORD_W-1:0]           hint_word;
  input logic [NAS_THREADS-1:0]           pend_valid_q;
  input logic [NAS_THREADS*PRED_IDX_W-1:0] pend_idx_q;
  input logic [NAS_THREADS*DIST_W-1:0]    pend_dist_q;
  input logic [TID_W-1:0]                 pick_thread;

  localparam WORD_THREAD_BIT = VEC_W;

  // ===========================================================================
  // Reference of the pending hints
  // ===========================================================================
  // Each thread keeps the newest hint that training could keep, until the
  // engine reads its entry or an epoch bump clears it, so the design's slot
  // must hold exactly that one hint.
  logic [NAS_THREADS-1:0]            ref_valid_q;
  logic [NAS_THREADS*PRED_IDX_W-1:0] ref_idx_q;
  logic [NAS_THREADS*DIST_W-1:0]     ref_dist_q;
  logic [NAS_THREADS-1:0]            kept;
  logic [NAS_THREADS*PRED_IDX_W-1:0] kept_idx;
  logic [NAS_THREADS*DIST_W-1:0]     kept_dist;
  logic [NAS_THREADS-1:0]            taken;

  always_comb begin
    kept      = '0;
    kept_idx  = '0;
    kept_dist = '0;
    for (int t = 0; t < NAS_THREADS; t++) begin
      for (int p = LD_PIPES - 1; p >= 0; p--) begin
        if (lq_wait_hint_valid[p] && lq_wait_hint_thread[p*TID_W+:TID_W] == TID_W'(t)) begin
          kept[t] = csr_train_enable && !epoch_bump &&
                    (lq_wait_hint_dist[p*DIST_W+:DIST_W] < VEC_W);
          kept_idx[t*PRED_IDX_W+:PRED_IDX_W] = lq_wait_hint_pred_idx[p*PRED_IDX_W+:PRED_IDX_W];
          kept_dist[t*DIST_W+:DIST_W]        = lq_wait_hint_dist[p*DIST_W+:DIST_W];
        end
      end
      taken[t] = hint_read && (pick_thread == TID_W'(t));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid_q <= '0;
      ref_idx_q   <= '0;
      ref_dist_q  <= '0;
    end else begin
      for (int t = 0; t < NAS_THREADS; t++) begin
        ref_valid_q[t] <= !epoch_bump && (kept[t] || (ref_valid_q[t] && !taken[t]));
        if (kept[t]) begin
          ref_idx_q[t*PRED_IDX_W+:PRED_IDX_W] <= kept_idx[t*PRED_IDX_W+:PRED_IDX_W];
          ref_dist_q[t*DIST_W+:DIST_W]        <= kept_dist[t*DIST_W+:DIST_W];
        end
      end
    end
  end

  for (genvar t = 0; t < NAS_THREADS; t++) begin : g_thread
    a_hint_pending_one :
    assert property (@(posedge clk) disable iff (!rst_n)
        pend_valid_q[t] == ref_valid_q[t] &&
        (ref_valid_q[t] -> pend_idx_q[t*PRED_IDX_W+:PRED_IDX_W] == ref_idx_q[t*PRED_IDX_W+:PRED_IDX_W] &&
                           pend_dist_q[t*DIST_W+:DIST_W] == ref_dist_q[t*DIST_W+:DIST_W]));
  end

  a_hint_read_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      hint_read |-> ref_valid_q[pick_thread] &&
                    hint_idx == ref_idx_q[pick_thread*PRED_IDX_W+:PRED_IDX_W]);

  // ===========================================================================
  // Hint in flight, from its read to its write or drop
  // ===========================================================================
  logic                   flight_q;
  logic                   decided_q;
  logic                   clean_q;
  logic [TID_W-1:0]       flight_thread_q;
  logic [PRED_IDX_W-1:0]  flight_idx_q;
  logic [DIST_W-1:0]      flight_dist_q;
  logic [PRED_WORD_W-1:0] read_word_q;
  logic                   read_valid_q;
  logic                   deciding;
  logic                   disturbed;
  logic                   conflict;
  logic                   table_free;
  logic [PRED_WORD_W-1:0] expected;

  assign deciding   = flight_q && !decided_q;
  assign disturbed  = flight_q && (epoch_bump || (train_write && train_idx == flight_idx_q));
  assign conflict   = deciding && hint_entry_valid &&
                      (ram_rdata0[WORD_THREAD_BIT] != flight_thread_q);
  assign table_free = train_idle && !lq_train_valid && !epoch_bump;

  // the word read with the hint's bit set, or the bit alone on a fresh entry
  always_comb begin
    expected = '0;
    if (read_valid_q && read_word_q[WORD_THREAD_BIT] == flight_thread_q)
      expected[VEC_W-1:0] = read_word_q[VEC_W-1:0];
    expected[flight_dist_q]   = 1'b1;
    expected[WORD_THREAD_BIT] = flight_thread_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q  <= 1'b0;
      decided_q <= 1'b0;
      clean_q   <= 1'b0;
    end else if (hint_read) begin
      flight_q  <= 1'b1;
      decided_q <= 1'b0;
      clean_q   <= 1'b1;
    end else if (flight_q) begin
      flight_q  <= !hint_write && !disturbed && !conflict;
      decided_q <= 1'b1;
      clean_q   <= clean_q && !disturbed;
    end
  end

  always_ff @(posedge clk) begin
    if (hint_read) begin
      flight_thread_q <= pick_thread;
      flight_idx_q    <= hint_idx;
      flight_dist_q   <= ref_dist_q[pick_thread*DIST_W+:DIST_W];
    end
    if (deciding) begin
      read_word_q  <= ram_rdata0;
      read_valid_q <= hint_entry_valid;
    end
  end

  // no table access while the engine has a hint that is not yet written
  a_hint_read_idle :
  assert property (@(posedge clk) disable iff (!rst_n) hint_read |-> !flight_q);

  a_hint_read_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      hint_read |-> !alloc_lq_wr_d0[0] && table_free);

  a_hint_decide_idx :
  assert property (@(posedge clk) disable iff (!rst_n) deciding |-> hint_idx == flight_idx_q);

  // The write comes after the read and the decision, in a cycle that no
  // dispatch slot, training or waiting request uses, and with no training
  // write or clear of the entry since the read.
  a_hint_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      hint_write |-> flight_q && decided_q && clean_q && !disturbed &&
                     (alloc_lq_wr_d0 == '0) && table_free);

  a_hint_write_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      hint_write |-> hint_idx == flight_idx_q && hint_word == expected &&
                     !(read_valid_q && read_word_q[WORD_THREAD_BIT] != flight_thread_q));

  // a decided, undisturbed hint is written in the first free cycle
  a_hint_write_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
      flight_q && decided_q && (alloc_lq_wr_d0 == '0) && table_free |-> hint_write);

  // a hint leaves the engine only by its write or for a cause
  a_hint_drop_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      flight_q && !hint_write && !disturbed && !conflict |=> flight_q);

endmodule
// verilator lint_on DECLFILENAME

bind nas_pred_hint nas_pred_hint_sva u_sva (.*);
