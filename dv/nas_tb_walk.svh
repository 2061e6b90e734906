// =============================================================================
// nas_tb_walk.svh : directed tests of the forwarding walk and ordering corners
// =============================================================================

  // ===========================================================================
  // Episode runner of the walk and ordering tests
  // ===========================================================================
  // The episode flow of the timing tests is reused. An episode may first
  // clear the predictor or read a counter before its ops are dispatched, and
  // may read a counter after it has drained, and the last test adds its
  // episodes while it runs.
  class nas_walk extends nas_directed;
    nas_ref    rf;
    nas_regs   regs;

    // register actions around episodes
    int        clears;
    nas_reg_op pre_op;
    nas_reg_op post_op;
    nas_reg_op clear_op;
    longint    drop_last;
    longint    coh_needed;

    // directed invalidation with a write of another core to one word
    bit        inv_armed;
    longint    inv_at;
    bit [55:0] inv_word;
    bit [49:0] inv_recent[$];
    int        inv_permille;

    // forced answers to the L1 request of the next cycle
    longint    replay_at;

    // predictor index search of train_after_epoch
    int        phase;
    int        probe_k;
    int        probe_m;
    int        found_k;
    int        found_m;
    int        probe_steps;

    function new(nas_env e);
      super.new(e);
      rf   = e.rf;
      regs = e.regs;
    endfunction

    function bit handles(string name);
      return name inside {"fp1_forward", "fp1_partial", "fp1_search_window",
                          "violations_both_threads", "walk_clear_flush", "flush_at_resolution",
                          "clear_while_waiting", "inval_older_replay", "two_thread_same_word",
                          "ack_cycle_load", "train_after_epoch", "warm_data_first"};
    endfunction

    // =========================================================================
    // Setup
    // =========================================================================
    function void setup(string name);
      super.setup(name);
      knobs.pct_remote   = 0;
      knobs.pct_inv_drain = 0;
      replay_at          = -1;
      found_k            = -1;
      found_m            = -1;
      if (test == "violations_both_threads") begin
        knobs.pct_ordf_ready   = 100;
        knobs.answer_delay_max = 1;
      end
    endfunction

    function bit training_disabled();
      return test inside {"flush_at_resolution", "inval_older_replay", "two_thread_same_word",
                          "ack_cycle_load"};
    endfunction

    function void build();
      eps.delete();
      cur      = -1;
      ep       = null;
      started  = 1'b0;
      finished = 1'b0;
      pc_next  = 64'h0000_0000_8018_0000;
      case (test)
        "fp1_forward":             build_fp1_forward();
        "fp1_partial":             build_fp1_partial();
        "fp1_search_window":       build_fp1_search();
        "violations_both_threads": build_violations();
        "walk_clear_flush":        build_clear_flush();
        "flush_at_resolution":     build_flush_resolution();
        "clear_while_waiting":     build_clear_waiting();
        "inval_older_replay":      build_inval_replay();
        "two_thread_same_word":    build_two_thread();
        "ack_cycle_load":          build_ack_cycle();
        "train_after_epoch":       phase = 0;
        "warm_data_first":         build_warm_data_first();
        default: fail($sformatf("no walk script for %s", test));
      endcase
      for (int t = 0; t < THREADS; t++) rob.disp_limit[t] = 0;
      if (training_disabled()) begin
        void'(regs.write(REG_CONTROL, 64'h0));
        env.exp_control = 64'h0;
      end
      if (test inside {"violations_both_threads", "walk_clear_flush", "clear_while_waiting",
                       "train_after_epoch"})
        env.interval_touched = 1'b1;
    endfunction

    // =========================================================================
    // Program helpers
    // =========================================================================
    function bit [63:0] store_pc(int t);
      return 64'h0000_0000_8020_0000 + 64'(t) * 64'h0040_0000;
    endfunction

    function bit [63:0] load_pc(int t);
      return store_pc(t) + 64'h40;
    endfunction

    function bit [63:0] walk_word(int t, int k);
      return word_of(t, 10 + k / 8, k);
    endfunction

    // A fresh line of the thread for each episode
    function bit [63:0] fresh_word(int t, int k);
      return env.line_base(1'b0, t, 16 + eps.size() % 40) + 64'(k % 8) * 8;
    endfunction

    // Two episodes that teach the load at load_pc its two predicted stores:
    // the older store late at the load's word (distance 1), then the younger
    // one (distance 0). Both stores come from one store PC.
    function void train_walk(int t);
      nas_episode e;
      e = open_episode(-1, 1'b0);
      void'(put(e, "SA", t, KIND_STORE, 2'd3, walk_word(t, 0), 12, 0, store_pc(t)));
      void'(put(e, "SB", t, KIND_STORE, 2'd3, walk_word(t, 1), 0, 0, store_pc(t)));
      void'(put(e, "L", t, KIND_LOAD, 2'd3, walk_word(t, 0), 0, 0, load_pc(t)));
      close_episode(e);
      e = open_episode(-1, 1'b0);
      void'(put(e, "SA", t, KIND_STORE, 2'd3, walk_word(t, 1), 0, 0, store_pc(t)));
      void'(put(e, "SB", t, KIND_STORE, 2'd3, walk_word(t, 0), 12, 0, store_pc(t)));
      void'(put(e, "L", t, KIND_LOAD, 2'd3, walk_word(t, 0), 0, 0, load_pc(t)));
      close_episode(e);
    endfunction

    // Loads of the other thread ready around the load's select
    function void fillers(nas_episode e, int u, int n);
      for (int i = 0; i < n; i++)
        void'(put(e, $sformatf("F%0d", i), u, KIND_LOAD, 2'd3, word_of(u, 20 + i, i),
                  draw(0, 5)));
    endfunction

    // One of a few names. A conditional between string literals of
    // different lengths would pad the shorter one in one of the simulators.
    function string pick(int i, string a, string b, string c = "", string d = "");
      case (i)
        0:       return a;
        1:       return b;
        2:       return c;
        default: return d;
      endcase
    endfunction

    function void clear_predictor(nas_episode e);
      e.at["pre_clear"] = 1;
    endfunction

    // =========================================================================
    // Episode flow
    // =========================================================================
    function void next_episode();
      cur++;
      if (test == "train_after_epoch" && cur >= eps.size()) extend_epoch();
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
      pre_op = null;
      if (ep.seen("pre_clear")) begin
        pre_op = regs.write(REG_CONTROL, env.exp_control[0] ? 64'h3 : 64'h2);
        clears++;
        count("predictor_clear_written");
      end
      if (test == "violations_both_threads" && ep.test_case) l1.dr_hold = 1'b1;
    endfunction

    function void open_dispatch();
      for (int t = 0; t < THREADS; t++) rob.disp_limit[t] = ep.last[t];
      ep.at["open"] = cycle;
      if (ep.test_case && (test inside {"fp1_forward", "fp1_search_window", "walk_clear_flush"} ||
                           test == "train_after_epoch" && ep.variant == 0))
        rob.hold_commit[ep.op["L"].thread] = 1'b1;
      if (test == "two_thread_same_word") l1.dr_hold = ep.variant != 5;
      if (test == "ack_cycle_load") begin
        l1.dr_hold                             = 1'b1;
        rob.hold_commit[1 - ep.op["L"].thread] = 1'b1;
      end
      if (ep.test_case && test == "fp1_partial") rob.hold_commit[ep.op["L"].thread] = 1'b1;
    endfunction

    function void early();
      if (inv_armed && cycle == inv_at) begin
        inv_recent   = l1.recent;
        inv_permille = knobs.permille_inv;
        l1.recent.delete();
        l1.recent.push_back(inv_word[55:6]);
        knobs.permille_inv = 1000;
      end
      if (ep == null) return;
      case (test)
        "walk_clear_flush", "clear_while_waiting":
          if (ep.seen("clear_plan") && cycle == ep.get("clear_plan") && !ep.seen("clear_op")) begin
            ep.at["clear_op"] = 1;
            clear_op = regs.write(REG_CONTROL, 64'h3);
            clears++;
          end
        "two_thread_same_word", "ack_cycle_load":
          if (ep.seen("accept_plan") && cycle == ep.get("accept_plan")) l1.dr_hold = 1'b0;
        default: ;
      endcase
    endfunction

    // The directed invalidation is taken back after the L1 model drove it.
    // The other core's write goes to the whole word, seen by load requests
    // after this cycle.
    function void after_invalidation();
      if (!inv_armed || cycle != inv_at) return;
      inv_armed          = 1'b0;
      knobs.permille_inv = inv_permille;
      l1.recent          = inv_recent;
      if (!l1.drv_inv || l1.drv_inv_line != inv_word[55:6]) begin
        fail($sformatf("directed invalidation of line %h was not driven", inv_word[55:6]));
        return;
      end
      for (int k = 0; k < 8; k++) begin
        l1.mem[inv_word+56'(k)]       = 8'($urandom());
        l1.mem_stamp[inv_word+56'(k)] = l1.next_stamp;
        l1.remote[inv_word+56'(k)]    = 1'b1;
      end
      l1.next_stamp++;
      count("directed_invalidation");
    endfunction

    function void sample();
      if (replay_at >= 0 && cycle >= replay_at) begin
        knobs.pct_ld_replay = 0;
        replay_at           = -1;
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
        open_dispatch();
      end
      watch_ops();
      watch_requests();
      watch_writebacks();
      case (test)
        "fp1_forward", "walk_clear_flush", "train_after_epoch": watch_hold();
        "fp1_partial":             watch_partial();
        "fp1_search_window":       watch_search();
        "violations_both_threads": watch_violations();
        "flush_at_resolution":     watch_flush_resolution();
        "clear_while_waiting":     watch_clear_waiting();
        "inval_older_replay":      watch_inval_replay();
        "two_thread_same_word":    watch_two_thread();
        "ack_cycle_load":          watch_ack_cycle();
        "warm_data_first":         watch_warm_data_first();
        default: ;
      endcase
      if (test == "walk_clear_flush") watch_clear_flush();
      if (!episode_done()) return;
      if (!ep.seen("post")) begin
        ep.at["post"] = cycle;
        post_op       = null;
        if (test == "train_after_epoch" && ep.seen("read_drops"))
          post_op = regs.read(REG_CNT_TRAIN_DROP);
      end
      if (post_op != null && !post_op.done) return;
      measure();
      next_episode();
    endfunction

    // The final execution of each load: first select, pipe and whether a
    // second predicted store was compared
    function void watch_writebacks();
      foreach (ep.op[name]) begin
        nas_inst x;
        x = ep.op[name].last_inst;
        if (x == null || !x.is_load() || !x.wb_done || x.wb_cycle != cycle || x.wb_trap) continue;
        if (!rf.exec_sel.exists(x.serial)) continue;
        ep.at[{name, ".sel"}]    = rf.exec_sel[x.serial];
        ep.at[{name, ".second"}] = longint'(rf.exec_second[x.serial]);
        ep.at[{name, ".pipe"}]   = longint'(x.wb_pipe);
        ep.at[{name, ".wbx"}]    = x.wb_cycle;
        ep.mark({name, ".sel1"}, rf.exec_sel[x.serial]);
      end
    endfunction

    // Commits wait until the load has written back, so that its stores are
    // still undrained at its request.
    function void watch_hold();
      int      t;
      nas_inst x;
      if (!ep.test_case || !ep.op.exists("L")) return;
      t = ep.op["L"].thread;
      if (!rob.hold_commit[t]) return;
      x = ep.op["L"].last_inst;
      if ((x != null && x.wb_done && !x.flushed) || cycle >= ep.get("open") + 100)
        rob.hold_commit[t] = 1'b0;
    endfunction

    // =========================================================================
    // Checks of one load's execution
    // =========================================================================
    function int walks(int p, longint from, longint to);
      int n;
      n = 0;
      for (longint c = from; c <= to; c++) if (rf.walk_at[p].exists(c)) n++;
      return n;
    endfunction

    function int hints(int p, longint from, longint to);
      int n;
      n = 0;
      for (longint c = from; c <= to; c++) if (rf.hint_at[p].exists(c)) n++;
      return n;
    endfunction

    // kind 0: forward from the second predicted store, 1: hit after a
    // second-store comparison, 2: forward from the first predicted store
    // while a second one exists, 3: forward from the only predicted store
    function bit check_walk(string name, int kind, string what);
      nas_op   o;
      nas_inst x;
      longint  s;
      longint  w;
      int      p;
      int      n;
      string   tag;
      o   = ep.op[name];
      x   = o.last_inst;
      tag = $sformatf("episode %0d (%s) load %s", ep.index, what, x.describe());
      if (o.named != 0) begin
        fail($sformatf("%s was named by an ordering flush", tag));
        return 1'b0;
      end
      if (!ep.seen({name, ".sel"})) begin
        fail($sformatf("%s has no measured execution", tag));
        return 1'b0;
      end
      s = ep.get({name, ".sel"});
      w = ep.get({name, ".wbx"});
      p = int'(ep.get({name, ".pipe"}));
      n = walks(p, s + 1, w);

      // A load may wait for checked, undrained stores of its thread that may
      // write its word, and the forwarding rules do not hold across the wait.
      if (s > ep.get({name, ".req"}) - 1 && rf.ack_between(o.thread, ep.get({name, ".req"}) - 1, s))
      begin
        count("scenario_walk_drain_wait");
        return 1'b0;
      end

      if (kind != 3 && rf.sel_at[p].exists(s + 1))
        fail($sformatf("%s: pipe %0d selected a load in the cycle after the select of a load with a second predicted store",
                       tag, p));
      case (kind)
        0: begin
          if (!x.forwarded) begin
            longint s1;
            s1 = ep.get({name, ".req"}) - 1;
            fail($sformatf("%s did not forward from its second predicted store: first select in cycle %0d, %0d second-store comparisons in the four cycles after it, value written back in cycle %0d from a select in cycle %0d",
                           tag, s1, walks(0, s1 + 1, s1 + 4) + walks(1, s1 + 1, s1 + 4), w, s));
            return 1'b0;
          end
          if (w - s != 5)
            fail($sformatf("%s forwarded from its second predicted store %0d cycles after its select (specified 5)",
                           tag, w - s));
          if (n != 1)
            fail($sformatf("%s: %0d second-store comparisons on pipe %0d between select and writeback, expected 1",
                           tag, n, p));
        end
        1: begin
          if (x.forwarded) fail($sformatf("%s forwarded, expected the L1 value", tag));
          if (w - s != 4)
            fail($sformatf("%s hit and wrote back %0d cycles after its select (specified 4)", tag,
                           w - s));
          if (n != 1)
            fail($sformatf("%s: %0d second-store comparisons on pipe %0d between select and writeback, expected 1",
                           tag, n, p));
        end
        default: begin
          if (!x.forwarded) fail($sformatf("%s did not forward from its first predicted store", tag));
          if (kind == 3 && rf.sel_at[p].exists(s + 1)) count("scenario_walk_pipe_selects_after_single");
          if (w - s != 4)
            fail($sformatf("%s forwarded from its first predicted store %0d cycles after its select (specified 4)",
                           tag, w - s));
          if (n != 0)
            fail($sformatf("%s: %0d second-store comparisons after a matching first predicted store",
                           tag, n));
        end
      endcase
      if (rf.sel_at[1-p].exists(s + 1)) count("scenario_walk_other_pipe_selects");
      return 1'b1;
    endfunction

    // =========================================================================
    // Forward from the second predicted store
    // =========================================================================
    // After training, SA (older) and SB (younger) come from one store PC and
    // the load reads SA's word: SB is the first predicted store at another
    // word, or at other bytes of the word, and SA is the second. Variants 3
    // and 4 put neither store on the load, or SB on it. Loads of the other
    // thread are ready around the select.
    function void walk_episode(int t, int v, int filler_n);
      nas_episode e;
      bit [63:0]  x;
      bit [63:0]  y;
      x = walk_word(t, 0);
      y = walk_word(t, 1);
      e = open_episode(v);
      case (v)
        0: begin
          void'(put(e, "SA", t, KIND_STORE, 2'd3, x, 0, 0, store_pc(t)));
          void'(put(e, "SB", t, KIND_STORE, 2'd3, y, 0, 0, store_pc(t)));
          void'(put(e, "L", t, KIND_LOAD, 2'd3, x, 0, 0, load_pc(t)));
        end
        1: begin
          void'(put(e, "SA", t, KIND_STORE, 2'd3, x, 0, 0, store_pc(t)));
          void'(put(e, "SB", t, KIND_STORE, 2'd2, x + 64'd4, 0, 0, store_pc(t)));
          void'(put(e, "L", t, KIND_LOAD, 2'd2, x, 0, 0, load_pc(t)));
        end
        2: begin
          void'(put(e, "SA", t, KIND_STORE, 2'd3, x, 0, 0, store_pc(t)));
          void'(put(e, "SB", t, KIND_STORE, 2'd3, y, 0, 0, store_pc(t)));
          void'(put(e, "L", t, KIND_LOAD, 2'd1, x + 64'd2, 0, 0, load_pc(t)));
        end
        3: begin
          void'(put(e, "SA", t, KIND_STORE, 2'd3, walk_word(t, 2), 0, 0, store_pc(t)));
          void'(put(e, "SB", t, KIND_STORE, 2'd3, y, 0, 0, store_pc(t)));
          void'(put(e, "L", t, KIND_LOAD, 2'd3, x, 0, 0, load_pc(t)));
        end
        default: begin
          void'(put(e, "SA", t, KIND_STORE, 2'd3, y, 0, 0, store_pc(t)));
          void'(put(e, "SB", t, KIND_STORE, 2'd3, x, 0, 0, store_pc(t)));
          void'(put(e, "L", t, KIND_LOAD, 2'd3, x, 0, 0, load_pc(t)));
        end
      endcase
      fillers(e, 1 - t, filler_n);
      close_episode(e);
    endfunction

    function void build_fp1_forward();
      for (int t = 0; t < THREADS; t++) begin
        train_walk(t);
        train_walk(t);
        for (int r = 0; r < 4; r++)
          for (int v = 0; v < 5; v++) walk_episode(t, v, 3);
      end
    endfunction

    function void measure_fp1_forward();
      string what;
      what = $sformatf("variant %0d", ep.variant);
      if (!check_walk("L", ep.variant <= 2 ? 0 : ep.variant == 3 ? 1 : 2, what)) return;
      count($sformatf("scenario_walk_variant_%0d", ep.variant));
    endfunction

    // =========================================================================
    // Second predicted store partly over the load
    // =========================================================================
    // SA writes half or a quarter of the load's bytes. The load must wait
    // for SA to drain and then read the L1, with no ordering flush. Commits
    // wait until the load's first L1 request.
    function void build_fp1_partial();
      for (int t = 0; t < THREADS; t++) begin
        train_walk(t);
        train_walk(t);
        for (int r = 0; r < 4; r++)
          for (int v = 0; v < 3; v++) begin
            nas_episode e;
            bit [63:0]  x;
            x = walk_word(t, 0);
            e = open_episode(v);
            case (v)
              0: void'(put(e, "SA", t, KIND_STORE, 2'd2, x, 0, 0, store_pc(t)));
              1: void'(put(e, "SA", t, KIND_STORE, 2'd2, x + 64'd4, 0, 0, store_pc(t)));
              default: void'(put(e, "SA", t, KIND_STORE, 2'd1, x + 64'd2, 0, 0, store_pc(t)));
            endcase
            void'(put(e, "SB", t, KIND_STORE, 2'd3, walk_word(t, 1), 0, 0, store_pc(t)));
            void'(put(e, "L", t, KIND_LOAD, v == 2 ? 2'd2 : 2'd3, x, 0, 0, load_pc(t)));
            close_episode(e);
          end
      end
    endfunction

    function void watch_partial();
      int t;
      if (!ep.test_case) return;
      t = ep.op["L"].thread;
      if (rob.hold_commit[t] &&
          ((ep.seen("L.req") && cycle >= ep.get("L.req") + 2) || cycle >= ep.get("open") + 100))
        rob.hold_commit[t] = 1'b0;
    endfunction

    function void measure_fp1_partial();
      nas_inst x;
      longint  s1;
      int      p;
      string   tag;
      x   = ep.op["L"].last_inst;
      tag = $sformatf("episode %0d (variant %0d) load %s", ep.index, ep.variant, x.describe());
      if (ep.op["L"].named != 0) begin
        fail($sformatf("%s was named by an ordering flush, expected a wait for its partly overlapping second predicted store",
                       tag));
        return;
      end
      if (!ep.seen("L.req") || !ep.seen("SA.ack") || !ep.seen("L.sel")) return;
      if (ep.get("L.req") >= ep.get("SA.ack")) return;
      if (ep.get("L.sel") < ep.get("SA.ack"))
        fail($sformatf("%s wrote back from an execution selected in cycle %0d, before its partly overlapping store %s was acknowledged (cycle %0d)",
                       tag, ep.get("L.sel"), ep.op["SA"].last_inst.describe(), ep.get("SA.ack")));
      s1 = ep.get("L.req") - 1;
      p  = -1;
      for (int q = 0; q < PIPES; q++) if (rf.sel_at[q].exists(s1) && p < 0) p = q;
      if (p >= 0 && walks(0, s1 + 2, s1 + 4) + walks(1, s1 + 2, s1 + 4) == 0)
        fail($sformatf("%s: no second-store comparison after its first select (cycle %0d)", tag, s1));
      count($sformatf("scenario_partial_wait_variant_%0d", ep.variant));
    endfunction

    // =========================================================================
    // Search of the second predicted store around the load's select
    // =========================================================================
    // Part A: SA's data comes first and its address last, and the load's
    // operand comes from six cycles before to six after that address, so
    // that SA's resolution search falls in each cycle around the select.
    // Part B: an older store S0 that no prediction names gets its data
    // around the load's operand, so that SA's
    // pre-commit search waits for S0's and falls in each cycle around the
    // load's access. S0's data comes from nine cycles before to three after
    // the load's operand, because a store is reported several cycles after
    // it completes. The load must forward from SA with no ordering flush.
    function void build_fp1_search();
      int offsets[10] = '{-6, -3, -2, -1, 0, 1, 2, 3, 4, 6};
      for (int t = 0; t < THREADS; t++) begin
        train_walk(t);
        train_walk(t);
        for (int r = 0; r < 2; r++) begin
          foreach (offsets[i]) begin
            nas_episode e;
            e = open_episode(offsets[i]);
            e.at["part"] = 0;
            void'(put(e, "SA", t, KIND_STORE, 2'd3, walk_word(t, 0), WITHHELD, 0, store_pc(t)));
            void'(put(e, "SB", t, KIND_STORE, 2'd3, walk_word(t, 1), 0, 0, store_pc(t)));
            void'(put(e, "L", t, KIND_LOAD, 2'd3, walk_word(t, 0), WITHHELD, 0, load_pc(t)));
            close_episode(e);
          end
          for (int d = 0; d <= 12; d++) begin
            nas_episode e;
            e = open_episode(d);
            e.at["part"] = 1;
            void'(put(e, "S0", t, KIND_STORE, 2'd3, walk_word(t, 3), 0, WITHHELD, next_pc()));
            void'(put(e, "SA", t, KIND_STORE, 2'd3, walk_word(t, 0), 0, 0, store_pc(t)));
            void'(put(e, "SB", t, KIND_STORE, 2'd3, walk_word(t, 1), 0, 0, store_pc(t)));
            void'(put(e, "L", t, KIND_LOAD, 2'd3, walk_word(t, 0), WITHHELD, 0, load_pc(t)));
            close_episode(e);
          end
        end
      end
    endfunction

    function void watch_search();
      watch_hold();
      if (!ep.test_case || ep.stage != 0) return;
      if (ep.get("part") == 0) begin
        if (!ep.seen("L.acc") || !ep.seen("SA.acc") || !ep.seen("SB.data") ||
            !ep.seen("SA.data") || !ep.seen("SB.addr"))
          return;
        release_addr(ep.op["SA"], cycle + 8);
        release_addr(ep.op["L"], cycle + 8 + longint'(ep.variant));
        ep.stage = 1;
      end else begin
        // SA and SB cannot be reported before S0, so their operands are
        // waited for instead
        if (!ep.seen("L.acc") || !ep.seen("SA.addr") || !ep.seen("SA.data") ||
            !ep.seen("SB.addr") || !ep.seen("SB.data") || !ep.seen("S0.addr"))
          return;
        release_addr(ep.op["L"], cycle + 10);
        release_data(ep.op["S0"], cycle + 1 + longint'(ep.variant));
        ep.stage = 1;
      end
    endfunction

    function void measure_fp1_search();
      if (!check_walk("L", 0, pick(int'(ep.get("part")), "address sweep", "report sweep"))) return;
      if (ep.get("part") == 0) begin
        count({"scenario_second_address_to_select_",
               offset_name(ep.get("L.sel") - ep.get("SA.addr"))});
        if (ep.get("L.sel") - ep.get("SA.addr") <= 4) count("scenario_second_address_close");
      end
      else if (ep.seen("SA.cmpl") && ep.seen("L.req"))
        count({"scenario_second_report_after_request_",
               offset_name(ep.get("SA.cmpl") - ep.get("L.req"))});
    endfunction

    // =========================================================================
    // Violations of both threads in adjacent cycles
    // =========================================================================
    // Each thread runs S L to a word of its own with the predictor cleared.
    // Both loads read the L1 first. The stores' addresses then come one to
    // three cycles apart, either thread first, and the ROB commits whatever
    // it may at once. The drain port is held until both loads executed
    // again, which must forward from their stores.
    function void build_violations();
      for (int i = 0; i < 24; i++) begin
        nas_episode e;
        int         first;
        first = (i / 3) % 2;
        e     = open_episode(i % 3 + 1);
        e.at["first"] = longint'(first);
        clear_predictor(e);
        for (int t = 0; t < THREADS; t++) begin
          bit [63:0] a;
          a = fresh_word(t, i);
          void'(put(e, $sformatf("S%0d", t), t, KIND_STORE, 2'd3, a, WITHHELD, 0,
                    store_pc(t) + 64'h100));
          void'(put(e, $sformatf("L%0d", t), t, KIND_LOAD, 2'd3, a, 0, 0, load_pc(t) + 64'h100));
          void'(put(e, $sformatf("Y%0d", t), t, KIND_LOAD, 2'd3, fresh_word(t, i + 3), 0));
        end
        close_episode(e);
      end
    endfunction

    function void watch_violations();
      case (ep.stage)
        0: if (ep.seen("L0.wb") && ep.seen("L1.wb")) begin
          int f;
          f = int'(ep.get("first"));
          release_addr(ep.op[$sformatf("S%0d", f)], cycle + 2);
          release_addr(ep.op[$sformatf("S%0d", 1 - f)], cycle + 2 + longint'(ep.variant));
          ep.stage = 1;
        end
        1: begin
          bit done;
          done = 1'b1;
          for (int t = 0; t < THREADS; t++) begin
            nas_op o;
            o = ep.op[$sformatf("L%0d", t)];
            if (o.named == 0 || o.last_inst == null || !o.last_inst.wb_done ||
                o.last_inst.wb_cycle < ep.get($sformatf("S%0d.addr", t)))
              done = 1'b0;
          end
          if (done || cycle >= ep.start + 300) begin
            l1.dr_hold = 1'b0;
            ep.stage   = 2;
          end
        end
        default: ;
      endcase
    endfunction

    function void measure_violations();
      longint gap;
      for (int t = 0; t < THREADS; t++) begin
        nas_op   o;
        nas_inst x;
        o = ep.op[$sformatf("L%0d", t)];
        x = o.last_inst;
        if (o.named != 1)
          fail($sformatf("episode %0d: load %s was named by %0d ordering flushes, expected 1",
                         ep.index, x.describe(), o.named));
        else if (!x.forwarded)
          fail($sformatf("episode %0d: the re-executed load %s did not forward from its store",
                         ep.index, x.describe()));
      end
      gap = ep.get("S1.addr") - ep.get("S0.addr");
      if (gap < 0) gap = -gap;
      count($sformatf("scenario_violations_%0d_apart", gap));
    endfunction

    // =========================================================================
    // Predictor clear and flush during a walk
    // =========================================================================
    // Thread 0 runs the walk case with a younger load Y of its own and a
    // load Z of thread 1, both with late operands. In the cycle 1 to 5 after
    // the load's select, CONTROL clear-now is accepted, or the ROB flushes
    // the load itself, Y, or Z. The predictor is trained again after each
    // clear.
    function void build_clear_flush();
      train_walk(0);
      train_walk(0);
      for (int kind = 0; kind < 4; kind++)
        for (int d = 1; d <= 5; d++)
          for (int r = 0; r < 2; r++) begin
            nas_episode e;
            e = open_episode(d);
            e.at["kind"] = longint'(kind);
            void'(put(e, "SA", 0, KIND_STORE, 2'd3, walk_word(0, 0), 0, 0, store_pc(0)));
            void'(put(e, "SB", 0, KIND_STORE, 2'd3, walk_word(0, 1), 0, 0, store_pc(0)));
            void'(put(e, "L", 0, KIND_LOAD, 2'd3, walk_word(0, 0), 0, 0, load_pc(0)));
            void'(put(e, "Y", 0, KIND_LOAD, 2'd3, walk_word(0, 4), 20));
            void'(put(e, "Z", 1, KIND_LOAD, 2'd3, word_of(1, 20, 0), 20));
            close_episode(e);
            if (kind == 0) begin
              train_walk(0);
              train_walk(0);
            end
          end
    endfunction

    function void watch_clear_flush();
      nas_inst x;
      if (!ep.test_case) return;
      x = ep.op["L"].last_inst;
      if (ep.stage == 0 && x != null && x.op_sent && x.op_cycle < cycle && vif.obs_sel != 2'b00 &&
          !ep.seen("L.req")) begin
        ep.at["walk_sel"] = cycle;
        ep.stage          = 1;
        if (ep.get("kind") == 0) ep.at["clear_plan"] = cycle + longint'(ep.variant);
      end
      if (ep.stage == 1 && ep.get("kind") != 0 &&
          cycle == ep.get("walk_sel") + longint'(ep.variant) - 1) begin
        string   victim;
        nas_inst v;
        victim = ep.get("kind") == 1 ? "L" : ep.get("kind") == 2 ? "Y" : "Z";
        v      = ep.op[victim].last_inst;
        if (v != null && !v.flushed && !v.committed) begin
          rob.req_flush_thread = v.op.thread;
          rob.req_flush_tag    = v.op.tag;
          ep.at["flush_at"]    = cycle + 1;
        end
        ep.stage = 2;
      end
    endfunction

    function void measure_clear_flush();
      string what;
      // A load flushed in the cycle of its L1 request has no request of its own
      if (!ep.seen("walk_sel")) return;
      if (ep.get("L.req") != ep.get("walk_sel") + 1 &&
          !(ep.get("kind") == 1 && ep.get("flush_at") == ep.get("walk_sel") + 1))
        return;
      what = $sformatf("%s at select + %0d",
                       pick(int'(ep.get("kind")), "clear", "flush of the load",
                            "flush of a younger load", "flush of the other thread"), ep.variant);
      case (int'(ep.get("kind")))
        0: begin
          if (clear_op == null || clear_op.at != ep.get("clear_plan")) return;
          if (ep.op["L"].last_inst.forwarded && ep.op["L"].named == 0)
            count("scenario_clear_walk_forwarded");
          count($sformatf("scenario_clear_walk_%0d", ep.variant));
        end
        1: begin
          if (!ep.seen("flush_at")) return;
          if (!check_walk("L", 0, what)) return;
          count($sformatf("scenario_flush_load_walk_%0d", ep.variant));
        end
        default: begin
          if (!ep.seen("flush_at")) return;
          if (!check_walk("L", 0, what)) return;
          count($sformatf("scenario_flush_%s_walk_%0d",
                          pick(int'(ep.get("kind")) - 2, "younger", "other"), ep.variant));
        end
      endcase
    endfunction

    // =========================================================================
    // Flush in the cycle of a violating store's resolution
    // =========================================================================
    // S L Y of thread 0 and Z of thread 1 with training off. L reads the L1
    // first, then S's address comes and a flush is presented 0 to 6 cycles
    // later: of L, of the younger Y, of thread 1, or of S and all after it.
    function void build_flush_resolution();
      for (int kind = 0; kind < 4; kind++)
        for (int d = 0; d <= 6; d++)
          for (int r = 0; r < 2; r++) begin
            nas_episode e;
            bit [63:0]  a;
            e = open_episode(d);
            e.at["kind"] = longint'(kind);
            a = fresh_word(0, d + r);
            void'(put(e, "S", 0, KIND_STORE, r == 0 ? 2'd3 : 2'd2, a, WITHHELD, 0));
            void'(put(e, "L", 0, KIND_LOAD, 2'd3, a, 0));
            void'(put(e, "Y", 0, KIND_LOAD, 2'd3, fresh_word(0, d + r + 1), 15));
            void'(put(e, "Z", 1, KIND_LOAD, 2'd3, word_of(1, 21, d), 15));
            close_episode(e);
          end
    endfunction

    function void watch_flush_resolution();
      case (ep.stage)
        0: if (ep.seen("L.wb")) begin
          ep.at["resolve"] = cycle + 3;
          release_addr(ep.op["S"], cycle + 3);
          ep.stage = 1;
        end
        1: if (cycle == ep.get("resolve") + longint'(ep.variant) - 1) begin
          string   victim;
          nas_inst v;
          victim = ep.get("kind") == 0 ? "L" : ep.get("kind") == 1 ? "Y" :
                   ep.get("kind") == 2 ? "Z" : "S";
          v = ep.op[victim].last_inst;
          if (v != null && !v.flushed && !v.committed) begin
            rob.req_flush_thread = v.op.thread;
            rob.req_flush_tag    = v.op.tag;
            ep.at["flush_at"]    = cycle + 1;
          end
          ep.stage = 2;
        end
        default: ;
      endcase
    endfunction

    function void measure_flush_resolution();
      string kinds[4] = '{"load", "younger", "other", "store"};
      if (!ep.seen("flush_at") || ep.get("S.addr") != ep.get("resolve")) return;
      if (ep.get("kind") == 1 || ep.get("kind") == 2) begin
        if (ep.op["L"].named == 0)
          fail($sformatf("episode %0d: %s read the L1 before %s had its address, survived a flush of %s and was not requested",
                         ep.index, ep.op["L"].last_inst.describe(),
                         ep.op["S"].last_inst.describe(), kinds[int'(ep.get("kind"))]));
      end
      count($sformatf("scenario_flush_%s_after_address_%0d", kinds[int'(ep.get("kind"))],
                      ep.get("flush_at") - ep.get("S.addr")));
    endfunction

    // =========================================================================
    // Predictor clear while a load waits in the matrix
    // =========================================================================
    // L is trained to wait for S. S's address is held, and CONTROL clear-now
    // is accepted 1 to 8 cycles after L's dispatch, S's address 4 cycles
    // after the clear. Two episodes train L again after each.
    function void build_clear_waiting();
      for (int k = 0; k < 2; k++) train_pair(0);
      for (int d = 1; d <= 8; d++)
        for (int r = 0; r < 2; r++) begin
          nas_episode e;
          e = open_episode(d);
          void'(put(e, "S", 0, KIND_STORE, 2'd3, walk_word(0, 5), WITHHELD, 0, store_pc(0) + 64'h8));
          void'(put(e, "L", 0, KIND_LOAD, 2'd3, walk_word(0, 5), 0, 0, load_pc(0) + 64'h8));
          close_episode(e);
          for (int k = 0; k < 2; k++) train_pair(0);
        end
    endfunction

    function void train_pair(int t);
      nas_episode e;
      e = open_episode(-1, 1'b0);
      void'(put(e, "S", t, KIND_STORE, 2'd3, walk_word(t, 5), 12, 0, store_pc(t) + 64'h8));
      void'(put(e, "L", t, KIND_LOAD, 2'd3, walk_word(t, 5), 0, 0, load_pc(t) + 64'h8));
      close_episode(e);
    endfunction

    function void watch_clear_waiting();
      if (!ep.test_case) return;
      if (ep.stage == 0 && ep.seen("L.acc")) begin
        ep.at["clear_plan"] = ep.get("L.acc") + longint'(ep.variant);
        ep.stage            = 1;
      end
      if (ep.stage == 1 && ep.seen("clear_op") && clear_op != null && clear_op.done) begin
        release_addr(ep.op["S"], cycle + 4);
        ep.at["clear_at"] = clear_op.at;
        ep.stage          = 2;
      end
    endfunction

    function void measure_clear_waiting();
      if (!ep.seen("clear_at")) return;
      if (ep.seen("L.req") && ep.get("L.req") <= ep.get("clear_at")) return;
      count($sformatf("scenario_clear_while_waiting_%0d", ep.get("clear_at") - ep.get("L.acc")));
      if (ep.get("L.req") > ep.get("S.addr") && ep.op["L"].named == 0 &&
          ep.op["L"].last_inst.forwarded)
        count("scenario_clear_waiting_load_forwarded");
    endfunction

    // =========================================================================
    // Invalidation while an older load replays
    // =========================================================================
    // L0 (older) and L1 to one word with training off. L1 reads the L1
    // first. L0's operand follows, its request is answered with a replay or
    // a miss, and the line is invalidated with a write of another core to
    // the word 0 to 9 cycles after L0's operand. L0 then reads the new
    // value, so L1 must execute again.
    function void build_inval_replay();
      for (int mode = 0; mode < 2; mode++)
        for (int k = 0; k <= 9; k++)
          for (int r = 0; r < 2; r++) begin
            nas_episode e;
            bit [63:0]  a;
            int         word;
            word = (k + 3 * r) % 8;
            e    = open_episode(k);
            e.at["mode"] = longint'(mode);
            a = env.line_base(1'b1, 0, 2 + (k + r) % 3) + 64'(word) * 8;
            void'(put(e, "L0", 0, KIND_LOAD, r == 0 ? 2'd3 : 2'd2, a, WITHHELD));
            void'(put(e, "L1", 0, KIND_LOAD, 2'd3, a, 0));
            close_episode(e);
          end
    endfunction

    function void watch_inval_replay();
      nas_inst x;
      case (ep.stage)
        0: if (ep.seen("L1.wb")) begin
          release_addr(ep.op["L0"], cycle + 2);
          inv_armed = 1'b1;
          inv_at    = cycle + 2 + longint'(ep.variant);
          inv_word  = {ep.op["L0"].addr[55:3], 3'b000};
          ep.at["inv"] = inv_at;
          ep.stage  = 1;
        end
        1: begin
          x = ep.op["L0"].last_inst;
          if (x.op_sent && x.op_cycle < cycle && vif.obs_sel != 2'b00) begin
            if (ep.get("mode") == 0) begin
              knobs.pct_ld_replay = 100;
              replay_at           = cycle + 1;
            end else l1.force_absent(line_of(x.op.addr));
            ep.at["l0_sel"] = cycle;
            ep.stage        = 2;
          end
        end
        default: ;
      endcase
    endfunction

    function void measure_inval_replay();
      if (!ep.seen("L0.req") || ep.get("L0.req") != ep.get("l0_sel") + 1) return;
      count($sformatf("scenario_inval_%s_at_request_%s", pick(int'(ep.get("mode")), "replay", "miss"),
                      offset_name(ep.get("inv") - ep.get("L0.req"))));
      if (ep.op["L1"].named != 0) count("scenario_inval_younger_executed_again");
    endfunction

    // =========================================================================
    // Drain of the other thread between two same-word loads
    // =========================================================================
    // Thread 1 runs L0 L1 to one word and thread 0 a store S to it. S is
    // committed and held on the drain port, L1 reads the L1, S is accepted
    // 0 to 4 cycles after L1's request, and L0 gets its operand 1 or 3
    // cycles after the acceptance. In variant 5 S drains before L1's
    // operand, so no load needs to execute again.
    function void build_two_thread();
      for (int i = 0; i < 36; i++) begin
        nas_episode e;
        bit [63:0]  a;
        int         v;
        v = i % 6;
        e = open_episode(v);
        e.at["late"] = (i / 6) % 2 == 0 ? 1 : 3;
        a = env.line_base(1'b1, 0, 5 + i % 3) + 64'(i % 8) * 8;
        case ((i / 12) % 3)
          0: void'(put(e, "S", 0, KIND_STORE, 2'd3, a, 0));
          1: void'(put(e, "S", 0, KIND_STORE, 2'd2, a + 64'd4, 0));
          default: void'(put(e, "S", 0, KIND_STORE, 2'd1, a, 0));
        endcase
        void'(put(e, "L0", 1, KIND_LOAD, 2'd3, a, WITHHELD));
        void'(put(e, "L1", 1, KIND_LOAD, (i % 4 == 3) ? 2'd2 : 2'd3, a, WITHHELD));
        close_episode(e);
      end
    endfunction

    function void watch_two_thread();
      case (ep.stage)
        0: begin
          if (ep.variant == 5 && ep.seen("S.drain")) begin
            release_addr(ep.op["L1"], cycle + 1);
            release_addr(ep.op["L0"], cycle + 1 + ep.get("late"));
            ep.stage = 9;
          end else if (ep.variant != 5 && vif.l1dr_req_valid === 1'b1 &&
                       vif.l1dr_req_thread === 1'b0) begin
            release_addr(ep.op["L1"], cycle + 1);
            ep.stage = 1;
          end
        end
        1: if (vif.obs_sel != 2'b00 && ep.seen("L1.addr") && !ep.seen("L1.req")) begin
          ep.at["accept_plan"] = cycle + 1 + longint'(ep.variant);
          if (ep.variant == 0) l1.dr_hold = 1'b0;
          ep.stage = 2;
        end
        2: if (ep.seen("S.drain")) begin
          release_addr(ep.op["L0"], cycle + ep.get("late"));
          ep.stage = 3;
        end
        default: ;
      endcase
    endfunction

    function void measure_two_thread();
      if (!ep.seen("L1.req") || !ep.seen("S.drain") || !ep.seen("L0.req")) return;
      if (ep.get("L1.req") <= ep.get("S.drain") && ep.get("L0.req") > ep.get("S.drain") &&
          ep.op["S"].last_inst.acked) begin
        coh_needed++;
        count({"scenario_other_drain_after_request_",
               offset_name(ep.get("S.drain") - ep.get("L1.req"))});
      end else if (ep.variant == 5 && ep.get("L1.req") > ep.get("S.drain"))
        count("scenario_other_drain_before_both");
    endfunction

    // =========================================================================
    // Own store acknowledged in the cycle of the load's request
    // =========================================================================
    // Thread t runs S L to a word with training off, and the other thread a
    // store SX to the word whose every byte differs from S's. S is held on
    // the drain port while SX is committed behind it. S is then accepted in
    // cycle a, SX in a+1, and L's operand is timed so that its first L1
    // request falls from one cycle before to one after S's ack in a+2. At the
    // ack the L1 word already holds SX, and L may return SX's bytes or S's.
    function void build_ack_cycle();
      for (int i = 0; i < 36; i++) begin
        nas_episode e;
        nas_op      own;
        nas_op      other;
        bit [63:0]  a;
        int         t;
        t = i % 2;
        e = open_episode((i / 2) % 3 - 1);
        a = env.line_base(1'b1, 0, 10 + i % 4) + 64'(i % 8) * 8;
        own = put(e, "S", t, KIND_STORE, 2'd3, a, 0);
        case ((i / 6) % 4)
          0: void'(put(e, "L", t, KIND_LOAD, 2'd3, a, WITHHELD));
          1: void'(put(e, "L", t, KIND_LOAD, 2'd2, a, WITHHELD));
          2: void'(put(e, "L", t, KIND_LOAD, 2'd2, a + 64'd4, WITHHELD));
          default: void'(put(e, "L", t, KIND_LOAD, 2'd1, a + 64'd6, WITHHELD));
        endcase
        other      = put(e, "SX", 1 - t, KIND_STORE, 2'd3, a, 0);
        other.data = ~own.data;
        close_episode(e);
      end
    endfunction

    // A load is requested four cycles after its operand. Both holds are
    // let go after 300 cycles, so that a stuck episode ends in its scenario
    // count and not in the watchdog.
    function void watch_ack_cycle();
      int      t;
      nas_inst sx;
      t  = ep.op["L"].thread;
      sx = ep.op["SX"].last_inst;
      if (ep.stage < 2 && cycle >= ep.get("open") + 300) begin
        l1.dr_hold             = 1'b0;
        rob.hold_commit[1 - t] = 1'b0;
        release_addr(ep.op["L"], cycle + 1);
        ep.stage = 2;
      end
      case (ep.stage)
        0: if (vif.l1dr_req_valid === 1'b1 && vif.l1dr_req_thread === 1'(t)) begin
          rob.hold_commit[1 - t] = 1'b0;
          ep.stage               = 1;
        end
        1: if (sx != null && sx.committed && cycle >= sx.commit_cycle + 10) begin
          release_addr(ep.op["L"], cycle + 1);
          ep.at["accept_plan"] = cycle + 3 - longint'(ep.variant);
          ep.stage             = 2;
        end
        default: ;
      endcase
    endfunction

    function void measure_ack_cycle();
      nas_inst   s;
      nas_inst   sx;
      nas_inst   x;
      nas_l1_req r;
      bit [63:0] own;
      bit [63:0] l1v;
      s  = ep.op["S"].last_inst;
      sx = ep.op["SX"].last_inst;
      x  = ep.op["L"].last_inst;
      r  = x.wb_req;
      if (!s.acked || !sx.wrote || r == null) return;
      if (ep.seen("L.req"))
        count({"scenario_ack_cycle_first_request_after_ack_",
               offset_name(ep.get("L.req") - s.ack_cycle)});
      count({"scenario_ack_cycle_request_after_ack_", offset_name(r.at - s.ack_cycle)});
      if (r.at != s.ack_cycle || sx.write_cycle <= s.write_cycle || sx.write_cycle >= r.at) return;

      own = 64'h0;
      l1v = 64'h0;
      for (int k = 0; k < x.op.bytes(); k++) begin
        bit [55:0] b;
        b           = x.op.addr[55:0] + 56'(k);
        own[8*k+:8] = s.op.store_byte(b);
        l1v[8*k+:8] = r.data[8*b[2:0]+:8];
      end
      if (r.status == ST_HIT && x.wb_data == extend_value(l1v, x.op.size, x.op.sign))
        count("scenario_ack_cycle_l1_value");
      else if (x.wb_data == extend_value(own, x.op.size, x.op.sign))
        count("scenario_ack_cycle_store_value");
      else count("scenario_ack_cycle_other_value");
    endfunction

    // =========================================================================
    // Store data before address with a warm prediction
    // =========================================================================
    // L is trained to wait for S. S's data comes 1 to 8 cycles before its
    // address, and L's operand from four cycles before to two after that
    // address. L must forward from S with no ordering flush.
    function void build_warm_data_first();
      for (int t = 0; t < THREADS; t++) begin
        for (int k = 0; k < 2; k++) train_pair(t);
        for (int g = 1; g <= 8; g++)
          for (int d = -4; d <= 2; d += 2) begin
            nas_episode e;
            e = open_episode(g);
            e.at["load_at"] = longint'(d);
            void'(put(e, "S", t, KIND_STORE, 2'd3, walk_word(t, 5), WITHHELD, WITHHELD,
                      store_pc(t) + 64'h8));
            void'(put(e, "L", t, KIND_LOAD, 2'd3, walk_word(t, 5), WITHHELD, 0,
                      load_pc(t) + 64'h8));
            close_episode(e);
          end
      end
    endfunction

    function void watch_warm_data_first();
      if (!ep.test_case || ep.stage != 0 || !ep.seen("S.acc") || !ep.seen("L.acc")) return;
      release_data(ep.op["S"], cycle + 2);
      release_addr(ep.op["S"], cycle + 2 + longint'(ep.variant));
      release_addr(ep.op["L"], cycle + 2 + longint'(ep.variant) + ep.get("load_at"));
      ep.stage = 1;
    endfunction

    function void measure_warm_data_first();
      nas_inst x;
      x = ep.op["L"].last_inst;
      if (ep.op["L"].named != 0 || !x.forwarded) begin
        fail($sformatf("episode %0d: %s, warm, with its store's data %0d cycles before the address, %s",
                       ep.index, x.describe(), ep.variant,
                       pick(ep.op["L"].named != 0 ? 0 : 1, "was named by an ordering flush",
                            "did not forward")));
        return;
      end
      count("scenario_warm_data_first_forwarded");
      if (ep.get("S.data") < ep.get("S.addr") && ep.seen("L.sel"))
        count({"scenario_warm_data_first_select_after_address_",
               offset_name(ep.get("L.sel") - ep.get("S.addr"))});
    endfunction

    // =========================================================================
    // Training after an epoch bump by the other thread
    // =========================================================================
    // The predictor index of a load is not visible, so a pair of load PCs of
    // the two threads that share one is found first: thread 0 trains 32
    // PCs, then thread 1 violates with PC after PC until CNT_TRAIN_DROP
    // rises (a training dropped at an entry of the other thread). After a
    // clear, thread 1 trains its PC and thread 0 violates with its PCs in
    // turn, which names thread 0's PC of the pair.
    //
    // With the pair, thread 0 trains distance 0 at the index, the predictor
    // is cleared, and thread 1 trains distance 1. Thread 1's load must then
    // wait for its distance 1 store only: it is selected before the store at
    // distance 0 has its address and forwards from its first predicted
    // store. Last, thread 0 violates at the index held by thread 1, and its
    // load must still be requested and must not commit its stale value.
    localparam int PROBE_PCS   = 32;
    localparam int PROBE_LIMIT = 400;

    function bit [63:0] probe_pc(int t, int k);
      return 64'h0000_0000_8100_0000 + 64'(t) * 64'h0010_0000 + 64'(k) * 64'h0000_0104;
    endfunction

    function void violation_episode(int t, bit [63:0] pc, bit read_drops, int v = -1);
      nas_episode e;
      bit [63:0]  a;
      e = open_episode(v, 1'b0);
      a = walk_word(t, 6);
      void'(put(e, "S", t, KIND_STORE, 2'd3, a, 12, 0, store_pc(t) + 64'h10));
      void'(put(e, "L", t, KIND_LOAD, 2'd3, a, 0, 0, pc));
      close_episode(e);
      if (read_drops) e.at["read_drops"] = 1;
    endfunction

    // Drop count read after the episode that just ended
    function bit dropped();
      longint n;
      if (post_op == null || !post_op.done) return 1'b0;
      n         = longint'(post_op.rdata);
      post_op   = null;
      if (n > drop_last) begin
        drop_last = n;
        return 1'b1;
      end
      drop_last = n;
      return 1'b0;
    endfunction

    function void extend_epoch();
      bit d;
      d = eps.size() != 0 && eps[eps.size()-1].seen("read_drops") ? dropped() : 1'b0;
      probe_steps++;
      if (probe_steps > PROBE_LIMIT) begin
        fail($sformatf("no pair of load PCs sharing a predictor index found in %0d episodes",
                       PROBE_LIMIT));
        return;
      end
      case (phase)
        0: begin
          nas_episode e;
          for (int k = 0; k < PROBE_PCS; k++) begin
            violation_episode(0, probe_pc(0, k), k == PROBE_PCS - 1);
            if (k == 0) clear_predictor(eps[eps.size()-1]);
          end
          probe_m = 0;
          phase   = 1;
        end
        1: begin
          if (d && probe_m > 0) begin
            found_m = probe_m - 1;
            note($sformatf("thread 1 PC %h shares a predictor index with a trained PC of thread 0",
                           probe_pc(1, found_m)));
            violation_episode(1, probe_pc(1, found_m), 1'b1);
            clear_predictor(eps[eps.size()-1]);
            probe_k = 0;
            phase   = 2;
          end else begin
            violation_episode(1, probe_pc(1, probe_m), 1'b1);
            probe_m++;
          end
        end
        2: begin
          if (d && probe_k > 0) begin
            found_k = probe_k - 1;
            note($sformatf("thread 0 PC %h and thread 1 PC %h share a predictor index",
                           probe_pc(0, found_k), probe_pc(1, found_m)));
            epoch_check();
            phase = 3;
          end else if (probe_k >= PROBE_PCS) begin
            fail($sformatf("thread 1 PC %h dropped a training but no thread 0 PC shares its index",
                           probe_pc(1, found_m)));
          end else begin
            violation_episode(0, probe_pc(0, probe_k), 1'b1);
            probe_k++;
          end
        end
        default: ;
      endcase
    endfunction

    function void epoch_check();
      nas_episode e;
      bit [63:0]  pc0;
      bit [63:0]  pc1;
      pc0 = probe_pc(0, found_k);
      pc1 = probe_pc(1, found_m);

      // thread 0: distance 0 at the shared index
      e = open_episode(-1, 1'b0);
      clear_predictor(e);
      void'(put(e, "SA", 0, KIND_STORE, 2'd3, walk_word(0, 7), 0, 0, store_pc(0)));
      void'(put(e, "SB", 0, KIND_STORE, 2'd3, walk_word(0, 6), 12, 0, store_pc(0)));
      void'(put(e, "L", 0, KIND_LOAD, 2'd3, walk_word(0, 6), 0, 0, pc0));
      close_episode(e);

      // epoch bump, then thread 1: distance 1 at the same index
      e = open_episode(-1, 1'b0);
      clear_predictor(e);
      void'(put(e, "SA", 1, KIND_STORE, 2'd3, walk_word(1, 6), 12, 0, store_pc(1)));
      void'(put(e, "SB", 1, KIND_STORE, 2'd3, walk_word(1, 7), 0, 0, store_pc(1)));
      void'(put(e, "L", 1, KIND_LOAD, 2'd3, walk_word(1, 6), 0, 0, pc1));
      close_episode(e);

      for (int r = 0; r < 3; r++) begin
        e = open_episode(0);
        void'(put(e, "SA", 1, KIND_STORE, 2'd3, walk_word(1, 6), 0, 0, store_pc(1)));
        void'(put(e, "SB", 1, KIND_STORE, 2'd3, walk_word(1, 7), 25, 0, store_pc(1)));
        void'(put(e, "L", 1, KIND_LOAD, 2'd3, walk_word(1, 6), 0, 0, pc1));
        close_episode(e);
      end

      // thread 0 violates at the index that thread 1 holds
      for (int r = 0; r < 2; r++) begin
        e = open_episode(1);
        void'(put(e, "S", 0, KIND_STORE, 2'd3, walk_word(0, 6), 12, 0, store_pc(0) + 64'h10));
        void'(put(e, "L", 0, KIND_LOAD, 2'd3, walk_word(0, 6), 0, 0, pc0));
        close_episode(e);
        e.at["read_drops"] = 1;
      end
    endfunction

    function void measure_epoch();
      nas_inst x;
      x = ep.op["L"].last_inst;
      if (ep.variant == 0) begin
        if (!ep.seen("L.sel") || ep.get("L.sel") > ep.get("SB.addr")) begin
          fail($sformatf("episode %0d: thread 1's load %s waited for %s, a store that only thread 0 trained its predictor index on",
                         ep.index, x.describe(), ep.op["SB"].last_inst.describe()));
          return;
        end
        if (!check_walk("L", 3, "thread 1 after the other thread's training")) return;
        count("scenario_epoch_other_thread_own_bit_only");
      end else begin
        if (ep.op["L"].named == 0)
          fail($sformatf("episode %0d: %s read the L1 before its store's address and was not requested",
                         ep.index, x.describe()));
        if (dropped()) count("scenario_training_dropped_request_raised");
      end
    endfunction

    // =========================================================================
    // Results
    // =========================================================================
    function void measure();
      if (!ep.test_case) return;
      case (test)
        "fp1_forward":             measure_fp1_forward();
        "fp1_partial":             measure_fp1_partial();
        "fp1_search_window":       measure_fp1_search();
        "violations_both_threads": measure_violations();
        "walk_clear_flush":        measure_clear_flush();
        "flush_at_resolution":     measure_flush_resolution();
        "clear_while_waiting":     measure_clear_waiting();
        "inval_older_replay":      measure_inval_replay();
        "two_thread_same_word":    measure_two_thread();
        "ack_cycle_load":          measure_ack_cycle();
        "train_after_epoch":       measure_epoch();
        "warm_data_first":         measure_warm_data_first();
        default: ;
      endcase
    endfunction

    // Counters read once the last episode has drained
    function void finish_checks();
      if (clears != 0)
        env.expect_read(REG_EPOCH_COUNT, 64'hffff_ffff, 64'(clears),
                        "EPOCH_COUNT after the clear-now writes of the test");
      if (test == "two_thread_same_word") post_op = regs.read(REG_CNT_COH_REPLAY);
    endfunction

    function void requirements();
      if (!finished) fail($sformatf("%0d of %0d episodes ran", cur < 0 ? 0 : cur, eps.size()));
      $display("WALKTEST %s: %0d episodes, %0d predictor clears written", test, eps.size(), clears);
      case (test)
        "fp1_forward":
          for (int v = 0; v < 5; v++) env.need($sformatf("scenario_walk_variant_%0d", v), 4);
        "fp1_partial":
          for (int v = 0; v < 3; v++) env.need($sformatf("scenario_partial_wait_variant_%0d", v), 6);
        "fp1_search_window": begin
          env.need("scenario_second_address_close", 8);
          for (int d = 0; d <= 4; d++)
            env.need($sformatf("scenario_second_report_after_request_%0d", d), 1);
        end
        "violations_both_threads": env.need("scenario_violations_1_apart", 6);
        "walk_clear_flush":
          for (int d = 1; d <= 5; d++) begin
            env.need($sformatf("scenario_clear_walk_%0d", d), 1);
            env.need($sformatf("scenario_flush_load_walk_%0d", d), 1);
            env.need($sformatf("scenario_flush_younger_walk_%0d", d), 1);
            env.need($sformatf("scenario_flush_other_walk_%0d", d), 1);
          end
        "flush_at_resolution": begin
          string kinds[4] = '{"load", "younger", "other", "store"};
          foreach (kinds[k])
            for (int d = 0; d <= 6; d++)
              env.need($sformatf("scenario_flush_%s_after_address_%0d", kinds[k], d), 1);
        end
        "clear_while_waiting":
          for (int d = 1; d <= 8; d++) env.need($sformatf("scenario_clear_while_waiting_%0d", d), 1);
        "inval_older_replay":
          for (int d = -1; d <= 3; d++) begin
            env.need({"scenario_inval_replay_at_request_", offset_name(longint'(d))}, 1);
            env.need({"scenario_inval_miss_at_request_", offset_name(longint'(d))}, 1);
          end
        "two_thread_same_word": begin
          for (int d = 0; d <= 4; d++)
            env.need($sformatf("scenario_other_drain_after_request_%0d", d), 2);
          env.need("scenario_other_drain_before_both", 2);
          if (post_op == null || !post_op.done)
            fail("CNT_COH_REPLAY was not read at the end of the test");
          else begin
            $display("COHERENCE CNT_COH_REPLAY %0d, re-executions needed by the episodes %0d",
                     post_op.rdata, coh_needed);
            if (longint'(post_op.rdata) < coh_needed)
              fail($sformatf("CNT_COH_REPLAY is %0d, below the %0d re-executions the episodes needed",
                             post_op.rdata, coh_needed));
          end
        end
        "ack_cycle_load": begin
          $display("ACKCYCLE loads requested in the cycle of their own store's ack, after the other thread's drain: %0d, L1 value %0d, store value %0d",
                   stats.get("scenario_ack_cycle_request_after_ack_0"),
                   stats.get("scenario_ack_cycle_l1_value"),
                   stats.get("scenario_ack_cycle_store_value"));
          env.need("scenario_ack_cycle_l1_value", 1);
          env.need("ref_load_l1_byte_at_store_ack", 1);
        end
        "train_after_epoch": begin
          env.need("scenario_epoch_other_thread_own_bit_only", 3);
          env.need("scenario_training_dropped_request_raised", 1);
        end
        "warm_data_first": env.need("scenario_warm_data_first_forwarded", 64);
        default: ;
      endcase
    endfunction
  endclass
