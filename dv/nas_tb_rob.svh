// =============================================================================
// nas_tb_rob.svh : dispatch, operand and ROB model with port checks
// =============================================================================

  // ===========================================================================
  // LR, SC, AMO and FENCE ops
  // ===========================================================================
  // op.data holds the bytes the op writes. For an AMO it becomes the new
  // value once the locked load has hit, while operand keeps the register
  // value sent on the store-data port.
  class nas_atomic_op extends nas_op;
    bit [3:0]  amo_op;
    bit        aq;
    bit        rl;
    bit [3:0]  fence_pred;
    bit [3:0]  fence_succ;
    bit [63:0] operand;
    nas_op     data_src;
    bit [63:0] data_add;
  endclass

  class nas_atomic_inst extends nas_inst;
    longint    head_at;
    bit        locked;
    longint    lock_at;
    bit [63:0] old_value;
    bit        unlocked;
    longint    unlock_at;
    int        sends;
    longint    accept_at;
    bit [63:0] cmpl_value;
    bit        sc_ok;

    function new(nas_op o, int s);
      super.new(o, s);
      head_at   = NEVER;
      lock_at   = NEVER;
      unlock_at = NEVER;
      accept_at = NEVER;
    endfunction
  endclass

  function automatic bit takes_lq(nas_inst x);
    return x.op.kind == KIND_LOAD || x.op.kind == KIND_LR;
  endfunction

  function automatic bit takes_sq(nas_inst x);
    return x.op.kind == KIND_STORE || x.op.kind == KIND_SC || x.op.kind == KIND_AMO;
  endfunction

  function automatic bit has_operands(nas_inst x);
    return x.op.kind != KIND_FENCE;
  endfunction

  // FENCE sets {I,O,R,W}, with I counted as R and O as W
  function automatic bit fence_reads(bit [3:0] set);
    return set[3] || set[1];
  endfunction

  function automatic bit fence_writes(bit [3:0] set);
    return set[2] || set[0];
  endfunction

  class nas_rob;
    virtual nas_lsu_if vif;
    nas_knobs          knobs;
    nas_stats          stats;
    nas_l1             l1;
    nas_ref            rf;
    nas_atomic_ref     aref;

    // programs
    nas_op             prog[THREADS][$];
    int                disp_ptr[THREADS];
    bit [7:0]          last_tag[THREADS];
    int                disp_limit[THREADS];
    bit                withhold[THREADS];
    bit                spread_stale;
    bit                first_slot_thread0;
    bit                truncate_on_flush[THREADS];
    bit                hold_commit[THREADS];

    // live ops in program order
    nas_inst           rob[THREADS][$];
    nas_inst           live[THREADS][256];
    int                serial;

    // queue entries
    nas_inst           lq_owner[LQ_ENTRIES];
    nas_inst           sq_owner[SQ_ENTRIES];
    nas_inst           lq_hist[LQ_ENTRIES][$];
    nas_inst           sq_hist[SQ_ENTRIES][$];

    // dispatch
    nas_op             drv_op[SLOTS];
    nas_inst           acc_prev[SLOTS];
    int                disp_max[THREADS];
    longint            first_ready_cycle;

    // entries as the room ports must count them
    nas_inst           holders[$];
    longint            last_take;
    longint            last_return;
    int                held_lq[THREADS];
    int                held_sq[THREADS];
    int                room_lq[THREADS];
    int                room_sq[THREADS];

    // room rule per queue (0 LQ, 1 SQ)
    localparam int     QUEUES         = 2;
    localparam longint LEAVE_DELAY    = 8;
    localparam longint CONTEND_CYCLES = 128;
    localparam int     CONTEND_NO     = 0;
    localparam int     CONTEND_YES    = 1;
    localparam int     CONTEND_MAYBE  = 2;
    int                room_turn[QUEUES];
    longint            counted_take[QUEUES][THREADS];
    longint            maybe_take[QUEUES][THREADS];
    int                unsure_held[QUEUES][THREADS];
    longint            leave_due[int];
    int                expect_room[QUEUES][THREADS];

    // operand deliveries
    nas_inst           ld_wait[$];
    nas_inst           st_wait[$];
    nas_inst           sd_wait[$];
    bit                operands_in_order;
    int                data_from[THREADS][int];

    // ROB port driven this cycle
    bit                drv_flush;
    int                drv_flush_thread;
    bit [7:0]          drv_flush_tag;
    string             drv_flush_kind;
    nas_inst           drv_flush_trap;
    bit [1:0]          drv_ordf_ready;
    longint            answer_delay[THREADS];
    bit                answer_now[THREADS];
    nas_inst           drv_cmt[SLOTS];

    // directed flush for the next late phase
    int                req_flush_thread;
    bit [7:0]          req_flush_tag;

    // ordering-flush state
    bit                ordf_pending[THREADS];
    bit [7:0]          ordf_tag[THREADS];
    bit                answer_wait[THREADS];
    bit [7:0]          answer_tag[THREADS];
    longint            answer_due[THREADS];
    longint            answer_since[THREADS];
    bit                prev_flush[THREADS];
    bit [7:0]          prev_flush_tag[THREADS];
    longint            ready_low_at[THREADS];
    longint            ordf_transfers;

    longint            last_progress;
    nas_inst           cmpl_store;
    nas_inst           stale_wait[THREADS][$];

    // committed ops of each thread, newest last, for the ordering rules
    nas_inst           done[THREADS][$];

    function new(virtual nas_lsu_if v, nas_knobs k, nas_stats s, nas_l1 l, nas_ref r);
      vif   = v;
      knobs = k;
      stats = s;
      l1    = l;
      rf    = r;
      aref  = new(s);
      l.rob  = this;
      l.aref = aref;
      for (int t = 0; t < THREADS; t++) begin
        last_tag[t]   = 8'($urandom());
        disp_limit[t] = 1 << 30;
      end
      req_flush_thread = -1;
      reset();
    endfunction

    function void reset();
      bit took;
      took = last_take > 0;
      for (int t = 0; t < THREADS; t++) begin
        for (int i = 0; i < rob[t].size(); i++) rob[t][i].flushed = 1'b1;
        rob[t].delete();
        for (int g = 0; g < 256; g++) live[t][g] = null;
        prog[t].delete();
        disp_ptr[t]          = 0;
        ordf_pending[t]      = 1'b0;
        answer_wait[t]       = 1'b0;
        prev_flush[t]        = 1'b0;
        ready_low_at[t]      = -1;
        stale_wait[t].delete();
        done[t].delete();
        truncate_on_flush[t] = 1'b0;
        hold_commit[t]       = 1'b0;
        withhold[t]          = 1'b0;
        disp_limit[t]        = 1 << 30;
        disp_max[t]          = SLOTS;
        data_from[t].delete();
        held_lq[t]           = 0;
        held_sq[t]           = 0;
      end
      spread_stale       = 1'b0;
      first_slot_thread0 = 1'b0;
      first_ready_cycle  = -1;
      operands_in_order  = 1'b0;
      holders.delete();
      last_take          = -1;
      last_return        = -1;
      leave_due.delete();
      // the turn is not given after reset, and takes before it may count
      for (int q = 0; q < QUEUES; q++) begin
        room_turn[q] = -1;
        for (int t = 0; t < THREADS; t++) begin
          counted_take[q][t] = -CONTEND_CYCLES - 1;
          maybe_take[q][t]   = took ? cycle : -CONTEND_CYCLES - 1;
          unsure_held[q][t]  = 0;
          expect_room[q][t]  = -1;
        end
      end
      for (int i = 0; i < LQ_ENTRIES; i++) begin
        lq_owner[i] = null;
        lq_hist[i].delete();
      end
      for (int i = 0; i < SQ_ENTRIES; i++) begin
        sq_owner[i] = null;
        sq_hist[i].delete();
      end
      for (int s = 0; s < SLOTS; s++) begin
        drv_op[s]   = null;
        acc_prev[s] = null;
        drv_cmt[s]  = null;
      end
      ld_wait.delete();
      st_wait.delete();
      sd_wait.delete();
      drv_flush      = 1'b0;
      ordf_transfers = 0;
      last_progress  = cycle;
      if (aref != null) aref.reset();
    endfunction

    // =========================================================================
    // Programs
    // =========================================================================
    function nas_op add_op(int t, bit [2:0] kind, bit [1:0] size, bit sign, bit [63:0] addr,
                           bit [63:0] data, bit [63:0] pc, int gap = 1);
      nas_op        op;
      nas_atomic_op aop;
      if (kind >= KIND_LR && kind <= KIND_FENCE) begin
        aop = new();
        op  = aop;
        // LR, SC and AMO come in words and doublewords only
        if (kind != KIND_FENCE && size < 2'd2) begin
          size = 2'(2 + $urandom_range(1, 0));
          addr = addr & ~((64'd1 << size) - 64'd1);
        end
      end else op = new();
      op.thread = t;
      op.index  = prog[t].size();
      op.kind   = kind;
      op.size   = size;
      op.sign   = sign;
      op.pc     = pc;
      op.data   = data;
      op.set_addr(addr);
      if (aop != null) begin
        aop.operand    = data;
        aop.amo_op     = 4'($urandom_range(8, 0));
        aop.aq         = 1'($urandom());
        aop.rl         = 1'($urandom());
        aop.fence_pred = 4'($urandom());
        aop.fence_succ = 4'($urandom());
        atomic_trap(aop);
      end
      last_tag[t] = last_tag[t] + 8'(gap);
      op.tag      = last_tag[t];
      prog[t].push_back(op);
      return op;
    endfunction

    // Traps of Section 7.3: a misaligned LR, SC or AMO takes cause 6, an
    // address beyond the physical range the cause of a load or a store.
    function void atomic_trap(nas_atomic_op op);
      op.trap  = 1'b0;
      op.cause = 4'h0;
      if (op.kind == KIND_FENCE) return;
      if (op.addr[63:56] != 8'h0) begin
        op.trap  = 1'b1;
        op.cause = (op.kind == KIND_LR) ? CAUSE_LD_FAULT : CAUSE_ST_FAULT;
      end else if ((op.addr & ((64'd1 << op.size) - 64'd1)) != 64'd0) begin
        op.trap  = 1'b1;
        op.cause = CAUSE_ST_MISALIGN;
      end
    endfunction

    function nas_atomic_op aop_of(nas_op op);
      nas_atomic_op a;
      if (op == null || !$cast(a, op)) return null;
      return a;
    endfunction

    function nas_atomic_inst ai_of(nas_inst x);
      nas_atomic_inst a;
      if (x == null || !$cast(a, x)) return null;
      return a;
    endfunction

    // The head of thread t when it is a live op of the given kind
    function nas_atomic_inst head_of(int t, bit [2:0] kind);
      if (rob[t].size() == 0 || rob[t][0].op.kind != kind) return null;
      return ai_of(rob[t][0]);
    endfunction

    function bit thread_done(int t);
      return disp_ptr[t] >= prog[t].size() && rob[t].size() == 0;
    endfunction

    function bit window_ok(int t, nas_op op);
      bit [7:0] oldest;
      if (rob[t].size() == 0) return 1'b1;
      oldest = rob[t][0].op.tag;
      return int'(8'(op.tag - oldest)) < TAG_WINDOW;
    endfunction

    function int count_live(int t, bit [2:0] kind);
      int n;
      n = 0;
      for (int i = 0; i < rob[t].size(); i++) if (rob[t][i].op.kind == kind) n++;
      return n;
    endfunction

    // =========================================================================
    // Dispatch
    // =========================================================================
    // Room code of a thread: 0 none, 1 one, 2 two or more
    function int room_code(bit [3:0] field, int t);
      bit [1:0] r;
      r = field[2*t+:2];
      if ($isunknown(r)) return 0;
      return r > 2'd2 ? 2 : int'(r);
    endfunction

    // The next op of a thread fits the room left in this cycle
    function bit can_present(int t, int tp, int lq_left, int sq_left, int sent);
      nas_op op;
      if (sent >= disp_max[t] || vif.disp_ready[t] !== 1'b1) return 1'b0;
      if (tp >= disp_limit[t] || tp >= prog[t].size()) return 1'b0;
      op = prog[t][tp];
      if (!window_ok(t, op)) return 1'b0;
      if ((op.kind == KIND_LOAD || op.kind == KIND_LR) && lq_left == 0) return 1'b0;
      if ((op.kind == KIND_STORE || op.kind == KIND_SC || op.kind == KIND_AMO) && sq_left == 0)
        return 1'b0;
      return 1'b1;
    endfunction

    // Ops are presented only to a thread whose ready is high, and never more
    // loads or stores of a thread than its room.
    function void drive_dispatch();
      int tp[THREADS];
      int lq_left[THREADS];
      int sq_left[THREADS];
      int sent[THREADS];
      for (int t = 0; t < THREADS; t++) begin
        tp[t]      = disp_ptr[t];
        lq_left[t] = room_code(vif.disp_lq_room, t);
        sq_left[t] = room_code(vif.disp_sq_room, t);
        sent[t]    = 0;
      end
      if (first_slot_thread0) first_ready_cycle = cycle;
      vif.disp_valid      = '0;
      vif.disp_thread     = 2'($urandom());
      vif.disp_kind       = 6'($urandom());
      vif.disp_size       = 4'($urandom());
      vif.disp_signed     = 2'($urandom());
      vif.disp_pc         = {rand64(), rand64()};
      vif.disp_rob_tag    = 16'($urandom());
      vif.disp_amo_op     = 8'($urandom());
      vif.disp_aq         = 2'($urandom());
      vif.disp_rl         = 2'($urandom());
      vif.disp_fence_pred = 8'($urandom());
      vif.disp_fence_succ = 8'($urandom());
      for (int s = 0; s < SLOTS; s++) begin
        int    t;
        int    choices[$];
        nas_op op;
        drv_op[s] = null;
        if (!pct(knobs.pct_disp) && !(s == 0 && first_slot_thread0)) continue;
        for (int u = 0; u < THREADS; u++)
          if (can_present(u, tp[u], lq_left[u], sq_left[u], sent[u])) choices.push_back(u);
        if (choices.size() == 0) continue;
        t = choices[$urandom_range(choices.size() - 1, 0)];
        if (s == 0 && first_slot_thread0 && choices[0] == 0) t = 0;
        op = prog[t][tp[t]];
        tp[t]++;
        sent[t]++;
        if (op.kind == KIND_LOAD || op.kind == KIND_LR) lq_left[t]--;
        if (op.kind == KIND_STORE || op.kind == KIND_SC || op.kind == KIND_AMO) sq_left[t]--;
        drv_op[s]                  = op;
        vif.disp_valid[s]          = 1'b1;
        vif.disp_thread[s]         = 1'(t);
        vif.disp_kind[3*s+:3]      = op.kind;
        vif.disp_size[2*s+:2]      = op.size;
        vif.disp_signed[s]         = op.sign;
        vif.disp_pc[64*s+:64]      = op.pc;
        vif.disp_rob_tag[8*s+:8]   = op.tag;
        drive_atomic_fields(s, aop_of(op));
      end
    endfunction

    function void drive_atomic_fields(int s, nas_atomic_op op);
      if (op == null) return;
      vif.disp_amo_op[4*s+:4]     = op.amo_op;
      vif.disp_aq[s]              = op.aq;
      vif.disp_rl[s]              = op.rl;
      vif.disp_fence_pred[4*s+:4] = op.fence_pred;
      vif.disp_fence_succ[4*s+:4] = op.fence_succ;
    endfunction

    // Entry still held at cycle c. A load or LR holds its LQ entry until
    // commit, a store until its drain ack, an AMO until the ack of its
    // unlocking drain, and an SC until that ack or its completion, whichever
    // comes first. A flushed op frees its entry two cycles after the flush.
    function bit holds(nas_inst x, longint c);
      if (x.flushed && x.flush_cycle + 2 <= c) return 1'b0;
      if (takes_lq(x)) return !(x.committed && x.commit_cycle <= c);
      if (x.acked && x.ack_cycle <= c) return 1'b0;
      if (x.op.kind == KIND_SC && x.cmpl_done && x.cmpl_cycle <= c) return 1'b0;
      return 1'b1;
    endfunction

    function bit entry_free(nas_inst owner, longint c);
      return owner == null || !holds(owner, c);
    endfunction

    function void check_capacity(longint c);
      int lq[THREADS];
      int sq[THREADS];
      for (int t = 0; t < THREADS; t++) begin
        lq[t] = 0;
        sq[t] = 0;
      end
      foreach (lq_owner[i]) if (!entry_free(lq_owner[i], c)) lq[lq_owner[i].op.thread]++;
      foreach (sq_owner[i]) if (!entry_free(sq_owner[i], c)) sq[sq_owner[i].op.thread]++;
      for (int t = 0; t < THREADS; t++) begin
        int u;
        u = 1 - t;
        if (lq[t] > LQ_THREAD_MAX || lq[t] > LQ_ENTRIES - (lq[u] > LQ_MIN ? lq[u] : LQ_MIN))
          fail($sformatf("thread %0d holds %0d LQ entries while thread %0d holds %0d", t, lq[t],
                         u, lq[u]));
        if (sq[t] > SQ_THREAD_MAX || sq[t] > SQ_ENTRIES - (sq[u] > SQ_MIN ? sq[u] : SQ_MIN))
          fail($sformatf("thread %0d holds %0d SQ entries while thread %0d holds %0d", t, sq[t],
                         u, sq[u]));
        if (longint'(lq[t]) > stats.get($sformatf("max_lq_t%0d", t)))
          stats.count[$sformatf("max_lq_t%0d", t)] = longint'(lq[t]);
        if (longint'(sq[t]) > stats.get($sformatf("max_sq_t%0d", t)))
          stats.count[$sformatf("max_sq_t%0d", t)] = longint'(sq[t]);
      end
    endfunction

    function longint pick_delay(int given, int max);
      if (given >= 0) return longint'(given);
      if (pct(knobs.pct_late)) return longint'(draw(0, knobs.late_max));
      return longint'(draw(0, max));
    endfunction

    // =========================================================================
    // Room
    // =========================================================================
    // An entry is held from the cycle after its acceptance up to and including
    // the cycle after the load's commit, the store's drain ack or the flush
    // that removes it. Returns 1 held, 0 free, 2 not decided.
    function int hold_state(nas_inst x, longint c);
      if (x.flushed) return c <= x.flush_cycle + 1 ? 1 : 0;
      if (takes_lq(x)) return x.committed && c > x.commit_cycle + 1 ? 0 : 1;
      if (x.is_store()) return x.acked && c > x.ack_cycle + 1 ? 0 : 1;
      if (!x.committed || c <= x.commit_cycle + 1) return 1;
      if (leave_due.exists(x.serial) && c > leave_due[x.serial]) return 0;
      return 2;
    endfunction

    function bit holds_for_room(nas_inst x, longint c);
      return hold_state(x, c) == 1;
    endfunction

    function int queue_of(nas_inst x);
      if (takes_lq(x)) return 0;
      if (takes_sq(x)) return 1;
      return -1;
    endfunction

    function int queue_entries(int q);
      return q == 0 ? LQ_ENTRIES : SQ_ENTRIES;
    endfunction

    function int queue_least(int q);
      return q == 0 ? LQ_MIN : SQ_MIN;
    endfunction

    function string queue_name(int q);
      return q == 0 ? "lq" : "sq";
    endfunction

    function int unused_min(int q, int held);
      return held < queue_least(q) ? queue_least(q) - held : 0;
    endfunction

    // Free pool entries beyond both threads' unused minimums
    function int pool_free(int q, input int held[THREADS]);
      int n;
      n = queue_entries(q);
      for (int t = 0; t < THREADS; t++) n -= held[t] > queue_least(q) ? held[t] : queue_least(q);
      return n > 0 ? n : 0;
    endfunction

    // Room of both threads by the rule. cap is the contending thread that is
    // given the pool, or -1 for the split, turn the thread that gets the odd
    // entry of a short pool, and out a thread that takes no part in the
    // split. A share that a thread cannot use goes to the other thread.
    function void rule_room(int q, input int held[THREADS], input int cap, input int turn,
                            input bit out[THREADS], output int want[THREADS]);
      int free_pool;
      int need[THREADS];
      int give[THREADS];
      int left;
      free_pool = pool_free(q, held);
      for (int t = 0; t < THREADS; t++) begin
        need[t] = out[t] ? 0 : 2 - unused_min(q, held[t]);
        if (need[t] < 0) need[t] = 0;
        if (cap >= 0) give[t] = t == cap ? free_pool : 0;
        else give[t] = free_pool / 2 + (free_pool % 2 == 1 && turn == t ? 1 : 0);
        if (give[t] > need[t]) give[t] = need[t];
      end
      left = cap >= 0 ? 0 : free_pool - give[0] - give[1];
      for (int t = 0; t < THREADS; t++) begin
        if (left > 0 && give[t] < need[t]) begin
          int more;
          more = need[t] - give[t] < left ? need[t] - give[t] : left;
          give[t] += more;
          left    -= more;
        end
        want[t] = unused_min(q, held[t]) + give[t];
        if (want[t] > 2) want[t] = 2;
      end
    endfunction

    // A thread contends when a take of the queue in one of the 128 cycles
    // before left it holding its minimum less one or more.
    function int contends(int q, int t);
      if (counted_take[q][t] >= cycle - CONTEND_CYCLES) return CONTEND_YES;
      if (maybe_take[q][t] >= cycle - CONTEND_CYCLES) return CONTEND_MAYBE;
      return CONTEND_NO;
    endfunction

    // Room of a thread whose ready is low offers nothing and is not counted.
    function void check_room_queue(string name, bit [3:0] field, int entries, int least,
                                   input int held[THREADS], output int room[THREADS]);
      int unused[THREADS];
      int pool;
      int free_beyond;
      if ($isunknown(field)) begin
        fail($sformatf("disp_%s_room is unknown", name));
        return;
      end
      pool        = 0;
      free_beyond = entries;
      for (int t = 0; t < THREADS; t++) begin
        free_beyond -= held[t] > least ? held[t] : least;
        unused[t] = held[t] < least ? least - held[t] : 0;
        room[t]   = int'(field[2*t+:2]);
        if (room[t] == 3) fail($sformatf("disp_%s_room[%0d] carries code 3", name, t));
        if (vif.disp_ready[t] === 1'b1 && room[t] > unused[t]) pool += room[t] - unused[t];
      end
      if (free_beyond > 0 && free_beyond < 4 && vif.disp_ready === 2'b11)
        stats.bump($sformatf("room_%s_short_pool", name));
      if (pool > free_beyond)
        fail($sformatf("%s room %0d and %0d with thread 0 holding %0d and thread 1 holding %0d offers %0d pool entries, %0d are free",
                       name, room[0], room[1], held[0], held[1], pool,
                       free_beyond > 0 ? free_beyond : 0));
      if (cycle == first_ready_cycle)
        for (int t = 0; t < THREADS; t++)
          if (room[t] != 2)
            fail($sformatf("disp_%s_room[%0d] is %0d in the first ready cycle after reset, expected 2",
                           name, t, room[t]));
    endfunction

    function void check_room();
      int held[QUEUES][THREADS];
      int returned[QUEUES][THREADS];
      int flushed[QUEUES][THREADS];

      // holdings
      for (int q = 0; q < QUEUES; q++)
        for (int t = 0; t < THREADS; t++) begin
          held[q][t]        = 0;
          returned[q][t]    = 0;
          flushed[q][t]     = 0;
          unsure_held[q][t] = 0;
        end
      for (int i = holders.size() - 1; i >= 0; i--)
        if (hold_state(holders[i], cycle) == 0) begin
          if (cycle > last_return) last_return = cycle;
          returned[queue_of(holders[i])][holders[i].op.thread]++;
          if (holders[i].flushed) flushed[queue_of(holders[i])][holders[i].op.thread]++;
          void'(leave_due.delete(holders[i].serial));
          holders.delete(i);
        end
      foreach (holders[i]) begin
        nas_inst x;
        int      q;
        x = holders[i];
        q = queue_of(x);
        case (hold_state(x, cycle))
          1: held[q][x.op.thread]++;
          2: unsure_held[q][x.op.thread]++;
          default: ;
        endcase
        if (q == 1 && !x.is_store() && x.committed && !leave_due.exists(x.serial))
          note_leaving(x);
      end
      for (int t = 0; t < THREADS; t++) begin
        held_lq[t] = held[0][t];
        held_sq[t] = held[1][t];
      end

      // takes of the previous cycle, judged by the holdings they left
      for (int s = 0; s < SLOTS; s++) begin
        nas_inst x;
        int      q;
        int      t;
        x = acc_prev[s];
        if (x == null || queue_of(x) < 0) continue;
        q = queue_of(x);
        t = x.op.thread;
        if (held[q][t] >= queue_least(q) - 1) counted_take[q][t] = x.acc_cycle;
        else if (held[q][t] + unsure_held[q][t] >= queue_least(q) - 1)
          maybe_take[q][t] = x.acc_cycle;
      end

      check_room_queue("lq", vif.disp_lq_room, LQ_ENTRIES, LQ_MIN, held_lq, room_lq);
      check_room_queue("sq", vif.disp_sq_room, SQ_ENTRIES, SQ_MIN, held_sq, room_sq);
      if ($isunknown(vif.disp_lq_room) || $isunknown(vif.disp_sq_room)) return;
      check_room_rule(0, held[0], returned[0], flushed[0], room_lq);
      check_room_rule(1, held[1], returned[1], flushed[1], room_sq);
    endfunction

    // A committed SC or AMO leaves the SQ through the drain path, behind the
    // older stores of its thread, at a time the ports do not show. It counts
    // as not decided until those stores have gone and LEAVE_DELAY cycles more.
    function void note_leaving(nas_inst x);
      longint from;
      foreach (holders[k])
        if (holders[k].op.thread == x.op.thread && holders[k].is_store() &&
            holders[k].op.index < x.op.index)
          return;
      from = cycle > x.commit_cycle + 1 ? cycle : x.commit_cycle + 1;
      leave_due[x.serial] = from + LEAVE_DELAY;
    endfunction

    // Cap of a queue by the holdings: the contending thread, -1 for none, or
    // -2 when its contention is not decided
    function int cap_of(int q, input int held[THREADS]);
      int half;
      half = queue_entries(q) / 2;
      for (int s = 0; s < THREADS; s++) begin
        if (held[s] >= half || held[1-s] < half) continue;
        case (contends(q, s))
          CONTEND_YES:   return s;
          CONTEND_MAYBE: return -2;
          default:       return -1;
        endcase
      end
      return -1;
    endfunction

    // Exact room of each ready thread in every cycle that the rule decides.
    // The readings of what the specification leaves open are all accepted:
    // the turn where it is not known, a thread whose ready is low taking
    // part in the split or not, and room worked out with the entries
    // returned in this cycle still held. The turn moves in every cycle in
    // which it decides who gets the odd entry. It is learnt again from the
    // ports when the readings that fit disagree on it, and after a capped
    // cycle with an odd pool, which the rule does not count as a split.
    function void check_room_rule(int q, input int held[THREADS], input int returned[THREADS],
                                  input int flushed[THREADS], input int room[THREADS]);
      string name;
      int    views;
      int    view_held[3][THREADS];
      int    view_cap[3];
      int    free_pool;
      bit    checked[THREADS];
      bit    out[2][THREADS];
      int    readings;
      int    next_turn;
      bit    any_match;
      bit    exact_match;
      bit    turn_set;
      bit    decides;
      bit    odd_split;
      int    first_want[THREADS];
      int    held_most[THREADS];

      name = queue_name(q);
      for (int t = 0; t < THREADS; t++) begin
        expect_room[q][t] = -1;
        held_most[t]      = held[t] + unsure_held[q][t];
        checked[t]        = vif.disp_ready[t] === 1'b1;
      end

      // holdings not decided
      if (unsure_held[q][0] + unsure_held[q][1] != 0) begin
        stats.bump({"room_", name, "_undecided"});
        if (pool_free(q, held_most) < 4) room_turn[q] = -1;
        return;
      end

      // views of the holdings: exact, with the entries returned by a flush
      // in this cycle still held, and with all of this cycle's returns held
      views = returned[0] + returned[1] != 0 ? 3 : 1;
      for (int v = 0; v < views; v++) begin
        for (int t = 0; t < THREADS; t++)
          view_held[v][t] = held[t] + (v == 1 ? flushed[t] : v == 2 ? returned[t] : 0);
        view_cap[v] = cap_of(q, view_held[v]);
        if (view_cap[v] == -2) begin
          stats.bump({"room_", name, "_undecided"});
          if (pool_free(q, view_held[v]) < 4) room_turn[q] = -1;
          return;
        end
      end

      // readings of a thread whose ready is low
      readings = vif.disp_ready === 2'b11 ? 1 : 2;
      for (int t = 0; t < THREADS; t++) begin
        out[0][t] = 1'b0;
        out[1][t] = vif.disp_ready[t] !== 1'b1;
      end
      if (view_cap[0] >= 0 && drv_flush && drv_flush_thread == view_cap[0])
        checked[view_cap[0]] = 1'b0;

      any_match   = 1'b0;
      exact_match = 1'b0;
      turn_set    = 1'b0;
      next_turn   = -1;
      odd_split   = 1'b0;
      decides     = 1'b0;
      for (int t = 0; t < THREADS; t++) expect_room[q][t] = 2;
      for (int v = 0; v < views; v++)
        for (int r = 0; r < readings; r++) begin
          int  want[THREADS][THREADS];
          int  split[THREADS][THREADS];
          bit  by_turn;
          for (int turn = 0; turn < THREADS; turn++) begin
            rule_room(q, view_held[v], view_cap[v], turn, out[r], want[turn]);
            rule_room(q, view_held[v], -1, turn, out[r], split[turn]);
          end
          by_turn = view_cap[v] < 0 && (want[0][0] != want[1][0] || want[0][1] != want[1][1]);
          if (v == 0 && r == 0) begin
            first_want = want[room_turn[q] < 0 ? 0 : room_turn[q]];
            odd_split  = by_turn;
          end
          for (int turn = 0; turn < THREADS; turn++) begin
            bit match;
            int after;
            if (room_turn[q] >= 0 && turn != room_turn[q]) continue;
            match = 1'b1;
            for (int t = 0; t < THREADS; t++) begin
              if (checked[t] && room[t] != want[turn][t]) match = 1'b0;
              if (want[turn][t] < expect_room[q][t]) expect_room[q][t] = want[turn][t];
            end
            // a cap decides where a split that fits the turn would differ
            if (view_cap[v] >= 0)
              for (int t = 0; t < THREADS; t++)
                if (checked[t] && split[turn][t] != want[turn][t]) decides = 1'b1;
            if (!match) continue;
            if (view_cap[v] >= 0)
              after = pool_free(q, view_held[v]) % 2 == 1 && pool_free(q, view_held[v]) < 4 ?
                      -1 : room_turn[q];
            else after = by_turn ? 1 - turn : room_turn[q];
            if (!turn_set) next_turn = after;
            else if (next_turn != after) next_turn = -1;
            turn_set  = 1'b1;
            any_match = 1'b1;
            if (v == 0) exact_match = 1'b1;
          end
        end

      // counts
      if (checked[0] || checked[1]) begin
        stats.bump({"room_", name, "_checked"});
        if (view_cap[0] >= 0) stats.bump({"room_", name, "_cap"});
        else if (odd_split) stats.bump({"room_", name, "_split_odd"});
        if (decides) stats.bump({"room_", name, "_cap_decides"});
        if (any_match && !exact_match) stats.bump({"room_", name, "_late_return"});
      end

      if (!any_match) begin
        string why;
        stats.bump({"room_", name, decides ? "_wrong_capped" : "_wrong"});
        free_pool = pool_free(q, held);
        if (view_cap[0] >= 0)
          why = $sformatf("thread %0d contends, so thread %0d is offered no pool entry",
                          view_cap[0], 1 - view_cap[0]);
        else if (odd_split && room_turn[q] >= 0)
          why = $sformatf("the odd entry goes to thread %0d", room_turn[q]);
        else if (odd_split) why = "the odd entry goes to either thread";
        else why = "the rule splits the pool";
        fail($sformatf("%s room %0d and %0d (ready %b) with thread 0 holding %0d, thread 1 holding %0d and %0d pool entries free: expected %0d and %0d, as %s",
                       name, room[0], room[1], vif.disp_ready, held[0], held[1], free_pool,
                       first_want[0], first_want[1], why));
        room_turn[q] = -1;
        return;
      end
      if (room_turn[q] < 0 && next_turn >= 0) stats.bump({"room_", name, "_turn_learnt"});
      room_turn[q] = next_turn;
    endfunction

    // One line of figures for every run
    function void print_room();
      $display("ROOM   rule checked in %0d LQ and %0d SQ cycles, odd splits %0d and %0d, cap applied %0d and %0d, cap deciding %0d and %0d, not decided %0d and %0d",
               stats.get("room_lq_checked"), stats.get("room_sq_checked"),
               stats.get("room_lq_split_odd"), stats.get("room_sq_split_odd"),
               stats.get("room_lq_cap"), stats.get("room_sq_cap"),
               stats.get("room_lq_cap_decides"), stats.get("room_sq_cap_decides"),
               stats.get("room_lq_undecided"), stats.get("room_sq_undecided"));
    endfunction

    function void sample_dispatch();
      bit any;
      any = 1'b0;
      check_room();
      for (int t = 0; t < THREADS; t++)
        if (ready_low_at[t] == cycle && vif.disp_ready[t] === 1'b1)
          fail($sformatf("disp_ready[%0d] is high in the cycle after a flush of thread %0d", t, t));

      // answers to the previous cycle
      for (int s = 0; s < SLOTS; s++) begin
        nas_inst x;
        bit      rv;
        x  = acc_prev[s];
        rv = vif.disp_resp_valid[s] === 1'b1;
        if (vif.disp_resp_valid[s] !== (x != null)) begin
          fail($sformatf("disp_resp_valid[%0d] is %b, expected %b", s, vif.disp_resp_valid[s],
                         x != null));
          continue;
        end
        if (x == null) continue;
        any = 1'b1;
        x.resp_cycle = cycle;
        x.has_idx    = 1'b1;
        log($sformatf("response slot %0d lq %0d sq %0d for %s", s, vif.disp_resp_lq_idx[6*s+:6],
                      vif.disp_resp_sq_idx[6*s+:6], x.describe()));
        if (takes_lq(x)) begin
          x.idx = int'(vif.disp_resp_lq_idx[6*s+:6]);
          if (!entry_free(lq_owner[x.idx], x.acc_cycle))
            fail($sformatf("LQ entry %0d given to %s while %s holds it", x.idx, x.describe(),
                           lq_owner[x.idx].describe()));
          lq_owner[x.idx] = x;
          lq_hist[x.idx].push_back(x);
          if (lq_hist[x.idx].size() > 8) void'(lq_hist[x.idx].pop_front());
        end else if (takes_sq(x)) begin
          x.idx = int'(vif.disp_resp_sq_idx[6*s+:6]);
          if (x.idx >= SQ_ENTRIES) begin
            fail($sformatf("SQ index %0d out of range for %s", x.idx, x.describe()));
            x.idx = 0;
          end
          if (!entry_free(sq_owner[x.idx], x.acc_cycle))
            fail($sformatf("SQ entry %0d given to %s while %s holds it", x.idx, x.describe(),
                           sq_owner[x.idx].describe()));
          sq_owner[x.idx] = x;
          sq_hist[x.idx].push_back(x);
          if (sq_hist[x.idx].size() > 8) void'(sq_hist[x.idx].pop_front());
        end else begin
          if (vif.disp_resp_lq_idx[6*s+:6] !== 6'd0 || vif.disp_resp_sq_idx[6*s+:6] !== 6'd0)
            fail($sformatf("index fields of %s are not zero", x.describe()));
        end
        if (has_operands(x)) begin
          int           t;
          nas_atomic_op aop;
          t            = x.op.thread;
          aop          = aop_of(x.op);
          x.op_pending = 1'b1;
          x.op_due     = cycle + 1 + pick_delay(x.op.op_delay,
                                                takes_lq(x) ? knobs.ld_delay_max
                                                            : knobs.st_addr_delay_max);
          if (takes_lq(x)) ld_wait.push_back(x);
          else st_wait.push_back(x);
          if (takes_sq(x)) begin
            x.data_pending = 1'b1;
            x.data_due     = cycle + 1 + pick_delay(x.op.data_delay, knobs.st_data_delay_max);
            // the value of an SC computed from its LR waits for the LR
            if (aop != null && aop.data_src != null) x.data_due = NEVER;
            sd_wait.push_back(x);
          end
          if (x.is_store() && data_from[t].exists(x.op.index)) x.data_due = NEVER;
          if (withhold[t]) begin
            x.op_due   = NEVER;
            x.data_due = NEVER;
          end
          if (x.flushed) stale_fate(x);
        end
        acc_prev[s] = null;
      end
      if (any) check_capacity(cycle - 1);

      // acceptances of this cycle
      for (int s = 0; s < SLOTS; s++) begin
        nas_op   op;
        nas_inst x;
        int      t;
        op = drv_op[s];
        if (op == null) continue;
        t = op.thread;
        if (vif.disp_ready[t] !== 1'b1) begin
          stats.bump("disp_not_ready");
          continue;
        end
        if (drv_flush && drv_flush_thread == t) begin
          stats.bump("disp_dropped_by_flush");
          continue;
        end
        if (drv_flush && drv_flush_thread != t) stats.bump("disp_other_thread_in_flush");
        if (disp_ptr[t] != op.index) begin
          fail($sformatf("testbench dispatch order broken for %s", op.describe()));
          continue;
        end
        serial++;
        if (aop_of(op) != null) begin
          nas_atomic_inst a;
          a = new(op, serial);
          x = a;
        end else x = new(op, serial);
        x.acc_cycle = cycle;
        if (live[t][op.tag] != null)
          fail($sformatf("testbench reused live tag %0d of thread %0d", op.tag, t));
        live[t][op.tag] = x;
        rob[t].push_back(x);
        op.last_inst    = x;
        disp_ptr[t] = op.index + 1;
        acc_prev[s] = x;
        if (takes_lq(x) || takes_sq(x)) begin
          holders.push_back(x);
          last_take = cycle;
        end
        log($sformatf("accept %s", x.describe()));
        stats.bump($sformatf("disp_%s", kind_name(op.kind)));
      end
    endfunction

    // =========================================================================
    // Operands
    // =========================================================================
    function void stale_fate(nas_inst x);
      if (x.op_due == NEVER || x.data_due == NEVER || !pct(knobs.pct_stale)) begin
        x.op_pending   = 1'b0;
        x.data_pending = 1'b0;
      end
    endfunction

    function void release_operands(int t);
      withhold[t] = 1'b0;
      foreach (ld_wait[i]) if (ld_wait[i].op.thread == t && ld_wait[i].op_due == NEVER)
        ld_wait[i].op_due = cycle + longint'(draw(0, 8));
      foreach (st_wait[i]) if (st_wait[i].op.thread == t && st_wait[i].op_due == NEVER)
        st_wait[i].op_due = cycle + longint'(draw(0, 8));
      foreach (sd_wait[i]) if (sd_wait[i].op.thread == t && sd_wait[i].data_due == NEVER)
        sd_wait[i].data_due = cycle + longint'(draw(0, 8));
    endfunction

    // Operands of a flushed op may still be sent until the thread dispatches
    // a new op with the same tag into the same entry.
    function bit stale_allowed(nas_inst x);
      nas_inst h[$];
      if (takes_lq(x)) h = lq_hist[x.idx];
      else h = sq_hist[x.idx];
      foreach (h[i])
        if (h[i].serial > x.serial && h[i].op.thread == x.op.thread && h[i].op.tag == x.op.tag)
          return 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        if (acc_prev[s] != null && acc_prev[s].op.thread == x.op.thread &&
            acc_prev[s].op.tag == x.op.tag)
          return 1'b0;
        if (drv_op[s] != null && drv_op[s].thread == x.op.thread && drv_op[s].tag == x.op.tag)
          return 1'b0;
      end
      return 1'b1;
    endfunction

    function void note_stale(nas_inst x);
      nas_inst owner;
      owner = takes_lq(x) ? lq_owner[x.idx] : sq_owner[x.idx];
      stats.bump("operand_stale_sent");
      if (owner != null && owner != x && owner.op.thread != x.op.thread && holds(owner, cycle))
        stats.bump("operand_stale_other_thread_entry");
      else if (owner != null && owner != x && holds(owner, cycle))
        stats.bump("operand_stale_same_thread_entry");
    endfunction

    // Picks due deliveries of one kind, dropping those no longer allowed.
    function void pick_due(ref nas_inst q[$], input bit data, input int n, output nas_inst got[$]);
      int order[$];
      got.delete();
      for (int i = q.size() - 1; i >= 0; i--) begin
        bit pending;
        pending = data ? q[i].data_pending : q[i].op_pending;
        if (!pending) q.delete(i);
      end
      foreach (q[i]) if ((data ? q[i].data_due : q[i].op_due) <= cycle) order.push_back(i);
      if (!operands_in_order) order.shuffle();
      foreach (order[k]) begin
        nas_inst x;
        bit      clash;
        x = q[order[k]];
        if (got.size() >= n) break;
        if (x.flushed && !stale_allowed(x)) begin
          if (data) x.data_pending = 1'b0;
          else x.op_pending = 1'b0;
          stats.bump("operand_stale_withheld");
          continue;
        end
        clash = 1'b0;
        foreach (got[j]) if (got[j].idx == x.idx) clash = 1'b1;
        if (clash) continue;
        got.push_back(x);
      end
      foreach (got[j]) begin
        if (got[j].flushed) note_stale(got[j]);
        if (data) begin
          got[j].data_pending = 1'b0;
          got[j].data_sent    = 1'b1;
          got[j].data_cycle   = cycle;
        end else begin
          got[j].op_pending = 1'b0;
          got[j].op_sent    = 1'b1;
          got[j].op_cycle   = cycle;
        end
      end
    endfunction

    // An SC whose value comes from its LR gets it once the LR has written
    // back. A flushed one sends nothing, because its value is unknown.
    function void link_sc_data();
      foreach (sd_wait[i]) begin
        nas_inst      x;
        nas_atomic_op aop;
        nas_inst      src;
        x   = sd_wait[i];
        aop = aop_of(x.op);
        if (aop == null || aop.data_src == null || !x.data_pending || x.data_due != NEVER)
          continue;
        if (x.flushed) begin
          x.data_pending = 1'b0;
          continue;
        end
        src = aop.data_src.last_inst;
        if (src == null || src.flushed || !src.wb_done || src.wb_trap) continue;
        aop.operand = src.wb_data + aop.data_add;
        aop.data    = aop.operand;
        x.data_due  = cycle + longint'(draw(0, 2));
      end
    endfunction

    function bit [63:0] data_operand(nas_inst x);
      nas_atomic_op aop;
      aop = aop_of(x.op);
      return aop != null ? aop.operand : x.op.data;
    endfunction

    function void drive_operands();
      nas_inst got[$];
      link_sc_data();
      vif.ldop_valid   = '0;
      vif.ldop_lq_idx  = 12'($urandom());
      vif.ldop_thread  = 2'($urandom());
      vif.ldop_rob_tag = 16'($urandom());
      vif.ldop_base    = {rand64(), rand64()};
      vif.ldop_imm     = 24'($urandom());
      pick_due(ld_wait, 1'b0, PIPES, got);
      foreach (got[p]) begin
        vif.ldop_valid[p]         = 1'b1;
        vif.ldop_lq_idx[6*p+:6]   = 6'(got[p].idx);
        vif.ldop_thread[p]        = 1'(got[p].op.thread);
        vif.ldop_rob_tag[8*p+:8]  = got[p].op.tag;
        vif.ldop_base[64*p+:64]   = got[p].op.base;
        vif.ldop_imm[12*p+:12]    = got[p].op.imm;
      end

      vif.stop_valid   = 1'b0;
      vif.stop_sq_idx  = 6'($urandom());
      vif.stop_thread  = 1'($urandom());
      vif.stop_rob_tag = 8'($urandom());
      vif.stop_base    = rand64();
      vif.stop_imm     = 12'($urandom());
      pick_due(st_wait, 1'b0, 1, got);
      if (got.size() != 0) begin
        vif.stop_valid   = 1'b1;
        vif.stop_sq_idx  = 6'(got[0].idx);
        vif.stop_thread  = 1'(got[0].op.thread);
        vif.stop_rob_tag = got[0].op.tag;
        vif.stop_base    = got[0].op.base;
        vif.stop_imm     = got[0].op.imm;
      end

      vif.stdata_valid   = 1'b0;
      vif.stdata_sq_idx  = 6'($urandom());
      vif.stdata_thread  = 1'($urandom());
      vif.stdata_rob_tag = 8'($urandom());
      vif.stdata_data    = rand64();
      pick_due(sd_wait, 1'b1, 1, got);
      if (got.size() != 0) begin
        vif.stdata_valid   = 1'b1;
        vif.stdata_sq_idx  = 6'(got[0].idx);
        vif.stdata_thread  = 1'(got[0].op.thread);
        vif.stdata_rob_tag = got[0].op.tag;
        vif.stdata_data    = data_operand(got[0]);
        if (got[0].op.size != 2'd3)
          vif.stdata_data = vif.stdata_data ^ (rand64() << (8 * got[0].op.bytes()));
      end
    endfunction

    // =========================================================================
    // ROB: flush, ordering-flush handshake and commit
    // =========================================================================
    // Flush tag at or below an op, inside the gap to the op before it.
    function bit [7:0] flush_tag_for(nas_inst x);
      int gap;
      gap = 1;
      if (x.op.index > 0) gap = int'(8'(x.op.tag - prog[x.op.thread][x.op.index-1].tag));
      if (gap < 1) gap = 1;
      return x.op.tag - 8'(draw(0, gap - 1));
    endfunction

    function bit [7:0] answer_flush_tag(int t, bit [7:0] named);
      nas_inst older[$];
      for (int i = 0; i < rob[t].size(); i++)
        if (tag_younger_eq(named, rob[t][i].op.tag)) older.push_back(rob[t][i]);
      if (older.size() != 0 && pct(knobs.pct_answer_older)) begin
        bit [7:0] tag;
        tag = flush_tag_for(older[$urandom_range(older.size() - 1, 0)]);
        if (flush_allowed(t, tag)) return tag;
      end
      return named;
    endfunction

    // While an SC or AMO is the oldest op of its thread, only its own trap
    // may flush it or anything older.
    function bit flush_allowed(int t, bit [7:0] tag);
      if (rob[t].size() == 0) return 1'b1;
      if (rob[t][0].op.kind != KIND_SC && rob[t][0].op.kind != KIND_AMO) return 1'b1;
      return tag_older(rob[t][0].op.tag, tag);
    endfunction

    function void set_flush(int t, bit [7:0] tag, string kind);
      drv_flush        = 1'b1;
      drv_flush_thread = t;
      drv_flush_tag    = tag;
      drv_flush_kind   = kind;
    endfunction

    function bit committable(nas_inst x, bit ov, bit [7:0] otag);
      int t;
      t = x.op.thread;
      if (x.trapped()) return 1'b0;
      if (takes_lq(x) && !(x.wb_done && !x.wb_trap)) return 1'b0;
      if (!takes_lq(x) && !(x.cmpl_done && !x.cmpl_trap)) return 1'b0;
      if (ov && tag_younger_eq(x.op.tag, otag)) return 1'b0;
      // no commit of the thread after a transfer until its answering flush
      if (answer_wait[t]) return 1'b0;
      if (hold_commit[t]) return 1'b0;
      if (drv_flush && drv_flush_thread == t && tag_younger_eq(x.op.tag, drv_flush_tag))
        return 1'b0;
      return 1'b1;
    endfunction

    function void drive_rob();
      bit       ov[THREADS];
      bit [7:0] otag[THREADS];
      int       n;
      int       stores;
      int       first;

      for (int t = 0; t < THREADS; t++) begin
        ov[t]   = vif.ordf_valid[t] === 1'b1;
        otag[t] = vif.ordf_rob_tag[8*t+:8];
      end

      // flush
      drv_flush      = 1'b0;
      drv_flush_trap = null;
      if (req_flush_thread >= 0) begin
        set_flush(req_flush_thread, req_flush_tag, "directed");
        req_flush_thread = -1;
      end
      for (int t = 0; t < THREADS && !drv_flush; t++)
        if (answer_wait[t] && answer_due[t] <= cycle)
          set_flush(t, answer_flush_tag(t, answer_tag[t]), "answer");
      for (int t = 0; t < THREADS && !drv_flush; t++)
        if (rob[t].size() != 0 && rob[t][0].trapped()) begin
          set_flush(t, rob[t][0].op.tag, "trap");
          drv_flush_trap = rob[t][0];
        end
      if (!drv_flush && permille(knobs.permille_flush)) begin
        int t;
        t = $urandom_range(THREADS - 1, 0);
        if (rob[t].size() == 0) t = 1 - t;
        if (rob[t].size() != 0) begin
          bit [7:0] tag;
          tag = flush_tag_for(rob[t][$urandom_range(rob[t].size() - 1, 0)]);
          if (flush_allowed(t, tag)) set_flush(t, tag, "random");
        end
      end

      // ordering-flush requests
      for (int t = 0; t < THREADS; t++) begin
        drv_ordf_ready[t] = pct(knobs.pct_ordf_ready);
        answer_now[t]     = 1'b0;
        answer_delay[t]   = longint'(draw(1, knobs.answer_delay_max));
        if (ov[t] && drv_ordf_ready[t] && !answer_wait[t] && !drv_flush && pct(40)) begin
          set_flush(t, answer_flush_tag(t, otag[t]), "answer");
          answer_now[t] = 1'b1;
        end
      end

      // commits
      for (int s = 0; s < SLOTS; s++) drv_cmt[s] = null;
      n      = 0;
      stores = 0;
      first  = $urandom_range(THREADS - 1, 0);
      for (int k = 0; k < THREADS; k++) begin
        int t;
        t = (first + k) % THREADS;
        for (int i = 0; i < rob[t].size(); i++) begin
          nas_inst x;
          x = rob[t][i];
          if (n == SLOTS || i >= SLOTS) break;
          if (!committable(x, ov[t], otag[t])) break;
          if (takes_sq(x) && stores != 0) break;
          if (!pct(knobs.pct_commit)) break;
          drv_cmt[n] = x;
          n++;
          if (takes_sq(x)) stores++;
        end
      end

      vif.flush_valid   = drv_flush;
      vif.flush_thread  = drv_flush ? 1'(drv_flush_thread) : 1'($urandom());
      vif.flush_rob_tag = drv_flush ? drv_flush_tag : 8'($urandom());
      vif.ordf_ready    = drv_ordf_ready;
      vif.cmt_valid     = '0;
      vif.cmt_thread    = 2'($urandom());
      vif.cmt_rob_tag   = 16'($urandom());
      for (int s = 0; s < SLOTS; s++) begin
        if (drv_cmt[s] == null) continue;
        vif.cmt_valid[s]         = 1'b1;
        vif.cmt_thread[s]        = 1'(drv_cmt[s].op.thread);
        vif.cmt_rob_tag[8*s+:8]  = drv_cmt[s].op.tag;
      end
      for (int t = 0; t < THREADS; t++) begin
        nas_atomic_inst a;
        vif.head_valid[t]          = rob[t].size() != 0;
        vif.head_rob_tag[8*t+:8]   = rob[t].size() != 0 ? rob[t][0].op.tag : 8'($urandom());
        a = rob[t].size() != 0 ? ai_of(rob[t][0]) : null;
        if (a != null && a.head_at == NEVER) a.head_at = cycle;
      end
    endfunction

    // =========================================================================
    // Writeback
    // =========================================================================
    function void sample_writeback();
      for (int p = 0; p < PIPES; p++) begin
        nas_inst   x;
        bit        t;
        bit [7:0]  tag;
        bit [63:0] data;
        bit        trap;
        bit [3:0]  cause;
        if (vif.wb_valid[p] === 1'b0) continue;
        if (vif.wb_valid[p] !== 1'b1) begin
          fail($sformatf("wb_valid[%0d] is unknown", p));
          continue;
        end
        if ($isunknown({vif.wb_thread[p], vif.wb_rob_tag[8*p+:8], vif.wb_data[64*p+:64],
                        vif.wb_trap[p], vif.wb_cause[4*p+:4]}))
          fail($sformatf("writeback on pipe %0d carries unknown bits", p));
        t     = vif.wb_thread[p];
        tag   = vif.wb_rob_tag[8*p+:8];
        data  = vif.wb_data[64*p+:64];
        trap  = vif.wb_trap[p];
        cause = vif.wb_cause[4*p+:4];
        x     = live[t][tag];
        if (x == null) begin
          fail($sformatf("writeback on pipe %0d names thread %0d tag %0d, which is no live op",
                         p, t, tag));
          continue;
        end
        if (!takes_lq(x)) begin
          fail($sformatf("writeback on pipe %0d names %s", p, x.describe()));
          continue;
        end
        if (x.wb_done) begin
          fail($sformatf("second writeback of %s on pipe %0d (first in cycle %0d)",
                         x.describe(), p, x.wb_cycle));
          continue;
        end
        if (!x.op_sent || x.op_cycle >= cycle)
          fail($sformatf("writeback of %s before its operands arrived", x.describe()));
        log($sformatf("writeback %s pipe %0d data %h trap %b", x.describe(), p, data, trap));
        x.wb_done  = 1'b1;
        x.wb_cycle = cycle;
        x.wb_pipe  = p;
        x.wb_data  = data;
        x.wb_trap  = trap;
        x.wb_cause = cause;
        if (x.op.trap) begin
          if (!trap) fail($sformatf("%s wrote back %h, expected trap cause %0d", x.describe(),
                                    data, x.op.cause));
          else if (cause != x.op.cause)
            fail($sformatf("%s trapped with cause %0d, expected %0d", x.describe(), cause,
                           x.op.cause));
          else if (cause == CAUSE_LD_MISALIGN && x.op.addr[63:56] != 8'h0)
            stats.bump("wb_trap_misaligned_out_of_range");
          if (trap && data != 64'h0)
            fail($sformatf("trap writeback of %s carries data %h", x.describe(), data));
          if (trap) stats.bump("wb_trap");
          if (trap && x.op.kind == KIND_LR) stats.bump($sformatf("wb_trap_lr_cause%0d", cause));
          continue;
        end
        if (trap) begin
          fail($sformatf("%s trapped with cause %0d, expected a value", x.describe(), cause));
          continue;
        end
        stats.bump("wb_value");
        x.wb_req = l1.match_request(p, t, {x.op.addr[55:3], 3'b000});
        if (x.wb_req == null) begin
          fail($sformatf("writeback of %s on pipe %0d has no L1 request of its word on that pipe",
                         x.describe(), p));
          continue;
        end
        // The reference model times a writeback four cycles after the
        // request, which only a second-store forward may take.
        if (cycle - x.wb_req.at != 3 && cycle - x.wb_req.at != 4)
          fail($sformatf("%s wrote back %0d cycles after its L1 request (specified 3, or 4 for a forward from the second predicted store)",
                         x.describe(), cycle - x.wb_req.at));
        if (x.wb_req.at <= x.op_cycle)
          fail($sformatf("%s wrote back from an L1 request made before its operands arrived",
                         x.describe()));
        if (x.op.kind == KIND_LR) check_lr_start(x);
        check_load_order(x);
      end
      release_dependent_data();
    endfunction

    // An LR reads the L1 at the head of its thread, after the thread's older
    // stores have drained. Only the request that its writeback answers is
    // known, so an earlier request that missed is not checked.
    function void check_lr_start(nas_inst x);
      nas_atomic_inst a;
      nas_l1_req      r;
      int             t;
      a = ai_of(x);
      r = x.wb_req;
      t = x.op.thread;
      stats.bump("lr_value");
      if (r.at < a.head_at)
        fail($sformatf("%s made its L1 request in cycle %0d, before it was at the head (cycle %0d)",
                       x.describe(), r.at, a.head_at));
      if (l1.cs[t].size() != 0) begin
        nas_inst s;
        s = l1.cs[t][l1.cs[t].size()-1];
        if (!(s.wrote && s.acked && s.ack_cycle - 2 < r.at))
          fail($sformatf("%s read the L1 in cycle %0d before the older %s had drained",
                         x.describe(), r.at, s.describe()));
      end
    endfunction

    // Older ops of the thread, committed ones included, oldest first
    function void older_ops(nas_inst x, output nas_inst older[$]);
      int t;
      t = x.op.thread;
      older.delete();
      for (int i = 0; i < done[t].size(); i++)
        if (done[t][i].op.index < x.op.index) older.push_back(done[t][i]);
      for (int i = 0; i < rob[t].size(); i++)
        if (rob[t][i].op.index < x.op.index) older.push_back(rob[t][i]);
    endfunction

    // Selection rules of Section 7 for a load that wrote back a value,
    // judged on the request its writeback answers: no select before an
    // older LR with aq wrote back, an older SC with aq was reported, or an
    // older AMO's unlocking drain was accepted, and, behind a FENCE with R
    // in its successor set, none before the older loads were bound (R in
    // the predecessor set) and the older stores had drained (W).
    function void check_load_order(nas_inst x);
      nas_inst older[$];
      longint  sel;
      sel = x.wb_req.at - 1;
      older_ops(x, older);
      foreach (older[j]) begin
        nas_inst        o;
        nas_atomic_inst a;
        nas_atomic_op   aop;
        o   = older[j];
        a   = ai_of(o);
        aop = aop_of(o.op);
        if (a == null || o.op.trap) continue;
        case (o.op.kind)
          KIND_LR:
            if (aop.aq && !(o.wb_done && o.wb_cycle < sel))
              fail($sformatf("%s selected in cycle %0d, before the older LR with aq %s wrote back",
                             x.describe(), sel, o.describe()));
          KIND_SC:
            if (aop.aq && !(o.cmpl_done && o.cmpl_cycle < sel))
              fail($sformatf("%s selected in cycle %0d, before the older SC with aq %s was reported",
                             x.describe(), sel, o.describe()));
          KIND_AMO:
            if (!(a.unlocked && a.unlock_at <= sel))
              fail($sformatf("%s selected in cycle %0d, before the unlocking drain of the older %s",
                             x.describe(), sel, o.describe()));
          KIND_FENCE:
            if (fence_reads(aop.fence_succ)) check_fence(x, sel, o, aop, older, j);
          default: ;
        endcase
      end
    endfunction

    function void check_fence(nas_inst x, longint sel, nas_inst f, nas_atomic_op fop,
                              ref nas_inst older[$], input int upto);
      for (int i = 0; i < upto; i++) begin
        nas_inst p;
        p = older[i];
        if (p.op.trap) continue;
        if (fence_reads(fop.fence_pred) && takes_lq(p)) begin
          if (!(p.wb_done && p.wb_req != null && p.wb_req.at + 2 <= sel)) begin
            fail($sformatf("%s selected in cycle %0d behind %s, before the older %s was bound",
                           x.describe(), sel, f.describe(), p.describe()));
            return;
          end
          stats.bump("fence_load_rule_checked");
        end
        if (fence_writes(fop.fence_pred) && takes_sq(p)) begin
          nas_atomic_inst a;
          a = ai_of(p);
          // an SC that failed wrote nothing
          if (a != null && p.op.kind == KIND_SC && p.cmpl_done && a.cmpl_value != 64'h0) continue;
          if (!(p.acked && p.ack_cycle - 2 <= sel)) begin
            fail($sformatf("%s selected in cycle %0d behind %s, before the older %s had drained",
                           x.describe(), sel, f.describe(), p.describe()));
            return;
          end
          stats.bump("fence_store_rule_checked");
        end
      end
    endfunction

    // Store data that a test ties to an older load of the thread is sent in
    // the cycle after that load's latest writeback, as an ALU op between them
    // would deliver it.
    function void release_dependent_data();
      foreach (sd_wait[i]) begin
        nas_inst x;
        nas_inst p;
        int      t;
        x = sd_wait[i];
        t = x.op.thread;
        if (!x.data_pending || x.flushed || x.data_due != NEVER) continue;
        if (!data_from[t].exists(x.op.index)) continue;
        p = prog[t][data_from[t][x.op.index]].last_inst;
        if (p != null && !p.flushed && p.wb_done) x.data_due = p.wb_cycle + 1;
      end
    endfunction

    // =========================================================================
    // Completion
    // =========================================================================
    function void sample_completion();
      nas_inst  x;
      bit       t;
      bit [7:0] tag;
      if (vif.cmpl_valid === 1'b0) return;
      if (vif.cmpl_valid !== 1'b1) begin
        fail("cmpl_valid is unknown");
        return;
      end
      if ($isunknown({vif.cmpl_thread, vif.cmpl_rob_tag, vif.cmpl_trap, vif.cmpl_cause,
                      vif.cmpl_data}))
        fail("completion carries unknown bits");
      t   = vif.cmpl_thread;
      tag = vif.cmpl_rob_tag;
      x   = live[t][tag];
      if (x == null) begin
        fail($sformatf("completion names thread %0d tag %0d, which is no live op", t, tag));
        return;
      end
      if (takes_lq(x)) begin
        fail($sformatf("completion names %s", x.describe()));
        return;
      end
      if (x.cmpl_done) begin
        fail($sformatf("second completion of %s", x.describe()));
        return;
      end
      log($sformatf("complete %s trap %b data %h", x.describe(), vif.cmpl_trap, vif.cmpl_data));
      x.cmpl_done  = 1'b1;
      x.cmpl_cycle = cycle;
      x.cmpl_trap  = vif.cmpl_trap;
      x.cmpl_cause = vif.cmpl_cause;
      if (x.op.trap) begin
        nas_atomic_inst a;
        a = ai_of(x);
        if (!x.cmpl_trap) fail($sformatf("%s completed without its trap", x.describe()));
        else if (x.cmpl_cause != x.op.cause)
          fail($sformatf("%s trapped with cause %0d, expected %0d", x.describe(), x.cmpl_cause,
                         x.op.cause));
        else begin
          stats.bump($sformatf("cmpl_trap_cause%0d", x.op.cause));
          if (a != null)
            stats.bump($sformatf("cmpl_trap_%s_cause%0d", kind_name(x.op.kind), x.op.cause));
          if (x.op.cause == CAUSE_ST_MISALIGN && x.op.addr[63:56] != 8'h0)
            stats.bump("cmpl_trap_misaligned_out_of_range");
        end
        if (vif.cmpl_data !== 64'h0)
          fail($sformatf("trap completion of %s carries data %h", x.describe(), vif.cmpl_data));
        if (has_operands(x) && (!x.op_sent || x.op_cycle >= cycle))
          fail($sformatf("%s reported its trap before its address arrived", x.describe()));
        if (a != null && (a.locked || a.sends != 0))
          fail($sformatf("%s trapped after its L1 access", x.describe()));
        return;
      end
      if (x.cmpl_trap) begin
        fail($sformatf("%s trapped with cause %0d, expected none", x.describe(), x.cmpl_cause));
        return;
      end
      if (has_operands(x) && (!x.op_sent || x.op_cycle >= cycle || !x.data_sent ||
                              x.data_cycle >= cycle))
        fail($sformatf("%s completed before its address and data arrived", x.describe()));
      case (x.op.kind)
        KIND_STORE: begin
          if (vif.cmpl_data !== 64'h0)
            fail($sformatf("completion of %s carries data %h", x.describe(), vif.cmpl_data));
          if (x.data_cycle < x.op_cycle) stats.bump("cmpl_store_data_before_address");
          stats.bump("cmpl_store");
          cmpl_store = x;
        end
        KIND_FENCE: begin
          if (vif.cmpl_data !== 64'h0)
            fail($sformatf("completion of %s carries data %h", x.describe(), vif.cmpl_data));
          stats.bump("cmpl_fence");
        end
        KIND_SC:  sc_completed(ai_of(x), vif.cmpl_data);
        KIND_AMO: amo_completed(ai_of(x), vif.cmpl_data);
        default: ;
      endcase
    endfunction

    // An SC reports 0 exactly when its drain was acked, and only at the head
    // of its thread. Either way it clears the thread's reservation.
    function void sc_completed(nas_atomic_inst a, bit [63:0] data);
      int t;
      t            = a.op.thread;
      a.cmpl_value = data;
      aref.sc_finished(t, cycle);
      if (rob[t].size() == 0 || rob[t][0] != a)
        fail($sformatf("%s reported before it was the oldest op of its thread", a.describe()));
      if (data == 64'h0) begin
        a.sc_ok = 1'b1;
        stats.bump("sc_success");
        if (!a.wrote)
          fail($sformatf("%s reported success, but no drain of it was acked", a.describe()));
        else if (!a.acked || a.ack_cycle > cycle)
          fail($sformatf("%s reported success in cycle %0d, before its ack", a.describe(), cycle));
      end else if (data == 64'h1) begin
        stats.bump(a.sends == 0 ? "sc_fail_unsent" : "sc_fail_refused");
        if (a.wrote)
          fail($sformatf("%s reported failure, but its drain was acked in cycle %0d and wrote memory",
                         a.describe(), a.ack_cycle));
      end else fail($sformatf("%s reported %h, expected 0 or 1", a.describe(), data));
    endfunction

    // An AMO reports the old value of its locked load, sign-extended from
    // 32 bits for a word.
    function void amo_completed(nas_atomic_inst a, bit [63:0] data);
      nas_atomic_op aop;
      bit [63:0]    expected;
      aop          = aop_of(a.op);
      a.cmpl_value = data;
      if (!a.locked) begin
        fail($sformatf("%s completed with no locked load that hit", a.describe()));
        return;
      end
      if (cycle < a.lock_at + 2)
        fail($sformatf("%s completed in cycle %0d, before its locked load was answered", a.describe(),
                       cycle));
      expected = aref.amo_report(a.op.size, a.old_value);
      if (data != expected)
        fail($sformatf("%s (op %0d) reported %h, expected the old value %h", a.describe(),
                       aop.amo_op, data, expected));
      stats.bump($sformatf("amo_done_op%0d_size%0d_t%0d", aop.amo_op, a.op.bytes(),
                           a.op.thread));
    endfunction

    // =========================================================================
    // Ordering-flush requests
    // =========================================================================
    function void sample_ordf();
      for (int t = 0; t < THREADS; t++) begin
        bit       v;
        bit [7:0] tag;
        nas_inst  x;
        if (vif.ordf_valid[t] !== 1'b0 && vif.ordf_valid[t] !== 1'b1) begin
          fail($sformatf("ordf_valid[%0d] is unknown", t));
          continue;
        end
        v   = vif.ordf_valid[t];
        tag = vif.ordf_rob_tag[8*t+:8];

        if (ordf_pending[t]) begin
          if (v && !tag_younger_eq(ordf_tag[t], tag))
            fail($sformatf("ordf_rob_tag[%0d] moved from %0d to the younger %0d while waiting",
                           t, ordf_tag[t], tag));
          if (!v && !(prev_flush[t] && tag_younger_eq(ordf_tag[t], prev_flush_tag[t])))
            fail($sformatf("ordf_valid[%0d] dropped while its load (tag %0d) was not flushed",
                           t, ordf_tag[t]));
        end
        if (v)
          for (int i = 0; i < rob[t].size(); i++)
            if (rob[t][i].is_load() && tag_younger_eq(rob[t][i].op.tag, tag))
              rob[t][i].ordf_covered = 1'b1;
        if (v) begin
          x = live[t][tag];
          if (answer_wait[t])
            fail($sformatf("ordf_valid[%0d] raised (tag %0d) before the flush answering the transfer of tag %0d in cycle %0d",
                           t, tag, answer_tag[t], answer_since[t]));
          if (x == null)
            fail($sformatf("ordering-flush request of thread %0d names tag %0d, which is no live op",
                           t, tag));
          else if (!takes_lq(x))
            fail($sformatf("ordering-flush request names %s", x.describe()));
        end
        ordf_pending[t] = v && !drv_ordf_ready[t];
        ordf_tag[t]     = tag;
        if (v && drv_ordf_ready[t]) begin
          log($sformatf("ordering-flush transfer thread %0d tag %0d", t, tag));
          if (x != null) x.op.named++;
          ordf_transfers++;
          stats.bump("ordf_transfer");
          answer_wait[t]  = 1'b1;
          answer_tag[t]   = tag;
          answer_since[t] = cycle;
          answer_due[t]   = answer_now[t] ? cycle : cycle + answer_delay[t];
          if (answer_now[t]) stats.bump("ordf_answer_same_cycle");
        end
      end
    endfunction

    // A younger load that wrote back a value without the bytes of a store
    // that is reported now must be requested no later than this cycle.
    // Loads behind a store with no address yet are left out, because their
    // youngest writer is not known. While the thread waits for the flush
    // that answers a transfer its request must stay low, so such a load must
    // be requested in the cycle after that flush instead.
    function void check_reported_store();
      nas_inst s;
      int      t;
      int      at;
      for (int u = 0; u < THREADS; u++) begin
        if (answer_wait[u]) continue;
        for (int i = 0; i < stale_wait[u].size(); i++)
          if (!stale_wait[u][i].flushed && !stale_wait[u][i].ordf_covered)
            fail($sformatf("%s, left stale by a store reported while a transfer waited, is not requested in the cycle after the answering flush",
                           stale_wait[u][i].describe()));
        stale_wait[u].delete();
      end
      s          = cmpl_store;
      cmpl_store = null;
      if (s == null || s.flushed) return;
      t  = s.op.thread;
      at = -1;
      for (int i = 0; i < rob[t].size(); i++) if (rob[t][i] == s) at = i;
      if (at < 0) return;
      for (int i = at + 1; i < rob[t].size(); i++) begin
        nas_inst l;
        l = rob[t][i];
        if (takes_sq(l) && !l.op_sent) break;
        if (!l.is_load() || !l.wb_done || l.wb_trap || l.ordf_covered) continue;
        for (int k = 0; k < l.op.bytes(); k++) begin
          bit [55:0] b;
          bit        younger;
          b = l.op.addr[55:0] + 56'(k);
          if (!s.op.covers(b)) continue;
          younger = 1'b0;
          for (int j = at + 1; j < i; j++)
            if (takes_sq(rob[t][j]) && rob[t][j].op.covers(b)) younger = 1'b1;
          if (younger || l.wb_data[8*k+:8] == s.op.store_byte(b)) continue;
          if (answer_wait[t]) begin
            stale_wait[t].push_back(l);
            break;
          end
          fail($sformatf("%s wrote back %h without the bytes of %s, reported now, and no ordering-flush request names it",
                         l.describe(), l.wb_data, s.describe()));
          l.ordf_covered = 1'b1;
          break;
        end
      end
    endfunction

    // =========================================================================
    // Commit
    // =========================================================================
    function void sample_commit();
      for (int s = 0; s < SLOTS; s++) begin
        nas_inst x;
        int      t;
        x = drv_cmt[s];
        if (x == null) continue;
        t = x.op.thread;
        if (rob[t].size() == 0 || rob[t][0] != x) begin
          fail("testbench commit order broken");
          continue;
        end
        void'(rob[t].pop_front());
        live[t][x.op.tag] = null;
        x.committed       = 1'b1;
        x.commit_cycle    = cycle;
        log($sformatf("commit %s", x.describe()));
        last_progress     = cycle;
        stats.bump("commit");
        done[t].push_back(x);
        if (done[t].size() > 128) void'(done[t].pop_front());
        case (x.op.kind)
          KIND_LOAD, KIND_LR: rf.load_commit(x);
          KIND_STORE: begin
            rf.store_commit(x);
            l1.store_committed(x);
          end
          // a successful SC has written its bytes, an AMO writes its new value
          KIND_SC: if (ai_of(x).sc_ok) rf.store_commit(x);
          KIND_AMO: rf.store_commit(x);
          default: ;
        endcase
      end
    endfunction

    // =========================================================================
    // Flush
    // =========================================================================
    function void sample_flush();
      int       t;
      bit [7:0] f;
      int       oldest;
      longint   nl;
      longint   ns;
      for (int u = 0; u < THREADS; u++) prev_flush[u] = 1'b0;
      if (!drv_flush) return;
      t = drv_flush_thread;
      f = drv_flush_tag;
      stats.bump($sformatf("flush_%s", drv_flush_kind));
      log($sformatf("flush %s thread %0d tag %0d", drv_flush_kind, t, f));
      if (answer_wait[t] && tag_younger_eq(answer_tag[t], f)) answer_wait[t] = 1'b0;
      prev_flush[t]     = 1'b1;
      prev_flush_tag[t] = f;
      ready_low_at[t]   = cycle + 1;

      oldest = -1;
      nl     = 0;
      ns     = 0;
      // youngest first, so the oldest entries see their stale operands last
      for (int i = rob[t].size() - 1; i >= 0; i--) begin
        nas_inst x;
        x = rob[t][i];
        if (!spread_stale || !tag_younger_eq(x.op.tag, f)) continue;
        if (x.op_pending) begin
          x.op_due = cycle + 1 + (takes_lq(x) ? nl / 2 : ns);
          if (takes_lq(x)) nl++;
        end
        if (takes_sq(x)) begin
          if (x.data_pending) x.data_due = cycle + 1 + ns;
          ns++;
        end
      end
      for (int i = rob[t].size() - 1; i >= 0; i--) begin
        nas_inst x;
        x = rob[t][i];
        if (!tag_younger_eq(x.op.tag, f)) break;
        x.flushed         = 1'b1;
        x.flush_cycle     = cycle;
        live[t][x.op.tag] = null;
        oldest            = x.op.index;
        if ((x.op_pending || x.data_pending) && !spread_stale) stale_fate(x);
        rob[t].delete(i);
      end
      if (oldest >= 0) disp_ptr[t] = oldest;
      spread_stale = 1'b0;
      if (drv_flush_trap != null) begin
        if (oldest != drv_flush_trap.op.index) fail("testbench trap flush missed its op");
        drv_flush_trap.op.skipped = 1'b1;
        disp_ptr[t] = drv_flush_trap.op.index + 1;
        stats.bump("trap_taken");
      end
      if (truncate_on_flush[t]) begin
        while (prog[t].size() > disp_ptr[t]) void'(prog[t].pop_back());
        if (prog[t].size() != 0) last_tag[t] = prog[t][prog[t].size()-1].tag;
        truncate_on_flush[t] = 1'b0;
      end
    endfunction
  endclass
