// =============================================================================
// nas_tb_atomics.svh : tests of LR, SC, AMO and FENCE
// =============================================================================

  // Episode kinds of lrsc_counter
  localparam int LRSC_LR_DRAIN = 0;
  localparam int LRSC_SC_DRAIN = 1;
  localparam int LRSC_LR_INVAL = 2;
  localparam int LRSC_SC_INVAL = 3;
  localparam int LRSC_CONTEND  = 4;
  localparam int LRSC_SC_RETRY = 5;

  // Episode kinds of amo_flush
  localparam int FLUSH_AT_LOCK   = 0;
  localparam int FLUSH_AT_UNLOCK = 1;
  localparam int FLUSH_AT_HEAD   = 2;
  localparam int FLUSH_AT_SC     = 3;

  // Episode kinds of atomic_order
  localparam int ORDER_LR_AQ    = 0;
  localparam int ORDER_SC_AQ    = 1;
  localparam int ORDER_AMO      = 2;
  localparam int ORDER_FENCE_RR = 3;
  localparam int ORDER_FENCE_WR = 4;

  // FENCE sets {I,O,R,W}
  localparam bit [3:0] SET_R   = 4'b0010;
  localparam bit [3:0] SET_W   = 4'b0001;
  localparam bit [3:0] SET_RW  = 4'b0011;
  localparam bit [3:0] SET_I   = 4'b1000;
  localparam bit [3:0] SET_O   = 4'b0100;
  localparam bit [3:0] SET_ALL = 4'b1111;

  // ===========================================================================
  // Tests of the atomics
  // ===========================================================================
  // The episode tests reuse the episode flow of the directed tests: an
  // episode is dispatched when the one before it has committed and drained,
  // and the script releases operands, the drain port, invalidations and
  // flushes in cycles taken from the ports.
  class nas_atomics extends nas_directed;
    // drain request held on the port until a planned cycle
    bit            hold_on;
    int            hold_thread;
    bit [1:0]      hold_kind;
    longint        hold_seen;
    longint        hold_release;

    // latencies seen at the ports, from an operand to the op's L1 access
    longint        lr_latency;
    longint        amo_latency;

    // shared counters and their values before the test
    bit [55:0]     counter;
    bit [63:0]     counter_init;
    bit [55:0]     counter2;
    bit [63:0]     counter2_init;
    int            counter_bytes;
    longint        sc_ok[THREADS];
    longint        amo_applied;

    // L1 requests to the word of sc_forward in the episode
    longint        word_reqs[$];

    // acceptances of the other thread's store in an lrsc_counter episode
    longint        other_accepts[$];

    // message passing
    nas_op         mp_flag[THREADS][$];
    nas_op         mp_data[THREADS][$];
    bit            mp_fenced[THREADS][$];

    // committed-load rates of fence_isolation
    real           rate[2];
    real           rate_own[2];

    function new(nas_env e);
      super.new(e);
      lr_latency  = 4;
      amo_latency = 4;
    endfunction

    function bit handles(string name);
      return name inside {"lrsc_counter", "amo_ops", "fence_mp", "fence_isolation", "amo_flush",
                          "atomic_misaligned", "sc_forward", "atomic_order", "rand_atomics"};
    endfunction

    // =========================================================================
    // Setup
    // =========================================================================
    function void setup(string name);
      test = name;
      case (test)
        "amo_ops": begin
          env.random_knobs();
          knobs.pct_other      = 0;
          knobs.pct_present    = 70;
          knobs.permille_inv   = 30;
          knobs.pct_remote     = 50;
          knobs.permille_flush = 5;
          env.probe_enable     = 1'b1;
        end
        "fence_mp": begin
          knobs.pct_present    = 50;
          knobs.permille_inv   = 60;
          knobs.pct_remote     = 0;
          knobs.pct_inv_drain  = 0;
          knobs.fill_delay_max = 25;
          knobs.ld_delay_max   = 8;
          knobs.pct_commit     = 90;
        end
        "rand_atomics": begin
          env.random_knobs();
          knobs.pct_other  = 25;
          env.probe_enable = 1'b1;
        end
        default: begin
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
          knobs.pct_remote       = 0;
          case (test)
            "fence_isolation": begin
              knobs.fill_delay_min = 20;
              knobs.fill_delay_max = 30;
              knobs.ld_delay_max   = 2;
            end
            "amo_flush": begin
              knobs.pct_shared = 0;
              env.probe_enable = 1'b1;
            end
            "atomic_order": begin
              knobs.fill_delay_min = 12;
              knobs.fill_delay_max = 12;
            end
            default: ;
          endcase
        end
      endcase
    endfunction

    function void build();
      eps.delete();
      cur      = -1;
      ep       = null;
      started  = 1'b0;
      finished = 1'b0;
      pc_next  = 64'h0000_0000_8020_0000;
      hold_on  = 1'b0;
      for (int t = 0; t < THREADS; t++) sc_ok[t] = 0;
      amo_applied = 0;
      case (test)
        "lrsc_counter":      build_lrsc();
        "amo_ops":           build_amo_ops();
        "fence_mp":          build_mp();
        "fence_isolation":   build_isolation();
        "amo_flush":         build_amo_flush();
        "atomic_misaligned": build_misaligned();
        "sc_forward":        build_sc_forward();
        "atomic_order":      build_order();
        "rand_atomics": begin
          for (int t = 0; t < THREADS; t++) env.gen_program(t, knobs.ops[t]);
          finished = 1'b1;
        end
        default: fail($sformatf("no script for %s", test));
      endcase
      if (eps.size() != 0) for (int t = 0; t < THREADS; t++) rob.disp_limit[t] = 0;
    endfunction

    // =========================================================================
    // Program helpers
    // =========================================================================
    function nas_atomic_op put_atomic(nas_episode e, string name, int t, bit [2:0] kind,
                                      bit [1:0] size, bit [63:0] addr, int op_delay,
                                      int data_delay = 0, bit [63:0] pc = 64'h0);
      nas_atomic_op a;
      a = rob.aop_of(put(e, name, t, kind, size, addr, op_delay, data_delay, pc));
      a.aq = 1'b0;
      a.rl = 1'b0;
      return a;
    endfunction

    // SC whose value is its LR's value plus one
    function nas_atomic_op put_increment(nas_episode e, string name, int t, nas_op lr,
                                         int op_delay = 0);
      nas_atomic_op a;
      a          = put_atomic(e, name, t, KIND_SC, lr.size, lr.addr, op_delay);
      a.data_src = lr;
      a.data_add = 64'd1;
      return a;
    endfunction

    function nas_op put_fence(nas_episode e, string name, int t, bit [3:0] pred,
                              bit [3:0] succ);
      nas_atomic_op a;
      a            = put_atomic(e, name, t, KIND_FENCE, 2'd3, 64'h0, 0);
      a.fence_pred = pred;
      a.fence_succ = succ;
      return a;
    endfunction

    function nas_inst inst(string name);
      return ep.op.exists(name) ? ep.op[name].last_inst : null;
    endfunction

    function nas_atomic_inst ainst(string name);
      return rob.ai_of(inst(name));
    endfunction

    function bit [55:0] word_addr(nas_op op);
      return {op.addr[55:3], 3'b000};
    endfunction

    function void init_memory(bit [55:0] addr, int bytes, bit [63:0] value);
      for (int k = 0; k < bytes; k++) begin
        l1.mem[addr+56'(k)]       = value[8*k+:8];
        l1.mem_stamp[addr+56'(k)] = 0;
      end
    endfunction

    // L1 request of a thread made in this cycle on either pipe
    function void requests_now(int t, output bit [55:0] words[$]);
      words.delete();
      for (int p = 0; p < PIPES; p++) begin
        int n;
        n = l1.ld_hist[p].size();
        if (n != 0 && l1.ld_hist[p][n-1].at == cycle && int'(l1.ld_hist[p][n-1].thread) == t)
          words.push_back(l1.ld_hist[p][n-1].word);
      end
    endfunction

    // Flush from the first of the named ops that is live and may be
    // flushed, in the next cycle
    function bit flush_next(string names[$]);
      foreach (names[i]) begin
        nas_inst x;
        x = inst(names[i]);
        if (x == null || x.flushed || x.committed) continue;
        if (!rob.flush_allowed(x.op.thread, x.op.tag)) continue;
        rob.req_flush_thread = x.op.thread;
        rob.req_flush_tag    = x.op.tag;
        ep.at["flush"]       = cycle + 1;
        return 1'b1;
      end
      stats.bump("flush_skipped");
      return 1'b0;
    endfunction

    // =========================================================================
    // Drain port hold
    // =========================================================================
    function void hold(int t, bit [1:0] kind);
      hold_on      = 1'b1;
      hold_thread  = t;
      hold_kind    = kind;
      hold_seen    = NEVER;
      hold_release = NEVER;
    endfunction

    function bit hold_match();
      return vif.l1dr_req_valid === 1'b1 && int'(vif.l1dr_req_thread) == hold_thread &&
             vif.l1dr_req_kind === hold_kind;
    endfunction

    function void drive_hold();
      l1.dr_hold = 1'b0;
      if (!hold_on) return;
      if (hold_match() && hold_seen == NEVER) hold_seen = cycle;
      if (cycle >= hold_release) begin
        hold_on = 1'b0;
        return;
      end
      l1.dr_hold = hold_match();
    endfunction

    // =========================================================================
    // Episode flow
    // =========================================================================
    // In amo_ops the second core also aims at the locked line, so that its
    // invalidations are deferred to the unlocking drain.
    function void early();
      if (test == "amo_ops" && l1.lock_valid && pct(10))
        l1.plan_inval(cycle, l1.lock_line, INV_KNOBS);
      if (ep == null) return;
      drive_hold();
    endfunction

    function void sample();
      if (finished) return;
      if (!started) begin
        if (!env.regs.idle() || env.checks.size() != 0) return;
        started = 1'b1;
        open_next();
        return;
      end
      watch_ops();
      watch_requests();
      watch_atomics();
      case (test)
        "lrsc_counter":      watch_lrsc();
        "amo_flush":         watch_amo_flush();
        "atomic_misaligned": watch_misaligned();
        "sc_forward":        watch_sc_forward();
        "atomic_order":      watch_order();
        default: ;
      endcase
      if (episode_done()) begin
        measure();
        open_next();
      end
    endfunction

    function void open_next();
      next_episode();
      hold_on                = 1'b0;
      l1.dr_hold             = 1'b0;
      knobs.pct_dr_retry     = 0;
      for (int t = 0; t < THREADS; t++) rob.hold_commit[t] = 1'b0;
      word_reqs.delete();
      other_accepts.delete();
      if (ep == null) return;
      case (test)
        "lrsc_counter": begin_lrsc();
        "amo_flush":    begin_amo_flush();
        "atomic_order": begin_order();
        default: ;
      endcase
    endfunction

    // Accesses of the episode's LR, SC and AMO ops
    function void watch_atomics();
      foreach (ep.op[name]) begin
        nas_atomic_inst a;
        a = rob.ai_of(ep.op[name].last_inst);
        if (a == null) continue;
        if (a.op.kind == KIND_LR && a.wb_done && a.wb_req != null) ep.at[{name, ".lreq"}] = a.wb_req.at;
        if (a.locked) ep.mark({name, ".lock"}, a.lock_at);
        if (a.unlocked) ep.mark({name, ".unlock"}, a.unlock_at);
        if (a.sends != 0) ep.at[{name, ".accept"}] = a.accept_at;
      end
    endfunction

    function void measure();
      case (test)
        "lrsc_counter":      measure_lrsc();
        "fence_isolation":   measure_isolation();
        "amo_flush":         measure_amo_flush();
        "atomic_misaligned": measure_misaligned();
        "sc_forward":        measure_sc_forward();
        "atomic_order":      measure_order();
        default: ;
      endcase
    endfunction

    // =========================================================================
    // LR/SC increments of a shared counter
    // =========================================================================
    // Thread r increments a 4-byte counter with LR and SC, and the other
    // thread o stores to the other half of the counter's 8-byte granule,
    // which clears r's reservation without changing the counter. The second
    // core increments the counter with each invalidation of its line. Kinds:
    //   LR_DRAIN  o's drain accepted from three cycles before to three after
    //             r's LR request
    //   SC_DRAIN  o's drain accepted one to three cycles after r's SC
    //             acceptance, before or at its ack
    //   LR_INVAL  invalidation from two cycles before to three after the LR
    //             request
    //   SC_INVAL  invalidation from two cycles before to three after the SC
    //             acceptance, the SC waiting on the port before it
    //   SC_RETRY  the SC's drain is answered with a retry and o's drain is
    //             accepted one to four cycles after it, so with a clear up
    //             to the retry's answer the SC must fail without being sent
    //             again, and r's later store must drain normally; with no
    //             drain of o the SC must be sent again and succeed
    //   CONTEND   both threads increment at once, with invalidations and
    //             drain retries at random
    // Each SC must succeed exactly when no clear came between its LR's
    // request and its acceptance, and the counter must end at its first
    // value plus the successful SCs and the second core's increments.
    function void build_lrsc();
      counter       = 56'(env.line_base(1'b1, 0, 0));
      counter_bytes = 4;
      counter_init  = l1.read_value(counter, counter_bytes);
      l1.cnt_on     = 1'b1;
      l1.cnt_addr   = counter;
      l1.cnt_bytes  = counter_bytes;
      l1.cnt_remote = 0;
      for (int rep = 0; rep < 2; rep++)
        for (int r = 0; r < THREADS; r++) begin
          for (int d = -3; d <= 3; d++) lrsc_episode(LRSC_LR_DRAIN, r, d);
          for (int d = 1; d <= 3; d++) lrsc_episode(LRSC_SC_DRAIN, r, d);
          for (int d = 0; d <= 4; d++) lrsc_episode(LRSC_SC_RETRY, r, d);
          for (int d = -2; d <= 3; d++) lrsc_episode(LRSC_LR_INVAL, r, d);
          for (int d = -2; d <= 3; d++) lrsc_episode(LRSC_SC_INVAL, r, d);
          for (int k = 0; k < 3; k++) lrsc_episode(LRSC_CONTEND, r, 0);
        end
    endfunction

    function void lrsc_episode(int kind, int r, int d);
      nas_episode e;
      nas_op      lr;
      int         o;
      o = 1 - r;
      e = open_episode(d);
      e.at["kind"] = longint'(kind);
      e.at["role"] = longint'(r);
      case (kind)
        LRSC_LR_DRAIN, LRSC_SC_DRAIN:
          void'(put(e, "OST", o, KIND_STORE, 2'd2, 64'(counter) + 64'd4, 0));
        LRSC_SC_RETRY:
          if (d != 0) void'(put(e, "OST", o, KIND_STORE, 2'd2, 64'(counter) + 64'd4, 0));
        default: ;
      endcase
      lr = put_atomic(e, "LR", r, KIND_LR, 2'd2, 64'(counter),
                      (kind == LRSC_LR_DRAIN || kind == LRSC_LR_INVAL) ? WITHHELD : 0);
      void'(put_increment(e, "SC", r, lr));
      void'(put(e, "PST", r, KIND_STORE, 2'd3, word_of(r, 5, e.index), 0));
      if (kind == LRSC_CONTEND) begin
        lr = put_atomic(e, "LR1", o, KIND_LR, 2'd2, 64'(counter), 0);
        void'(put_increment(e, "SC1", o, lr));
        void'(put(e, "PST1", o, KIND_STORE, 2'd3, word_of(o, 5, e.index), 0));
      end
      close_episode(e);
    endfunction

    function void begin_lrsc();
      int kind;
      int r;
      kind = int'(ep.get("kind"));
      r    = int'(ep.get("role"));
      // The counter's line is present at the start of each placed episode,
      // as after a fill, so that only the placed clear differs.
      if (kind != LRSC_CONTEND) l1.present[l1.cnt_addr[55:6]] = 1'b1;
      case (kind)
        LRSC_LR_DRAIN: hold(1 - r, 2'd0);
        LRSC_SC_DRAIN, LRSC_SC_RETRY: begin
          hold(r, 2'd1);
          rob.hold_commit[1-r] = ep.op.exists("OST");
          l1.sc_force_retry    = kind == LRSC_SC_RETRY;
        end
        LRSC_LR_INVAL: release_addr(ep.op["LR"], cycle + 2);
        LRSC_SC_INVAL: hold(r, 2'd1);
        LRSC_CONTEND: begin
          knobs.pct_dr_retry = 25;
          for (int i = 0; i < 2; i++)
            l1.plan_inval(cycle + longint'(draw(6, 40)), l1.cnt_addr[55:6], INV_INCREMENT);
        end
        default: ;
      endcase
    endfunction

    function void watch_lrsc();
      int     r;
      longint d;
      r = int'(ep.get("role"));
      d = longint'(ep.variant);
      if (vif.l1dr_req_valid === 1'b1 && l1.drv_dr_ready && int'(vif.l1dr_req_thread) == 1 - r &&
          vif.l1dr_req_addr == l1.cnt_addr)
        other_accepts.push_back(cycle);
      case (int'(ep.get("kind")))
        LRSC_LR_DRAIN:
          if (ep.stage == 0 && hold_seen != NEVER) begin
            longint plan;
            release_addr(ep.op["LR"], cycle + 1);
            plan = cycle + 1 + lr_latency + d;
            hold_release = plan > cycle + 1 ? plan : cycle + 1;
            ep.stage = 1;
          end
        LRSC_LR_INVAL:
          if (ep.stage == 0 && ep.seen("LR.addr")) begin
            longint plan;
            plan = ep.get("LR.addr") + lr_latency + d;
            l1.plan_inval(plan > cycle ? plan : cycle + 1, l1.cnt_addr[55:6], INV_INCREMENT);
            ep.stage = 1;
          end
        LRSC_SC_DRAIN, LRSC_SC_RETRY: begin
          nas_inst x;
          x = inst("OST");
          if (ep.stage == 0 && hold_seen != NEVER && x == null) begin
            hold_release = cycle + 2;
            ep.stage     = 4;
          end else if (ep.stage == 0 && hold_seen != NEVER) begin
            rob.hold_commit[1-r] = 1'b0;
            ep.stage = 1;
          end else if (ep.stage == 1 && x != null && x.committed) begin
            hold_release = cycle + 2;
            ep.at["a"]   = cycle + 2;
            ep.stage     = 2;
          end else if (ep.stage == 2 && cycle == ep.get("a")) begin
            // the SC was accepted in this cycle, now the other thread's store
            hold(1 - r, 2'd0);
            hold_release = cycle + d;
            ep.stage     = 3;
          end
        end
        LRSC_SC_INVAL:
          if (ep.stage == 0 && hold_seen != NEVER) begin
            hold_release = cycle + 3;
            l1.plan_inval(cycle + 3 + d, l1.cnt_addr[55:6], INV_INCREMENT);
            ep.stage = 1;
          end
        default: ;
      endcase
    endfunction

    function void measure_lrsc();
      int     kind;
      int     r;
      longint lreq;
      longint accept;
      longint off;
      bit     expect_ok;
      bit     known;
      string  what;
      nas_atomic_inst sc;
      kind = int'(ep.get("kind"));
      r    = int'(ep.get("role"));
      sc   = ainst("SC");
      if (sc == null || !sc.cmpl_done) begin
        fail($sformatf("episode %0d: the SC did not complete", ep.index));
        return;
      end
      sc_ok[r] += sc.sc_ok;
      if (kind == LRSC_CONTEND) begin
        nas_atomic_inst sc1;
        sc1 = ainst("SC1");
        if (sc1 != null) sc_ok[1-r] += sc1.sc_ok;
        count($sformatf("scenario_contend_successes_%0d", sc.sc_ok + (sc1 != null ? sc1.sc_ok : 0)));
        return;
      end
      lreq   = ep.get("LR.lreq");
      accept = sc.sends != 0 ? sc.first_drain_cycle : NEVER;
      known  = 1'b1;
      case (kind)
        LRSC_LR_DRAIN: begin
          // the acceptance nearest the LR request, the first one after it
          off = NEVER;
          foreach (other_accepts[i]) begin
            off = other_accepts[i] - lreq;
            if (off >= 0) break;
          end
          expect_ok  = off < 0;
          what       = "lr_request_other_drain";
          known      = off != NEVER;
          lr_latency = lreq - ep.get("LR.addr");
        end
        LRSC_SC_DRAIN: begin
          off       = other_accepts.size() != 0 ? other_accepts[0] - accept : NEVER;
          expect_ok = 1'b1;
          what      = "sc_accept_other_drain";
          known     = accept != NEVER && off != NEVER;
        end
        LRSC_SC_RETRY: begin
          off   = other_accepts.size() != 0 ? other_accepts[0] - accept : NEVER;
          what  = "sc_retry_other_drain";
          known = accept != NEVER && (off != NEVER || ep.variant == 0);
          // A clear that comes after the retry is answered may meet the
          // check of the reservation before or after it, so either outcome
          // is right there, and the reservation check judges a resend.
          expect_ok = sc.sc_ok;
          if (off <= 2) expect_ok = 1'b0;
          if (sc.sends == 1 && !sc.sc_ok) count("scenario_sc_retry_failed_unsent");
          if (ep.variant == 0) begin
            expect_ok = 1'b1;
            what      = "sc_retry_resent";
            off       = longint'(sc.sends);
          end
        end
        LRSC_LR_INVAL: begin
          off       = last_inval() - lreq;
          expect_ok = off < 0;
          what      = "lr_request_inval";
          known     = last_inval() != NEVER;
        end
        default: begin
          off       = last_inval() - accept;
          expect_ok = off > 0;
          what      = "sc_accept_inval";
          known     = last_inval() != NEVER;
          // an SC never sent must have failed
          if (accept == NEVER) begin
            off       = 0;
            expect_ok = 1'b0;
            what      = "sc_inval_unsent";
          end
        end
      endcase
      log($sformatf("episode %0d kind %0d d %0d: LR operand %0d request %0d, SC accepted %0d, clear offset %0d, SC %s",
                    ep.index, kind, ep.variant, ep.get("LR.addr"), lreq, accept, off,
                    sc.sc_ok ? "succeeded" : "failed"));
      if (!known) begin
        fail($sformatf("episode %0d (%s): the SC was never sent, or the placed clear never came",
                       ep.index, what));
        return;
      end
      if (what == "sc_inval_unsent") count("scenario_sc_inval_unsent");
      else count($sformatf("scenario_%s_%s", what, offset_name(off)));
      if (sc.sc_ok != expect_ok)
        fail($sformatf("episode %0d: %s %s with the clear %0d cycles after the %s, expected it to %s",
                       ep.index, sc.describe(), sc.sc_ok ? "succeeded" : "failed", off,
                       kind == LRSC_LR_DRAIN || kind == LRSC_LR_INVAL ? "LR request" : "SC acceptance",
                       expect_ok ? "succeed" : "fail"));
    endfunction

    // Invalidation of the counter's line in this episode
    function longint last_inval();
      bit [49:0] line;
      line = l1.cnt_addr[55:6];
      if (!l1.last_inv.exists(line) || l1.last_inv[line] < ep.start) return NEVER;
      return l1.last_inv[line];
    endfunction

    function void check_counter();
      bit [63:0] seen;
      bit [63:0] expected;
      longint    ok;
      ok       = sc_ok[0] + sc_ok[1];
      seen     = l1.read_value(counter, counter_bytes);
      expected = counter_init + 64'(ok) + 64'(l1.cnt_remote);
      if (counter_bytes == 4) expected = {32'h0, expected[31:0]};
      $display("COUNTER first %0d last %0d: SC successes %0d (thread 0 %0d, thread 1 %0d), second-core increments %0d, expected last %0d",
               counter_init, seen, ok, sc_ok[0], sc_ok[1], l1.cnt_remote, expected);
      if (seen != expected)
        fail($sformatf("the counter is %0d, expected %0d from the successful SCs and the second core's increments",
                       seen, expected));
    endfunction

    // =========================================================================
    // Every AMO op and size against the reference
    // =========================================================================
    // Each thread runs AMOs of every operation in both sizes, with loads
    // and stores of edge values on the same words, half of them in lines
    // that both threads and the second core write.
    function bit [63:0] edge_value();
      case ($urandom_range(9, 0))
        0: return 64'h0;
        1: return 64'h1;
        2: return '1;
        3: return 64'h7fff_ffff;
        4: return 64'h8000_0000;
        5: return 64'hffff_ffff;
        6: return 64'h7fff_ffff_ffff_ffff;
        7: return 64'h8000_0000_0000_0000;
        8: return 64'h1_0000_0000;
        default: return rand64();
      endcase
    endfunction

    function bit [63:0] amo_word(int t);
      if (pct(50)) return env.line_base(1'b1, 0, $urandom_range(1, 0)) + 64'($urandom_range(3, 0)) * 8;
      return env.line_base(1'b0, t, $urandom_range(1, 0)) + 64'($urandom_range(3, 0)) * 8;
    endfunction

    function void build_amo_ops();
      for (int t = 0; t < THREADS; t++) begin
        int        k;
        bit [63:0] w;
        k = 0;
        for (int i = 0; i < 200; i++) begin
          bit [63:0] pc;
          pc = env.pc_base[t] + 64'(i % 50) * 4;
          case (i % 5)
            0, 2: begin
              nas_op        op;
              nas_atomic_op a;
              bit [1:0]     size;
              size = 2'(2 + (k / 9) % 2);
              w    = amo_word(t);
              if (size == 2'd2 && pct(50)) w = w + 64'd4;
              op   = env.add(t, KIND_AMO, size, 1'b0, w, edge_value(), pc);
              a    = rob.aop_of(op);
              a.amo_op = 4'(k % 9);
              k++;
            end
            3: begin
              bit [1:0] size;
              size = 2'($urandom_range(3, 0));
              void'(env.add(t, KIND_STORE, size, 1'b0, w & ~((64'd1 << size) - 64'd1), edge_value(),
                            pc));
            end
            default: begin
              bit [1:0] size;
              size = 2'($urandom_range(3, 0));
              void'(env.add(t, KIND_LOAD, size, 1'($urandom()), w & ~((64'd1 << size) - 64'd1), 0,
                            pc));
            end
          endcase
        end
      end
      finished = 1'b1;
    endfunction

    // =========================================================================
    // Message passing with fences
    // =========================================================================
    // Each thread writes data, then a flag, to its own pair of lines, and
    // reads the other thread's flag, then its data. The values count up from
    // zero, so a reader that sees a flag must see data at least as new. With
    // FENCE W,W between the writes and FENCE R,R between the reads the
    // other outcome is forbidden. The last iterations leave the fences out,
    // and their outcomes are only counted.
    function void build_mp();
      bit [63:0] data[THREADS];
      bit [63:0] flag[THREADS];
      bit [3:0]  wset[4];
      bit [3:0]  rset[4];
      wset = '{SET_W, SET_O, SET_RW, SET_ALL};
      rset = '{SET_R, SET_I, SET_RW, SET_ALL};
      for (int t = 0; t < THREADS; t++) begin
        data[t] = env.line_base(1'b1, 0, 2 * t);
        flag[t] = env.line_base(1'b1, 0, 2 * t + 1);
        init_memory(data[t][55:0], 8, 64'h0);
        init_memory(flag[t][55:0], 8, 64'h0);
      end
      for (int i = 0; i < 80; i++) begin
        bit fenced;
        fenced = i < 60;
        for (int t = 0; t < THREADS; t++) begin
          nas_op        op;
          nas_atomic_op f;
          bit [63:0]    pc;
          pc = env.pc_base[t] + 64'h100;
          void'(env.add(t, KIND_STORE, 2'd3, 1'b0, data[t], 64'(i + 1), pc, draw(1, 3)));
          if (fenced) begin
            f = rob.aop_of(env.add(t, KIND_FENCE, 2'd3, 1'b0, 64'h0, 0, pc + 4));
            f.fence_pred = wset[i % 4];
            f.fence_succ = wset[(i / 4) % 4];
          end
          void'(env.add(t, KIND_STORE, 2'd3, 1'b0, flag[t], 64'(i + 1), pc + 8));
          op = env.add(t, KIND_LOAD, 2'd3, 1'b0, flag[1-t], 0, pc + 12, draw(1, 3));
          mp_flag[t].push_back(op);
          if (fenced) begin
            f = rob.aop_of(env.add(t, KIND_FENCE, 2'd3, 1'b0, 64'h0, 0, pc + 16));
            f.fence_pred = rset[i % 4];
            f.fence_succ = rset[(i / 4) % 4];
          end
          op = env.add(t, KIND_LOAD, 2'd3, 1'b0, data[1-t], 0, pc + 20);
          mp_data[t].push_back(op);
          mp_fenced[t].push_back(fenced);
        end
      end
      finished = 1'b1;
    endfunction

    function void check_mp();
      int fenced_n;
      int fenced_new;
      int forbidden;
      int control_n;
      int control_forbidden;
      fenced_n          = 0;
      fenced_new        = 0;
      forbidden         = 0;
      control_n         = 0;
      control_forbidden = 0;
      for (int t = 0; t < THREADS; t++)
        for (int i = 0; i < mp_flag[t].size(); i++) begin
          nas_inst   f;
          nas_inst   d;
          bit [63:0] fv;
          bit [63:0] dv;
          f = mp_flag[t][i].last_inst;
          d = mp_data[t][i].last_inst;
          if (f == null || d == null || !f.committed || !d.committed) begin
            fail($sformatf("message-passing reads %0d of thread %0d did not commit", i, t));
            continue;
          end
          fv = f.wb_data;
          dv = d.wb_data;
          if (mp_fenced[t][i]) begin
            fenced_n++;
            if (fv != 64'h0) fenced_new++;
            if (dv < fv) begin
              forbidden++;
              fail($sformatf("thread %0d read flag %0d and then data %0d across FENCE R,R (data older than the flag)",
                             t, fv, dv));
            end
          end else begin
            control_n++;
            if (dv < fv) control_forbidden++;
          end
        end
      $display("MP     with fences: %0d reads, %0d saw a written flag, %0d forbidden outcomes; without fences: %0d reads, %0d data older than the flag (allowed)",
               fenced_n, fenced_new, forbidden, control_n, control_forbidden);
      if (fenced_new < 10)
        fail($sformatf("only %0d fenced reads saw a written flag", fenced_new));
    endfunction

    // =========================================================================
    // A fence of one thread does not hold the other
    // =========================================================================
    // Episode 0 runs thread 0 without fences and episode 1 with FENCE RW,RW
    // after every store, each store to a line that misses, while thread 1
    // runs loads that hit. Thread 1's committed-load rate is measured over
    // its own program in each episode.
    function void build_isolation();
      for (int f = 0; f < 2; f++) begin
        nas_episode e;
        e = open_episode(f);
        for (int i = 0; i < 40; i++) begin
          bit [63:0] a;
          a = word_of(0, 16 + 40 * f + i, 0);
          l1.force_absent(line_of(a));
          void'(put(e, $sformatf("S%0d", i), 0, KIND_STORE, 2'd3, a, 0));
          if (f == 1) void'(put_fence(e, $sformatf("F%0d", i), 0, SET_RW, SET_RW));
          void'(put(e, $sformatf("A%0d", i), 0, KIND_LOAD, 2'd3, word_of(0, 1, i), 0));
          void'(put(e, $sformatf("B%0d", i), 0, KIND_LOAD, 2'd3, word_of(0, 2, i), 0));
        end
        for (int i = 0; i < 240; i++)
          void'(put(e, $sformatf("L%0d", i), 1, KIND_LOAD, 2'd3, word_of(1, i % 4, i), 0));
        close_episode(e);
      end
    endfunction

    function void measure_isolation();
      longint last;
      longint own_last;
      last     = ep.start;
      own_last = ep.start;
      foreach (ep.op[name]) begin
        nas_inst x;
        x = ep.op[name].last_inst;
        if (x == null || !x.committed) continue;
        if (x.op.thread == 1 && x.commit_cycle > last) last = x.commit_cycle;
        if (x.op.thread == 0 && x.commit_cycle > own_last) own_last = x.commit_cycle;
      end
      rate[ep.variant]     = 240.0 / real'(last - ep.start + 1);
      rate_own[ep.variant] = real'(ep.last[0] - ep.first[0]) / real'(own_last - ep.start + 1);
    endfunction

    // =========================================================================
    // Flushes around AMOs and SCs
    // =========================================================================
    // Thread 0 runs an AMO that adds one to a counter, or an LR/SC increment
    // of a second counter, among younger loads and stores, while thread 1
    // runs random ops that take the entries freed by the flushes. One flush
    // is placed per episode:
    //   AT_LOCK    from three cycles before to six after the locked load
    //   AT_UNLOCK  from two cycles before to four after the unlocking drain
    //              is accepted, the drain waiting on the port before it
    //   AT_HEAD    zero to four cycles after the AMO's dispatch response,
    //              while an older load holds the head
    //   AT_SC      from two cycles before to four after the SC's drain is
    //              accepted, the SC waiting on the port before it
    // The flush takes the first op that the ROB may flush: the youngest ops
    // while the AMO or SC is at the head, the AMO itself or the load before
    // it before that. Each committed AMO must add exactly one and each
    // successful SC one, and the probe at the end finds a lost entry.
    function void build_amo_flush();
      counter        = 56'(env.line_base(1'b1, 0, 0));
      counter2       = 56'(env.line_base(1'b1, 0, 1));
      counter_bytes  = 8;
      counter_init   = l1.read_value(counter, 8);
      counter2_init  = l1.read_value(counter2, 4);
      for (int rep = 0; rep < 2; rep++) begin
        for (int d = -3; d <= 6; d++) amo_flush_episode(FLUSH_AT_LOCK, d);
        for (int d = -2; d <= 4; d++) amo_flush_episode(FLUSH_AT_UNLOCK, d);
        for (int d = 0; d <= 4; d++) amo_flush_episode(FLUSH_AT_HEAD, d);
        for (int d = -2; d <= 4; d++) amo_flush_episode(FLUSH_AT_SC, d);
      end
    endfunction

    function void amo_flush_episode(int kind, int d);
      nas_episode   e;
      nas_atomic_op a;
      e = open_episode(d);
      e.at["kind"] = longint'(kind);
      if (kind == FLUSH_AT_HEAD) void'(put(e, "X", 0, KIND_LOAD, 2'd3, word_of(0, 3, e.index), WITHHELD));
      if (kind == FLUSH_AT_SC) begin
        nas_op lr;
        lr = put_atomic(e, "LR", 0, KIND_LR, 2'd2, 64'(counter2), 0);
        void'(put_increment(e, "SC", 0, lr));
      end else begin
        a = put_atomic(e, "AMO", 0, KIND_AMO, 2'd3, 64'(counter), 0);
        a.amo_op  = 4'd1;
        a.operand = 64'd1;
        a.aq      = 1'($urandom());
        a.rl      = 1'($urandom());
      end
      void'(put(e, "Y1", 0, KIND_LOAD, 2'd3, word_of(0, 4, e.index), 0));
      void'(put(e, "Y2", 0, KIND_STORE, 2'd3, word_of(0, 5, e.index), 0));
      void'(put(e, "Y3", 0, KIND_LOAD, 2'd3, 64'(kind == FLUSH_AT_SC ? counter2 : counter), 0));
      env.gen_program(1, 12);
      close_episode(e);
    endfunction

    function void begin_amo_flush();
      case (int'(ep.get("kind")))
        FLUSH_AT_UNLOCK: hold(0, 2'd2);
        FLUSH_AT_SC:     hold(0, 2'd1);
        default: ;
      endcase
    endfunction

    function void watch_amo_flush();
      string younger[$];
      string all[$];
      younger = '{"Y1", "Y2", "Y3"};
      all     = '{"X", "AMO", "Y1", "Y2", "Y3"};
      case (int'(ep.get("kind")))
        FLUSH_AT_LOCK: begin
          if (ep.stage == 0 && ep.seen("AMO.addr")) begin
            longint plan;
            plan = ep.get("AMO.addr") + amo_latency + longint'(ep.variant);
            ep.at["plan"] = plan > cycle ? plan : cycle + 1;
            ep.stage      = 1;
          end
          if (ep.stage == 1 && cycle + 1 >= ep.get("plan")) begin
            void'(flush_next(younger));
            ep.stage = 2;
          end
        end
        FLUSH_AT_UNLOCK, FLUSH_AT_SC:
          if (ep.stage == 0 && hold_seen != NEVER) begin
            hold_release  = cycle + 4;
            ep.at["plan"] = cycle + 4 + longint'(ep.variant);
            ep.stage      = 1;
          end else if (ep.stage == 1 && cycle + 1 >= ep.get("plan")) begin
            void'(flush_next(younger));
            ep.stage = 2;
          end
        FLUSH_AT_HEAD: begin
          nas_inst a;
          a = inst("AMO");
          if (ep.stage == 0 && a != null) begin
            ep.at["plan"] = a.acc_cycle + 1 + longint'(ep.variant);
            ep.stage      = 1;
          end
          if (ep.stage == 1 && cycle + 1 >= ep.get("plan")) begin
            // the AMO alone, or with the load before it
            string first[$];
            if (ep.index % 2 == 0) first = '{"AMO"};
            else first = '{"X"};
            void'(flush_next(first));
            ep.stage = 2;
          end else if (ep.stage == 2 && cycle >= ep.get("plan") + 3) begin
            release_addr(ep.op["X"], cycle + 1);
            ep.stage = 3;
          end
        end
        default: ;
      endcase
    endfunction

    function void measure_amo_flush();
      int     kind;
      longint off;
      kind = int'(ep.get("kind"));
      if (kind == FLUSH_AT_SC) begin
        nas_atomic_inst sc;
        sc = ainst("SC");
        if (sc == null || !sc.committed) begin
          fail($sformatf("episode %0d: the SC did not commit", ep.index));
          return;
        end
        sc_ok[0] += sc.sc_ok;
        if (ep.seen("flush") && sc.sends != 0)
          count($sformatf("scenario_sc_flush_accept_%s", offset_name(ep.get("flush") - sc.first_drain_cycle)));
        return;
      end
      begin
        nas_atomic_inst a;
        a = ainst("AMO");
        if (a == null || !a.committed || !a.unlocked) begin
          fail($sformatf("episode %0d: the AMO did not commit and unlock", ep.index));
          return;
        end
        amo_applied++;
        if (!ep.seen("flush")) return;
        case (kind)
          FLUSH_AT_LOCK: begin
            off = ep.get("flush") - a.lock_at;
            amo_latency = a.lock_at - ep.get("AMO.addr");
            count($sformatf("scenario_amo_flush_lock_%s", offset_name(off)));
          end
          FLUSH_AT_UNLOCK:
            count($sformatf("scenario_amo_flush_unlock_%s", offset_name(ep.get("flush") - a.unlock_at)));
          default:
            count($sformatf("scenario_amo_flush_before_head_%s",
                            offset_name(ep.get("flush") - ep.get("AMO.acc") - 1)));
        endcase
      end
    endfunction

    function void check_flush_counters();
      bit [63:0] seen;
      bit [63:0] seen2;
      bit [63:0] expected2;
      seen      = l1.read_value(counter, 8);
      seen2     = l1.read_value(counter2, 4);
      expected2 = counter2_init + 64'(sc_ok[0]);
      expected2 = {32'h0, expected2[31:0]};
      $display("COUNTER AMO counter first %0d last %0d, %0d AMOs committed; SC counter first %0d last %0d, %0d SCs succeeded",
               counter_init, seen, amo_applied, counter2_init, seen2, sc_ok[0]);
      if (seen != counter_init + 64'(amo_applied))
        fail($sformatf("the AMO counter is %0d, expected %0d after %0d committed AMO adds", seen,
                       counter_init + 64'(amo_applied), amo_applied));
      if (seen2 != expected2)
        fail($sformatf("the SC counter is %0d, expected %0d after %0d successful SCs", seen2,
                       expected2, sc_ok[0]));
    endfunction

    // =========================================================================
    // Misaligned and out-of-range LR, SC and AMO
    // =========================================================================
    // Each op traps before any L1 access: an LR on the writeback port, an
    // SC or AMO on the completion port. A load follows, so the thread goes
    // on after the trap.
    function void build_misaligned();
      bit [2:0] kinds[3];
      kinds = '{KIND_LR, KIND_SC, KIND_AMO};
      for (int t = 0; t < THREADS; t++)
        foreach (kinds[k]) begin
          for (int size = 2; size <= 3; size++)
            for (int off = 1; off < (1 << size); off++)
              misaligned_episode(t, kinds[k], 2'(size), word_of(t, 6, off) + 64'(off));
          misaligned_episode(t, kinds[k], 2'(2 + t), word_of(t, 6, k) | (64'd1 << (56 + 3 * k + t)));
        end
    endfunction

    function void misaligned_episode(int t, bit [2:0] kind, bit [1:0] size, bit [63:0] a);
      nas_episode   e;
      nas_atomic_op op;
      e  = open_episode(0);
      op = put_atomic(e, "T", t, kind, size, a, 0);
      if (!op.trap) fail($sformatf("testbench: %s expected to trap", op.describe()));
      void'(put(e, "L", t, KIND_LOAD, 2'd3, word_of(t, 7, e.index), 0));
      close_episode(e);
    endfunction

    function void watch_misaligned();
      nas_op     op;
      bit [55:0] words[$];
      op = ep.op["T"];
      requests_now(op.thread, words);
      foreach (words[i])
        if (words[i] == word_addr(op))
          fail($sformatf("%s, which traps, made an L1 request", op.describe()));
      if (vif.l1dr_req_valid === 1'b1 && int'(vif.l1dr_req_thread) == op.thread)
        fail($sformatf("drain request of thread %0d while %s traps", op.thread, op.describe()));
    endfunction

    function void measure_misaligned();
      nas_inst x;
      x = inst("T");
      if (x == null || !x.trapped()) begin
        fail($sformatf("episode %0d: %s did not trap", ep.index, ep.op["T"].describe()));
        return;
      end
      count($sformatf("scenario_trap_%s_cause%0d", kind_name(x.op.kind),
                      x.wb_done ? x.wb_cause : x.cmpl_cause));
    endfunction

    // =========================================================================
    // A load predicted to read an SC
    // =========================================================================
    // LR, SC and a load of one word at fixed PCs, with no other store in the
    // test. In the training episodes the SC's address comes late, so the
    // load reads the L1 first and must be executed again. In the test
    // episodes the load's operand comes first. In every other test episode
    // the second core writes the word between the LR and the SC, so the SC
    // fails and the load must return the second core's value. No load may
    // take a value from the SC, and a load after a successful SC must read
    // the L1 after the SC's write.
    function void build_sc_forward();
      bit [63:0] a;
      bit [63:0] pc;
      a  = word_of(0, 2, 0);
      pc = 64'h0000_0000_8000_6000;
      for (int i = 0; i < 24; i++) begin
        nas_episode   e;
        nas_atomic_op lr;
        nas_atomic_op sc;
        bit           training;
        training = i < 8;
        e  = open_episode(training ? -1 : i % 2, !training);
        lr = put_atomic(e, "LR", 0, KIND_LR, 2'd3, a, 0, 0, pc);
        sc = put_increment(e, "SC", 0, lr, training ? 14 : 2);
        sc.pc = pc + 4;
        void'(put(e, "LD", 0, KIND_LOAD, 2'd3, a, 0, 0, pc + 8));
        close_episode(e);
      end
    endfunction

    function void watch_sc_forward();
      bit [55:0] words[$];
      if (vif.obs_fwd != 2'b00)
        fail("a load took its value from a store, and the only stores are SCs");
      requests_now(0, words);
      foreach (words[i]) if (words[i] == word_addr(ep.op["LD"])) word_reqs.push_back(cycle);
      if (ep.test_case && ep.variant == 1 && ep.stage == 0 && ep.seen("LR.wb")) begin
        l1.plan_inval(cycle + 1, line_of(ep.op["LR"].addr), INV_BYTES, ep.op["LR"].addr[55:0], 8,
                      rand64());
        ep.stage = 1;
      end
    endfunction

    function void measure_sc_forward();
      nas_atomic_inst sc;
      nas_inst        ld;
      longint         finish;
      sc = ainst("SC");
      ld = inst("LD");
      if (sc == null || ld == null || !sc.committed || !ld.committed) begin
        fail($sformatf("episode %0d: the SC or the load did not commit", ep.index));
        return;
      end
      if (!ep.test_case) return;
      if (ep.variant == 1 && sc.sc_ok)
        fail($sformatf("episode %0d: %s succeeded although the second core wrote its word after the LR",
                       ep.index, sc.describe()));
      if (sc.sc_ok && ld.wb_req.at <= sc.ack_cycle - 2)
        fail($sformatf("episode %0d: %s read the L1 in cycle %0d, before the SC's write in cycle %0d",
                       ep.index, ld.describe(), ld.wb_req.at, sc.ack_cycle - 2));
      finish = sc.sc_ok ? sc.ack_cycle - 2 : sc.cmpl_cycle;
      count(sc.sc_ok ? "scenario_sc_succeeded" : "scenario_sc_failed");
      // the load's first request is the first one after the LR's
      foreach (word_reqs[i])
        if (word_reqs[i] > ep.get("LR.lreq")) begin
          if (word_reqs[i] > finish && ep.op["LD"].named == 0) count("scenario_load_waited_for_sc");
          break;
        end
    endfunction

    // =========================================================================
    // Loads held by LR.aq, SC.aq, AMO and FENCE
    // =========================================================================
    // Thread 0 runs one ordering op with two younger loads B and C whose
    // operands come at once:
    //   LR_AQ     LR with aq to a line that misses: B and C not selected
    //             before the LR wrote back
    //   SC_AQ     SC with aq held on the port: not before it was reported
    //   AMO       AMO whose unlocking drain is held on the port: not before
    //             that drain was accepted
    //   FENCE_RR  FENCE R,R behind a load that misses: not before that load
    //             was bound (its hit request plus two cycles)
    //   FENCE_WR  FENCE W,R behind a store whose drain misses: not before
    //             that store's drain was accepted with an ack
    // Every L1 request of B and C is checked, not only the one that binds.
    function void build_order();
      for (int rep = 0; rep < 3; rep++)
        for (int kind = ORDER_LR_AQ; kind <= ORDER_FENCE_WR; kind++) begin
          nas_episode   e;
          nas_atomic_op a;
          bit [63:0]    w;
          e = open_episode(kind);
          w = word_of(0, 8 + 5 * rep + kind, rep);
          case (kind)
            ORDER_LR_AQ: begin
              l1.force_absent(line_of(w));
              a    = put_atomic(e, "LR", 0, KIND_LR, 2'd3, w, 0);
              a.aq = 1'b1;
            end
            ORDER_SC_AQ: begin
              nas_op lr;
              lr   = put_atomic(e, "LR", 0, KIND_LR, 2'd3, w, 0);
              a    = put_increment(e, "SC", 0, lr);
              a.aq = 1'b1;
            end
            ORDER_AMO: begin
              a        = put_atomic(e, "AMO", 0, KIND_AMO, 2'd3, w, 0);
              a.amo_op = 4'(rep);
            end
            ORDER_FENCE_RR: begin
              l1.force_absent(line_of(w));
              void'(put(e, "P", 0, KIND_LOAD, 2'd3, w, 0));
              void'(put_fence(e, "F", 0, SET_R, SET_R));
            end
            default: begin
              l1.force_absent(line_of(w));
              void'(put(e, "S", 0, KIND_STORE, 2'd3, w, 0));
              void'(put_fence(e, "F", 0, SET_W, SET_R));
            end
          endcase
          void'(put(e, "B", 0, KIND_LOAD, 2'd3, word_of(0, 1, rep), 0));
          void'(put(e, "C", 0, KIND_LOAD, 2'd3, word_of(0, 2, rep), 0));
          close_episode(e);
        end
    endfunction

    function void begin_order();
      case (ep.variant)
        ORDER_SC_AQ: hold(0, 2'd1);
        ORDER_AMO:   hold(0, 2'd2);
        default: ;
      endcase
    endfunction

    // First cycle in which B and C may be selected, NEVER while unknown
    function longint order_release();
      nas_inst        x;
      nas_atomic_inst a;
      case (ep.variant)
        ORDER_LR_AQ: begin
          x = inst("LR");
          return (x != null && x.wb_done) ? x.wb_cycle + 1 : NEVER;
        end
        ORDER_SC_AQ: begin
          x = inst("SC");
          return (x != null && x.cmpl_done) ? x.cmpl_cycle + 1 : NEVER;
        end
        ORDER_AMO: begin
          a = ainst("AMO");
          return (a != null && a.unlocked) ? a.unlock_at : NEVER;
        end
        ORDER_FENCE_RR: begin
          x = inst("P");
          return (x != null && x.wb_done && x.wb_req != null) ? x.wb_req.at + 2 : NEVER;
        end
        default: begin
          x = inst("S");
          return (x != null && x.acked) ? x.ack_cycle - 2 : NEVER;
        end
      endcase
    endfunction

    function void watch_order();
      bit [55:0] words[$];
      longint    free_at;
      if ((ep.variant == ORDER_SC_AQ || ep.variant == ORDER_AMO) && ep.stage == 0 &&
          hold_seen != NEVER) begin
        hold_release = cycle + 4;
        ep.stage     = 1;
      end
      requests_now(0, words);
      free_at = order_release();
      foreach (words[i])
        if (words[i] == word_addr(ep.op["B"]) || words[i] == word_addr(ep.op["C"])) begin
          if (free_at == NEVER || cycle - 1 < free_at)
            fail($sformatf("episode %0d: a younger load of %h was selected in cycle %0d, before %s allowed it (%s)",
                           ep.index, words[i], cycle - 1, order_name(ep.variant),
                           free_at == NEVER ? "not yet" : $sformatf("cycle %0d", free_at)));
          ep.mark("young.req", cycle);
        end
    endfunction

    function string order_name(int kind);
      case (kind)
        ORDER_LR_AQ:    return "LR with aq";
        ORDER_SC_AQ:    return "SC with aq";
        ORDER_AMO:      return "the AMO";
        ORDER_FENCE_RR: return "FENCE R,R";
        default:        return "FENCE W,R";
      endcase
    endfunction

    // The loads waited when their operands came before the free_at.
    function void measure_order();
      longint free_at;
      free_at = order_release();
      if (free_at == NEVER) begin
        fail($sformatf("episode %0d: %s never released the younger loads", ep.index,
                       order_name(ep.variant)));
        return;
      end
      if (ep.get("B.addr") < free_at - 1 && ep.get("young.req") > free_at)
        count($sformatf("scenario_order_%0d_loads_waited", ep.variant));
    endfunction

    // =========================================================================
    // Scenarios each test must have reached and its figures
    // =========================================================================
    function void requirements();
      if (eps.size() != 0 && !finished)
        fail($sformatf("%0d of %0d episodes ran", cur < 0 ? 0 : cur, eps.size()));
      case (test)
        "lrsc_counter": begin
          check_counter();
          env.need("scenario_lr_request_other_drain_m1", 1);
          env.need("scenario_lr_request_other_drain_0", 1);
          env.need("scenario_lr_request_other_drain_1", 1);
          env.need("scenario_sc_accept_other_drain_1", 1);
          env.need("scenario_sc_accept_other_drain_2", 1);
          env.need("scenario_sc_retry_other_drain_1", 1);
          env.need("scenario_sc_retry_other_drain_2", 1);
          env.need("scenario_sc_retry_failed_unsent", 2);
          env.need("scenario_sc_retry_resent_2", 2);
          env.need("scenario_lr_request_inval_0", 1);
          env.need("scenario_lr_request_inval_1", 1);
          env.need("scenario_sc_accept_inval_m1", 1);
          env.need("scenario_sc_accept_inval_0", 1);
          env.need("scenario_sc_accept_inval_1", 1);
          env.need("scenario_sc_accept_inval_2", 1);
          env.need("sc_fail_unsent", 1);
          env.need("l1_sc_miss", 1);
        end
        "amo_ops": begin
          for (int t = 0; t < THREADS; t++)
            for (int code = 0; code < 9; code++)
              for (int bytes = 4; bytes <= 8; bytes += 4)
                env.need($sformatf("amo_done_op%0d_size%0d_t%0d", code, bytes, t), 1);
          env.need("l1_inv_deferred", 5);
          env.need("l1_inv_after_unlock", 5);
          env.need("amo_lock_miss", 1);
        end
        "fence_mp": begin
          check_mp();
          env.need("fence_load_rule_checked", 1);
        end
        "fence_isolation": begin
          real share;
          share = rate[0] == 0.0 ? 0.0 : 100.0 * rate[1] / rate[0];
          $display("FENCE  thread 1 committed loads per cycle: %0.3f with thread 0 unfenced, %0.3f with thread 0 fenced (%0.1f%%, limit 85%%); thread 0 ops per cycle %0.3f and %0.3f",
                   rate[0], rate[1], share, rate_own[0], rate_own[1]);
          if (share < 85.0)
            fail($sformatf("thread 1 kept %0.1f%% of its committed-load rate while thread 0 fenced, below 85%%",
                           share));
          env.need("fence_store_rule_checked", 1);
        end
        "amo_flush": begin
          check_flush_counters();
          for (int d = -1; d <= 4; d++)
            env.need($sformatf("scenario_amo_flush_lock_%s", offset_name(longint'(d))), 1);
          for (int d = -2; d <= 3; d++)
            env.need($sformatf("scenario_amo_flush_unlock_%s", offset_name(longint'(d))), 1);
          for (int d = 0; d <= 3; d++)
            env.need($sformatf("scenario_amo_flush_before_head_%0d", d), 1);
          for (int d = -2; d <= 3; d++)
            env.need($sformatf("scenario_sc_flush_accept_%s", offset_name(longint'(d))), 1);
        end
        "atomic_misaligned": begin
          env.need("scenario_trap_lr_cause6", 20);
          env.need("scenario_trap_sc_cause6", 20);
          env.need("scenario_trap_amo_cause6", 20);
          env.need("scenario_trap_lr_cause5", 2);
          env.need("scenario_trap_sc_cause7", 2);
          env.need("scenario_trap_amo_cause7", 2);
        end
        "sc_forward": begin
          env.need("ordf_transfer", 1);
          env.need("scenario_sc_succeeded", 4);
          env.need("scenario_sc_failed", 4);
          env.need("scenario_load_waited_for_sc", 4);
        end
        "atomic_order":
          for (int k = ORDER_LR_AQ; k <= ORDER_FENCE_WR; k++)
            env.need($sformatf("scenario_order_%0d_loads_waited", k), 2);
        "rand_atomics": begin
          env.need("amo_unlock", 10);
          env.need("lr_value", 10);
          env.need("cmpl_fence", 10);
        end
        default: ;
      endcase
    endfunction
  endclass
