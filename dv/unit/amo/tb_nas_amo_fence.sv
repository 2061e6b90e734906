// =============================================================================
// tb_nas_amo_fence.sv : FENCE trackers, held loads and reports
// =============================================================================

module tb_nas_amo_fence;

`include "nas_params.vh"
`include "nas_defs.vh"

  localparam integer CYCLES     = 30000;
  localparam integer RESET_LEN  = 3;
  localparam integer LATE_HOLD  = 2;
  localparam integer READY_WAIT = 400;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                              clk;
  logic                              rst_n;
  logic [DISP_SLOTS*TID_W-1:0]       disp_thread;
  logic [DISP_SLOTS*KIND_W-1:0]      disp_kind;
  logic [DISP_SLOTS*ROB_TAG_W-1:0]   disp_rob_tag;
  logic [DISP_SLOTS*FENCE_W-1:0]     disp_fence_pred;
  logic [DISP_SLOTS*FENCE_W-1:0]     disp_fence_succ;
  logic [DISP_SLOTS-1:0]             alloc_accept_d0;
  logic [DISP_SLOTS-1:0]             alloc_lq_wr_d0;
  logic [DISP_SLOTS*LQ_IDX_W-1:0]    alloc_lq_idx_d0;
  logic [DISP_SLOTS*TAG_W-1:0]       alloc_store_tag_d0;
  logic [NAS_THREADS*TAG_W-1:0]      alloc_sq_head_tag;
  logic                              alloc_flush_f1;
  logic [TID_W-1:0]                  alloc_flush_thread_f1;
  logic [ROB_TAG_W-1:0]              alloc_flush_rob_tag_f1;
  logic [DISP_SLOTS-1:0]             cmt_valid;
  logic [DISP_SLOTS*TID_W-1:0]       cmt_thread;
  logic [DISP_SLOTS*ROB_TAG_W-1:0]   cmt_rob_tag;
  logic [LQ_ENTRIES-1:0]             lq_valid;
  logic [LQ_ENTRIES*TID_W-1:0]       lq_thread;
  logic [LQ_ENTRIES-1:0]             lq_bound;
  logic                              rep_ready;
  wire                               rep_valid;
  wire  [TID_W-1:0]                  rep_thread;
  wire  [ROB_TAG_W-1:0]              rep_rob_tag;
  wire  [LQ_ENTRIES-1:0]             fence_hold;
  wire  [NAS_THREADS-1:0]            fence_disp_ready;

  nas_amo_fence dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .disp_thread           (disp_thread),
      .disp_kind             (disp_kind),
      .disp_rob_tag          (disp_rob_tag),
      .disp_fence_pred       (disp_fence_pred),
      .disp_fence_succ       (disp_fence_succ),
      .alloc_accept_d0       (alloc_accept_d0),
      .alloc_lq_wr_d0        (alloc_lq_wr_d0),
      .alloc_lq_idx_d0       (alloc_lq_idx_d0),
      .alloc_store_tag_d0    (alloc_store_tag_d0),
      .alloc_sq_head_tag     (alloc_sq_head_tag),
      .alloc_flush_f1        (alloc_flush_f1),
      .alloc_flush_thread_f1 (alloc_flush_thread_f1),
      .alloc_flush_rob_tag_f1(alloc_flush_rob_tag_f1),
      .cmt_valid             (cmt_valid),
      .cmt_thread            (cmt_thread),
      .cmt_rob_tag           (cmt_rob_tag),
      .lq_valid              (lq_valid),
      .lq_thread             (lq_thread),
      .lq_bound              (lq_bound),
      .rep_ready             (rep_ready),
      .rep_valid             (rep_valid),
      .rep_thread            (rep_thread),
      .rep_rob_tag           (rep_rob_tag),
      .fence_hold            (fence_hold),
      .fence_disp_ready      (fence_disp_ready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Reference of the thread programs
  // ===========================================================================
  typedef struct {
    int          kind;
    bit [7:0]    rob;
    longint      seq;
    int          lq;
    bit [6:0]    store_tag;
    bit          pred_r;
    bit          pred_w;
    bit          succ_r;
    bit          reported;
    bit          committed;
    bit          drained;
  } op_t;

  op_t       prog   [NAS_THREADS][$];
  bit [7:0]  next_rob     [NAS_THREADS];
  bit [6:0]  store_tail   [NAS_THREADS];
  longint    seq_next;
  int        lq_free [$];
  int        lq_owner_pos [LQ_ENTRIES];
  longint    lq_seq  [LQ_ENTRIES];
  int        late    [LQ_ENTRIES];
  int        not_ready_for [NAS_THREADS];
  int        errors;
  int        cnt_fence, cnt_group, cnt_held, cnt_release_r, cnt_release_w, cnt_flush;
  int        cnt_report, cnt_ready_low, cnt_io;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, msg);
  endtask

  function automatic bit tag_older(input bit [6:0] a, input bit [6:0] b);
    bit [6:0] d;
    d = a - b;
    return d[6];
  endfunction

  function automatic bit rob_younger_eq(input bit [7:0] a, input bit [7:0] b);
    bit [7:0] d;
    d = a - b;
    return !d[7];
  endfunction

  // tag of the oldest store still in the SQ, or the store tail
  function automatic bit [6:0] head_of(input int t);
    for (int k = 0; k < prog[t].size(); k++) begin
      if (prog[t][k].kind == KIND_STORE && !prog[t][k].drained) return prog[t][k].store_tag;
    end
    return store_tail[t];
  endfunction

  // the FENCE at position k still holds the younger loads of its thread
  function automatic bit fence_blocks(input int t, input int k);
    op_t f;
    bit  loads_left;
    f = prog[t][k];
    if (!(f.succ_r && (f.pred_r || f.pred_w))) return 1'b0;
    loads_left = 1'b0;
    for (int j = 0; j < k; j++) begin
      if (prog[t][j].kind == KIND_LOAD && !prog[t][j].committed && !lq_bound[prog[t][j].lq])
        loads_left = 1'b1;
    end
    if (f.pred_r && loads_left) return 1'b1;
    if (f.pred_w && tag_older(head_of(t), f.store_tag)) return 1'b1;
    return 1'b0;
  endfunction

  // the load at position k must wait for an older FENCE
  function automatic bit held_ref(input int t, input int k);
    for (int j = 0; j < k; j++) begin
      if (prog[t][j].kind == KIND_FENCE && fence_blocks(t, j)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  bit [FENCE_W-1:0] slot_pred [DISP_SLOTS];
  bit [FENCE_W-1:0] slot_succ [DISP_SLOTS];

  task automatic drive_dispatch(input bit flush_now, input int flush_t);
    int       group_first [NAS_THREADS];
    bit       grp_pred_r  [NAS_THREADS];
    bit       grp_pred_w  [NAS_THREADS];
    bit       grp_succ_r  [NAS_THREADS];
    int       n_store     [NAS_THREADS];
    alloc_accept_d0 = '0;
    alloc_lq_wr_d0  = '0;
    for (int t = 0; t < NAS_THREADS; t++) begin
      group_first[t] = -1;
      grp_pred_r[t]  = 1'b0;
      grp_pred_w[t]  = 1'b0;
      grp_succ_r[t]  = 1'b0;
      n_store[t]     = 0;
    end
    for (int s = 0; s < DISP_SLOTS; s++) begin
      int  t;
      int  r;
      int  kind;
      op_t o;
      t    = $urandom_range(NAS_THREADS - 1);
      r    = $urandom_range(99);
      kind = (r < 45) ? KIND_LOAD : (r < 65) ? KIND_STORE : (r < 95) ? KIND_FENCE : KIND_AMO;
      disp_thread[s*TID_W+:TID_W]   = t;
      disp_kind[s*KIND_W+:KIND_W]   = kind;
      slot_pred[s] = FENCE_W'($urandom);
      slot_succ[s] = FENCE_W'($urandom);
      disp_fence_pred[s*FENCE_W+:FENCE_W] = slot_pred[s];
      disp_fence_succ[s*FENCE_W+:FENCE_W] = slot_succ[s];
      alloc_store_tag_d0[s*TAG_W+:TAG_W]  = store_tail[t] + 7'(n_store[t]);
      if ($urandom_range(99) >= 60) continue;
      if (!fence_disp_ready[t] || (flush_now && flush_t == t)) continue;
      if (kind == KIND_LOAD && lq_free.size() == 0) continue;
      alloc_accept_d0[s] = 1'b1;
      disp_rob_tag[s*ROB_TAG_W+:ROB_TAG_W] = next_rob[t];
      o = '{default: 0};
      o.kind      = kind;
      o.rob       = next_rob[t];
      o.seq       = seq_next++;
      o.lq        = -1;
      o.store_tag = store_tail[t] + 7'(n_store[t]);
      next_rob[t]++;
      if (kind == KIND_LOAD) begin
        int pick;
        pick = $urandom_range(lq_free.size() - 1);
        o.lq = lq_free[pick];
        lq_free.delete(pick);
        alloc_lq_wr_d0[s] = 1'b1;
        alloc_lq_idx_d0[s*LQ_IDX_W+:LQ_IDX_W] = o.lq;
        lq_seq[o.lq] = o.seq;
      end
      if (kind == KIND_STORE) n_store[t]++;
      if (kind == KIND_FENCE) begin
        cnt_fence++;
        if (slot_pred[s][FENCE_BIT_I] || slot_pred[s][FENCE_BIT_O] || slot_succ[s][FENCE_BIT_I])
          cnt_io++;
        grp_pred_r[t] |= slot_pred[s][FENCE_BIT_R] | slot_pred[s][FENCE_BIT_I];
        grp_pred_w[t] |= slot_pred[s][FENCE_BIT_W] | slot_pred[s][FENCE_BIT_O];
        grp_succ_r[t] |= slot_succ[s][FENCE_BIT_R] | slot_succ[s][FENCE_BIT_I];
        if (group_first[t] >= 0) cnt_group++;
        else group_first[t] = prog[t].size();
      end
      prog[t].push_back(o);
    end
    // two FENCEs of one group share one tracker and the union of their sets
    for (int t = 0; t < NAS_THREADS; t++) begin
      store_tail[t] += 7'(n_store[t]);
      if (group_first[t] >= 0) begin
        for (int k = group_first[t]; k < prog[t].size(); k++) begin
          if (prog[t][k].kind == KIND_FENCE) begin
            prog[t][k].pred_r = grp_pred_r[t];
            prog[t][k].pred_w = grp_pred_w[t];
            prog[t][k].succ_r = grp_succ_r[t];
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    errors = 0;
    seq_next = 0;
    cnt_fence = 0; cnt_group = 0; cnt_held = 0; cnt_release_r = 0; cnt_release_w = 0;
    cnt_flush = 0; cnt_report = 0; cnt_ready_low = 0; cnt_io = 0;
    rst_n = 1'b0;
    disp_thread = '0; disp_kind = '0; disp_rob_tag = '0; disp_fence_pred = '0; disp_fence_succ = '0;
    alloc_accept_d0 = '0; alloc_lq_wr_d0 = '0; alloc_lq_idx_d0 = '0; alloc_store_tag_d0 = '0;
    alloc_flush_f1 = 1'b0; alloc_flush_thread_f1 = '0; alloc_flush_rob_tag_f1 = '0;
    cmt_valid = '0; cmt_thread = '0; cmt_rob_tag = '0;
    lq_valid = '0; lq_thread = '0; lq_bound = '0; rep_ready = 1'b0;
    for (int t = 0; t < NAS_THREADS; t++) begin
      next_rob[t] = 8'($urandom);
      store_tail[t] = 7'($urandom);
      not_ready_for[t] = 0;
    end
    alloc_sq_head_tag = {store_tail[1], store_tail[0]};
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      lq_free.push_back(i);
      late[i] = 0;
    end
    repeat (RESET_LEN) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    #1;

    for (int cyc = 0; cyc < CYCLES; cyc++) begin
      bit flush_now;
      int flush_t;
      bit [7:0] flush_tag;
      int n_cmt;

      // ---------------------------------------------------------------------
      // Checks on the state of this cycle
      // ---------------------------------------------------------------------
      #1;
      for (int t = 0; t < NAS_THREADS; t++) begin
        for (int k = 0; k < prog[t].size(); k++) begin
          int  i;
          bit  want;
          if (prog[t][k].kind != KIND_LOAD || prog[t][k].committed) continue;
          i = prog[t][k].lq;
          if (!lq_valid[i]) continue;
          want = held_ref(t, k);
          if (want && !fence_hold[i]) begin
            fail($sformatf("load in entry %0d of thread %0d released early", i, t));
            if (errors == 1) begin
              for (int j = 0; j < prog[t].size(); j++) $display("  op %0d kind %0d rob %0d lq %0d st %0d pr %0b pw %0b sr %0b rep %0b cm %0b dr %0b blocks %0b bound %0b",
                  j, prog[t][j].kind, prog[t][j].rob, prog[t][j].lq, prog[t][j].store_tag, prog[t][j].pred_r,
                  prog[t][j].pred_w, prog[t][j].succ_r, prog[t][j].reported, prog[t][j].committed,
                  prog[t][j].drained, (prog[t][j].kind == KIND_FENCE) ? fence_blocks(t, j) : 1'b0,
                  (prog[t][j].kind == KIND_LOAD) ? lq_bound[prog[t][j].lq] : 1'b0);
              $display("  busy %b block %b head %0d dep %b", dut.busy, dut.block, head_of(t),
                       dut.dep_all[i*FENCE_TRACKERS+:FENCE_TRACKERS]);
            end
          end
          if (want) cnt_held++;
          late[i] = (!want && fence_hold[i]) ? late[i] + 1 : 0;
          if (late[i] > LATE_HOLD) fail($sformatf("load in entry %0d held too long", i));
        end
        if (!fence_disp_ready[t]) begin
          cnt_ready_low++;
          not_ready_for[t]++;
          if (not_ready_for[t] > READY_WAIT) fail($sformatf("thread %0d not ready for too long", t));
        end else begin
          not_ready_for[t] = 0;
        end
      end
      for (int i = 0; i < LQ_ENTRIES; i++) begin
        if (fence_hold[i] && !lq_valid[i]) fail("hold of a free entry");
      end

      // ---------------------------------------------------------------------
      // Flush, dispatch, reports, commits, binds and drains
      // ---------------------------------------------------------------------
      flush_now = 1'b0;
      flush_t   = 0;
      flush_tag = '0;
      if ($urandom_range(999) < 15) begin
        int live [$];
        flush_t = $urandom_range(NAS_THREADS - 1);
        for (int k = 0; k < prog[flush_t].size(); k++) if (!prog[flush_t][k].committed) live.push_back(k);
        if (live.size() > 0) begin
          flush_now = 1'b1;
          flush_tag = prog[flush_t][live[$urandom_range(live.size() - 1)]].rob;
          cnt_flush++;
        end
      end
      alloc_flush_f1        = flush_now;
      alloc_flush_thread_f1 = flush_t;
      alloc_flush_rob_tag_f1 = flush_tag;

      drive_dispatch(flush_now, flush_t);

      rep_ready = ($urandom_range(99) < 70);

      // commits of the oldest ops, none of a thread being flushed
      cmt_valid = '0;
      n_cmt = 0;
      for (int t = 0; t < NAS_THREADS; t++) begin
        if (flush_now && flush_t == t) continue;
        for (int k = 0; k < prog[t].size(); k++) begin
          op_t o;
          bit  ok;
          o = prog[t][k];
          if (o.committed) continue;
          if (n_cmt >= DISP_SLOTS || $urandom_range(99) < 40) break;
          ok = (o.kind == KIND_LOAD) ? lq_bound[o.lq] :
               (o.kind == KIND_FENCE) ? o.reported : 1'b1;
          if (!ok) break;
          cmt_valid[n_cmt] = 1'b1;
          cmt_thread[n_cmt*TID_W+:TID_W] = t;
          cmt_rob_tag[n_cmt*ROB_TAG_W+:ROB_TAG_W] = o.rob;
          prog[t][k].committed = 1'b1;
          n_cmt++;
        end
      end

      #1;
      if (rep_valid && rep_ready) begin
        int found;
        found = 0;
        for (int k = 0; k < prog[rep_thread].size(); k++) begin
          if (prog[rep_thread][k].kind == KIND_FENCE && prog[rep_thread][k].rob == rep_rob_tag &&
              !prog[rep_thread][k].reported) begin
            prog[rep_thread][k].reported = 1'b1;
            found = 1;
            break;
          end
        end
        if (!found) fail($sformatf("report of thread %0d tag %0d names no FENCE", rep_thread, rep_rob_tag));
        if (flush_now && flush_t == rep_thread && rob_younger_eq(rep_rob_tag, flush_tag))
          fail("report of a flushed FENCE");
        cnt_report++;
      end

      @(posedge clk);
      #1;

      // the LSU binds loads the trackers do not hold
      for (int i = 0; i < LQ_ENTRIES; i++) begin
        if (lq_valid[i] && !lq_bound[i] && !fence_hold[i] && $urandom_range(99) < 20) lq_bound[i] = 1'b1;
      end

      // committed stores drain in order
      for (int t = 0; t < NAS_THREADS; t++) begin
        for (int k = 0; k < prog[t].size(); k++) begin
          if (prog[t][k].kind == KIND_STORE && !prog[t][k].drained) begin
            if (prog[t][k].committed && $urandom_range(99) < 30) prog[t][k].drained = 1'b1;
            break;
          end
        end
      end

      // flush removal
      if (flush_now) begin
        for (int k = prog[flush_t].size() - 1; k >= 0; k--) begin
          op_t o;
          o = prog[flush_t][k];
          if (o.committed || !rob_younger_eq(o.rob, flush_tag)) continue;
          if (o.kind == KIND_LOAD) begin
            lq_valid[o.lq] = 1'b0;
            lq_bound[o.lq] = 1'b0;
            lq_free.push_back(o.lq);
          end
          if (o.kind == KIND_STORE) store_tail[flush_t] = o.store_tag;
          prog[flush_t].delete(k);
        end
        next_rob[flush_t] = flush_tag;
      end

      // allocated loads enter the LQ, committed ones leave it
      for (int s = 0; s < DISP_SLOTS; s++) begin
        if (alloc_lq_wr_d0[s]) begin
          int i;
          i = alloc_lq_idx_d0[s*LQ_IDX_W+:LQ_IDX_W];
          lq_valid[i] = 1'b1;
          lq_bound[i] = 1'b0;
          lq_thread[i*TID_W+:TID_W] = disp_thread[s*TID_W+:TID_W];
        end
      end
      for (int t = 0; t < NAS_THREADS; t++) begin
        while (prog[t].size() > 0 && prog[t][0].committed &&
               (prog[t][0].kind != KIND_STORE || prog[t][0].drained)) begin
          if (prog[t][0].kind == KIND_LOAD) begin
            lq_valid[prog[t][0].lq] = 1'b0;
            lq_bound[prog[t][0].lq] = 1'b0;
            lq_free.push_back(prog[t][0].lq);
          end
          void'(prog[t].pop_front());
        end
        alloc_sq_head_tag[t*TAG_W+:TAG_W] = head_of(t);
      end
    end

    $display("fences %0d (groups of two %0d, with I or O %0d), reports %0d, flushes %0d",
             cnt_fence, cnt_group, cnt_io, cnt_report, cnt_flush);
    $display("held load cycles %0d, cycles with ready low %0d", cnt_held, cnt_ready_low);
    if (cnt_group == 0 || cnt_held == 0 || cnt_ready_low == 0 || cnt_flush == 0 || cnt_io == 0) begin
      fail("a case was not reached");
    end
    if (errors != 0) begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
