// =============================================================================
// nas_tb_directed.svh : directed tests of port timing cases
// =============================================================================

  // Operand delay of an op whose operand the test script releases itself
  localparam int WITHHELD = 1 << 30;

  // ===========================================================================
  // One episode of a directed test
  // ===========================================================================
  class nas_episode;
    int     index;
    int     variant;
    bit     test_case;
    int     first[THREADS];
    int     last[THREADS];
    nas_op  op[string];
    longint at[string];
    int     stage;
    longint start;

    function bit seen(string name);
      return at.exists(name);
    endfunction

    function void mark(string name, longint c);
      if (!at.exists(name)) at[name] = c;
    endfunction

    function longint get(string name);
      return at.exists(name) ? at[name] : NEVER;
    endfunction
  endclass

  // ===========================================================================
  // Directed tests
  // ===========================================================================
  // Each test runs a list of episodes one after the other. An episode is
  // dispatched when the one before it has committed and drained, and its
  // script releases operands, dispatch and the L1 ports at cycles taken from
  // what the ports showed.
  class nas_directed;
    nas_env            env;
    virtual nas_lsu_if vif;
    nas_knobs          knobs;
    nas_stats          stats;
    nas_l1             l1;
    nas_rob            rob;

    string             test;
    nas_episode        eps[$];
    nas_episode        ep;
    int                cur;
    bit                started;
    bit                finished;
    bit                training_off;
    bit [63:0]         pc_next;

    function new(nas_env e);
      env   = e;
      vif   = e.vif;
      knobs = e.knobs;
      stats = e.stats;
      l1    = e.l1;
      rob   = e.rob;
    endfunction

    function bit handles(string name);
      return name inside {"drain_refusal_overlap", "search_in_load_access",
                          "search_after_select", "forward_younger_store",
                          "miss_store_resolves", "issue_between_searches",
                          "coherence_other_drain", "complete_in_dispatch"};
    endfunction

    // =========================================================================
    // Setup
    // =========================================================================
    function void setup(string name);
      test                   = name;
      knobs.pct_ld_replay    = 0;
      knobs.pct_present      = 100;
      knobs.pct_dr_retry     = 0;
      knobs.pct_dr_ready     = 100;
      knobs.pct_commit       = 100;
      knobs.pct_disp         = 100;
      knobs.pct_answer_older = 0;
      knobs.permille_inv     = 0;
      knobs.permille_flush   = 0;
      knobs.pct_late         = 0;
      training_off = test inside {"search_in_load_access", "search_after_select",
                                  "miss_store_resolves", "issue_between_searches"};
      if (test == "drain_refusal_overlap") l1.dr_overlap = 1'b1;
    endfunction

    // Programs are built when the block leaves reset, with dispatch closed
    // until the first episode starts.
    function void build();
      eps.delete();
      cur      = -1;
      ep       = null;
      started  = 1'b0;
      finished = 1'b0;
      pc_next  = 64'h0000_0000_8010_0000;
      case (test)
        "drain_refusal_overlap":  build_refusal_overlap();
        "search_in_load_access":  build_search_in_access();
        "search_after_select":    build_search_after_select();
        "forward_younger_store":  build_forward_younger();
        "miss_store_resolves":    build_miss_store();
        "issue_between_searches": build_between_searches();
        "coherence_other_drain":  build_coherence_drain();
        "complete_in_dispatch":   build_complete_in_dispatch();
        default: fail($sformatf("no directed script for %s", test));
      endcase
      for (int t = 0; t < THREADS; t++) rob.disp_limit[t] = 0;
      if (training_off) begin
        void'(env.regs.write(REG_CONTROL, 64'h0));
        env.exp_control = 64'h0;
      end
    endfunction

    // =========================================================================
    // Program helpers
    // =========================================================================
    function nas_episode open_episode(int variant, bit test_case = 1'b1);
      nas_episode e;
      e           = new();
      e.index     = eps.size();
      e.variant   = variant;
      e.test_case = test_case;
      for (int t = 0; t < THREADS; t++) begin
        e.first[t] = rob.prog[t].size();
        e.last[t]  = rob.prog[t].size();
      end
      eps.push_back(e);
      return e;
    endfunction

    function void close_episode(nas_episode e);
      for (int t = 0; t < THREADS; t++) e.last[t] = rob.prog[t].size();
    endfunction

    // A fresh PC for every op, unless the test gives one
    function bit [63:0] next_pc();
      pc_next += 64'd4;
      return pc_next;
    endfunction

    function nas_op put(nas_episode e, string name, int t, bit [2:0] kind, bit [1:0] size,
                        bit [63:0] addr, int op_delay, int data_delay = 0,
                        bit [63:0] pc = 64'h0);
      nas_op op;
      op = env.add(t, kind, size, 1'($urandom()), addr, rand64(), pc != 64'h0 ? pc : next_pc(),
                   draw(1, 2));
      op.op_delay   = op_delay;
      op.data_delay = data_delay;
      e.op[name]    = op;
      return op;
    endfunction

    function bit [63:0] word_of(int t, int line, int word);
      return env.line_base(1'b0, t, line) + 64'(word % 8) * 8;
    endfunction

    function bit [49:0] line_of(bit [63:0] addr);
      return addr[55:6];
    endfunction

    // Releases a withheld operand at cycle c, also for a later dispatch of
    // the op after a flush.
    function void release_addr(nas_op op, longint c);
      nas_inst x;
      op.op_delay = 0;
      x = op.last_inst;
      if (x != null && !x.flushed && x.op_pending) x.op_due = c;
    endfunction

    function void release_data(nas_op op, longint c);
      nas_inst x;
      op.data_delay = 0;
      x = op.last_inst;
      if (x != null && !x.flushed && x.data_pending) x.data_due = c;
    endfunction

    function string offset_name(longint d);
      return d < 0 ? $sformatf("m%0d", -d) : $sformatf("%0d", d);
    endfunction

    // =========================================================================
    // Episode flow
    // =========================================================================
    function bit episode_done();
      for (int t = 0; t < THREADS; t++)
        if (rob.disp_ptr[t] < ep.last[t] || rob.rob[t].size() != 0 || !l1.drained(t) ||
            rob.answer_wait[t])
          return 1'b0;
      return l1.idle();
    endfunction

    function void next_episode();
      cur++;
      if (cur >= eps.size()) begin
        finished = 1'b1;
        ep       = null;
        for (int t = 0; t < THREADS; t++) rob.disp_limit[t] = 1 << 30;
        return;
      end
      ep       = eps[cur];
      ep.start = cycle;
      ep.stage = 0;
      for (int t = 0; t < THREADS; t++) rob.disp_limit[t] = ep.last[t];
      case (test)
        "drain_refusal_overlap": begin
          knobs.fill_delay_min = ep.variant;
          knobs.fill_delay_max = ep.variant;
        end
        "forward_younger_store": rob.hold_commit[0] = ep.test_case;
        "miss_store_resolves": begin
          knobs.fill_delay_min = ep.variant;
          knobs.fill_delay_max = ep.variant;
          rob.hold_commit[0]   = 1'b1;
        end
        "coherence_other_drain": rob.disp_limit[1] = ep.first[1];
        "complete_in_dispatch":
          if (ep.test_case) rob.disp_limit[0] = ep.first[0] + 2;
        default: ;
      endcase
    endfunction

    function void early();
      if (ep == null) return;
      case (test)
        "coherence_other_drain":
          if (ep.stage == 3 && cycle == ep.get("accept_plan")) begin
            l1.dr_hold = 1'b0;
            ep.stage   = 4;
          end
        "complete_in_dispatch":
          if (ep.stage == 1 && cycle == ep.get("disp_plan")) begin
            rob.disp_limit[0] = ep.last[0];
            ep.stage          = 2;
          end
        default: ;
      endcase
    endfunction

    function void sample();
      if (finished) return;
      if (!started) begin
        if (!env.regs.idle() || env.checks.size() != 0) return;
        started = 1'b1;
        next_episode();
        return;
      end
      watch_ops();
      watch_requests();
      case (test)
        "drain_refusal_overlap":  watch_refusal_overlap();
        "search_after_select":    watch_search_after_select();
        "forward_younger_store":  watch_forward_younger();
        "miss_store_resolves":    watch_miss_store();
        "coherence_other_drain":  watch_coherence_drain();
        "complete_in_dispatch":   watch_complete_in_dispatch();
        default: ;
      endcase
      if (episode_done()) begin
        measure();
        next_episode();
      end
    endfunction

    // First events of each op of the episode
    function void watch_ops();
      foreach (ep.op[name]) begin
        nas_inst x;
        x = ep.op[name].last_inst;
        if (x == null) continue;
        ep.mark({name, ".acc"}, x.acc_cycle);
        if (x.op_sent) ep.mark({name, ".addr"}, x.op_cycle);
        if (x.data_sent) ep.mark({name, ".data"}, x.data_cycle);
        if (x.cmpl_done) ep.mark({name, ".cmpl"}, x.cmpl_cycle);
        if (x.wb_done) ep.mark({name, ".wb"}, x.wb_cycle);
        if (x.drain_seen) ep.mark({name, ".drain"}, x.first_drain_cycle);
        if (x.acked) ep.mark({name, ".ack"}, x.ack_cycle);
      end
    endfunction

    // L1 requests of the episode's loads: the first, its fill for a miss,
    // and the second
    function void watch_requests();
      for (int p = 0; p < PIPES; p++) begin
        nas_l1_req r;
        int        n;
        n = l1.ld_hist[p].size();
        if (n == 0) continue;
        r = l1.ld_hist[p][n-1];
        if (r.at != cycle) continue;
        foreach (ep.op[name]) begin
          nas_op   o;
          nas_inst x;
          o = ep.op[name];
          x = o.last_inst;
          if (o.kind != KIND_LOAD || x == null || x.flushed || !x.op_sent || x.op_cycle >= cycle)
            continue;
          if (o.thread != int'(r.thread) || {o.addr[55:3], 3'b000} != r.word) continue;
          if (!ep.seen({name, ".req"})) begin
            ep.at[{name, ".req"}] = cycle;
            if (r.status == ST_MISS) ep.at[{name, ".fill"}] = l1.mshr_fill[r.mshr];
          end else ep.mark({name, ".req2"}, cycle);
        end
      end
    endfunction

    function void count(string name);
      stats.bump(name);
      log($sformatf("episode %0d variant %0d: %s", ep.index, ep.variant, name));
    endfunction

    function void measure();
      if (!ep.test_case) return;
      case (test)
        "search_in_load_access":  measure_search_in_access();
        "search_after_select":    measure_search_after_select();
        "forward_younger_store":  measure_forward_younger();
        "miss_store_resolves":    measure_miss_store();
        "issue_between_searches": measure_between_searches();
        "coherence_other_drain":  measure_coherence_drain();
        "complete_in_dispatch":   measure_complete_in_dispatch();
        default: ;
      endcase
    endfunction

    // =========================================================================
    // Drain refused while a later drain is in flight
    // =========================================================================
    // Two stores of thread 1 to an absent line. The first is answered miss
    // and the second is accepted in the cycle of that answer, so it is
    // retried. The fill comes 0 to 2 cycles after the miss, and the resend is
    // accepted no earlier than the cycle of the second store's retry, which
    // it meets when the fill comes with the miss. Both stores must be written
    // once and in order, and a load reads them back.
    function void build_refusal_overlap();
      for (int i = 0; i < 16; i++) begin
        nas_episode e;
        bit [63:0]  a;
        int         fill;
        fill = (i % 2 == 0) ? 0 : (i % 4 == 1) ? 1 : 2;
        e    = open_episode(fill);
        a    = word_of(1, 40 + i, i);
        l1.force_absent(line_of(a));
        void'(put(e, "ST0", 1, KIND_STORE, 2'd3, a, 0));
        void'(put(e, "ST1", 1, KIND_STORE, (i % 3 == 2) ? 2'd2 : 2'd3,
                  (i % 2 == 1) ? a + 64'd8 : a, 0));
        void'(put(e, "LD", 1, KIND_LOAD, 2'd3, a, WITHHELD));
        close_episode(e);
      end
    endfunction

    function void watch_refusal_overlap();
      if (ep.stage == 0 && ep.seen("ST1.ack")) begin
        release_addr(ep.op["LD"], cycle + 1);
        ep.stage = 1;
      end
    endfunction

    // =========================================================================
    // Store resolved while a load with no predicted store is in its access
    // =========================================================================
    // S0 L0 S1 L1 with the predictor not trained. S0's data comes first and
    // its address from two cycles before to seven after the load's operand,
    // so that its searches run in each cycle of the load's L1 access.
    function void build_search_in_access();
      for (int i = 0; i < 40; i++) begin
        nas_episode e;
        bit [63:0]  a;
        int         d;
        int         v;
        d = (i % 10) - 2;
        v = (i / 10) % 4;
        e = open_episode(d);
        a = word_of(0, i % 6, i);
        case (v)
          0: begin
            void'(put(e, "S0", 0, KIND_STORE, 2'd3, a, 3 + d));
            void'(put(e, "L0", 0, KIND_LOAD, 2'd3, a, 3));
          end
          1: begin
            void'(put(e, "S0", 0, KIND_STORE, 2'd2, a + 64'd4, 3 + d));
            void'(put(e, "L0", 0, KIND_LOAD, 2'd3, a, 3));
          end
          2: begin
            void'(put(e, "S0", 0, KIND_STORE, 2'd3, a, 3 + d));
            void'(put(e, "L0", 0, KIND_LOAD, 2'd2, a + 64'd4, 3));
          end
          default: begin
            void'(put(e, "S0", 0, KIND_STORE, 2'd1, a + 64'd2, 3 + d));
            void'(put(e, "L0", 0, KIND_LOAD, 2'd1, a + 64'd2, 3));
          end
        endcase
        void'(put(e, "S1", 0, KIND_STORE, 2'd3, word_of(0, i % 6, i + 1), 0));
        void'(put(e, "L1", 0, KIND_LOAD, 2'd3, word_of(0, i % 6, i + 1), 4));
        close_episode(e);
      end
    endfunction

    function void measure_search_in_access();
      longint d;
      if (!ep.seen("L0.req") || !ep.seen("S0.addr")) return;
      d = ep.get("S0.addr") - (ep.get("L0.req") - 1);
      count({"scenario_store_address_at_select_", offset_name(d)});
      if (ep.op["L0"].named != 0) count({"scenario_reexecuted_address_at_select_", offset_name(d)});
    endfunction

    // =========================================================================
    // Store address right after the load's select
    // =========================================================================
    // S0 L0 on either thread with the predictor not trained. S0's address is
    // held until the load's select is seen and then sent one to five cycles
    // after it. S0 covers all of L0, part of it, or other bytes of its word.
    function void build_search_after_select();
      for (int i = 0; i < 40; i++) begin
        nas_episode e;
        bit [63:0]  a;
        int         t;
        t = i % 2;
        e = open_episode((i / 2) % 5);
        a = word_of(t, i % 5, i);
        case ((i / 10) % 4)
          0: begin
            void'(put(e, "S0", t, KIND_STORE, 2'd3, a, WITHHELD));
            void'(put(e, "L0", t, KIND_LOAD, 2'd3, a, 0));
          end
          1: begin
            void'(put(e, "S0", t, KIND_STORE, 2'd2, a + 64'd4, WITHHELD));
            void'(put(e, "L0", t, KIND_LOAD, 2'd3, a, 0));
          end
          2: begin
            void'(put(e, "S0", t, KIND_STORE, 2'd0, a + 64'd3, WITHHELD));
            void'(put(e, "L0", t, KIND_LOAD, 2'd2, a, 0));
          end
          default: begin
            void'(put(e, "S0", t, KIND_STORE, 2'd2, a + 64'd4, WITHHELD));
            void'(put(e, "L0", t, KIND_LOAD, 2'd2, a, 0));
          end
        endcase
        close_episode(e);
      end
    endfunction

    function void watch_search_after_select();
      nas_inst x;
      x = ep.op["L0"].last_inst;
      if (ep.stage != 0 || x == null || !x.op_sent || vif.obs_sel == 2'b00) return;
      ep.at["sel"] = cycle;
      release_addr(ep.op["S0"], cycle + 1 + longint'(ep.variant));
      ep.stage = 1;
    endfunction

    function void measure_search_after_select();
      longint d;
      if (!ep.seen("sel") || !ep.seen("S0.addr")) return;
      if (ep.get("L0.req") != ep.get("sel") + 1) begin
        fail($sformatf("episode %0d: the select seen in cycle %0d is not that of the load's first L1 request (cycle %0d)",
                       ep.index, ep.get("sel"), ep.get("L0.req")));
        return;
      end
      d = ep.get("S0.addr") - ep.get("sel");
      count({"scenario_store_address_after_select_", offset_name(d)});
    endfunction

    // =========================================================================
    // Full forward from an older store with a younger one searched
    // =========================================================================
    // S0 L0 S1 L1 at fixed PCs. Training episodes send S0's address late so
    // that L1 learns to wait for S0. In the test episodes S1 also writes the
    // word (all of it, or its low half), both stores are resolved before L1
    // is selected, and commits are held until L1 has made its L1 request, so
    // that neither store has drained. L1 must return S1's bytes.
    function void build_forward_younger();
      bit [63:0] a;
      bit [63:0] pc;
      int        n;
      a  = word_of(0, 3, 0);
      pc = 64'h0000_0000_8000_4000;
      n  = 0;
      for (int r = 0; r < 8; r++) begin
        for (int k = 0; k < (r < 2 ? 2 : 1); k++) begin
          nas_episode e;
          e = open_episode(-1, 1'b0);
          void'(put(e, "S0", 0, KIND_STORE, 2'd3, a, 12, 2, pc));
          void'(put(e, "L0", 0, KIND_LOAD, 2'd3, a + 64'd16, 0, 0, pc + 64'd4));
          void'(put(e, "S1", 0, KIND_STORE, 2'd3, a + 64'd8, 0, 0, pc + 64'd8));
          void'(put(e, "L1", 0, KIND_LOAD, 2'd3, a, 0, 0, pc + 64'd12));
          close_episode(e);
        end
        for (int k = 0; k < 3; k++) begin
          nas_episode e;
          e = open_episode(n);
          void'(put(e, "S0", 0, KIND_STORE, 2'd3, a, 0, 0, pc));
          void'(put(e, "L0", 0, KIND_LOAD, 2'd3, a + 64'd16, 0, 0, pc + 64'd4));
          void'(put(e, "S1", 0, KIND_STORE, (n % 2 == 1) ? 2'd2 : 2'd3, a, 1, 1, pc + 64'd8));
          void'(put(e, "L1", 0, KIND_LOAD, 2'd3, a, 4 + (n / 2) % 3, 0, pc + 64'd12));
          close_episode(e);
          n++;
        end
      end
    endfunction

    function void watch_forward_younger();
      if (!rob.hold_commit[0]) return;
      if ((ep.seen("L1.req") && cycle >= ep.get("L1.req") + 4) || cycle >= ep.start + 80)
        rob.hold_commit[0] = 1'b0;
    endfunction

    function void measure_forward_younger();
      longint sel;
      if (!ep.seen("L1.req")) return;
      sel = ep.get("L1.req") - 1;
      if (ep.get("S0.addr") >= sel || ep.get("S0.data") >= sel || ep.get("S1.addr") >= sel ||
          ep.get("S1.data") >= sel || ep.get("S0.drain") <= sel || ep.get("S1.drain") <= sel)
        return;
      count("scenario_two_stores_resolved_undrained");
      if (ep.op["L1"].last_inst.forwarded) count("scenario_two_stores_load_forwarded");
    endfunction

    // =========================================================================
    // Store resolved while the load waits for a miss
    // =========================================================================
    // S0 L0 to an absent line with the predictor not trained. L0 misses and
    // S0's address is sent 0 to 7 cycles after L0's request, while the fill
    // is 6, 9 or 12 cycles after the miss answer. Commits are held until six
    // cycles after the fill, so that L0 wakes before S0 can drain.
    function void build_miss_store();
      for (int i = 0; i < 24; i++) begin
        nas_episode e;
        bit [63:0]  a;
        int         offset;
        offset = (i / 3) % 8;
        e = open_episode(6 + (i % 3) * 3);
        e.at["offset"] = longint'(offset);
        a = word_of(0, 60 + i, i);
        l1.force_absent(line_of(a));
        if (i % 4 == 3) void'(put(e, "S0", 0, KIND_STORE, 2'd2, a, WITHHELD));
        else void'(put(e, "S0", 0, KIND_STORE, 2'd3, a, WITHHELD));
        void'(put(e, "L0", 0, KIND_LOAD, 2'd3, a, 0));
        close_episode(e);
      end
    endfunction

    function void watch_miss_store();
      if (ep.stage == 0 && ep.seen("L0.req")) begin
        release_addr(ep.op["S0"], cycle + 1 + ep.get("offset"));
        ep.stage = 1;
      end
      if (rob.hold_commit[0] && ep.stage == 1 &&
          ((ep.seen("L0.fill") && cycle >= ep.get("L0.fill") + 6) || cycle >= ep.start + 80))
        rob.hold_commit[0] = 1'b0;
    endfunction

    function void measure_miss_store();
      longint fill;
      if (!ep.seen("L0.fill")) return;
      fill = ep.get("L0.fill");
      if (ep.get("S0.addr") <= ep.get("L0.req") || ep.get("S0.addr") > fill ||
          ep.get("S0.drain") <= fill)
        return;
      count("scenario_store_resolved_during_miss");
    endfunction

    // =========================================================================
    // Load issued between a store's resolution and its pre-commit check
    // =========================================================================
    // S0 L0 S1 L1 with the predictor not trained, L0 to a word of its own.
    // L1's operand comes one cycle before to nine after S1's address, and
    // the data of S1, or of S0 so that S1's check waits for S0's, comes with
    // that address or three or six cycles after it, so that S1 is reported
    // in each cycle around L1's L1 access.
    function void build_between_searches();
      for (int i = 0; i < 66; i++) begin
        nas_episode e;
        bit [63:0]  a;
        bit [63:0]  b;
        int         d;
        int         x;
        bit         s0_late;
        d       = (i % 11) - 1;
        x       = ((i / 11) % 3) * 3;
        s0_late = (i / 33) % 2 == 1;
        e = open_episode(d);
        a = word_of(0, i % 4, i);
        b = word_of(0, i % 4, i + 3);
        void'(put(e, "S0", 0, KIND_STORE, 2'd3, b, 0, s0_late ? 4 + x : 0));
        void'(put(e, "L0", 0, KIND_LOAD, 2'd3, word_of(0, i % 4, i + 5), 0));
        void'(put(e, "S1", 0, KIND_STORE, 2'd3, a, 4, s0_late ? 0 : 4 + x));
        void'(put(e, "L1", 0, KIND_LOAD, 2'd3, a, 4 + d));
        close_episode(e);
      end
    endfunction

    function void measure_between_searches();
      longint sel;
      if (!ep.seen("L1.req") || !ep.seen("S1.addr") || !ep.seen("S1.cmpl")) return;
      sel = ep.get("L1.req") - 1;
      if (ep.get("S1.addr") >= sel) return;
      count({"scenario_store_reported_after_load_request_",
             offset_name(ep.get("S1.cmpl") - ep.get("L1.req"))});
    endfunction

    // =========================================================================
    // Drain of the other thread between two same-address loads
    // =========================================================================
    // Thread 0 runs S0 L0 L1 to one word and thread 1 a store S1 to it. S0
    // drains first. S1 is then held on the drain port while L1 gets its
    // operand, and is accepted 0 to 3 cycles after L1's L1 request. L0's
    // operand is sent after that acceptance, so L0 reads S1's value while L1
    // read S0's, and L1 must be executed again.
    function void build_coherence_drain();
      for (int i = 0; i < 24; i++) begin
        nas_episode e;
        bit [63:0]  a;
        int         word;
        word = (i / 3) % 8;
        e = open_episode(i % 4);
        a = env.line_base(1'b1, 0, i % 3) + 64'(word) * 8;
        void'(put(e, "S0", 0, KIND_STORE, 2'd3, a, 0));
        void'(put(e, "L0", 0, KIND_LOAD, 2'd3, a, WITHHELD));
        void'(put(e, "L1", 0, KIND_LOAD, (i % 5 == 4) ? 2'd2 : 2'd3, a, WITHHELD));
        void'(put(e, "S1", 1, KIND_STORE, 2'd3, a, 0));
        close_episode(e);
      end
    endfunction

    function void watch_coherence_drain();
      case (ep.stage)
        0: if (ep.seen("S0.ack")) begin
          l1.dr_hold        = 1'b1;
          rob.disp_limit[1] = ep.last[1];
          ep.stage          = 1;
        end
        1: if (vif.l1dr_req_valid === 1'b1 && vif.l1dr_req_thread === 1'b1) begin
          release_addr(ep.op["L1"], cycle + 1);
          ep.stage = 2;
        end
        2: if (vif.obs_sel != 2'b00) begin
          ep.at["sel"]         = cycle;
          ep.at["accept_plan"] = cycle + 1 + longint'(ep.variant);
          ep.stage             = 3;
        end
        4: if (ep.seen("S1.drain")) begin
          release_addr(ep.op["L0"], cycle + 1);
          ep.stage = 5;
        end
        default: ;
      endcase
    endfunction

    function void measure_coherence_drain();
      longint d;
      if (!ep.seen("L1.req") || !ep.seen("S1.drain")) return;
      if (ep.get("L0.addr") <= ep.get("S1.drain")) return;
      d = ep.get("S1.drain") - ep.get("L1.req");
      count({"scenario_other_drain_at_load_request_", offset_name(d)});
    endfunction

    // =========================================================================
    // Predicted store completing while the load is dispatched
    // =========================================================================
    // S0 S1 L0 L1 at fixed PCs, S1 writing the low half of L0's word.
    // Training episodes send S0's, then S1's address late so that L0 learns
    // to wait for both. In the test episodes S0 and S1 are dispatched first
    // with their data held. S0's data is released and L0 dispatched one
    // cycle before to twelve after it, so that S0 is reported in each cycle
    // around L0's dispatch. S1's data follows six cycles after L0's
    // dispatch. L0 must still issue.
    function void build_complete_in_dispatch();
      bit [63:0] a;
      bit [63:0] pc;
      a  = word_of(0, 4, 0);
      pc = 64'h0000_0000_8000_5000;
      for (int r = 0; r < 3; r++) begin
        for (int k = 0; k < (r == 0 ? 2 : 1); k++) begin
          nas_episode e;
          e = open_episode(-1, 1'b0);
          void'(put(e, "S0", 0, KIND_STORE, 2'd3, a, 12, 2, pc));
          void'(put(e, "S1", 0, KIND_STORE, 2'd2, a + 64'd8, 0, 0, pc + 64'd4));
          void'(put(e, "L0", 0, KIND_LOAD, 2'd3, a, 0, 0, pc + 64'd8));
          void'(put(e, "L1", 0, KIND_LOAD, 2'd3, a + 64'd16, 0, 0, pc + 64'd12));
          close_episode(e);
          e = open_episode(-1, 1'b0);
          void'(put(e, "S0", 0, KIND_STORE, 2'd3, a + 64'd8, 0, 0, pc));
          void'(put(e, "S1", 0, KIND_STORE, 2'd2, a, 12, 2, pc + 64'd4));
          void'(put(e, "L0", 0, KIND_LOAD, 2'd3, a, 0, 0, pc + 64'd8));
          void'(put(e, "L1", 0, KIND_LOAD, 2'd3, a + 64'd16, 0, 0, pc + 64'd12));
          close_episode(e);
        end
        for (int d = -1; d <= 12; d++) begin
          nas_episode e;
          e = open_episode(d);
          void'(put(e, "S0", 0, KIND_STORE, 2'd3, a, 0, WITHHELD, pc));
          void'(put(e, "S1", 0, KIND_STORE, 2'd2, a, 0, WITHHELD, pc + 64'd4));
          void'(put(e, "L0", 0, KIND_LOAD, 2'd3, a, 0, 0, pc + 64'd8));
          void'(put(e, "L1", 0, KIND_LOAD, 2'd3, a + 64'd16, 0, 0, pc + 64'd12));
          close_episode(e);
        end
      end
    endfunction

    function void watch_complete_in_dispatch();
      if (!ep.test_case) return;
      case (ep.stage)
        0: if (ep.seen("S0.addr") && ep.seen("S1.addr")) begin
          release_data(ep.op["S0"], cycle + 2);
          ep.at["disp_plan"] = cycle + 2 + longint'(ep.variant);
          ep.stage           = 1;
        end
        2: if (ep.seen("L0.acc")) begin
          release_data(ep.op["S1"], ep.get("L0.acc") + 6);
          ep.stage = 3;
        end
        default: ;
      endcase
    endfunction

    function void measure_complete_in_dispatch();
      longint d;
      if (!ep.seen("L0.acc") || !ep.seen("S0.cmpl")) return;
      if (ep.get("S1.cmpl") <= ep.get("L0.acc") + 2) return;
      d = ep.get("S0.cmpl") - ep.get("L0.acc");
      count({"scenario_store_reported_at_load_dispatch_", offset_name(d)});
    endfunction

    // =========================================================================
    // Scenarios each test must have reached
    // =========================================================================
    function void requirements();
      if (!finished) fail($sformatf("%0d of %0d episodes ran", cur < 0 ? 0 : cur, eps.size()));
      case (test)
        "drain_refusal_overlap": begin
          env.need("l1_drain_in_refusal_answer", 8);
          env.need("l1_resend_meets_stale_retry", 4);
        end
        "search_in_load_access": begin
          env.need("scenario_store_address_at_select_0", 2);
          env.need("scenario_store_address_at_select_1", 2);
          env.need("scenario_store_address_at_select_2", 2);
        end
        "search_after_select":
          for (int d = 1; d <= 4; d++)
            env.need($sformatf("scenario_store_address_after_select_%0d", d), 4);
        "forward_younger_store": begin
          env.need("ordf_transfer", 1);
          env.need("scenario_two_stores_resolved_undrained", 12);
        end
        "miss_store_resolves": env.need("scenario_store_resolved_during_miss", 10);
        "issue_between_searches":
          for (int d = 0; d <= 4; d++)
            env.need($sformatf("scenario_store_reported_after_load_request_%0d", d), 2);
        "coherence_other_drain": begin
          env.need("scenario_other_drain_at_load_request_0", 3);
          env.need("scenario_other_drain_at_load_request_1", 3);
        end
        "complete_in_dispatch": begin
          env.need("ordf_transfer", 2);
          env.need("scenario_store_reported_at_load_dispatch_0", 1);
          env.need("scenario_store_reported_at_load_dispatch_1", 1);
          env.need("scenario_store_reported_at_load_dispatch_2", 1);
        end
        default: ;
      endcase
    endfunction
  endclass
