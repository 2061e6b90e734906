// =============================================================================
// nas_tb_cover.svh : directed tests of cover points the other tests miss
// =============================================================================

  // ===========================================================================
  // Tests of FENCE sets, a predictor clear during a training and an SC after
  // a flushed LR
  // ===========================================================================
  // fence_sets runs a whole program per thread, with every predecessor and
  // successor set as its FENCEs and some FENCEs in pairs. The other two run
  // episodes of the walk test flow. In clear_in_training a store whose
  // address comes late makes its load violate, and clear-now is written in
  // one of the cycles after the ordering-flush request, while the thread's
  // dispatch is held for the training. In sc_after_flushed_lr an LR misses
  // and is flushed before its fill, and the thread goes on with an SC of the
  // same word, as a core does after a wrong path. The reservation set by the
  // LR's request then holds a line that is absent.
  class nas_cover_cases extends nas_walk;

    // ordering-flush request and dispatch ready of the episode's thread
    longint ordf_at;
    longint ready_at;

    function new(nas_env e);
      super.new(e);
    endfunction

    function bit handles(string name);
      return name inside {"fence_sets", "clear_in_training", "sc_after_flushed_lr"};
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
        default: fail($sformatf("no cover script for %s", test));
      endcase
      for (int t = 0; t < THREADS; t++) rob.disp_limit[t] = 0;
      env.interval_touched = 1'b1;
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
        if (test == "sc_after_flushed_lr") l1.force_absent(ep.op["LR"].addr[55:6]);
        open_dispatch();
      end
      watch_ops();
      watch_requests();
      if (test == "clear_in_training") watch_training();
      else watch_sc_after_lr();
      if (ep.seen("clear_plan") && (clear_op == null || !clear_op.done)) return;
      if (inv_armed) return;
      if (!episode_done()) return;
      if (test == "clear_in_training") measure_clear_in_training();
      else measure_sc_after_lr();
      next_episode();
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
      if (test == "clear_in_training") env.need("scenario_clear_in_training_hold", 4);
      else begin
        env.need("scenario_sc_sent_again_after_fill", 2);
        env.need("scenario_sc_failed_in_fill_wait", 2);
      end
    endfunction
  endclass
