// =============================================================================
// nas_tb_model_cases.svh : directed tests from protocol model counterexamples
// =============================================================================

  // ===========================================================================
  // Store of the load's word beside a walk
  // ===========================================================================
  // The load is taught two predicted stores, the first at another word and
  // the second at its own word, with a store of its own word that no
  // prediction names either between them (part 0) or after them (part 1).
  // That store's address comes from six cycles before to twelve after the
  // load's operand, so its searches fall before, inside and after the walk.
  // The load must return that store's value, through an ordering flush, a
  // wait for the drain, or a forward from it as the second store chosen by
  // address.
  class nas_model_cases extends nas_walk;

    function new(nas_env e);
      super.new(e);
    endfunction

    function bit handles(string name);
      return name inside {"walk_store_between"};
    endfunction

    function void build();
      eps.delete();
      cur      = -1;
      ep       = null;
      started  = 1'b0;
      finished = 1'b0;
      pc_next  = 64'h0000_0000_8028_0000;
      case (test)
        "walk_store_between": build_store_between();
        default: fail($sformatf("no model case script for %s", test));
      endcase
      for (int t = 0; t < THREADS; t++) rob.disp_limit[t] = 0;
    endfunction

    // =========================================================================
    // Program helpers
    // =========================================================================
    function bit [63:0] case_pc(int t, int part);
      return load_pc(t) + 64'h100 + 64'(part) * 4;
    endfunction

    // Distance of the younger predicted store, the older one being at 2
    function int near_distance(int part);
      return part == 0 ? 0 : 1;
    endfunction

    // One violation that teaches distance d: three stores, the one at
    // distance d late at the load's word
    function void teach(int t, int part, int d);
      nas_episode e;
      e = open_episode(-1, 1'b0);
      for (int k = 2; k >= 0; k--)
        void'(put(e, $sformatf("T%0d", k), t, KIND_STORE, 2'd3,
                  k == d ? walk_word(t, 0) : walk_word(t, 4 + k), k == d ? 12 : 0, 0));
      void'(put(e, "L", t, KIND_LOAD, 2'd3, walk_word(t, 0), 0, 0, case_pc(t, part)));
      close_episode(e);
    endfunction

    // S0 S1 S2 L with the load taught distances 2 and near_distance. The
    // store at the remaining distance is the unnamed one, with its address
    // withheld.
    function void case_episode(int t, int part, int offset);
      nas_episode e;
      int         close;
      close = near_distance(part);
      e     = open_episode(offset);
      e.at["part"] = longint'(part);
      for (int k = 2; k >= 0; k--) begin
        string     name;
        bit [63:0] word;
        int        delay;
        name  = $sformatf("S%0d", 2 - k);
        word  = k == close ? walk_word(t, 1) : walk_word(t, 0);
        delay = (k != 2 && k != close) ? WITHHELD : 0;
        void'(put(e, name, t, KIND_STORE, 2'd3, word, delay, 0));
        if (delay == WITHHELD) e.at["unnamed"] = 2 - longint'(k);
      end
      void'(put(e, "L", t, KIND_LOAD, 2'd3, walk_word(t, 0), WITHHELD, 0, case_pc(t, part)));
      close_episode(e);
    endfunction

    function void build_store_between();
      int first_case;
      for (int t = 0; t < THREADS; t++)
        for (int part = 0; part < 2; part++)
          for (int r = 0; r < 2; r++) begin
            teach(t, part, 2);
            teach(t, part, near_distance(part));
          end
      first_case = eps.size();
      for (int t = 0; t < THREADS; t++)
        for (int part = 0; part < 2; part++)
          for (int offset = -6; offset <= 12; offset++) case_episode(t, part, offset);
      eps[first_case].at["training_off"] = 1;
    endfunction

    function string unnamed();
      return $sformatf("S%0d", ep.get("unnamed"));
    endfunction

    // =========================================================================
    // Episode flow
    // =========================================================================
    // Training is switched off before the first case, so that a flush of a
    // case does not teach the unnamed store's distance.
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
      for (int t = 0; t < THREADS; t++) rob.disp_limit[t] = ep.first[t];
      pre_op = null;
      if (ep.seen("training_off")) begin
        pre_op          = regs.write(REG_CONTROL, 64'h0);
        env.exp_control = 64'h0;
      end
    endfunction

    function void open_dispatch();
      for (int t = 0; t < THREADS; t++) rob.disp_limit[t] = ep.last[t];
      ep.at["open"] = cycle;
      if (ep.test_case) rob.hold_commit[ep.op["L"].thread] = 1'b1;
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
      if (!ep.seen("open")) begin
        if (pre_op != null && !pre_op.done) return;
        open_dispatch();
      end
      watch_ops();
      watch_requests();
      watch_writebacks();
      watch_between();
      if (!episode_done()) return;
      measure();
      next_episode();
    endfunction

    // Operands are released once every op is in its queue. Commits are held
    // until two cycles after the load's first L1 request, so that no store
    // of the episode has drained by its compares.
    function void watch_between();
      int t;
      if (!ep.test_case) return;
      t = ep.op["L"].thread;
      if (ep.stage == 0) begin
        foreach (ep.op[name])
          if (!ep.seen({name, ".acc"})) return;
        for (int s = 0; s < 3; s++) begin
          string name;
          name = $sformatf("S%0d", s);
          if (name != unnamed() && (!ep.seen({name, ".addr"}) || !ep.seen({name, ".data"})))
            return;
        end
        if (!ep.seen({unnamed(), ".data"})) return;
        release_addr(ep.op[unnamed()], cycle + 8);
        release_addr(ep.op["L"], cycle + 8 - longint'(ep.variant));
        ep.stage = 1;
      end
      if (rob.hold_commit[t] &&
          ((ep.seen("L.req") && cycle >= ep.get("L.req") + 2) || cycle >= ep.get("open") + 100))
        rob.hold_commit[t] = 1'b0;
    endfunction

    // =========================================================================
    // Results
    // =========================================================================
    // The committed value is checked by the reference model. Here the case
    // is only classified: the first execution must have compared the second
    // store, and the load must have executed again unless that comparison
    // took the store chosen by address.
    function void measure();
      nas_op   o;
      nas_inst x;
      longint  s1;
      string   tag;
      string   part;
      if (!ep.test_case) return;
      o    = ep.op["L"];
      x    = o.last_inst;
      part = pick(int'(ep.get("part")), "between", "after");
      tag  = $sformatf("episode %0d (%s, offset %0d) load %s", ep.index, part, ep.variant,
                       x.describe());
      if (!ep.seen("L.req") || !ep.seen({unnamed(), ".addr"})) begin
        fail($sformatf("%s: no L1 request or no address of the unnamed store seen", tag));
        return;
      end
      s1 = ep.get("L.req") - 1;
      if (walks(0, s1 + 2, s1 + 4) + walks(1, s1 + 2, s1 + 4) == 0) begin
        count({"scenario_model_case_no_walk_", part});
        return;
      end
      count({"scenario_model_case_walk_", part});
      if (o.named != 0) count({"scenario_model_case_flushed_", part});
      else if (ep.get("L.sel") > s1) count({"scenario_model_case_waited_", part});
      else if (hints(0, s1 + 2, s1 + 4) + hints(1, s1 + 2, s1 + 4) != 0)
        count({"scenario_model_case_by_address_", part});
      else
        fail($sformatf("%s executed once, from a select in cycle %0d, while %s (address in cycle %0d) was undrained",
                       tag, s1, ep.op[unnamed()].last_inst.describe(),
                       ep.get({unnamed(), ".addr"})));
      count({"scenario_model_case_address_to_select_", offset_name(s1 - ep.get({unnamed(), ".addr"}))});
    endfunction

    function void requirements();
      if (!finished) fail($sformatf("%0d of %0d episodes ran", cur < 0 ? 0 : cur, eps.size()));
      $display("MODELCASE %s: %0d episodes", test, eps.size());
      env.need("scenario_model_case_flushed_between", 4);
      env.need("scenario_model_case_by_address_between", 4);
      env.need("scenario_model_case_flushed_after", 4);
      env.need("scenario_model_case_by_address_after", 4);
    endfunction
  endclass
