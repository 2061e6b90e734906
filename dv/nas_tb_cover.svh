// =============================================================================
// nas_tb_cover.svh : directed tests of cover points the other tests miss
// =============================================================================

  // ===========================================================================
  // Tests of FENCE sets, predictor clears, an SC after a flushed LR and a
  // load flagged by both searches
  // ===========================================================================
  // fence_sets runs a whole program per thread, with every predecessor and
  // successor set as its FENCEs and some FENCEs in pairs. The others run
  // episodes of the walk test flow. In clear_in_training a store whose
  // address comes late makes its load violate, and clear-now is written in
  // one of the cycles after the ordering-flush request, while the thread's
  // dispatch is held for the training. In sc_after_flushed_lr an LR misses
  // and is flushed before its fill, and the thread goes on with an SC of the
  // same word, as a core does after a wrong path. The reservation set by the
  // LR's request then holds a line that is absent. In flag_both_searches
  // the data of one store and the address of a younger one come so that
  // their searches name a load in one cycle. In timer_while_waiting the
  // epoch interval is set so that the timer clears the predictor while a
  // load waits for its predicted store.
  class nas_cover_cases extends nas_walk;

    // ordering-flush request and dispatch ready of the episode's thread
    longint ordf_at;
    longint ready_at;

    // request lag after a store address and after store data, per thread
    longint lag_addr[THREADS][$];
    longint lag_data[THREADS][$];

    // epoch timer: start of the interval, register actions, episodes set
    longint    epoch_start;
    nas_reg_op interval_op;
    nas_reg_op poll_op;
    int        timer_runs;
    bit        timer_load_named;

    localparam int     OFFSET_SPAN = 3;
    localparam longint TIMER_LEAD  = 30;
    localparam longint TIMER_LIMIT = 300;
    localparam longint TIMER_IDLE  = 1000000;

    function new(nas_env e);
      super.new(e);
    endfunction

    function bit handles(string name);
      return name inside {"fence_sets", "clear_in_training", "sc_after_flushed_lr",
                          "flag_both_searches", "timer_while_waiting"};
    endfunction

    // =========================================================================
    // Setup
    // =========================================================================
    function void setup(string name);
      if (name == "fence_sets") begin
        test                = name;
        knobs.pct_present   = 50;
        knobs.permille_inv  = 0;
        knobs.permille_flush = 0;
        return;
      end
      super.setup(name);
      knobs.poll_sq_cmp = 1'b0;
      if (name == "sc_after_flushed_lr") begin
        knobs.fill_delay_min = 60;
        knobs.fill_delay_max = 60;
      end
    endfunction

    function void build();
      eps.delete();
      cur      = -1;
      ep       = null;
      started  = 1'b0;
      finished = 1'b0;
      pc_next  = 64'h0000_0000_8030_0000;
      case (test)
        "fence_sets": begin
          build_fence_sets();
          finished = 1'b1;
          return;
        end
        "clear_in_training":   build_clear_in_training();
        "sc_after_flushed_lr": build_sc_after_lr();
        "flag_both_searches":  build_both_searches();
        "timer_while_waiting": build_timer_waiting();
        default: fail($sformatf("no cover script for %s", test));
      endcase
      for (int t = 0; t < THREADS; t++) rob.disp_limit[t] = 0;
      env.interval_touched = 1'b1;
      if (test == "flag_both_searches") begin
        void'(regs.write(REG_CONTROL, 64'h0));
        env.exp_control = 64'h0;
      end
      if (test == "timer_while_waiting") void'(regs.write(REG_EPOCH_INTERVAL, 64'(TIMER_IDLE)));
    endfunction

    // =========================================================================
    // FENCE sets
    // =========================================================================
    // Each thread runs every pair of a 4-bit predecessor and successor set,
    // between a load and a load or store, on lines that miss half the time.
    // Every eighth FENCE is followed at once by a second one, so that the two
    // can share a dispatch group.
    function void build_fence_sets();
      for (int t = 0; t < THREADS; t++) begin
        bit [63:0] pc;
        pc = env.pc_base[t] + 64'h200;
        for (int i = 0; i < 256; i++) begin
          nas_atomic_op f;
          bit [2:0]     after;
          void'(env.add(t, KIND_LOAD, 2'd3, 1'b0, env.random_addr(t, 2'd3), 0, pc, draw(1, 2)));
          f = rob.aop_of(env.add(t, KIND_FENCE, 2'd3, 1'b0, 64'h0, 0, pc + 4));
          f.fence_pred = 4'(i % 16);
          f.fence_succ = 4'(i / 16);
          if (i % 8 == 7) begin
            f = rob.aop_of(env.add(t, KIND_FENCE, 2'd3, 1'b0, 64'h0, 0, pc + 8, 1));
            f.fence_pred = 4'(i / 16);
            f.fence_succ = 4'(i % 16);
          end
          after = pct(50) ? KIND_LOAD : KIND_STORE;
          void'(env.add(t, after, 2'd3, 1'b0, env.random_addr(t, 2'd3), rand64(), pc + 12));
        end
      end
    endfunction

    // The sets reduced to R and W as the FENCE orders them, I counted as R
    // and O as W
    function string set_name(bit [3:0] set);
      case ({fence_reads(set), fence_writes(set)})
        2'b11:   return "rw";
        2'b10:   return "r";
        2'b01:   return "w";
        default: return "none";
      endcase
    endfunction

    // FENCEs accepted at the dispatch port, by thread and sets, and groups
    // of two FENCEs of one thread
    function void watch_fence_dispatch();
      bit [SLOTS-1:0]      fence;
      int                  thread[SLOTS];
      for (int s = 0; s < SLOTS; s++) begin
        thread[s] = int'(vif.disp_thread[s]);
        fence[s]  = vif.disp_valid[s] && vif.disp_kind[s*3+:3] == KIND_FENCE &&
                    vif.disp_ready[thread[s]] &&
                    !(vif.flush_valid && int'(vif.flush_thread) == thread[s]);
        if (fence[s])
          stats.bump($sformatf("scenario_fence_t%0d_%s_%s", thread[s],
                               set_name(vif.disp_fence_pred[s*4+:4]),
                               set_name(vif.disp_fence_succ[s*4+:4])));
      end
      if (&fence && thread[0] == thread[1]) stats.bump("scenario_fence_group_of_two");
    endfunction

    // =========================================================================
    // Clear-now during a training
    // =========================================================================
    // S L to a fresh word with a fresh load PC, S's address 12 cycles late,
    // so L reads the L1 and is named by an ordering flush. Clear-now is
    // written zero to four cycles after the request is seen.
    function void build_clear_in_training();
      for (int r = 0; r < 2; r++)
        for (int t = 0; t < THREADS; t++)
          for (int offset = 0; offset <= 4; offset++) begin
            nas_episode e;
            bit [63:0]  x;
            x = fresh_word(t, offset);
            e = open_episode(offset);
            void'(put(e, "S", t, KIND_STORE, 2'd3, x, 12, 0));
            void'(put(e, "L", t, KIND_LOAD, 2'd3, x, 0, 0));
            close_episode(e);
          end
    endfunction

    function void watch_training();
      int t;
      t = ep.op["L"].thread;
      if (!ep.seen("ordf") && vif.ordf_valid[t]) begin
        ep.at["ordf"]       = cycle;
        ep.at["clear_plan"] = cycle + longint'(ep.variant);
      end
      if (ep.seen("ordf") && !ep.seen("ready") && cycle > ep.get("ordf") && vif.disp_ready[t])
        ep.at["ready"] = cycle;
    endfunction

    function void measure_clear_in_training();
      longint bump;
      if (!ep.seen("ordf")) begin
        count("scenario_clear_no_violation");
        return;
      end
      if (clear_op == null || !clear_op.done) begin
        fail($sformatf("episode %0d: clear-now planned for cycle %0d was not answered", ep.index,
                       ep.get("clear_plan")));
        return;
      end
      // the predictor is cleared in the cycle after the write is accepted
      bump = clear_op.at + 1;
      if (bump >= ep.get("ordf") && bump < ep.get("ready")) count("scenario_clear_in_training_hold");
      else count("scenario_clear_outside_training_hold");
      count($sformatf("scenario_clear_request_to_clear_%0d", bump - ep.get("ordf")));
    endfunction

    // =========================================================================
    // SC after a flushed LR
    // =========================================================================
    // Variant 0 leaves the SC alone: its drain misses, it waits for the fill
    // with the reservation held and is sent again. Variant 1 invalidates the
    // line with a write of the other core four cycles after the SC's first
    // drain, while it waits for the fill, so the SC fails without a resend.
    // The flush cuts the thread's program after the LR, so each episode puts
    // its LR when it starts.
    function void build_sc_after_lr();
      for (int r = 0; r < 2; r++)
        for (int t = 0; t < THREADS; t++)
          for (int v = 0; v < 2; v++) begin
            nas_episode e;
            e = open_episode(v);
            e.at["thread"] = longint'(t);
          end
    endfunction

    function void start_sc_after_lr();
      nas_atomic_op a;
      int           t;
      t = int'(ep.get("thread"));
      for (int u = 0; u < THREADS; u++) ep.first[u] = rob.prog[u].size();
      a = rob.aop_of(put(ep, "LR", t, KIND_LR, 2'd3, fresh_word(t, ep.index), 0, 0));
      a.aq = 1'b0;
      a.rl = 1'b0;
      close_episode(ep);
    endfunction

    function void watch_sc_after_lr();
      nas_op          lr;
      nas_inst        x;
      int             t;
      lr = ep.op["LR"];
      t  = lr.thread;
      x  = lr.last_inst;

      // the LR's first request, answered with a miss, is flushed in the next cycle
      if (!ep.seen("flush_req") && x != null && !x.flushed)
        for (int p = 0; p < PIPES; p++) begin
          nas_l1_req r;
          int        n;
          n = l1.ld_hist[p].size();
          if (n == 0) continue;
          r = l1.ld_hist[p][n-1];
          if (r.at != cycle || int'(r.thread) != t || r.word != {lr.addr[55:3], 3'b000}) continue;
          if (r.status != ST_MISS) begin
            count("scenario_sc_lr_not_missed");
            ep.at["flush_req"] = NEVER;
            return;
          end
          rob.req_flush_thread     = t;
          rob.req_flush_tag        = lr.tag;
          rob.truncate_on_flush[t] = 1'b1;
          ep.at["flush_req"]       = cycle;
        end

      // the thread goes on with an SC of the LR's word
      if (ep.seen("flush_req") && ep.get("flush_req") != NEVER && !ep.seen("sc_added") &&
          x != null && x.flushed) begin
        nas_atomic_op a;
        a      = rob.aop_of(env.add(t, KIND_SC, 2'd3, 1'b0, lr.addr, rand64(), next_pc(), 1));
        a.aq   = 1'b0;
        a.rl   = 1'b0;
        ep.op["SC"] = a;
        ep.last[t]  = rob.prog[t].size();
        rob.disp_limit[t] = ep.last[t];
        ep.at["sc_added"] = cycle;
      end

      if (ep.variant == 1 && ep.op.exists("SC") && !ep.seen("inv_plan")) begin
        x = ep.op["SC"].last_inst;
        if (x != null && x.drain_seen) begin
          ep.at["inv_plan"] = x.first_drain_cycle + 4;
          inv_word          = {ep.op["SC"].addr[55:3], 3'b000};
          inv_at            = x.first_drain_cycle + 4;
          inv_armed         = 1'b1;
        end
      end
    endfunction

    function void measure_sc_after_lr();
      nas_atomic_inst sc;
      if (ep.get("flush_req") == NEVER) return;
      if (!ep.op.exists("SC")) begin
        fail($sformatf("episode %0d: the LR was not flushed after its miss", ep.index));
        return;
      end
      sc = rob.ai_of(ep.op["SC"].last_inst);
      if (sc == null || !sc.cmpl_done) begin
        fail($sformatf("episode %0d: the SC was not reported", ep.index));
        return;
      end
      if (ep.variant == 0 && sc.sc_ok && sc.sends >= 2) count("scenario_sc_sent_again_after_fill");
      else if (ep.variant == 1 && !sc.sc_ok && sc.sends == 1)
        count("scenario_sc_failed_in_fill_wait");
      else count($sformatf("scenario_sc_variant_%0d_other_outcome", ep.variant));
    endfunction

    // =========================================================================
    // One load flagged by both searches in one cycle
    // =========================================================================
    // Training is off, so the load L has no predicted store and reads the L1.
    // The older store S0 has its address before L's operand and gets its data
    // after L's writeback, so that its pre-commit search names L. The younger
    // store S1 has its data early and gets its address after L's writeback,
    // so that its resolution search names L. Calibration episodes with one of
    // the two stores measure, per thread, the cycles from the store address
    // and from the store data to the ordering-flush request. The test
    // episodes then send S1's address that difference after S0's data, and
    // up to OFFSET_SPAN cycles either side of it.
    function void build_both_searches();
      for (int t = 0; t < THREADS; t++) begin
        for (int r = 0; r < 2; r++) begin
          both_episode(t, 0, 0, r);
          both_episode(t, 1, 0, r);
        end
        for (int r = 0; r < 2; r++)
          for (int k = -OFFSET_SPAN; k <= OFFSET_SPAN; k++) both_episode(t, 2, k, r);
      end
    endfunction

    // kind 0: S1 alone, 1: S0 alone, 2: both stores
    function void both_episode(int t, int kind, int k, int r);
      nas_episode e;
      bit [63:0]  a;
      a = fresh_word(t, eps.size());
      e = open_episode(k);
      e.at["kind"]   = longint'(kind);
      e.at["thread"] = longint'(t);
      if (kind != 0) void'(put(e, "S0", t, KIND_STORE, 2'd3, a, 0, WITHHELD));
      if (kind != 1) void'(put(e, "S1", t, KIND_STORE, r == 0 ? 2'd3 : 2'd2, a, WITHHELD, 0));
      void'(put(e, "L", t, KIND_LOAD, 2'd3, a, kind == 0 ? 0 : WITHHELD));
      close_episode(e);
    endfunction

    function longint last_lag(longint lags[$]);
      return lags.size() == 0 ? NEVER : lags[lags.size()-1];
    endfunction

    function void watch_both_searches();
      int     t;
      int     kind;
      longint c;
      t    = int'(ep.get("thread"));
      kind = int'(ep.get("kind"));
      case (ep.stage)
        0: begin
          // L's operand once S0's resolution search is behind it
          if (kind != 0 && !ep.seen("load_release") && ep.seen("S0.addr")) begin
            release_addr(ep.op["L"], cycle + 6);
            ep.at["load_release"] = cycle + 6;
          end
          if (!ep.seen("L.wb")) return;
          c = cycle + 2;
          case (kind)
            0: release_addr(ep.op["S1"], c);
            1: release_data(ep.op["S0"], c);
            default: begin
              longint d;
              if (last_lag(lag_addr[t]) == NEVER || last_lag(lag_data[t]) == NEVER) begin
                fail($sformatf("episode %0d: thread %0d has no measured request lag", ep.index, t));
                d = 0;
              end else d = last_lag(lag_data[t]) - last_lag(lag_addr[t]) + longint'(ep.variant);
              release_data(ep.op["S0"], d < 0 ? c - d : c);
              release_addr(ep.op["S1"], d < 0 ? c : c + d);
            end
          endcase
          ep.stage = 1;
        end
        1: if (vif.ordf_valid[t] === 1'b1) begin
          // L executes again only after both stores are reported
          ep.at["ordf"]          = cycle;
          ep.op["L"].op_delay    = WITHHELD;
          ep.stage               = 2;
        end
        2: if ((kind == 0 || ep.seen("S0.cmpl")) && (kind == 1 || ep.seen("S1.cmpl"))) begin
          release_addr(ep.op["L"], cycle + 1);
          ep.stage = 3;
        end
        default: ;
      endcase
    endfunction

    function void measure_both_searches();
      int     t;
      int     kind;
      longint at_addr;
      longint at_data;
      string  tag;
      t    = int'(ep.get("thread"));
      kind = int'(ep.get("kind"));
      tag  = $sformatf("episode %0d (thread %0d, %s) load %s", ep.index, t,
                       pick(kind, "late address", "late data", "both"),
                       ep.op["L"].last_inst.describe());
      if (!ep.seen("ordf")) begin
        fail($sformatf("%s read the L1 before an older store wrote its bytes and no ordering-flush request named it",
                       tag));
        return;
      end
      if (ep.op["L"].named != 1)
        fail($sformatf("%s was named by %0d ordering-flush transfers, expected 1", tag,
                       ep.op["L"].named));
      case (kind)
        0: begin
          lag_addr[t].push_back(ep.get("ordf") - ep.get("S1.addr"));
          count("scenario_both_lag_address");
        end
        1: begin
          lag_data[t].push_back(ep.get("ordf") - ep.get("S0.data"));
          count("scenario_both_lag_data");
        end
        default: begin
          at_addr = ep.get("S1.addr") + last_lag(lag_addr[t]);
          at_data = ep.get("S0.data") + last_lag(lag_data[t]);
          count({"scenario_both_address_after_data_",
                 offset_name(ep.get("S1.addr") - ep.get("S0.data"))});
          if (at_addr == at_data && ep.get("ordf") == at_addr)
            count($sformatf("scenario_both_searches_aligned_t%0d", t));
          else if (ep.get("ordf") != (at_addr < at_data ? at_addr : at_data))
            count("scenario_both_request_off_lag");
        end
      endcase
    endfunction

    // =========================================================================
    // Epoch timer while a load waits
    // =========================================================================
    // Each round clears the predictor with clear-now, which starts the
    // interval, and trains L to wait for S. The test episode then sets
    // EPOCH_INTERVAL so that the timer clears the predictor TIMER_LEAD
    // cycles later, while L waits for S, whose address is held until
    // EPOCH_COUNT shows the clear. A probe episode with S's address late
    // follows: with the predictor cleared, L reads the L1 and is named by an
    // ordering flush.
    //
    // Between test episodes the interval is TIMER_IDLE, which never expires
    // in a run, rather than zero. The design does not count elapsed cycles
    // while the interval is zero, which the specification leaves open, so
    // only a running interval makes the clear-now start it.
    function void build_timer_waiting();
      for (int r = 0; r < 2; r++)
        for (int t = 0; t < THREADS; t++) begin
          nas_episode e;
          train_pair(t);
          clear_predictor(eps[eps.size()-1]);
          train_pair(t);
          e = open_episode(0);
          e.at["thread"] = longint'(t);
          void'(put(e, "S", t, KIND_STORE, 2'd3, walk_word(t, 5), WITHHELD, 0, store_pc(t) + 64'h8));
          void'(put(e, "L", t, KIND_LOAD, 2'd3, walk_word(t, 5), 0, 0, load_pc(t) + 64'h8));
          close_episode(e);
          e = open_episode(1);
          e.at["thread"] = longint'(t);
          void'(put(e, "S", t, KIND_STORE, 2'd3, walk_word(t, 5), 12, 0, store_pc(t) + 64'h8));
          void'(put(e, "L", t, KIND_LOAD, 2'd3, walk_word(t, 5), 0, 0, load_pc(t) + 64'h8));
          close_episode(e);
        end
    endfunction

    // Interval set when the test episode opens
    function void start_timer();
      longint interval;
      interval = cycle + TIMER_LEAD - epoch_start;
      interval_op = regs.write(REG_EPOCH_INTERVAL, 64'(interval));
      ep.at["interval"] = interval;
      ep.at["bump_due"] = epoch_start + interval;
      timer_runs++;
    endfunction

    function void stop_timer();
      interval_op = regs.write(REG_EPOCH_INTERVAL, 64'(TIMER_IDLE));
      poll_op     = null;
      release_addr(ep.op["S"], cycle + 2);
      ep.stage = 1;
    endfunction

    // EPOCH_COUNT is read until it rises. A read accepted in cycle c shows the
    // clears up to cycle c - 2.
    function void watch_timer();
      if (!ep.test_case || ep.variant != 0 || ep.stage != 0) return;
      if (poll_op != null && poll_op.done) begin
        nas_reg_op r;
        r       = poll_op;
        poll_op = null;
        if (!ep.seen("count_base")) ep.at["count_base"] = longint'(r.rdata[31:0]);
        else if (longint'(r.rdata[31:0]) != ep.get("count_base")) begin
          ep.at["bump_lo"]    = ep.get("poll_prev") - 1;
          ep.at["bump_hi"]    = r.at - 2;
          ep.at["count_step"] = longint'(r.rdata[31:0]) - ep.get("count_base");
          stop_timer();
        end
        ep.at["poll_prev"] = r.at;
      end
      if (ep.stage != 0) return;
      if (cycle > ep.get("bump_due") + TIMER_LIMIT) begin
        fail($sformatf("episode %0d: EPOCH_COUNT did not rise by cycle %0d, %0d cycles after the interval of %0d cycles from the clear-now ended",
                       ep.index, cycle, TIMER_LIMIT, ep.get("interval")));
        stop_timer();
        return;
      end
      if (poll_op == null) poll_op = regs.read(REG_EPOCH_COUNT);
    endfunction

    function void measure_timer();
      nas_op  l;
      longint lo;
      longint hi;
      longint due;
      string  tag;
      l   = ep.op["L"];
      tag = $sformatf("episode %0d: thread %0d load %s", ep.index, int'(ep.get("thread")),
                      l.last_inst.describe());
      if (ep.variant == 1) begin
        if (timer_load_named) count("scenario_timer_probe_after_training");
        else if (l.named == 0)
          fail($sformatf("%s, with its store's address 12 cycles late after the epoch timer cleared the predictor, was not named by an ordering flush (the prediction survived the clear)",
                         tag));
        else count("scenario_timer_prediction_cleared");
        return;
      end
      timer_load_named = l.named != 0;
      if (!ep.seen("bump_lo")) return;
      lo  = ep.get("bump_lo");
      hi  = ep.get("bump_hi");
      due = ep.get("bump_due");
      if (ep.get("count_step") != 1)
        fail($sformatf("episode %0d: EPOCH_COUNT rose by %0d at the epoch timer, expected 1",
                       ep.index, ep.get("count_step")));
      count({"scenario_timer_clear_from_due_", offset_name(hi - due)});
      if (hi < due - 2 || lo > due + 2)
        fail($sformatf("episode %0d: the epoch timer cleared the predictor between cycles %0d and %0d, expected in cycle %0d, %0d cycles after the clear-now that started the interval",
                       ep.index, lo, hi, due, ep.get("interval")));
      // L had its operand long enough before the clear to be selected, had
      // it not waited, and made no request before it
      if (ep.seen("L.addr") && ep.get("L.addr") + 4 <= lo && ep.get("L.req") >= lo &&
          ep.get("S.addr") > hi)
        count("scenario_timer_bump_while_waiting");
      if (l.named == 0 && l.last_inst.forwarded) count("scenario_timer_waiting_load_forwarded");
    endfunction

    // =========================================================================
    // Episode flow
    // =========================================================================
    function void next_episode();
      cur++;
      if (cur >= eps.size()) begin
        finish_checks();
        finished = 1'b1;
        ep       = null;
        for (int t = 0; t < THREADS; t++) rob.disp_limit[t] = 1 << 30;
        return;
      end
      ep       = eps[cur];
      ep.start = cycle;
      ep.stage = 0;
      if (test == "sc_after_flushed_lr") start_sc_after_lr();
      for (int t = 0; t < THREADS; t++) rob.disp_limit[t] = ep.first[t];
      clear_op = null;
      pre_op   = null;
      if (ep.seen("pre_clear")) begin
        pre_op = regs.write(REG_CONTROL, env.exp_control[0] ? 64'h3 : 64'h2);
        clears++;
        count("predictor_clear_written");
      end
    endfunction

    function void open_dispatch();
      for (int t = 0; t < THREADS; t++) rob.disp_limit[t] = ep.last[t];
      ep.at["open"] = cycle;
    endfunction

    function void early();
      super.early();
      if (ep == null || test != "clear_in_training") return;
      if (ep.seen("clear_plan") && cycle >= ep.get("clear_plan") && !ep.seen("clear_op")) begin
        ep.at["clear_op"] = 1;
        clear_op = regs.write(REG_CONTROL, 64'h3);
        clears++;
      end
    endfunction

    // Register actions of the episode still waiting for their answer
    function bit registers_busy();
      if (clear_op != null && !clear_op.done) return 1'b1;
      if (interval_op != null && !interval_op.done) return 1'b1;
      return poll_op != null && !poll_op.done;
    endfunction

    function void sample();
      if (test == "fence_sets") begin
        watch_fence_dispatch();
        return;
      end
      after_invalidation();
      if (finished) return;
      if (!started) begin
        if (!regs.idle() || env.checks.size() != 0) return;
        started = 1'b1;
        next_episode();
        return;
      end
      if (ep == null) return;
      if (!ep.seen("open")) begin
        if (pre_op != null && !pre_op.done) return;
        if (pre_op != null) epoch_start = pre_op.at + 1;
        if (test == "sc_after_flushed_lr") l1.force_absent(ep.op["LR"].addr[55:6]);
        if (test == "timer_while_waiting" && ep.test_case && ep.variant == 0) start_timer();
        open_dispatch();
      end
      watch_ops();
      watch_requests();
      case (test)
        "clear_in_training":   watch_training();
        "sc_after_flushed_lr": watch_sc_after_lr();
        "flag_both_searches":  watch_both_searches();
        "timer_while_waiting": watch_timer();
        default: ;
      endcase
      if (ep.seen("clear_plan") && (clear_op == null || !clear_op.done)) return;
      if (inv_armed || registers_busy() ||
          (test == "timer_while_waiting" && ep.test_case && ep.variant == 0 && ep.stage == 0))
        return;
      if (!episode_done()) return;
      if (ep.test_case)
        case (test)
          "clear_in_training":   measure_clear_in_training();
          "sc_after_flushed_lr": measure_sc_after_lr();
          "flag_both_searches":  measure_both_searches();
          "timer_while_waiting": measure_timer();
          default: ;
        endcase
      next_episode();
    endfunction

    // Every clear-now written and one timer clear for each test episode of
    // timer_while_waiting
    function void finish_checks();
      if (test == "timer_while_waiting") void'(regs.write(REG_EPOCH_INTERVAL, 64'h0));
      if (clears + timer_runs != 0)
        env.expect_read(REG_EPOCH_COUNT, 64'hffff_ffff, 64'(clears + timer_runs),
                        "EPOCH_COUNT after the clear-now writes and the epoch timer clears of the test");
    endfunction

    // =========================================================================
    // Requirements
    // =========================================================================
    function void requirements();
      if (test == "fence_sets") begin
        string sets[4] = '{"none", "r", "w", "rw"};
        for (int t = 0; t < THREADS; t++)
          foreach (sets[p])
            foreach (sets[s]) env.need($sformatf("scenario_fence_t%0d_%s_%s", t, sets[p], sets[s]), 1);
        env.need("scenario_fence_group_of_two", 4);
        return;
      end
      if (!finished) fail($sformatf("%0d of %0d episodes ran", cur < 0 ? 0 : cur, eps.size()));
      $display("COVERTEST %s: %0d episodes, %0d predictor clears written", test, eps.size(), clears);
      case (test)
        "clear_in_training": env.need("scenario_clear_in_training_hold", 4);
        "sc_after_flushed_lr": begin
          env.need("scenario_sc_sent_again_after_fill", 2);
          env.need("scenario_sc_failed_in_fill_wait", 2);
        end
        "flag_both_searches": begin
          for (int t = 0; t < THREADS; t++)
            $display("BOTHSEARCH thread %0d: request %s cycles after a store address, %s after store data",
                     t, lag_list(lag_addr[t]), lag_list(lag_data[t]));
          env.need("scenario_both_lag_address", 4);
          env.need("scenario_both_lag_data", 4);
          for (int t = 0; t < THREADS; t++)
            env.need($sformatf("scenario_both_searches_aligned_t%0d", t), 2);
        end
        "timer_while_waiting": begin
          $display("EPOCH  %0d epoch timer clears set while a load waits", timer_runs);
          env.need("scenario_timer_bump_while_waiting", 4);
          env.need("scenario_timer_prediction_cleared", 2);
        end
        default: ;
      endcase
    endfunction

    function string lag_list(longint lags[$]);
      string s;
      if (lags.size() == 0) return "none";
      s = $sformatf("%0d", lags[0]);
      for (int i = 1; i < lags.size(); i++) s = {s, $sformatf(" %0d", lags[i])};
      return s;
    endfunction
  endclass
