// =============================================================================
// nas_tb_cover.svh : directed tests of cover points the other tests miss
// =============================================================================

  // ===========================================================================
  // Tests of FENCE sets and of a predictor clear during a training
  // ===========================================================================
  // fence_sets runs a whole program per thread, with every predecessor and
  // successor set as its FENCEs and some FENCEs in pairs. clear_in_training
  // runs episodes of the walk test flow: a store whose address comes late
  // makes its load violate, and clear-now is written in one of the cycles
  // after the ordering-flush request, while the thread's dispatch is held
  // for the training.
  class nas_cover_cases extends nas_walk;

    // ordering-flush request and dispatch ready of the episode's thread
    longint ordf_at;
    longint ready_at;

    function new(nas_env e);
      super.new(e);
    endfunction

    function bit handles(string name);
      return name inside {"fence_sets", "clear_in_training"};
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
        "clear_in_training": build_clear_in_training();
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
      for (int t = 0; t < THREADS; t++) rob.disp_limit[t] = ep.first[t];
      clear_op = null;
    endfunction

    function void open_dispatch();
      for (int t = 0; t < THREADS; t++) rob.disp_limit[t] = ep.last[t];
      ep.at["open"] = cycle;
    endfunction

    function void early();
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
      if (finished) return;
      if (!started) begin
        if (!regs.idle() || env.checks.size() != 0) return;
        started = 1'b1;
        next_episode();
        return;
      end
      if (ep == null) return;
      if (!ep.seen("open")) open_dispatch();
      watch_ops();
      watch_requests();
      watch_training();
      if (ep.seen("clear_plan") && (clear_op == null || !clear_op.done)) return;
      if (!episode_done()) return;
      measure_clear_in_training();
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
      env.need("scenario_clear_in_training_hold", 4);
    endfunction
  endclass
