// =============================================================================
// tb_nas_pred.sv : predictor unit smoke test
// =============================================================================

module tb_nas_pred;

`include "nas_params.vh"

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int HASH_SALT   = 'h2b5;
  localparam RANDOM_CYCLES   = 40000;
  localparam TRAIN_TIMEOUT   = 64;
  localparam PC_POOL         = 24;
  localparam SQ_SHARE        = 18;

  localparam WATCHDOG_CYCLES = 200000;
  int cycles_run = 0;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk;
  // The bound checker reads the reset in disable iff, which lint takes for a
  // synchronous use next to the asynchronous one.
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic [DISP_SLOTS*TID_W-1:0]      disp_thread;
  logic [DISP_SLOTS*PC_W-1:0]       disp_pc;
  logic [DISP_SLOTS-1:0]            alloc_lq_wr_d0;
  logic [DISP_SLOTS*LQ_IDX_W-1:0]   alloc_lq_idx_d0;
  logic [DISP_SLOTS*TAG_W-1:0]      alloc_store_tag_d0;
  logic [DISP_SLOTS*DIST_W-1:0]     alloc_store_count_d0;
  logic                             alloc_hold_ack;
  logic [SQ_ENTRIES-1:0]            sq_valid;
  logic [SQ_ENTRIES-1:0]            sq_thread;
  logic [SQ_ENTRIES*TAG_W-1:0]      sq_tag;
  logic [SQ_ENTRIES-1:0]            sq_completed;
  logic                             lq_train_valid;
  logic [TID_W-1:0]                 lq_train_thread;
  logic [PRED_IDX_W-1:0]            lq_train_pred_idx;
  logic [DIST_W-1:0]                lq_train_dist;
  logic [LD_PIPES-1:0]              lq_wait_hint_valid;
  logic [LD_PIPES*TID_W-1:0]        lq_wait_hint_thread;
  logic [LD_PIPES*PRED_IDX_W-1:0]   lq_wait_hint_pred_idx;
  logic [LD_PIPES*DIST_W-1:0]       lq_wait_hint_dist;
  logic [EPOCH_CNT_W-1:0]           csr_epoch_interval;
  logic                             csr_epoch_clear;
  logic                             csr_train_enable;
  logic [DISP_SLOTS*PRED_IDX_W-1:0] pred_hash_d0;
  logic [DISP_SLOTS-1:0]            pred_row_wr_d2;
  logic [DISP_SLOTS*LQ_IDX_W-1:0]   pred_row_lq_idx_d2;
  logic [DISP_SLOTS*SQ_ENTRIES-1:0] pred_row_d2;
  logic [DISP_SLOTS*SQ_ENTRIES-1:0] pred_fp_d2;
  logic [DISP_SLOTS*SQ_ENTRIES-1:0] pred_fp1_d2;
  logic [DISP_SLOTS-1:0]            pred_walk_d2;
  logic                             pred_hold_req;
  logic                             pred_train_ready;
  logic [NAS_THREADS-1:0]           pred_train_pending;
  logic                             pred_train_event;
  logic                             pred_train_drop_event;
  logic [EPOCH_CNT_W-1:0]           pred_epoch_count;

  nas_pred dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .disp_thread          (disp_thread),
      .disp_pc              (disp_pc),
      .alloc_lq_wr_d0       (alloc_lq_wr_d0),
      .alloc_lq_idx_d0      (alloc_lq_idx_d0),
      .alloc_store_tag_d0   (alloc_store_tag_d0),
      .alloc_store_count_d0 (alloc_store_count_d0),
      .alloc_hold_ack       (alloc_hold_ack),
      .sq_valid             (sq_valid),
      .sq_thread            (sq_thread),
      .sq_tag               (sq_tag),
      .sq_completed         (sq_completed),
      .lq_train_valid       (lq_train_valid),
      .lq_train_thread      (lq_train_thread),
      .lq_train_pred_idx    (lq_train_pred_idx),
      .lq_train_dist        (lq_train_dist),
      .lq_wait_hint_valid   (lq_wait_hint_valid),
      .lq_wait_hint_thread  (lq_wait_hint_thread),
      .lq_wait_hint_pred_idx(lq_wait_hint_pred_idx),
      .lq_wait_hint_dist    (lq_wait_hint_dist),
      .csr_epoch_interval   (csr_epoch_interval),
      .csr_epoch_clear      (csr_epoch_clear),
      .csr_train_enable     (csr_train_enable),
      .pred_hash_d0         (pred_hash_d0),
      .pred_row_wr_d2       (pred_row_wr_d2),
      .pred_row_lq_idx_d2   (pred_row_lq_idx_d2),
      .pred_row_d2          (pred_row_d2),
      .pred_fp_d2           (pred_fp_d2),
      .pred_fp1_d2          (pred_fp1_d2),
      .pred_walk_d2         (pred_walk_d2),
      .pred_hold_req        (pred_hold_req),
      .pred_train_ready     (pred_train_ready),
      .pred_train_pending   (pred_train_pending),
      .pred_train_event     (pred_train_event),
      .pred_train_drop_event(pred_train_drop_event),
      .pred_epoch_count     (pred_epoch_count)
  );

  // ===========================================================================
  // Reference state
  // ===========================================================================
  // table
  bit              ref_valid  [PRED_ENTRIES];
  bit              ref_thread [PRED_ENTRIES];
  bit [VEC_W-1:0]  ref_vec    [PRED_ENTRIES];

  // epoch, timed to the interval of the previous cycle
  int unsigned     ref_timer;
  int unsigned     ref_epochs;
  int unsigned     ref_interval;

  // training in flight
  bit              tr_busy;
  bit              tr_thread;
  int              tr_idx;
  bit [DIST_W-1:0] tr_dist;
  bit              tr_conflict;
  bit              tr_bumped;
  int              tr_age;
  bit              tr_resolve;
  int              rs_idx;
  bit              rs_thread;
  bit [DIST_W-1:0] rs_dist;

  // dispatch lanes
  bit              p1_valid  [DISP_SLOTS];
  int              p1_hash   [DISP_SLOTS];
  bit              p1_thread [DISP_SLOTS];
  int              p1_tail   [DISP_SLOTS];
  int              p1_count  [DISP_SLOTS];
  int              p1_lq     [DISP_SLOTS];
  bit              p2_valid  [DISP_SLOTS];
  bit              p2_thread [DISP_SLOTS];
  int              p2_tail   [DISP_SLOTS];
  int              p2_lq     [DISP_SLOTS];
  bit [VEC_W-1:0]  p2_vec    [DISP_SLOTS];
  bit              p2_found  [DISP_SLOTS];
  int              p2_dist   [DISP_SLOTS];
  bit              p2_found1 [DISP_SLOTS];
  int              p2_dist1  [DISP_SLOTS];

  // store queue: per-thread tag window over physical entries
  int              st_head    [NAS_THREADS];
  int              st_tail    [NAS_THREADS];
  int              st_entry   [NAS_THREADS][128];
  bit              entry_busy [SQ_ENTRIES];

  // alloc model
  bit              hold_q;
  int              ack_wait;
  int              ack_percent;
  int              disp_percent;
  int              clear_percent;
  int              withdraw_percent;
  int              withdrawn;
  int              withdrawn_thread;
  bit              sq_frozen;

  // training pending, and the falls counted by cause
  localparam FALL_NONE     = -1;
  localparam FALL_WITHDRAW = 0;
  localparam FALL_CONFLICT = 1;
  localparam FALL_DISABLED = 2;
  int              drop_watch;
  bit              drop_watch_thread;
  int              pend_wait_other;
  int              pend_fall [3];

  // filter-wait hints: the pending hint of each thread and the one the
  // engine has read, with the causes that must drop it
  bit              hp_valid  [NAS_THREADS];
  int              hp_idx    [NAS_THREADS];
  bit [DIST_W-1:0] hp_dist   [NAS_THREADS];
  bit              fl_busy;
  bit              fl_thread;
  int              fl_idx;
  bit [DIST_W-1:0] fl_dist;
  bit              fl_cleared;
  bit              fl_trained;
  bit              hint_send  [LD_PIPES];
  bit              hint_thr   [LD_PIPES];
  int              hint_pidx  [LD_PIPES];
  int              hint_pdist [LD_PIPES];
  int              hint_percent;
  bit              slot1_only;
  bit              full_dispatch;
  longint          last_train_write;
  longint          last_hint_write;
  int              hints_sent;
  int              hints_refused;
  int              hints_replaced;
  int              hint_reads;
  int              hints_written;
  int              hint_drop_clear;
  int              hint_drop_train;
  int              hint_drop_other;
  int              hint_idle_waits;

  // FP, FP1 and walk flag of the last slot 0 load
  bit [SQ_ENTRIES-1:0] seen_fp;
  bit [SQ_ENTRIES-1:0] seen_fp1;
  bit                  seen_walk;

  // bookkeeping
  int              errors;
  int              rows_checked;
  int              rows_nonzero;
  int              fps_found;
  int              fp1s_found;
  int              trains_done;
  int              drops_seen;
  int              bumps_mid_train;
  longint unsigned pc_pool [PC_POOL];

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic int hash_of(longint unsigned pc, bit thread);
    int h;
    h = int'((pc >> 2) & 64'h3ff) ^ int'((pc >> 12) & 64'h3ff) ^ (int'((pc >> 1) & 64'h1) << 9);
    if (thread) h = h ^ int'(HASH_SALT);
    return h;
  endfunction

  // PC in the first 4 KB that hashes to idx for the thread
  function automatic longint unsigned pc_for(int idx, bit thread);
    int low;
    low = thread ? (idx ^ int'(HASH_SALT)) : idx;
    return longint'(low) << 2;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR t=%0t %s", $time, what);
  endtask

  task automatic ref_reset();
    for (int i = 0; i < PRED_ENTRIES; i++) ref_valid[i] = 0;
    ref_timer    = 0;
    ref_epochs   = 0;
    ref_interval = csr_epoch_interval;
    tr_busy    = 0;
    tr_resolve = 0;
    for (int t = 0; t < NAS_THREADS; t++) hp_valid[t] = 0;
    fl_busy = 0;
    for (int s = 0; s < DISP_SLOTS; s++) begin
      p1_valid[s] = 0;
      p2_valid[s] = 0;
    end
    hold_q = 0;
  endtask

  task automatic sq_reset();
    for (int t = 0; t < NAS_THREADS; t++) begin
      st_head[t] = $urandom_range(0, 127);
      st_tail[t] = st_head[t];
    end
    for (int e = 0; e < SQ_ENTRIES; e++) entry_busy[e] = 0;
    sq_valid     = '0;
    sq_completed = '0;
    for (int e = 0; e < SQ_ENTRIES; e++) begin
      sq_thread[e]               = 1'($urandom);
      sq_tag[e*TAG_W+:TAG_W]     = 7'($urandom);
    end
  endtask

  function automatic bit tag_in_use(bit thread, bit [TAG_W-1:0] tag);
    for (int e = 0; e < SQ_ENTRIES; e++) begin
      if (sq_valid[e] && sq_thread[e] == thread && sq_tag[e*TAG_W+:TAG_W] == tag) return 1;
    end
    return 0;
  endfunction

  task automatic drop_tag(bit thread, bit [TAG_W-1:0] tag);
    for (int e = 0; e < SQ_ENTRIES; e++) begin
      if (!entry_busy[e] && sq_thread[e] == thread && sq_tag[e*TAG_W+:TAG_W] == tag)
        sq_valid[e] = 0;
    end
  endtask

  // one store allocation, drain and a few completions per call
  task automatic sq_step();
    if (sq_frozen) return;
    for (int t = 0; t < NAS_THREADS; t++) begin
      int live;
      live = (st_tail[t] - st_head[t]) & 127;
      if (live > 0 && $urandom_range(0, 99) < 30) begin
        bit [SQ_IDX_W-1:0] e;
        e = SQ_IDX_W'(st_entry[t][st_head[t]]);
        entry_busy[e] = 0;
        sq_valid[e]   = 0;
        st_head[t]    = (st_head[t] + 1) & 127;
      end
      live = (st_tail[t] - st_head[t]) & 127;
      if (live < SQ_SHARE && $urandom_range(0, 99) < 35) begin
        bit                found;
        bit [SQ_IDX_W-1:0] e;
        found = 0;
        e     = '0;
        for (int k = 0; k < SQ_ENTRIES && !found; k++) begin
          bit [SQ_IDX_W-1:0] c;
          c = SQ_IDX_W'($urandom_range(0, SQ_ENTRIES - 1));
          if (!entry_busy[c]) begin
            found = 1;
            e     = c;
          end
        end
        if (found) begin
          drop_tag(1'(t), TAG_W'(st_tail[t]));
          entry_busy[e]          = 1;
          sq_valid[e]            = 1;
          sq_thread[e]           = 1'(t);
          sq_tag[e*TAG_W+:TAG_W] = 7'(st_tail[t]);
          sq_completed[e]        = 0;
          st_entry[t][st_tail[t]] = int'(e);
          st_tail[t]             = (st_tail[t] + 1) & 127;
        end
      end
    end
    for (int k = 0; k < 3; k++) begin
      bit [SQ_IDX_W-1:0] e;
      e = SQ_IDX_W'($urandom_range(0, SQ_ENTRIES - 1));
      if (sq_valid[e]) sq_completed[e] = 1'($urandom_range(0, 1));
    end

    // Free entries now and then show a valid store outside the tag window,
    // older than the head or younger than the tail, with tags kept unique
    // per thread as in the SQ.
    if ($urandom_range(0, 99) < 20) begin
      bit [SQ_IDX_W-1:0] e;
      e = SQ_IDX_W'($urandom_range(0, SQ_ENTRIES - 1));
      if (!entry_busy[e] && sq_valid[e]) begin
        sq_valid[e] = 0;
      end else if (!entry_busy[e]) begin
        bit             t;
        bit [TAG_W-1:0] tag;
        t   = 1'($urandom_range(0, 1));
        tag = TAG_W'(($urandom_range(0, 1) != 0) ? st_tail[t] + $urandom_range(0, 40)
                                                 : st_head[t] - 1 - $urandom_range(0, 40));
        if (!tag_in_use(t, tag)) begin
          sq_valid[e]            = 1;
          sq_thread[e]           = t;
          sq_tag[e*TAG_W+:TAG_W] = tag;
          sq_completed[e]        = 1'($urandom_range(0, 1));
        end
      end
    end
  endtask

  // ===========================================================================
  // Per-cycle drive
  // ===========================================================================
  bit           want_train;
  int           table_check_idx = -1;
  int           hint_check_idx  = -1;
  bit           next_train_thread;
  bit [PRED_IDX_W-1:0] next_train_idx;
  bit [DIST_W-1:0]     next_train_dist;
  bit           force_clear;
  int unsigned  set_interval;
  bit           set_enable;
  bit           quiet_dispatch;
  bit           directed_load  [DISP_SLOTS];
  longint       directed_pc    [DISP_SLOTS];
  bit           directed_thread[DISP_SLOTS];
  bit           directed_fixed;
  int           directed_tail;
  int           directed_count;

  task automatic drive();
    bit allow;

    if (table_check_idx >= 0) begin
      if (!tr_resolve) check_table(table_check_idx);
    end
    // resolve a training that overlapped an epoch bump
    if (tr_resolve) begin
      tr_resolve = 0;
      if (dut.entry_valid_q[rs_idx]) begin
        ref_valid[rs_idx]  = 1;
        ref_thread[rs_idx] = rs_thread;
        ref_vec[rs_idx]    = '0;
        ref_vec[rs_idx][rs_dist] = 1;
      end else begin
        ref_valid[rs_idx] = 0;
      end
      check_table(rs_idx);
      // a request taken in the completing cycle saw the unresolved entry
      if (tr_busy && tr_idx == rs_idx)
        tr_conflict = ref_valid[tr_idx] && (ref_thread[tr_idx] != tr_thread);
    end
    table_check_idx = -1;
    // a hint's valid flop follows its write by a cycle
    if (hint_check_idx >= 0 && !dut.hint_set_q) begin
      check_table(hint_check_idx);
      hint_check_idx = -1;
    end

    sq_step();

    // hold acknowledge, withheld for at most three cycles in a row
    alloc_hold_ack = hold_q && (($urandom_range(0, 99) < ack_percent) || ack_wait >= 3);
    ack_wait       = (hold_q && !alloc_hold_ack) ? ack_wait + 1 : 0;
    allow          = !hold_q && !quiet_dispatch;

    // dispatch
    alloc_lq_wr_d0 = '0;
    for (int s = 0; s < DISP_SLOTS; s++) begin
      bit              thread;
      longint unsigned pc;
      bit              load;
      bit              fixed;
      fixed = directed_load[s] && directed_fixed;
      if (directed_load[s]) begin
        load   = allow;
        thread = directed_thread[s];
        pc     = directed_pc[s];
        if (allow) directed_load[s] = 0;
      end else if (full_dispatch || slot1_only) begin
        load   = allow && (full_dispatch || s == 1);
        thread = 1'($urandom);
        pc     = pc_pool[$urandom_range(0, PC_POOL - 1)];
      end else begin
        load   = allow && ($urandom_range(0, 99) < disp_percent);
        thread = 1'($urandom);
        pc     = pc_pool[$urandom_range(0, PC_POOL - 1)];
        if ($urandom_range(0, 7) == 0) pc = {$urandom, $urandom};
      end
      disp_thread[s]                       = thread;
      disp_pc[s*PC_W+:PC_W]                = pc;
      alloc_lq_wr_d0[s]                    = load;
      alloc_lq_idx_d0[s*LQ_IDX_W+:LQ_IDX_W] = 6'($urandom);
      alloc_store_tag_d0[s*TAG_W+:TAG_W]   = 7'(st_tail[thread]);
      alloc_store_count_d0[s*DIST_W+:DIST_W] =
          6'($urandom_range(0, 3) == 0 ? $urandom_range(0, 36) : ((st_tail[thread] - st_head[thread]) & 127));
      if (fixed) begin
        alloc_store_tag_d0[s*TAG_W+:TAG_W]     = TAG_W'(directed_tail);
        alloc_store_count_d0[s*DIST_W+:DIST_W] = DIST_W'(directed_count);
      end
    end

    // training request, held until taken or withdrawn as by a flush
    if (lq_train_valid && $urandom_range(0, 99) < withdraw_percent) begin
      lq_train_valid = 0;
      withdrawn++;
      withdrawn_thread = int'(lq_train_thread);
    end
    if (!lq_train_valid && want_train) begin
      lq_train_valid    = 1;
      lq_train_thread   = next_train_thread;
      lq_train_pred_idx = next_train_idx;
      lq_train_dist     = next_train_dist;
      want_train        = 0;
    end

    // hints, one-cycle pulses, directed or random
    lq_wait_hint_valid = '0;
    for (int lane = 0; lane < LD_PIPES; lane++) begin
      bit             thread;
      int             idx;
      bit [DIST_W-1:0] distance;
      if (hint_send[lane]) begin
        thread = hint_thr[lane];
        idx    = hint_pidx[lane];
        distance = DIST_W'(hint_pdist[lane]);
        hint_send[lane] = 0;
      end else if ($urandom_range(0, 999) < hint_percent) begin
        thread   = 1'($urandom);
        idx      = hash_of(pc_pool[$urandom_range(0, PC_POOL - 1)], thread);
        distance = DIST_W'($urandom_range(0, 7) == 0 ? $urandom_range(0, 63) : $urandom_range(0, 6));
      end else begin
        continue;
      end
      lq_wait_hint_valid[lane]                          = 1'b1;
      lq_wait_hint_thread[lane*TID_W+:TID_W]            = thread;
      lq_wait_hint_pred_idx[lane*PRED_IDX_W+:PRED_IDX_W] = PRED_IDX_W'(idx);
      lq_wait_hint_dist[lane*DIST_W+:DIST_W]            = distance;
    end
    // the LQ passes on one hint per thread, lane 0 first
    if ((&lq_wait_hint_valid) && lq_wait_hint_thread[0+:TID_W] == lq_wait_hint_thread[TID_W+:TID_W])
      lq_wait_hint_valid[1] = 1'b0;

    csr_epoch_clear    = force_clear || ($urandom_range(0, 9999) < clear_percent);
    force_clear        = 0;
    csr_epoch_interval = set_interval;
    csr_train_enable   = set_enable;
  endtask

  // ===========================================================================
  // Per-cycle check and reference update
  // ===========================================================================
  task automatic check();
    bit bump;
    bit take;

    // hash
    for (int s = 0; s < DISP_SLOTS; s++) begin
      int exp_hash;
      exp_hash = hash_of(disp_pc[s*PC_W+:PC_W], disp_thread[s]);
      if (pred_hash_d0[s*PRED_IDX_W+:PRED_IDX_W] !== 10'(exp_hash))
        fail($sformatf("slot %0d hash %h expected %h", s, pred_hash_d0[s*PRED_IDX_W+:PRED_IDX_W], exp_hash));
    end

    // D2 rows and FP
    for (int s = 0; s < DISP_SLOTS; s++) begin
      bit [SQ_ENTRIES-1:0] exp_row;
      bit [SQ_ENTRIES-1:0] exp_fp;
      bit [SQ_ENTRIES-1:0] exp_fp1;
      exp_row = '0;
      exp_fp  = '0;
      exp_fp1 = '0;
      if (p2_valid[s]) begin
        for (int e = 0; e < SQ_ENTRIES; e++) begin
          int  tag;
          int  distance;
          bit  older;
          bit  mine;
          tag   = int'(sq_tag[e*TAG_W+:TAG_W]);
          distance  = (p2_tail[s] - 1 - tag) & 127;
          older = ((tag - p2_tail[s]) & 127) >= 64;
          mine  = sq_valid[e] && (sq_thread[e] == p2_thread[s]);
          exp_row[e] = mine && older && !sq_completed[e] && distance < VEC_W && p2_vec[s][distance];
          exp_fp[e]  = mine && p2_found[s] && (distance == p2_dist[s]);
          exp_fp1[e] = mine && p2_found1[s] && (distance == p2_dist1[s]);
        end
      end
      if (pred_row_wr_d2[s] !== p2_valid[s]) fail($sformatf("slot %0d row write %0b", s, pred_row_wr_d2[s]));
      if (p2_valid[s] && pred_row_lq_idx_d2[s*LQ_IDX_W+:LQ_IDX_W] !== 6'(p2_lq[s]))
        fail($sformatf("slot %0d row index", s));
      if (pred_row_d2[s*SQ_ENTRIES+:SQ_ENTRIES] !== exp_row)
        fail($sformatf("slot %0d row %h expected %h", s, pred_row_d2[s*SQ_ENTRIES+:SQ_ENTRIES], exp_row));
      if (pred_fp_d2[s*SQ_ENTRIES+:SQ_ENTRIES] !== exp_fp)
        fail($sformatf("slot %0d fp %h expected %h", s, pred_fp_d2[s*SQ_ENTRIES+:SQ_ENTRIES], exp_fp));
      if (pred_fp1_d2[s*SQ_ENTRIES+:SQ_ENTRIES] !== exp_fp1)
        fail($sformatf("slot %0d fp1 %h expected %h", s, pred_fp1_d2[s*SQ_ENTRIES+:SQ_ENTRIES], exp_fp1));
      if (pred_walk_d2[s] !== (exp_fp1 != 0))
        fail($sformatf("slot %0d walk flag %0b expected %0b", s, pred_walk_d2[s], exp_fp1 != 0));
      if (s == 0 && p2_valid[s]) begin
        seen_fp   = pred_fp_d2[s*SQ_ENTRIES+:SQ_ENTRIES];
        seen_fp1  = pred_fp1_d2[s*SQ_ENTRIES+:SQ_ENTRIES];
        seen_walk = pred_walk_d2[s];
      end
      if (p2_valid[s]) begin
        rows_checked++;
        if (exp_row != 0) rows_nonzero++;
        if (exp_fp != 0) fps_found++;
        if (exp_fp1 != 0) fp1s_found++;
      end
    end

    // D1 against the reference table, then shift the lanes
    for (int s = 0; s < DISP_SLOTS; s++) begin
      bit             hit;
      bit [VEC_W-1:0] vec;
      p2_valid[s]  = p1_valid[s];
      p2_thread[s] = p1_thread[s];
      p2_tail[s]   = p1_tail[s];
      p2_lq[s]     = p1_lq[s];
      hit = p1_valid[s] && ref_valid[p1_hash[s]] && (ref_thread[p1_hash[s]] == p1_thread[s]);
      vec = hit ? ref_vec[p1_hash[s]] : '0;
      p2_vec[s]   = vec;
      p2_found[s]  = 0;
      p2_dist[s]   = 0;
      p2_found1[s] = 0;
      p2_dist1[s]  = 0;
      for (int k = 0; k < VEC_W; k++) begin
        if (vec[k] && k < p1_count[s]) begin
          if (!p2_found[s]) begin
            p2_found[s] = 1;
            p2_dist[s]  = k;
          end else if (!p2_found1[s]) begin
            p2_found1[s] = 1;
            p2_dist1[s]  = k;
          end
        end
      end
      p1_valid[s]  = alloc_lq_wr_d0[s];
      p1_hash[s]   = hash_of(disp_pc[s*PC_W+:PC_W], disp_thread[s]);
      p1_thread[s] = disp_thread[s];
      p1_tail[s]   = int'(alloc_store_tag_d0[s*TAG_W+:TAG_W]);
      p1_count[s]  = int'(alloc_store_count_d0[s*DIST_W+:DIST_W]);
      p1_lq[s]     = int'(alloc_lq_idx_d0[s*LQ_IDX_W+:LQ_IDX_W]);
    end

    // epoch
    bump = csr_epoch_clear;
    if (ref_interval != 0 && ref_timer + 1 >= ref_interval) bump = 1;
    if (pred_epoch_count !== 32'(ref_epochs)) fail($sformatf("epoch count %0d expected %0d", pred_epoch_count, ref_epochs));

    // control outputs are never unknown
    if ($isunknown({pred_hold_req, pred_train_ready, pred_train_event, pred_train_drop_event}))
      fail("unknown training control output");

    // Training pending: the request on the port and the one with the trainer.
    // Falls after a drop or a withdrawal are counted when they are seen.
    take = lq_train_valid && pred_train_ready;
    for (int t = 0; t < NAS_THREADS; t++) begin
      bit exp_pending;
      exp_pending = (lq_train_valid && lq_train_thread == t) || (tr_busy && tr_thread == t);
      if (pred_train_pending[t] !== exp_pending)
        fail($sformatf("thread %0d training pending %0b expected %0b", t, pred_train_pending[t], exp_pending));
    end
    if (lq_train_valid && !pred_train_ready && tr_busy && tr_thread != lq_train_thread &&
        (&pred_train_pending))
      pend_wait_other++;
    if (drop_watch != FALL_NONE && !pred_train_pending[drop_watch_thread]) pend_fall[drop_watch]++;
    drop_watch = FALL_NONE;
    if (withdrawn_thread >= 0 && !pred_train_pending[withdrawn_thread]) pend_fall[FALL_WITHDRAW]++;
    withdrawn_thread = -1;
    if (pred_train_drop_event) begin
      drop_watch        = (take && !csr_train_enable) ? FALL_DISABLED : FALL_CONFLICT;
      drop_watch_thread = (take && !csr_train_enable) ? lq_train_thread : tr_thread;
    end

    // a hint never holds dispatch
    if (pred_hold_req && !tr_busy) fail("dispatch hold without a training");

    hint_step(bump);

    // training completion
    if (pred_train_event) begin
      if (!tr_busy) fail("train write with no request");
      else begin
        if (tr_conflict && !tr_bumped) fail($sformatf("entry %0d of the other thread was trained", tr_idx));
        if (tr_bumped || bump) begin
          tr_resolve = 1;
          rs_idx     = tr_idx;
          rs_thread  = tr_thread;
          rs_dist    = tr_dist;
        end else begin
          if (!(ref_valid[tr_idx] && ref_thread[tr_idx] == tr_thread)) ref_vec[tr_idx] = '0;
          ref_vec[tr_idx][tr_dist] = 1;
          ref_thread[tr_idx] = tr_thread;
          ref_valid[tr_idx]  = 1;
        end
        trains_done++;
        tr_busy = 0;
        table_check_idx = tr_idx;
      end
    end
    if (pred_train_drop_event && !(take && !csr_train_enable)) begin
      if (!tr_busy) fail("drop with no request");
      else if (!tr_conflict) fail($sformatf("training of entry %0d dropped without a conflict", tr_idx));
      drops_seen++;
      tr_busy = 0;
    end
    if (take && !csr_train_enable && !pred_train_drop_event) fail("disabled training not dropped");
    if (take && csr_train_enable && tr_busy) fail("request taken while another is in flight");
    if (tr_busy) begin
      tr_age++;
      if (bump) tr_bumped = 1;
      if (tr_age > TRAIN_TIMEOUT) begin
        fail("training did not finish");
        tr_busy = 0;
      end
    end

    // training request
    if (take) begin
      if (csr_train_enable) begin
        tr_busy     = 1;
        tr_thread   = lq_train_thread;
        tr_idx      = int'(lq_train_pred_idx);
        tr_dist     = lq_train_dist;
        tr_conflict = ref_valid[tr_idx] && (ref_thread[tr_idx] != tr_thread);
        tr_bumped   = bump;
        tr_age      = 0;
      end else begin
        drops_seen++;
      end
    end

    // epoch bump applies last, as in the design
    if (bump) begin
      if (tr_busy) bumps_mid_train++;
      for (int i = 0; i < PRED_ENTRIES; i++) ref_valid[i] = 0;
      ref_epochs++;
      ref_timer = 0;
    end else if (ref_interval != 0) begin
      ref_timer++;
    end else begin
      ref_timer = 0;
    end
    ref_interval = csr_epoch_interval;

    hold_q = pred_hold_req;
  endtask

  // ===========================================================================
  // Hint reference
  // ===========================================================================
  // The engine's choice between two waiting threads is taken from the design,
  // and everything else is checked against the reference: which hint it
  // reads, when it reads and writes, the word it writes and why it drops.
  task automatic hint_step(bit bump);
    bit [NAS_THREADS-1:0] kept;
    int                   kept_idx  [NAS_THREADS];
    bit [DIST_W-1:0]      kept_dist [NAS_THREADS];
    bit                   busy;

    busy = tr_busy || lq_train_valid || pred_hold_req;

    // engine back to idle without a write: the hint was dropped
    if (fl_busy && dut.u_hint.state_q == 2'd0) begin
      if (fl_cleared) begin
        hint_drop_clear++;
      end else if (fl_trained) begin
        hint_drop_train++;
      end else if (ref_valid[fl_idx] && (ref_thread[fl_idx] != fl_thread)) begin
        hint_drop_other++;
      end else if (!(tr_resolve && rs_idx == fl_idx)) begin
        fail($sformatf("hint of entry %0d dropped without a cause", fl_idx));
      end
      fl_busy = 0;
    end

    // the write
    if (dut.hint_write) begin
      if (!fl_busy) begin
        fail("hint write with no hint read");
      end else begin
        if (fl_cleared || fl_trained)
          fail($sformatf("hint of entry %0d written after a clear or training write", fl_idx));
        if (alloc_lq_wr_d0 != '0 || busy || bump)
          fail("hint written in a cycle with a dispatch read, a training or a clear");
        if (ref_valid[fl_idx] && ref_thread[fl_idx] != fl_thread)
          fail($sformatf("hint of thread %0d wrote entry %0d of the other thread", fl_thread, fl_idx));
        if (!(ref_valid[fl_idx] && ref_thread[fl_idx] == fl_thread)) ref_vec[fl_idx] = '0;
        ref_vec[fl_idx][fl_dist] = 1;
        ref_thread[fl_idx] = fl_thread;
        ref_valid[fl_idx]  = 1;
        hint_check_idx     = fl_idx;
        last_hint_write    = cycles_run;
        hints_written++;
      end
      fl_busy = 0;
    end else if (fl_busy) begin
      if (bump) fl_cleared = 1;
      if ((dut.train_write0 || dut.train_write1) && dut.train_idx_q == fl_idx) fl_trained = 1;
      if (dut.u_hint.state_q == 2'd2 && !busy && !bump && alloc_lq_wr_d0 != '0) hint_idle_waits++;
    end

    // the read takes the picked thread's pending hint
    if (dut.hint_read) begin
      bit t;
      t = dut.u_hint.pick_thread;
      if (fl_busy) fail("hint read while another is in flight");
      if (alloc_lq_wr_d0[0] || busy || bump) fail("hint read in a cycle with slot 0, a training or a clear");
      if (!hp_valid[t] || dut.hint_idx != PRED_IDX_W'(hp_idx[t])) begin
        fail($sformatf("hint read of entry %0d, thread %0d has %0b/%0d", dut.hint_idx, t, hp_valid[t],
                       hp_idx[t]));
      end
      if (hp_valid[1 - t] && dut.u_hint.turn_q != t) fail("hint threads not taken in turn");
      fl_busy      = 1;
      fl_thread    = t;
      fl_idx       = hp_idx[t];
      fl_dist      = hp_dist[t];
      fl_cleared   = 0;
      fl_trained   = 0;
      hp_valid[t]  = 0;
      hint_reads++;
    end

    // arrivals, lane 0 first, replacing the pending hint of the thread
    kept = '0;
    for (int lane = LD_PIPES - 1; lane >= 0; lane--) begin
      if (lq_wait_hint_valid[lane]) begin
        int t;
        t = int'(lq_wait_hint_thread[lane*TID_W+:TID_W]);
        kept[t]      = csr_train_enable && !bump && (lq_wait_hint_dist[lane*DIST_W+:DIST_W] < VEC_W);
        kept_idx[t]  = int'(lq_wait_hint_pred_idx[lane*PRED_IDX_W+:PRED_IDX_W]);
        kept_dist[t] = lq_wait_hint_dist[lane*DIST_W+:DIST_W];
      end
    end
    for (int lane = 0; lane < LD_PIPES; lane++) begin
      if (lq_wait_hint_valid[lane]) begin
        hints_sent++;
        if (!csr_train_enable || lq_wait_hint_dist[lane*DIST_W+:DIST_W] >= VEC_W) hints_refused++;
        else if (bump) hint_drop_clear++;
      end
    end
    for (int t = 0; t < NAS_THREADS; t++) begin
      if (kept[t]) begin
        if (hp_valid[t]) hints_replaced++;
        hp_valid[t] = 1;
        hp_idx[t]   = kept_idx[t];
        hp_dist[t]  = kept_dist[t];
      end
    end

    // a clear drops every pending hint
    if (bump) begin
      for (int t = 0; t < NAS_THREADS; t++) begin
        if (hp_valid[t]) hint_drop_clear++;
        hp_valid[t] = 0;
      end
    end

    if (pred_train_event) last_train_write = cycles_run;
  endtask

  // ===========================================================================
  // Cycle loop and reset
  // ===========================================================================
  bit take_seen;

  task automatic cycle();
    cycles_run++;
    if (cycles_run > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog after %0d cycles", cycles_run);
      $display("TEST FAILED (watchdog)");
      $finish;
    end
    @(posedge clk);
    #1;
    if (take_seen) begin
      lq_train_valid = 0;
      take_seen = 0;
    end
    drive();
    #3;
    take_seen = lq_train_valid && pred_train_ready;
    check();
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 0;
    lq_train_valid = 0;
    lq_wait_hint_valid = '0;
    for (int lane = 0; lane < LD_PIPES; lane++) hint_send[lane] = 0;
    take_seen = 0;
    alloc_lq_wr_d0 = '0;
    alloc_hold_ack = 0;
    csr_epoch_clear = 0;
    repeat (cycles) @(posedge clk);
    #1;
    ref_reset();
    rst_n = 1;
  endtask

  // ===========================================================================
  // Directed sequences
  // ===========================================================================
  task automatic train(bit thread, bit [PRED_IDX_W-1:0] idx, bit [DIST_W-1:0] distance);
    want_train        = 1;
    next_train_thread = thread;
    next_train_idx    = idx;
    next_train_dist   = distance;
    cycle();
    while (lq_train_valid || tr_busy || want_train || pred_hold_req) cycle();
  endtask

  // one load on slot 0, row checked by the loop two cycles later
  task automatic load_at(bit thread, int idx);
    directed_load[0]   = 1;
    directed_thread[0] = thread;
    directed_pc[0]     = pc_for(idx, thread);
    cycle();
    while (directed_load[0]) cycle();
    repeat (3) cycle();
  endtask

  // both copies hold the reference word wherever the valid flop is set
  task automatic check_table(int idx);
    bit [PRED_RAM_W-1:0] word0;
    bit [PRED_RAM_W-1:0] word1;
    if (dut.entry_valid_q[idx] != ref_valid[idx])
      fail($sformatf("entry %0d valid flop %0b expected %0b", idx, dut.entry_valid_q[idx], ref_valid[idx]));
    if (ref_valid[idx]) begin
      word0 = dut.g_copy[0].u_ram.u_macro.mem[idx];
      word1 = dut.g_copy[1].u_ram.u_macro.mem[idx];
      if (word0[PRED_WORD_W-1:0] != {ref_thread[idx], ref_vec[idx]} ||
          word1[PRED_WORD_W-1:0] != {ref_thread[idx], ref_vec[idx]})
        fail($sformatf("entry %0d words %h %h expected %0b/%h", idx, word0, word1, ref_thread[idx],
                       ref_vec[idx]));
    end
  endtask

  task automatic expect_entry(int idx, bit valid, bit thread, bit [VEC_W-1:0] vec, string what);
    if (ref_valid[idx] != valid || (valid && (ref_thread[idx] != thread || ref_vec[idx] != vec)))
      fail($sformatf("%s: reference entry %0d is %0b/%0b/%h", what, idx, ref_valid[idx],
                     ref_thread[idx], ref_vec[idx]));
  endtask

  // ===========================================================================
  // Second predicted store
  // ===========================================================================
  int walk_cases;

  // The thread's stores take every tag from tail - 1 down to tail - count in
  // scattered entries, some completed, and the other thread's stores take the
  // same tags in the entries left over.
  task automatic sq_place(bit thread, int tail, int count);
    int order [SQ_ENTRIES];
    for (int e = 0; e < SQ_ENTRIES; e++) order[e] = e;
    for (int e = SQ_ENTRIES - 1; e > 0; e--) begin
      int pick;
      int swap;
      pick        = $urandom_range(0, e);
      swap        = order[e];
      order[e]    = order[pick];
      order[pick] = swap;
    end
    sq_frozen = 1;
    for (int k = 0; k < SQ_ENTRIES; k++) begin
      int e;
      e                      = order[k];
      entry_busy[e]          = 0;
      sq_valid[e]            = 1;
      sq_thread[e]           = (k < count) ? thread : !thread;
      sq_tag[e*TAG_W+:TAG_W] = TAG_W'(tail - 1 - ((k < count) ? k : k - count));
      sq_completed[e]        = ($urandom_range(0, 3) == 0);
    end
  endtask

  function automatic bit [SQ_ENTRIES-1:0] entry_at(bit thread, int tail, int distance);
    bit [SQ_ENTRIES-1:0] hot;
    hot = '0;
    if (distance < 0) return hot;
    for (int e = 0; e < SQ_ENTRIES; e++) begin
      if (sq_valid[e] && sq_thread[e] == thread && sq_tag[e*TAG_W+:TAG_W] == TAG_W'(tail - 1 - distance))
        hot[e] = 1;
    end
    return hot;
  endfunction

  // A load trained with up to three distances (-1 for none). The store at
  // distance gone_dist leaves the SQ before the load is dispatched. The FP
  // and FP1 distances that the load must get are given, -1 for none.
  task automatic walk_case(string what, bit thread, int idx, int tail, int count,
                           int dist_a, int dist_b, int dist_c, int gone_dist,
                           int exp_fp_dist, int exp_fp1_dist);
    bit [SQ_ENTRIES-1:0] exp_fp;
    bit [SQ_ENTRIES-1:0] exp_fp1;
    sq_place(thread, tail, count);
    if (dist_a >= 0) train(thread, PRED_IDX_W'(idx), DIST_W'(dist_a));
    if (dist_b >= 0) train(thread, PRED_IDX_W'(idx), DIST_W'(dist_b));
    if (dist_c >= 0) train(thread, PRED_IDX_W'(idx), DIST_W'(dist_c));
    sq_valid = sq_valid & ~entry_at(thread, tail, gone_dist);
    exp_fp   = entry_at(thread, tail, exp_fp_dist);
    exp_fp1  = entry_at(thread, tail, exp_fp1_dist);

    directed_fixed = 1;
    directed_tail  = tail;
    directed_count = count;
    seen_fp        = '0;
    seen_fp1       = '0;
    seen_walk      = 0;
    load_at(thread, idx);
    directed_fixed = 0;

    if (seen_fp != exp_fp || seen_fp1 != exp_fp1 || seen_walk != (exp_fp1 != 0))
      fail($sformatf("%s: fp %h fp1 %h walk %0b, expected %h %h %0b", what, seen_fp, seen_fp1,
                     seen_walk, exp_fp, exp_fp1, exp_fp1 != 0));
    if ((exp_fp1_dist >= 0 && exp_fp1_dist != gone_dist) != (exp_fp1 != 0))
      fail($sformatf("%s: the placed queue has no store at the expected FP1", what));
    walk_cases++;
  endtask

  // ===========================================================================
  // Training pending
  // ===========================================================================
  // A request of thread 0 is taken, and one of thread 1 is presented behind
  // it while the trainer is still busy. With withdraw set, the second request
  // is withdrawn one cycle after it appears.
  task automatic train_behind(int idx, bit withdraw);
    want_train        = 1;
    next_train_thread = 0;
    next_train_idx    = PRED_IDX_W'(idx);
    next_train_dist   = DIST_W'(1);
    cycle();
    while (want_train || lq_train_valid) cycle();
    want_train        = 1;
    next_train_thread = 1;
    next_train_idx    = PRED_IDX_W'(idx + 1);
    next_train_dist   = DIST_W'(2);
    cycle();
    if (withdraw) begin
      withdraw_percent = 100;
      cycle();
      withdraw_percent = 0;
    end
    while (lq_train_valid || tr_busy || want_train || pred_hold_req) cycle();
  endtask

  // ===========================================================================
  // Hints
  // ===========================================================================
  task automatic send_hint(int lane, bit thread, int idx, int distance);
    hint_send[lane]  = 1;
    hint_thr[lane]   = thread;
    hint_pidx[lane]  = idx;
    hint_pdist[lane] = distance;
  endtask

  // until no hint is about to be sent, waits or is in flight
  task automatic hints_settle();
    cycle();
    while (hint_send[0] || hint_send[1] || hp_valid[0] || hp_valid[1] || fl_busy) cycle();
    cycle();
  endtask

  // until the engine holds a read hint that waits for its write
  task automatic hint_waiting();
    cycle();
    while (!(fl_busy && dut.u_hint.state_q == 2'd2)) cycle();
  endtask

  int drops_before;
  int reads_before;
  int writes_before;
  int replaced_before;
  int other_before;
  int clear_before;
  int trained_before;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;

    for (int i = 0; i < PC_POOL; i++) pc_pool[i] = {32'h0, $urandom} & 64'h0000_0000_003f_fffe;

    disp_thread = '0;
    disp_pc = '0;
    alloc_lq_idx_d0 = '0;
    alloc_store_tag_d0 = '0;
    alloc_store_count_d0 = '0;
    lq_train_thread = 0;
    lq_train_pred_idx = '0;
    lq_train_dist = '0;
    csr_epoch_interval = '0;
    csr_train_enable = 1;
    set_interval = 0;
    set_enable = 1;
    want_train = 0;
    force_clear = 0;
    quiet_dispatch = 0;
    for (int s = 0; s < DISP_SLOTS; s++) directed_load[s] = 0;
    ack_percent = 100;
    disp_percent = 0;
    clear_percent = 0;
    withdraw_percent = 0;
    withdrawn = 0;
    withdrawn_thread = -1;
    drop_watch = FALL_NONE;
    pend_wait_other = 0;
    for (int k = 0; k < 3; k++) pend_fall[k] = 0;
    sq_frozen = 0;
    directed_fixed = 0;
    walk_cases = 0;
    for (int lane = 0; lane < LD_PIPES; lane++) hint_send[lane] = 0;
    hint_percent = 0;
    slot1_only = 0;
    full_dispatch = 0;
    last_train_write = 0;
    last_hint_write = 0;
    hints_sent = 0;
    hints_refused = 0;
    hints_replaced = 0;
    hint_reads = 0;
    hints_written = 0;
    hint_drop_clear = 0;
    hint_drop_train = 0;
    hint_drop_other = 0;
    hint_idle_waits = 0;
    sq_reset();
    apply_reset(4);

    // -------------------------------------------------------------------------
    // Cold table reads nothing, whatever the SRAM holds
    // -------------------------------------------------------------------------
    disp_percent = 60;
    repeat (200) cycle();
    if (rows_nonzero != 0) fail("rows from a cold table");
    disp_percent = 0;

    // -------------------------------------------------------------------------
    // Train, merge, other-thread drop
    // -------------------------------------------------------------------------
    train(0, 100, 3);
    expect_entry(100, 1, 0, 36'h8, "first training");
    train(0, 100, 0);
    expect_entry(100, 1, 0, 36'h9, "merged training");
    drops_before = drops_seen;
    train(1, 100, 5);
    if (drops_seen != drops_before + 1) fail("other-thread training not dropped");
    expect_entry(100, 1, 0, 36'h9, "entry kept after drop");
    load_at(0, 100);
    load_at(1, 100);

    // -------------------------------------------------------------------------
    // Epoch bump, then the other thread trains the same index from zero
    // -------------------------------------------------------------------------
    force_clear = 1;
    cycle();
    repeat (2) cycle();
    train(1, 100, 7);
    expect_entry(100, 1, 1, 36'h80, "training after epoch bump");
    load_at(1, 100);
    load_at(0, 100);

    // -------------------------------------------------------------------------
    // Training disabled
    // -------------------------------------------------------------------------
    set_enable = 0;
    drops_before = drops_seen;
    train(1, 101, 2);
    if (drops_seen != drops_before + 1) fail("disabled training not dropped");
    expect_entry(101, 0, 0, '0, "disabled training");
    set_enable = 1;

    // -------------------------------------------------------------------------
    // Epoch bump at every offset of a training
    // -------------------------------------------------------------------------
    for (int offset = 0; offset < 8; offset++) begin
      train(0, PRED_IDX_W'(200 + offset), 1);
      train(0, PRED_IDX_W'(200 + offset), 4);
      want_train        = 1;
      next_train_thread = 0;
      next_train_idx    = PRED_IDX_W'(200 + offset);
      next_train_dist   = DIST_W'(6);
      repeat (offset) cycle();
      force_clear = 1;
      cycle();
      while (lq_train_valid || tr_busy || want_train || pred_hold_req) cycle();
      cycle();
      check_table(200 + offset);
      if (ref_valid[200 + offset] && ref_vec[200 + offset] != 36'h40)
        fail($sformatf("stale bits after bump at offset %0d", offset));
      load_at(0, 200 + offset);
    end

    // -------------------------------------------------------------------------
    // Second predicted store
    // -------------------------------------------------------------------------
    // two copies of one store PC, then three, where FP1 is the middle one
    walk_case("two copies", 0, 300, 40, 12, 2, 7, -1, -1, 2, 7);
    walk_case("three copies", 1, 301, 20, 30, 9, 1, 4, -1, 1, 4);
    // across the end of the tag space, and across index 0 with the wrap bit set
    walk_case("tag wrap", 0, 302, 3, 20, 1, 6, -1, -1, 1, 6);
    walk_case("index wrap", 1, 303, 66, 10, 5, 1, -1, -1, 1, 5);
    walk_case("FP1 at the wrap", 0, 304, 2, 30, 0, 13, -1, -1, 0, 13);
    // the nearest and farthest distances
    walk_case("far end", 1, 305, 100, 36, 35, 0, -1, -1, 0, 35);
    // no FP1: one bit, a second bit beyond the store count, FP1 store gone
    walk_case("single bit", 0, 306, 50, 10, 3, -1, -1, -1, 3, -1);
    walk_case("beyond count", 1, 307, 9, 6, 2, 9, -1, -1, 2, -1);
    walk_case("FP1 store gone", 0, 308, 77, 10, 1, 5, -1, 5, 1, 5);
    // FP store gone, FP1 still named
    walk_case("FP store gone", 1, 309, 12, 10, 1, 5, -1, 1, 1, 5);
    // cold entry
    walk_case("untrained", 0, 310, 30, 20, -1, -1, -1, -1, -1, -1);
    sq_frozen = 0;
    sq_reset();

    // -------------------------------------------------------------------------
    // Training pending
    // -------------------------------------------------------------------------
    ack_percent = 25;
    for (int n = 0; n < 4; n++) train_behind(400 + 2 * n, 0);
    train_behind(410, 1);
    train(0, 420, 3);
    train(1, 420, 4);
    set_enable = 0;
    train(1, 421, 2);
    set_enable = 1;
    ack_percent = 100;
    $display("pending: waits behind the other thread %0d, falls after withdraw %0d, conflict %0d, disabled %0d",
             pend_wait_other, pend_fall[FALL_WITHDRAW], pend_fall[FALL_CONFLICT],
             pend_fall[FALL_DISABLED]);
    if (pend_wait_other == 0 || pend_fall[FALL_WITHDRAW] == 0 || pend_fall[FALL_CONFLICT] == 0 ||
        pend_fall[FALL_DISABLED] == 0)
      fail("training pending cases not reached");

    // -------------------------------------------------------------------------
    // Filter-wait hints
    // -------------------------------------------------------------------------
    // no table access while both slots read, and the write once they stop
    reads_before  = hint_reads;
    writes_before = hints_written;
    full_dispatch = 1;
    send_hint(0, 0, 600, 2);
    repeat (30) cycle();
    if (hint_reads != reads_before || hints_written != writes_before)
      fail("hint used the table while both slots read it");
    full_dispatch = 0;
    hints_settle();
    expect_entry(600, 1, 0, 36'h4, "hint written once dispatch stopped");

    // read while only slot 1 reads, written once neither does
    reads_before  = hint_reads;
    writes_before = hints_written;
    slot1_only = 1;
    send_hint(0, 1, 601, 5);
    repeat (20) cycle();
    if (hint_reads != reads_before + 1) fail("hint not read while slot 0 was idle");
    if (hints_written != writes_before) fail("hint written while slot 1 read");
    slot1_only = 0;
    hints_settle();
    expect_entry(601, 1, 1, 36'h20, "hint written after slot 1 stopped");

    // A newer hint of the thread replaces the pending one, and of two hints of
    // one thread in a cycle the LQ passes on lane 0's.
    replaced_before = hints_replaced;
    full_dispatch = 1;
    send_hint(0, 0, 602, 1);
    cycle();
    send_hint(1, 0, 603, 3);
    cycle();
    send_hint(0, 1, 604, 2);
    send_hint(1, 1, 605, 4);
    repeat (5) cycle();
    full_dispatch = 0;
    hints_settle();
    if (hints_replaced != replaced_before + 1) fail("newer hint did not replace the pending one");
    expect_entry(602, 0, 0, '0, "replaced hint not written");
    expect_entry(603, 1, 0, 36'h8, "replacing hint written");
    expect_entry(604, 1, 1, 36'h4, "lane 0 hint written");
    expect_entry(605, 0, 0, '0, "lane 1 hint of the same thread not passed on");

    // merged into a trained entry of the thread
    train(0, 606, 0);
    send_hint(0, 0, 606, 4);
    hints_settle();
    expect_entry(606, 1, 0, 36'h11, "hint merged into the trained entry");

    // an entry of the other thread is kept
    train(1, 607, 5);
    other_before = hint_drop_other;
    send_hint(1, 0, 607, 1);
    hints_settle();
    expect_entry(607, 1, 1, 36'h20, "entry of the other thread kept");
    if (hint_drop_other != other_before + 1) fail("hint on the other thread's entry not dropped");

    // a clear drops a pending hint, and one between its read and its write
    clear_before = hint_drop_clear;
    full_dispatch = 1;
    send_hint(0, 0, 608, 2);
    repeat (3) cycle();
    force_clear = 1;
    repeat (3) cycle();
    full_dispatch = 0;
    hints_settle();
    expect_entry(608, 0, 0, '0, "pending hint dropped by a clear");
    slot1_only = 1;
    send_hint(0, 0, 609, 2);
    hint_waiting();
    force_clear = 1;
    repeat (3) cycle();
    slot1_only = 0;
    hints_settle();
    expect_entry(609, 0, 0, '0, "hint in flight dropped by a clear");
    if (hint_drop_clear != clear_before + 2) fail("hints not dropped by the clears");

    // refused with training disabled or beyond the vector, dropped on arrival
    // in the cycle of a clear
    drops_before = hints_refused;
    set_enable = 0;
    send_hint(0, 0, 613, 2);
    hints_settle();
    set_enable = 1;
    send_hint(1, 1, 614, 36);
    hints_settle();
    clear_before = hint_drop_clear;
    send_hint(0, 0, 615, 2);
    force_clear = 1;
    hints_settle();
    expect_entry(613, 0, 0, '0, "hint refused with training disabled");
    expect_entry(614, 0, 0, '0, "hint refused beyond the vector");
    expect_entry(615, 0, 0, '0, "hint dropped on arrival with a clear");
    if (hints_refused != drops_before + 2) fail("hints not refused");
    if (hint_drop_clear != clear_before + 1) fail("hint not dropped on arrival with a clear");

    // a training of the hint's entry between its read and its write drops it
    trained_before = hint_drop_train;
    slot1_only = 1;
    send_hint(1, 0, 610, 3);
    hint_waiting();
    train(0, 610, 6);
    slot1_only = 0;
    hints_settle();
    expect_entry(610, 1, 0, 36'h40, "hint dropped after a training of its entry");
    if (hint_drop_train != trained_before + 1) fail("hint not dropped by the training of its entry");

    // a training of another entry goes first and the hint follows it
    slot1_only = 1;
    send_hint(0, 1, 611, 3);
    hint_waiting();
    slot1_only = 0;
    train(1, 612, 6);
    hints_settle();
    expect_entry(611, 1, 1, 36'h8, "hint written after the training");
    expect_entry(612, 1, 1, 36'h40, "training ahead of the hint");
    if (last_hint_write <= last_train_write) fail("hint written ahead of a waiting training");
    check_table(611);
    check_table(612);

    // -------------------------------------------------------------------------
    // Random traffic
    // -------------------------------------------------------------------------
    hint_percent = 30;
    disp_percent = 45;
    for (int phase = 0; phase < 8; phase++) begin
      ack_percent        = (phase % 2 == 0) ? 100 : 60;
      clear_percent      = (phase == 3) ? 50 : 2;
      set_interval       = (phase == 5) ? 700 : ((phase == 6) ? 3 : 0);
      set_enable         = (phase != 4);
      withdraw_percent   = (phase == 7) ? 20 : 0;
      for (int n = 0; n < RANDOM_CYCLES / 8; n++) begin
        if (!want_train && !lq_train_valid && $urandom_range(0, 99) < 8) begin
          bit [$clog2(PC_POOL)-1:0] p;
          p = $clog2(PC_POOL)'($urandom_range(0, PC_POOL - 1));
          want_train        = 1;
          next_train_thread = 1'($urandom);
          next_train_idx    = PRED_IDX_W'(hash_of(pc_pool[p], next_train_thread));
          if ($urandom_range(0, 3) == 0) next_train_thread = !next_train_thread;
          next_train_dist   = DIST_W'($urandom_range(0, 3) == 0 ? $urandom_range(0, VEC_W - 1)
                                                               : $urandom_range(0, 6));
        end
        cycle();
      end
      if (phase == 2) begin
        // reset in mid-traffic, the SRAM keeps its words
        apply_reset(3);
        want_train = 0;
        sq_reset();
      end
    end
    set_interval = 0;
    withdraw_percent = 0;
    disp_percent = 0;
    hint_percent = 0;
    want_train = 0;
    repeat (TRAIN_TIMEOUT) cycle();

    $display("hints sent %0d (refused %0d, replaced %0d), read %0d, written %0d, dropped by a clear %0d, by a training %0d, on the other thread's entry %0d, write cycles lost to dispatch %0d",
             hints_sent, hints_refused, hints_replaced, hint_reads, hints_written, hint_drop_clear,
             hint_drop_train, hint_drop_other, hint_idle_waits);
    if (hints_written < 100 || hints_replaced < 10 || hints_refused < 10 || hint_drop_clear < 5 ||
        hint_drop_other < 5 || hint_idle_waits < 10)
      fail("hint cases too thin");

    $display("rows %0d (non-zero %0d, FP %0d, FP1 %0d), trainings %0d, drops %0d, bumps in flight %0d, withdrawn %0d, epochs %0d",
             rows_checked, rows_nonzero, fps_found, fp1s_found, trains_done, drops_seen, bumps_mid_train,
             withdrawn, pred_epoch_count);
    $display("walk cases %0d", walk_cases);
    if (rows_nonzero < 100 || fps_found < 100 || fp1s_found < 100 || trains_done < 100 ||
        bumps_mid_train < 5 || withdrawn < 10)
      fail("random traffic too thin");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
