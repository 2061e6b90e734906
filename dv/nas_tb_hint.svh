// =============================================================================
// nas_tb_hint.svh : directed test of the second store chosen by address
// =============================================================================

  // ===========================================================================
  // Second store chosen by address
  // ===========================================================================
  // Every load of the test is taught its predicted distances first, so that
  // its first and second predicted stores are at other words and only the
  // store kept for its word can give its bytes. Stores are resolved and
  // reported before the loads' operands are sent, and the drain port is
  // held until the loads have written back, so that nothing has drained by
  // then. Commits go on, because the block reports a store only within a
  // window of stores from the oldest uncommitted one.
  class nas_hint extends nas_walk;

    localparam int PART_TEACH    = 0;
    localparam int PART_REVERSAL = 1;
    localparam int PART_SETUP    = 2;
    localparam int PART_SC       = 3;
    localparam int PART_AMO      = 4;
    localparam int PART_HALVES   = 5;
    localparam int PART_REUSE    = 6;
    localparam int PART_FLUSH    = 7;
    localparam int PART_MINIMUM  = 8;
    localparam int PART_TRAIN    = 9;
    localparam int PART_OLDEST   = 10;
    localparam int PART_HELD     = 11;

    localparam int NODES         = 4;
    localparam int MINIMUM_NODES = 3;
    localparam int HOLD_LIMIT    = 400;
    localparam int TRAIN_ROUNDS  = 3;
    localparam int TRAIN_LATER   = TRAIN_ROUNDS - 1;
    localparam int TRAIN_HOLD    = 20;
    localparam int OLDEST_ROUNDS = 4;
    localparam int HELD_ROUNDS   = 2;

    int        line_next;

    function new(nas_env e);
      super.new(e);
    endfunction

    function bit handles(string name);
      return name inside {"walk_address_hint", "train_from_filter_wait", "hint_way_choice"};
    endfunction

    function void setup(string name);
      super.setup(name);
      knobs.pct_bank_replay = 0;
    endfunction

    // =========================================================================
    // Program helpers
    // =========================================================================
    // Load PCs: the reversal's next and value loads, and one PC for each of
    // the other parts
    function bit [63:0] hint_pc(int t, int k);
      return 64'h0000_0000_8030_0000 + 64'(t) * 64'h0001_0000 + 64'(k) * 64'h40;
    endfunction

    function bit [63:0] next_pc(int t);
      return hint_pc(t, 0);
    endfunction

    function bit [63:0] value_pc(int t);
      return hint_pc(t, 1);
    endfunction

    function bit [63:0] part_pc(int t, int part);
      return hint_pc(t, 2 + part);
    endfunction

    // A fresh line of the thread for each test episode
    function bit [63:0] fresh_line(int t);
      line_next = line_next >= 500 ? 0 : line_next + 1;
      return env.line_base(1'b0, t, 100 + line_next);
    endfunction

    function nas_atomic_op quiet_atomic(nas_op op, bit [3:0] amo);
      nas_atomic_op a;
      a        = rob.aop_of(op);
      a.aq     = 1'b0;
      a.rl     = 1'b0;
      a.amo_op = amo;
      return a;
    endfunction

    // One violation that teaches distance d: stores at distances d to 0,
    // the one at d late at the load's word
    function void teach(int t, bit [63:0] pc, int d);
      nas_episode e;
      bit [63:0]  base;
      base = env.line_base(1'b0, t, 90);
      e    = open_episode(-1, 1'b0);
      e.at["part"] = longint'(PART_TEACH);
      for (int k = d; k >= 0; k--)
        void'(put(e, $sformatf("T%0d", k), t, KIND_STORE, 2'd3,
                  k == d ? base : env.line_base(1'b0, t, 91 + k / 8) + 64'(k % 8) * 8,
                  k == d ? 12 : 0, 0));
      void'(put(e, "L", t, KIND_LOAD, 2'd3, base, 0, 0, pc));
      close_episode(e);
    endfunction

    function void teach_all(int t);
      for (int r = 0; r < 2; r++) begin
        for (int i = 0; i < NODES; i++) begin
          teach(t, next_pc(t), 4 * i);
          teach(t, value_pc(t), 4 * i + 1);
        end
        for (int part = PART_SC; part <= PART_FLUSH; part++)
          for (int d = 0; d < 2; d++) teach(t, part_pc(t, part), d);
      end
    endfunction

    // Two stores at other words at distances 1 and 0 from the loads
    function void near_stores(nas_episode e, int t, bit [63:0] line);
      void'(put(e, "B1", t, KIND_STORE, 2'd3, line + 64'd48, 0, 0));
      void'(put(e, "B0", t, KIND_STORE, 2'd3, line + 64'd56, 0, 0));
    endfunction

    // =========================================================================
    // Episodes
    // =========================================================================
    // In-place reversal of a list of n nodes of 16 bytes (next, value). Pass
    // A stores both words of every node in order, pass B visits the nodes in
    // reverse with ld next, ld value, sd value, sd next. The loads of the
    // node at position i of pass B read the stores of pass A at distances
    // 4i and 4i + 1, and the younger stores of pass B to the same words are
    // searched before the loads' operands come.
    function void reversal(int t, int n, int gap, int part);
      nas_episode e;
      bit [63:0]  line;
      e    = open_episode(gap);
      line = fresh_line(t);
      e.at["part"]  = longint'(part);
      e.at["nodes"] = longint'(n);
      if (part == PART_MINIMUM)
        for (int k = 0; k < SQ_THREAD_MAX; k++)
          void'(put(e, $sformatf("P%0d", k), 1 - t, KIND_STORE, 2'd3,
                    env.line_base(1'b0, 1 - t, 700 + k / 8) + 64'(k % 8) * 8, WITHHELD,
                    WITHHELD));
      for (int j = 0; j < n; j++) begin
        void'(put(e, $sformatf("A%0dv", j), t, KIND_STORE, 2'd3, line + 64'(16 * j + 8), 0, 0));
        void'(put(e, $sformatf("A%0dn", j), t, KIND_STORE, 2'd3, line + 64'(16 * j), 0, 0));
      end
      for (int i = 0; i < n; i++) begin
        int j;
        j = n - 1 - i;
        void'(put(e, $sformatf("L%0dn", i), t, KIND_LOAD, 2'd3, line + 64'(16 * j), WITHHELD, 0,
                  next_pc(t)));
        void'(put(e, $sformatf("L%0dv", i), t, KIND_LOAD, 2'd3, line + 64'(16 * j + 8), WITHHELD,
                  0, value_pc(t)));
        void'(put(e, $sformatf("B%0dv", i), t, KIND_STORE, 2'd3, line + 64'(16 * j + 8), 0, 0));
        void'(put(e, $sformatf("B%0dn", i), t, KIND_STORE, 2'd3, line + 64'(16 * j), 0, 0));
      end
      close_episode(e);
    endfunction

    // A store SH of the load's word drains in an episode of its own. The
    // next episode runs LR and SC, or an AMO, to that word, with a filler
    // store before it or none, so that the SC or AMO can take SH's entry
    // while the table may still name it.
    function void stale_entry(int t, int part, int fillers);
      nas_episode e;
      nas_episode s;
      bit [63:0]  line;
      nas_op      op;
      line = fresh_line(t);
      s    = open_episode(-1, 1'b0);
      s.at["part"] = longint'(PART_SETUP);
      void'(put(s, "SH", t, KIND_STORE, 2'd3, line, 0, 0));
      close_episode(s);
      e = open_episode(fillers);
      e.at["part"]  = longint'(part);
      e.at["setup"] = longint'(s.index);
      if (fillers != 0) void'(put(e, "F", t, KIND_STORE, 2'd3, line + 64'd32, 0, 0));
      if (part == PART_SC) begin
        op = put(e, "LR", t, KIND_LR, 2'd3, line, 0, 0);
        void'(quiet_atomic(op, 4'd0));
        op = put(e, "SC", t, KIND_SC, 2'd3, line, 0, 0);
        void'(quiet_atomic(op, 4'd0));
      end else begin
        op = put(e, "AMO", t, KIND_AMO, 2'd3, line, 0, 0);
        void'(quiet_atomic(op, 4'd1));
      end
      near_stores(e, t, line);
      void'(put(e, "L", t, KIND_LOAD, 2'd3, line, part == PART_SC ? WITHHELD : 0, 0,
                part_pc(t, part)));
      close_episode(e);
    endfunction

    // Two 4-byte stores of one word, in either order, and a load of each
    // half. Both loads compare the store of their own half. The load of the
    // younger store's half forwards, and the other load waits for the drain,
    // because the younger store lies between its store and the load.
    function void halves(int t, int order);
      nas_episode e;
      bit [63:0]  line;
      e    = open_episode(order);
      line = fresh_line(t);
      e.at["part"] = longint'(PART_HALVES);
      void'(put(e, order == 0 ? "LO" : "HI", t, KIND_STORE, 2'd2, line + (order == 0 ? 64'd0 : 64'd4),
                0, 0));
      void'(put(e, order == 0 ? "HI" : "LO", t, KIND_STORE, 2'd2, line + (order == 0 ? 64'd4 : 64'd0),
                0, 0));
      near_stores(e, t, line);
      void'(put(e, "L0", t, KIND_LOAD, 2'd2, line, WITHHELD, 0, part_pc(t, PART_HALVES)));
      void'(put(e, "L1", t, KIND_LOAD, 2'd2, line + 64'd4, WITHHELD, 0, part_pc(t, PART_HALVES)));
      close_episode(e);
    endfunction

    // SA and SB write the load's word. SA drains while SB waits for its
    // data, and a store SC of another word is dispatched after that drain,
    // so that it can take SA's entry while younger than SB. SN writes the
    // word after the load and is resolved before it, so that it enters the
    // table after SB. The load must forward from SB.
    function void reuse(int t, int fillers);
      nas_episode e;
      bit [63:0]  line;
      e    = open_episode(fillers);
      line = fresh_line(t);
      e.at["part"] = longint'(PART_REUSE);
      void'(put(e, "SA", t, KIND_STORE, 2'd3, line, 0, 0));
      void'(put(e, "SB", t, KIND_STORE, 2'd3, line, 0, WITHHELD));
      if (fillers != 0) void'(put(e, "F", t, KIND_STORE, 2'd3, line + 64'd24, 0, 0));
      void'(put(e, "SC", t, KIND_STORE, 2'd3, line + 64'd16, 0, 0));
      near_stores(e, t, line);
      void'(put(e, "L", t, KIND_LOAD, 2'd2, line, WITHHELD, 0, part_pc(t, PART_REUSE)));
      void'(put(e, "SN", t, KIND_STORE, 2'd3, line, 0, 0));
      close_episode(e);
    endfunction

    // SR and SF write the load's word. SF's address is sent last and the
    // thread is flushed from SF in that cycle or one or two cycles later.
    // After the flush the load must forward from SF's second dispatch.
    function void flush_update(int t, int d);
      nas_episode e;
      bit [63:0]  line;
      e    = open_episode(d);
      line = fresh_line(t);
      e.at["part"] = longint'(PART_FLUSH);
      void'(put(e, "SR", t, KIND_STORE, 2'd3, line, 0, 0));
      void'(put(e, "SF", t, KIND_STORE, 2'd3, line, WITHHELD, 0));
      near_stores(e, t, line);
      void'(put(e, "L", t, KIND_LOAD, 2'd3, line, WITHHELD, 0, part_pc(t, PART_FLUSH)));
      close_episode(e);
    endfunction

    // A store S of the load's word is searched before the load's operand is
    // sent, so no search flags the load. Its PC is never taught, so the
    // first round waits for the filter, and the later rounds must forward
    // directly from the training of that wait.
    function void filter_train(int t, int round);
      nas_episode e;
      bit [63:0]  line;
      e    = open_episode(round);
      line = fresh_line(t);
      e.at["part"] = longint'(PART_TRAIN);
      void'(put(e, "S", t, KIND_STORE, 2'd3, line, 0, 0));
      void'(put(e, "L", t, KIND_LOAD, 2'd3, line, WITHHELD, 0, part_pc(t, PART_TRAIN)));
      close_episode(e);
    endfunction

    // Four stores write the load's word: a word SW over the load's bytes, then
    // a half and two bytes over the rest of the word. The load is taught
    // distances 0 and 1, to two stores of other words, so it walks, and the
    // table's candidate is SW in the oldest of the four ways. SW forwards
    // without a filter wait, because the ways between it and the load write
    // none of the load's bytes. Loads of other words before it move the load
    // to other LQ entries, and so to both pipes.
    function void oldest_way(int t, int extra);
      nas_episode e;
      bit [63:0]  line;
      e    = open_episode(extra);
      line = fresh_line(t);
      e.at["part"] = longint'(PART_OLDEST);
      for (int k = 0; k < extra; k++)
        void'(put(e, $sformatf("X%0d", k), t, KIND_LOAD, 2'd3, line + 64'(24 + 8 * k), 0, 0));
      void'(put(e, "SW", t, KIND_STORE, 2'd2, line, 0, 0));
      void'(put(e, "SH", t, KIND_STORE, 2'd1, line + 64'd4, 0, 0));
      void'(put(e, "SB6", t, KIND_STORE, 2'd0, line + 64'd6, 0, 0));
      void'(put(e, "SB7", t, KIND_STORE, 2'd0, line + 64'd7, 0, 0));
      near_stores(e, t, line);
      void'(put(e, "L", t, KIND_LOAD, 2'd2, line, WITHHELD, 0, part_pc(t, PART_OLDEST)));
      close_episode(e);
    endfunction

    // SF writes the load's word and is its FP1 (distance 3). SO writes a word
    // of the same table bucket and another partial tag (word-address bits 5
    // and 12 flipped), SL the load's word with its data withheld, and B0
    // another word at distance 0, the load's FP. The load walks to SL, the
    // table's candidate, which is not completed, and then waits on the filter
    // for SF. SO is ruled out by its partial tag, and SF, the only other way
    // that writes the load's bytes, is the FP1 store, so no wait hint is
    // raised.
    function void held_way(int t);
      nas_episode e;
      bit [63:0]  line;
      e    = open_episode(0);
      line = fresh_line(t);
      e.at["part"] = longint'(PART_HELD);
      void'(put(e, "SF", t, KIND_STORE, 2'd3, line, 0, 0));
      void'(put(e, "SO", t, KIND_STORE, 2'd3, line ^ 64'h8100, 0, 0));
      void'(put(e, "SL", t, KIND_STORE, 2'd3, line, 0, WITHHELD));
      void'(put(e, "B0", t, KIND_STORE, 2'd3, line + 64'd56, 0, 0));
      void'(put(e, "L", t, KIND_LOAD, 2'd3, line, WITHHELD, 0, part_pc(t, PART_HELD)));
      close_episode(e);
    endfunction

    function void build_way_choice();
      for (int t = 0; t < THREADS; t++)
        for (int r = 0; r < 2; r++) begin
          for (int d = 0; d < 2; d++) teach(t, part_pc(t, PART_OLDEST), d);
          teach(t, part_pc(t, PART_HELD), 0);
          teach(t, part_pc(t, PART_HELD), 3);
        end
      for (int r = 0; r < OLDEST_ROUNDS; r++)
        for (int t = 0; t < THREADS; t++) oldest_way(t, r);
      for (int r = 0; r < HELD_ROUNDS; r++)
        for (int t = 0; t < THREADS; t++) held_way(t);
    endfunction

    function void build();
      eps.delete();
      cur       = -1;
      ep        = null;
      started   = 1'b0;
      finished  = 1'b0;
      line_next = 0;
      pc_next   = 64'h0000_0000_8038_0000;
      if (test == "train_from_filter_wait") begin
        for (int t = 0; t < THREADS; t++)
          for (int round = 0; round < TRAIN_ROUNDS; round++) filter_train(t, round);
        for (int t = 0; t < THREADS; t++) rob.disp_limit[t] = 0;
        return;
      end
      if (test == "hint_way_choice") begin
        build_way_choice();
        for (int t = 0; t < THREADS; t++) rob.disp_limit[t] = 0;
        return;
      end
      if (test != "walk_address_hint") fail($sformatf("no script for %s", test));
      for (int t = 0; t < THREADS; t++) teach_all(t);
      for (int r = 0; r < 2; r++)
        for (int t = 0; t < THREADS; t++)
          for (int gap = 0; gap < 2; gap++) reversal(t, NODES, 3 * gap, PART_REVERSAL);
      for (int r = 0; r < 4; r++)
        for (int f = 0; f < 2; f++) begin
          stale_entry(0, PART_SC, f);
          stale_entry(0, PART_AMO, f);
        end
      for (int t = 0; t < THREADS; t++)
        for (int r = 0; r < 2; r++)
          for (int order = 0; order < 2; order++) halves(t, order);
      for (int r = 0; r < 3; r++)
        for (int f = 0; f < 2; f++) reuse(0, f);
      for (int r = 0; r < 2; r++)
        for (int d = 0; d <= 2; d++) flush_update(1, d);
      for (int t = 0; t < THREADS; t++)
        for (int r = 0; r < 2; r++) reversal(t, MINIMUM_NODES, 0, PART_MINIMUM);
      for (int t = 0; t < THREADS; t++) rob.disp_limit[t] = 0;
    endfunction

    // =========================================================================
    // Episode flow
    // =========================================================================
    function int part();
      return int'(ep.get("part"));
    endfunction

    // Thread of the episode's loads
    function int load_thread();
      foreach (ep.op[name]) if (ep.op[name].kind == KIND_LOAD) return ep.op[name].thread;
      return 0;
    endfunction

    function void open_hint();
      int t;
      t = load_thread();
      for (int u = 0; u < THREADS; u++) begin
        rob.disp_limit[u] = ep.last[u];
        rob.disp_max[u]   = SLOTS;
      end
      ep.at["open"] = cycle;

      // One op a cycle takes slot 0, which the block gives the lowest free
      // SQ entry in the runs seen, so that a drained entry is taken again
      if (part() inside {PART_SETUP, PART_SC, PART_AMO, PART_REUSE}) rob.disp_max[t] = 1;
      if (!ep.test_case) return;
      case (part())
        PART_REVERSAL, PART_HALVES, PART_FLUSH, PART_TRAIN, PART_OLDEST, PART_HELD:
          l1.dr_hold = 1'b1;
        PART_REUSE: rob.disp_limit[t] = ep.first[t] + 2;
        PART_MINIMUM: rob.disp_limit[t] = ep.first[t];
        default: ;
      endcase
    endfunction

    function void sample();
      if (finished) return;
      if (!started) begin
        if (!regs.idle() || env.checks.size() != 0) return;
        started = 1'b1;
        next_episode();
        return;
      end
      if (ep == null) return;
      if (!ep.seen("open")) open_hint();
      watch_ops();
      watch_requests();
      watch_writebacks();
      if (ep.test_case)
        case (part())
          PART_REVERSAL: watch_reversal();
          PART_MINIMUM:  watch_minimum();
          PART_SC:       watch_sc();
          PART_HALVES:   watch_loads_after_stores();
          PART_REUSE:    watch_reuse();
          PART_FLUSH:    watch_flush();
          PART_TRAIN:    watch_filter_train();
          PART_OLDEST:   watch_loads_after_stores();
          PART_HELD:     watch_held();
          default: ;
        endcase
      if (!episode_done()) return;
      measure();
      next_episode();
    endfunction

    // Every store of thread t in the episode has been reported
    function bit stores_reported(int t);
      foreach (ep.op[name]) begin
        nas_op o;
        o = ep.op[name];
        if (o.thread != t || o.kind != KIND_STORE) continue;
        if (o.last_inst == null || o.last_inst.flushed || !o.last_inst.cmpl_done) return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit loads_accepted(int t);
      foreach (ep.op[name]) begin
        nas_op o;
        o = ep.op[name];
        if (o.thread != t || o.kind != KIND_LOAD) continue;
        if (o.last_inst == null || o.last_inst.flushed) return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit loads_written_back(int t);
      foreach (ep.op[name]) begin
        nas_op   o;
        nas_inst x;
        o = ep.op[name];
        x = o.last_inst;
        if (o.thread != t || o.kind != KIND_LOAD) continue;
        if (x == null || x.flushed || !x.wb_done) return 1'b0;
      end
      return 1'b1;
    endfunction

    // The drain port opens once the loads have written back
    function void release_hold(int t);
      if (l1.dr_hold &&
          (loads_written_back(t) || cycle >= ep.get("open") + longint'(HOLD_LIMIT))) begin
        l1.dr_hold        = 1'b0;
        ep.at["hold_off"] = cycle;
      end
    endfunction

    // The loads' operands are sent once every store of the thread has been
    // reported, node by node gap cycles apart in the reversal.
    function void watch_loads_after_stores();
      int t;
      t = load_thread();
      if (ep.stage == 0 && loads_accepted(t) && stores_reported(t)) begin
        foreach (ep.op[name])
          if (ep.op[name].thread == t && ep.op[name].kind == KIND_LOAD) begin
            longint at;
            at = cycle + 2;
            if (part() == PART_REVERSAL || part() == PART_MINIMUM)
              at += longint'(ep.variant) * longint'(name.substr(1, name.len() - 2).atoi());
            release_addr(ep.op[name], at);
          end
        ep.at["loads_sent"] = cycle + 2;
        ep.stage = 1;
      end
      release_hold(t);
    endfunction

    function void watch_reversal();
      watch_loads_after_stores();
    endfunction

    // The other thread first takes its whole SQ share with operands
    // withheld, and holds it until the reversal's loads have written back.
    function void watch_minimum();
      int t;
      int u;
      t = load_thread();
      u = 1 - t;
      if (!ep.seen("pool_held")) begin
        for (int k = 0; k < SQ_THREAD_MAX; k++)
          if (!ep.seen($sformatf("P%0d.acc", k))) return;
        ep.at["pool_held"] = cycle;
        rob.disp_limit[t]  = ep.last[t];
        l1.dr_hold         = 1'b1;
        count("scenario_hint_pool_held");
        return;
      end
      watch_loads_after_stores();
      if (ep.seen("hold_off") && !ep.seen("pool_released")) begin
        ep.at["pool_released"] = cycle;
        for (int k = 0; k < SQ_THREAD_MAX; k++) begin
          release_addr(ep.op[$sformatf("P%0d", k)], cycle + 1 + longint'(k) / 2);
          release_data(ep.op[$sformatf("P%0d", k)], cycle + 1 + longint'(k) / 2);
        end
      end
    endfunction

    // Commits stop at the LR's writeback, so that the SC stays in its entry
    // with its address and data, and the load's operand follows. Once the
    // load has written back, or has waited long enough for the SC, the line
    // is invalidated, which clears the reservation, and the commits resume,
    // so that the SC fails.
    function void watch_sc();
      int t;
      t = load_thread();
      case (ep.stage)
        0: if (ep.seen("LR.wb")) begin
          rob.hold_commit[t] = 1'b1;
          ep.stage = 1;
        end
        1: if (ep.seen("SC.addr") && ep.seen("SC.data") && loads_accepted(t)) begin
          release_addr(ep.op["L"], cycle + 2);
          ep.at["loads_sent"] = cycle + 2;
          ep.stage = 2;
        end
        2: if (ep.seen("L.wb") || cycle >= ep.get("loads_sent") + 80) begin
          l1.plan_inval(cycle + 1, line_of(ep.op["SC"].addr), INV_NO_WRITE);
          ep.at["inval_plan"] = cycle + 1;
          ep.stage = 3;
        end
        3: if (cycle >= ep.get("inval_plan") + 2) begin
          rob.hold_commit[t] = 1'b0;
          ep.stage = 4;
        end
        default: ;
      endcase
    endfunction

    // The later stores are dispatched a few cycles after SA's drain ack, once
    // its entry is free again. SB's data comes when their operands are in,
    // and the load's operand once every store has been reported.
    function void watch_reuse();
      int t;
      t = load_thread();
      case (ep.stage)
        0: if (ep.seen("SA.ack") && cycle >= ep.get("SA.ack") + 3) begin
          rob.disp_limit[t] = ep.last[t];
          ep.stage = 1;
        end
        1: begin
          if (!loads_accepted(t)) return;
          foreach (ep.op[name]) begin
            nas_op o;
            o = ep.op[name];
            if (o.kind != KIND_STORE || name == "SA" || name == "SB") continue;
            if (!ep.seen({name, ".addr"}) || !ep.seen({name, ".data"})) return;
          end
          l1.dr_hold = 1'b1;
          release_data(ep.op["SB"], cycle + 1);
          ep.stage = 2;
        end
        2: if (stores_reported(t)) begin
          release_addr(ep.op["L"], cycle + 2);
          ep.at["loads_sent"] = cycle + 2;
          ep.stage = 3;
        end
        default: release_hold(t);
      endcase
    endfunction

    // SF's address is sent three cycles after the other stores are in, and
    // the flush of SF comes d cycles after it. After the flush the load's
    // operand waits until SF's second dispatch has been reported.
    function void watch_flush();
      int t;
      t = load_thread();
      case (ep.stage)
        0: if (loads_accepted(t) && ep.seen("SR.cmpl") && ep.seen("B1.addr") &&
               ep.seen("B0.addr") && ep.seen("B1.data") && ep.seen("B0.data") &&
               ep.seen("SF.data")) begin
          ep.at["resolve"] = cycle + 3;
          release_addr(ep.op["SF"], cycle + 3);
          ep.stage = 1;
        end
        1: if (cycle == ep.get("resolve") + longint'(ep.variant) - 1) begin
          nas_inst v;
          v = ep.op["SF"].last_inst;
          if (v != null && !v.flushed && !v.committed) begin
            rob.req_flush_thread = t;
            rob.req_flush_tag    = v.op.tag;
            ep.at["flush_at"]    = cycle + 1;
            ep.at["first_sf"]    = longint'(v.serial);
          end
          ep.stage = 2;
        end
        2: if (cycle > ep.get("flush_at") && loads_accepted(t) && stores_reported(t)) begin
          release_addr(ep.op["L"], cycle + 2);
          ep.at["loads_sent"] = cycle + 2;
          ep.stage = 3;
        end
        default: release_hold(t);
      endcase
    endfunction

    // The load's operand follows the store's report, and the drain port opens
    // TRAIN_HOLD cycles later, so that an untrained load waits for the drain.
    function void watch_filter_train();
      int t;
      t = load_thread();
      case (ep.stage)
        0: if (loads_accepted(t) && stores_reported(t)) begin
          release_addr(ep.op["L"], cycle + 2);
          ep.at["loads_sent"] = cycle + 2;
          ep.stage = 1;
        end
        1: if (cycle >= ep.get("loads_sent") + longint'(TRAIN_HOLD)) begin
          l1.dr_hold        = 1'b0;
          ep.at["hold_off"] = cycle;
          ep.stage          = 2;
        end
        default: ;
      endcase
    endfunction

    // The load's operand follows SF's report, once the address of SL and the
    // operands of B0 are in. B0 is reported only after SL, whose search waits
    // for its data. SL's data comes, and the drain port opens, a few cycles
    // after the load's first L1 request, once it has its first outcome.
    function void watch_held();
      int t;
      t = load_thread();
      case (ep.stage)
        0: if (loads_accepted(t) && ep.seen("SF.cmpl") && ep.seen("SL.addr") &&
               ep.seen("B0.addr") && ep.seen("B0.data")) begin
          release_addr(ep.op["L"], cycle + 2);
          ep.at["loads_sent"] = cycle + 2;
          ep.stage = 1;
        end
        1: if (ep.seen("L.req") && cycle >= ep.get("L.req") + 4) begin
          release_data(ep.op["SL"], cycle + 1);
          l1.dr_hold        = 1'b0;
          ep.at["hold_off"] = cycle;
          ep.stage          = 2;
        end
        default: ;
      endcase
    endfunction

    // =========================================================================
    // Checks
    // =========================================================================
    function int forwards(int p, longint from, longint to);
      int n;
      n = 0;
      for (longint c = from; c <= to; c++) if (rf.fwd_at[p].exists(c)) n++;
      return n;
    endfunction

    // The load forwarded in full at its first select: at four cycles with no
    // second-store comparison (direct), or at five with one comparison of
    // the store kept for its word (by address). Returns 1 for a forward
    // from a store chosen by address.
    function bit check_forward(string name, bit direct, string what);
      nas_op   o;
      nas_inst x;
      longint  s;
      longint  w;
      int      p;
      int      walk_n;
      int      hint_n;
      string   tag;
      o   = ep.op[name];
      x   = o.last_inst;
      tag = $sformatf("episode %0d (%s) load %s", ep.index, what, x.describe());
      if (o.named != 0) begin
        fail($sformatf("%s was named by an ordering flush", tag));
        return 1'b0;
      end
      if (!ep.seen({name, ".sel"}) || !ep.seen({name, ".req"})) begin
        fail($sformatf("%s has no measured execution", tag));
        return 1'b0;
      end
      s = ep.get({name, ".sel"});
      w = ep.get({name, ".wbx"});
      p = int'(ep.get({name, ".pipe"}));
      if (s != ep.get({name, ".req"}) - 1) begin
        fail($sformatf("%s did not write back from its first select (L1 request in cycle %0d) and executed again from a select in cycle %0d",
                       tag, ep.get({name, ".req"}), s));
        return 1'b0;
      end
      if (!x.forwarded) begin
        fail($sformatf("%s read the L1 from its select in cycle %0d, while its store was undrained",
                       tag, s));
        return 1'b0;
      end
      walk_n = walks(p, s + 2, w - 1);
      hint_n = hints(p, s + 2, w - 1);
      if (direct) begin
        if (w - s != 4 || walk_n != 0)
          fail($sformatf("%s forwarded %0d cycles after its select with %0d second-store comparisons, expected a direct forward at 4",
                         tag, w - s, walk_n));
        return 1'b0;
      end
      if (w - s != 5)
        fail($sformatf("%s forwarded %0d cycles after its select, expected 5 from the store kept for its word",
                       tag, w - s));
      if (rf.sel_at[p].exists(s + 1))
        fail($sformatf("%s: pipe %0d selected a load in the cycle after its select", tag, p));
      if (walk_n != 1)
        fail($sformatf("%s: %0d second-store comparisons on pipe %0d, expected 1", tag, walk_n, p));
      if (hint_n != 1) begin
        fail($sformatf("%s: %0d comparisons of a store chosen by address on pipe %0d, expected 1",
                       tag, hint_n, p));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function void measure_reversal();
      int    n;
      string what;
      n    = int'(ep.get("nodes"));
      what = pick(part() == PART_MINIMUM ? 1 : 0, "reversal", "reversal at the SQ minimum");
      for (int i = 0; i < n; i++) begin
        string names[2];
        names = '{$sformatf("L%0dn", i), $sformatf("L%0dv", i)};
        foreach (names[k]) begin
          string younger;
          younger = $sformatf("B%0d%s", i, k == 0 ? "n" : "v");
          if (ep.get({younger, ".cmpl"}) < ep.get({names[k], ".req"}))
            count("scenario_hint_younger_store_searched_before_issue");
          else
            fail($sformatf("episode %0d: %s was not reported before the L1 request of %s",
                           ep.index, ep.op[younger].last_inst.describe(),
                           ep.op[names[k]].last_inst.describe()));
          if (check_forward(names[k], i == 0, what)) begin
            count("scenario_hint_forward_reversal");
            if (part() == PART_MINIMUM) count("scenario_hint_forward_minimum");
          end
        end
      end
      count({"scenario_hint_", pick(part() == PART_MINIMUM ? 1 : 0, "reversal", "minimum"), "_checked"});
    endfunction

    // The load must take no value from the SC or AMO that holds the entry
    // of the drained store SH, in any of its executions.
    function void measure_stale();
      nas_episode s;
      nas_inst    x;
      nas_inst    a;
      string      name;
      int         fwd_n;
      int         hint_n;
      int         setup_index;
      name        = pick(part() == PART_SC ? 0 : 1, "SC", "AMO");
      setup_index = int'(ep.get("setup"));
      s           = eps[setup_index];
      x    = ep.op["L"].last_inst;
      a    = ep.op[name].last_inst;
      fwd_n  = 0;
      hint_n = 0;
      for (int p = 0; p < PIPES; p++) begin
        fwd_n  += forwards(p, ep.get("L.acc"), x.wb_cycle);
        hint_n += hints(p, ep.get("L.acc"), x.wb_cycle);
      end
      if (fwd_n != 0)
        fail($sformatf("episode %0d: load %s forwarded while its only older store of the word was %s",
                       ep.index, x.describe(), a.describe()));
      if (hint_n != 0) count({"scenario_hint_stale_", name, "_compared_by_address"});
      if (a.idx == s.op["SH"].last_inst.idx) count({"scenario_hint_stale_", name, "_in_entry"});
      if (part() == PART_SC && !(ep.seen("SC.cmpl") && rob.ai_of(a).cmpl_value == 64'd1))
        fail($sformatf("episode %0d: %s did not fail after its reservation was cleared",
                       ep.index, a.describe()));
      count({"scenario_hint_stale_", name, "_checked"});
    endfunction

    // Order 0 puts the high half younger, so L1 forwards and L0 waits.
    function void measure_halves();
      string   forwarding;
      string   waiting;
      nas_op   o;
      longint  s1;
      forwarding = ep.variant == 0 ? "L1" : "L0";
      waiting    = ep.variant == 0 ? "L0" : "L1";
      if (check_forward(forwarding, 1'b0, "two stores of one word"))
        count($sformatf("scenario_hint_forward_half_%0d", ep.variant == 0 ? 1 : 0));
      o = ep.op[waiting];
      if (o.named != 0 || !ep.seen({waiting, ".req"})) begin
        fail($sformatf("episode %0d (two stores of one word) load %s was named by an ordering flush or made no L1 request",
                       ep.index, o.last_inst.describe()));
        return;
      end
      s1 = ep.get({waiting, ".req"}) - 1;
      if (hints(0, s1 + 2, s1 + 4) + hints(1, s1 + 2, s1 + 4) == 0)
        fail($sformatf("episode %0d (two stores of one word) load %s compared no store chosen by address after its first select (cycle %0d)",
                       ep.index, o.last_inst.describe(), s1));
      if (ep.get({waiting, ".sel"}) > s1) count("scenario_hint_half_waited");
      count("scenario_hint_halves_checked");
    endfunction

    function void measure_reuse();
      if (check_forward("L", 1'b0, "drained and reused entry")) count("scenario_hint_forward_reuse");
      if (ep.op["SC"].last_inst.idx == ep.op["SA"].last_inst.idx)
        count("scenario_hint_reused_entry");
      count("scenario_hint_reuse_checked");
    endfunction

    function void measure_flush();
      if (!ep.seen("flush_at")) return;
      if (check_forward("L", 1'b0, $sformatf("flush %0d cycles after the address", ep.variant)))
        count("scenario_hint_forward_after_flush");
      if (ep.get("SF.addr") == ep.get("resolve"))
        count($sformatf("scenario_hint_flush_after_address_%0d", ep.get("flush_at") - ep.get("SF.addr")));
    endfunction

    function void measure_filter_train();
      nas_op   o;
      nas_inst x;
      o = ep.op["L"];
      x = o.last_inst;
      if (ep.get("S.cmpl") >= ep.get("L.req"))
        fail($sformatf("episode %0d: %s was not reported before the L1 request of %s",
                       ep.index, ep.op["S"].last_inst.describe(), x.describe()));
      if (ep.variant != 0) begin
        void'(check_forward("L", 1'b1, "after a filter wait"));
        if (x.forwarded && o.named == 0) count("scenario_train_forward");
      end else if (o.named != 0 || x.forwarded || ep.get("L.sel") == ep.get("L.req") - 1) begin
        fail($sformatf("episode %0d: untrained load %s did not wait for the drain",
                       ep.index, x.describe()));
      end else begin
        count("scenario_train_filter_waited");
      end
      count("scenario_train_checked");
    endfunction

    function void measure_oldest();
      if (check_forward("L", 1'b0, "word store in the oldest of four ways")) begin
        count("scenario_hint_forward_oldest_way");
        count($sformatf("scenario_hint_oldest_way_pipe_%0d", ep.get("L.pipe")));
      end
      count("scenario_hint_oldest_checked");
    endfunction

    // The load compares SL, chosen by address, one cycle after its first
    // select, and waits for SF's drain.
    function void measure_held();
      nas_op  o;
      longint s1;
      o  = ep.op["L"];
      s1 = ep.get("L.req") - 1;
      if (!ep.seen("L.req") || ep.get("SF.cmpl") >= ep.get("L.req")) begin
        fail($sformatf("episode %0d: %s was not reported before the first L1 request of %s",
                       ep.index, ep.op["SF"].last_inst.describe(), o.last_inst.describe()));
        return;
      end
      if (hints(0, s1 + 2, s1 + 4) + hints(1, s1 + 2, s1 + 4) == 0)
        fail($sformatf("episode %0d: load %s compared no store chosen by address after its first select (cycle %0d)",
                       ep.index, o.last_inst.describe(), s1));
      else if (o.named == 0 && ep.get("L.sel") > s1 && rf.ack_between(o.thread, s1, ep.get("L.sel")))
        count("scenario_hint_held_drain_wait");
      count("scenario_hint_held_checked");
    endfunction

    function void measure();
      if (!ep.test_case) return;
      case (part())
        PART_REVERSAL, PART_MINIMUM: measure_reversal();
        PART_SC, PART_AMO:           measure_stale();
        PART_HALVES:                 measure_halves();
        PART_REUSE:                  measure_reuse();
        PART_FLUSH:                  measure_flush();
        PART_TRAIN:                  measure_filter_train();
        PART_OLDEST:                 measure_oldest();
        PART_HELD:                   measure_held();
        default: ;
      endcase
    endfunction

    function void requirements();
      if (!finished) fail($sformatf("%0d of %0d episodes ran", cur < 0 ? 0 : cur, eps.size()));
      if (test == "train_from_filter_wait") begin
        $display("TRAINTEST %s: %0d episodes, %0d filter waits, %0d forwards after them",
                 test, eps.size(), stats.get("scenario_train_filter_waited"),
                 stats.get("scenario_train_forward"));
        env.need("scenario_train_checked", longint'(THREADS * TRAIN_ROUNDS));
        env.need("scenario_train_filter_waited", longint'(THREADS));
        env.need("scenario_train_forward", longint'(THREADS * TRAIN_LATER));
        return;
      end
      if (test == "hint_way_choice") begin
        $display("WAYTEST %s: %0d episodes, %0d loads forwarded from the oldest of four ways, %0d filter waits behind the FP1 store",
                 test, eps.size(), stats.get("scenario_hint_forward_oldest_way"),
                 stats.get("scenario_hint_held_drain_wait"));
        env.need("scenario_hint_oldest_checked", longint'(THREADS * OLDEST_ROUNDS));
        env.need("scenario_hint_forward_oldest_way", longint'(THREADS * OLDEST_ROUNDS));
        for (int p = 0; p < PIPES; p++) env.need($sformatf("scenario_hint_oldest_way_pipe_%0d", p), 1);
        env.need("scenario_hint_held_checked", longint'(THREADS * HELD_ROUNDS));
        env.need("scenario_hint_held_drain_wait", longint'(THREADS * HELD_ROUNDS));
        return;
      end
      $display("HINTTEST %s: %0d episodes, %0d reversal loads forwarded from a store chosen by address",
               test, eps.size(), stats.get("scenario_hint_forward_reversal"));
      env.need("scenario_hint_forward_reversal", 1);
      env.need("scenario_hint_reversal_checked", 8);
      env.need("scenario_hint_minimum_checked", 4);
      env.need("scenario_hint_pool_held", 4);
      env.need("scenario_hint_stale_SC_checked", 8);
      env.need("scenario_hint_stale_AMO_checked", 8);
      env.need("scenario_hint_stale_SC_in_entry", 1);
      env.need("scenario_hint_stale_AMO_in_entry", 1);
      env.need("scenario_hint_halves_checked", 8);
      env.need("scenario_hint_reuse_checked", 6);
      env.need("scenario_hint_reused_entry", 1);
      for (int d = 0; d <= 2; d++) env.need($sformatf("scenario_hint_flush_after_address_%0d", d), 1);
    endfunction
  endclass
