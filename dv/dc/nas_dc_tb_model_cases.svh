// =============================================================================
// nas_dc_tb_model_cases.svh : directed tests of the protocol model findings
// =============================================================================

// ===========================================================================
// Link messages seen in one trial
// ===========================================================================
class nas_dc_cseen;
  bit     kind;
  line_t  line;
  int     held;
  int     left;
  bit     has_data;
  longint at;
endclass

class nas_dc_gseen;
  line_t  line;
  int     mshr;
  bit     has_data;
  longint first;
  longint last;
endclass

// ===========================================================================
// Tests
// ===========================================================================
class nas_dc_model_cases extends nas_dc_directed;
  bit          own;
  int          next_set;
  int          kind;
  longint      learned;
  longint      plan;
  longint      evict_at;
  longint      fill_at;
  longint      free_at;
  line_t       victim;
  int          filled_mshr;
  int          target_index;
  bit          grant_u;
  bit          full;
  bit          peer_sent;
  bit          reached[string][longint];

  // link and core events of the current trial
  line_t       acq_line                 [     $];
  int          acq_grow                 [     $];
  longint      acq_at                   [     $];
  nas_dc_cseen c_seen                   [     $];
  nas_dc_gseen g_seen                   [     $];
  nas_dc_gseen g_cur;
  longint      b_taken                  [line_t];
  int          answer_mshr              [     $];
  int          answers_seen;

  localparam int ACCESS_NONE = 0;
  localparam int ACCESS_LOCKED = 1;
  localparam int ACCESS_STORE = 2;

  function new(virtual nas_dc_if v);
    super.new(v);
  endfunction

  // =========================================================================
  // Start and cycle
  // =========================================================================
  function bit model_case(string name);
    return name inside {"model_leaving_lock", "model_filled_match", "model_release_probe",
                        "model_tag_rows"};
  endfunction

  // The directed class's start with this class's names, since its name
  // check is not virtual.
  function void start();
    string name;
    if (!$value$plusargs("test=%s", name) || !model_case(name)) begin
      super.start();
      return;
    end
    own  = 1'b1;
    mine = 1'b1;
    test = name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace      = $test$plusargs("trace");
    keep_going = $test$plusargs("keep_going");
    void'($urandom(seed));
    $display("TEST %s seed %0d", test, seed);
    cycle          = 0;
    max_cycles     = 120000;
    watchdog       = 4000;
    traffic_cycles = NEVER;
    release_at     = 4;
    reset_at.delete();
    vif.rst_n         = 1'b1;
    in_reset          = 1'b0;
    core.first_accept = -1;
    phase             = 1000;
    knobs.quiet();
    knobs.peer_write_pct = 0;
    knobs.grant_u_pct    = 0;
    step                 = 0;
    step_at              = 0;
    step_limit           = NEVER;
    step_what            = "start";
    next_set             = 1 + int'(seed % 4);
    learned              = -1;
    core.drive_idle();
    home.drive_idle();
  endfunction

  function void sample ();
    super.sample();
    if (!own || finished || vif.rst_n !== 1'b1 || rel_edges <= 3) return;
    watch();
    case (test)
      "model_leaving_lock":  leaving_lock();
      "model_filled_match":  filled_match();
      "model_release_probe": release_probe();
      "model_tag_rows":      tag_rows();
      default:               ;
    endcase
  endfunction

  // =========================================================================
  // Watch
  // =========================================================================
  function void clear_watch();
    acq_line.delete();
    acq_grow.delete();
    acq_at.delete();
    c_seen.delete();
    g_seen.delete();
    g_cur = null;
    b_taken.delete();
    answer_mshr.delete();
    answers_seen = 0;
  endfunction

  function void watch();
    if (vif.link_a_valid === 1'b1 && vif.link_a_ready === 1'b1) begin
      acq_line.push_back(vif.link_a_line);
      acq_grow.push_back(int'(vif.link_a_grow));
      acq_at.push_back(cycle);
    end
    if (vif.link_b_valid === 1'b1 && vif.link_b_ready === 1'b1 && !b_taken.exists(vif.link_b_line))
      b_taken[vif.link_b_line] = cycle;
    if (vif.link_c_valid === 1'b1 && vif.link_c_ready === 1'b1 && vif.link_c_beat == 1'b0) begin
      nas_dc_cseen c = new();
      c.kind     = vif.link_c_kind;
      c.line     = vif.link_c_line;
      c.held     = int'(vif.link_c_held);
      c.left     = int'(vif.link_c_left);
      c.has_data = vif.link_c_has_data;
      c.at       = cycle;
      c_seen.push_back(c);
    end
    if (vif.link_d_valid === 1'b1 && vif.link_d_ready === 1'b1 && vif.link_d_kind == DC_D_GRANT)
      watch_grant();
    watch_answers();
  endfunction

  function void watch_grant();
    if (vif.link_d_beat == 1'b0) begin
      g_cur          = new();
      g_cur.mshr     = int'(vif.link_d_mshr);
      g_cur.line     = md.mshr_line[vif.link_d_mshr];
      g_cur.has_data = vif.link_d_has_data;
      g_cur.first    = cycle;
    end
    if (g_cur != null && (vif.link_d_beat == 1'b1 || vif.link_d_has_data == 1'b0)) begin
      g_cur.last = cycle;
      g_seen.push_back(g_cur);
      g_cur = null;
    end
  endfunction

  // MSHR named by each answer of the tracked access
  function void watch_answers();
    if (ld_a != null && ld_a.status.size() > answers_seen) begin
      answer_mshr.push_back(int'(vif.l1ld_resp_mshr[3:0]));
      answers_seen = ld_a.status.size();
    end else if (st_a != null && st_a.status.size() > answers_seen) begin
      answer_mshr.push_back(int'(vif.l1dr_resp_mshr));
      answers_seen = st_a.status.size();
    end
  endfunction

  // =========================================================================
  // Common pieces
  // =========================================================================
  function int take_set();
    int s = next_set;
    next_set = (next_set + 1) % 64;
    return s;
  endfunction

  function nas_dc_cseen c_of(line_t l, bit msg_kind);
    foreach (c_seen[i]) if (c_seen[i].line == l && c_seen[i].kind == msg_kind) return c_seen[i];
    return null;
  endfunction

  function nas_dc_gseen grant_of(line_t l);
    foreach (g_seen[i]) if (g_seen[i].line == l) return g_seen[i];
    return null;
  endfunction

  function bit stou_seen(line_t l, longint after);
    foreach (acq_line[i])
    if (acq_line[i] == l && acq_grow[i] == GROW_STOU && acq_at[i] > after) return 1'b1;
    return 1'b0;
  endfunction

  function longint miss_request(nas_dc_dload w);
    foreach (w.status[i]) if (w.status[i] == ST_MISS) return w.resp_at[i] - 2;
    return -1;
  endfunction

  function void mark(string figure, longint position);
    reached[figure][position] = 1'b1;
  endfunction

  function bit marked(string figure, longint position);
    return reached.exists(figure) && reached[figure].exists(position);
  endfunction

  function string positions(string figure);
    string list = "";
    if (!reached.exists(figure)) return "none";
    foreach (reached[figure][p]) list = {list, list == "" ? "" : " ", sign(p)};
    return list;
  endfunction

  function string sign(longint value);
    return value < 0 ? $sformatf("%0d", value) : $sformatf("+%0d", value);
  endfunction

  // Cycle in which answer i was decided: L1 of a load, S1 of a drain
  function longint decided_at(int i);
    if (ld_a != null) return ld_a.resp_at[i] - 1;
    return st_a.acc_at[i] + 1;
  endfunction

  function int answer_count();
    if (ld_a != null) return ld_a.status.size();
    if (st_a != null) return st_a.status.size();
    return 0;
  endfunction

  function int answer_status(int i);
    return ld_a != null ? ld_a.status[i] : st_a.status[i];
  endfunction

  function int answer_cause(int i);
    return ld_a != null ? ld_a.cause[i] : st_a.cause[i];
  endfunction

  function string answers();
    if (ld_a != null) return load_answers(ld_a);
    if (st_a != null) return store_answers(st_a);
    return "none";
  endfunction

  function string access_name();
    case (kind)
      ACCESS_LOCKED: return "locked load";
      ACCESS_STORE:  return "store";
      default:       return "no access";
    endcase
  endfunction

  // =========================================================================
  // Locked load and store to a victim in S
  // =========================================================================
  // V and W are held in S and six ways are reserved by MSHRs with held
  // Grants, so the miss to Y chooses V or W and one MSHR stays free for an
  // upgrade. Trial 0 learns which line leaves and the cycle of its
  // eviction, since every fresh set starts from the same pseudo-LRU state.
  // The access is then requested E+3 (locked load) or E+4 (store) times,
  // from the cycle of Y's request on, E being the learned distance from
  // that request to the invalidation.
  function void leaving_lock();
    addr_t target;
    case (step)
      0: begin
        int s = take_set();
        if (iter == 0) iters = 1;
        ln_set.delete();
        for (int i = 0; i < 9; i++) ln_set.push_back(fresh_line(s));
        void'(load(0, {ln_set[0], 6'h00}, "V"));
        go(1, "V held in S", 400);
      end
      1:
      if (calm()) begin
        void'(load(0, {ln_set[1], 6'h00}, "W"));
        go(2, "W held in S", 400);
      end
      2:
      if (calm()) begin
        hold_new = 1'b1;
        ld_list.delete();
        for (int i = 2; i < 8; i++)
        ld_list.push_back(load(0, {ln_set[i], 6'h00}, "reserving miss"));
        go(3, "six ways reserved by MSHRs", 400);
      end
      3:
      if (held_count() == 6 && answered_all(ld_list)) begin
        if (iter == 0) kind = ACCESS_NONE;
        else if (longint'(iter) <= learned + 3) kind = ACCESS_LOCKED;
        else kind = ACCESS_STORE;
        offset = kind == ACCESS_LOCKED ? longint'(iter) - 1 : longint'(iter) - learned - 4;
        at_r   = cycle + 4;
        ld_b   = load(1, {ln_set[8], 6'h00}, "miss to Y", 1'b1, at_r);
        ld_a   = null;
        st_a   = null;
        clear_watch();
        target = {ln_set[target_index], 3'(draw(0, 7)), 3'b000};
        if (kind == ACCESS_LOCKED)
          ld_a = amo(0, target, at_r + offset, "locked load of the victim");
        if (kind == ACCESS_STORE) st_a = store(0, target, "store to the victim", at_r + offset);
        evict_at = -1;
        go(4, "victim chosen and evicted", 400);
      end
      4: begin
        if (evict_at < 0) begin
          if (md.get(ln_set[0]).last_inv >= at_r) begin
            evict_at = md.get(ln_set[0]).last_inv;
            victim   = ln_set[0];
          end else if (md.get(ln_set[1]).last_inv >= at_r) begin
            evict_at = md.get(ln_set[1]).last_inv;
            victim   = ln_set[1];
          end
        end
        if (evict_at >= 0 && cycle >= evict_at + 12 && miss_request(
                ld_b
            ) >= 0 && (kind == ACCESS_NONE || answer_count() != 0)) begin
          leaving_judge();
          free_grants();
          go(5, "misses filled", 1500);
        end
      end
      5:
      if (calm()) begin
        read_back(ln_set);
        go(6, "set read back", 1500);
      end
      6:
      if (calm()) begin
        read_back_done();
        iter++;
        if (iter < iters) go(0, "next trial");
        else leaving_end();
      end
      default: ;
    endcase
  endfunction

  function void leaving_judge();
    longint alloc = miss_request(ld_b) + 1;
    string  fig = kind == ACCESS_LOCKED ? "locked" : "store";
    if (kind == ACCESS_NONE) begin
      learned = evict_at - at_r;
      iters   = 1 + 2 * int'(learned + 3) + 1;
      note($sformatf(
           "learning trial: Y requested %0d, allocated %0d, %s invalidated %0d (E = %0d)",
           at_r,
           alloc,
           victim == ln_set[0] ? "V" : "W",
           evict_at,
           learned
           ));
      target_index = victim == ln_set[0] ? 0 : 1;
      $display("FIGURE model_leaving_lock_alloc_to_evict %0d", evict_at - alloc);
      return;
    end
    note($sformatf(
         "trial %0d: %s at r%s, Y allocated r%s, %s invalidated r%s, answers %s",
         iter,
         access_name(),
         sign(
             offset
         ),
         sign(
             alloc - at_r
         ),
         victim == ln_set[0] ? "V" : "W",
         sign(
             evict_at - at_r
         ),
         answers()
         ));
    if (victim != ln_set[target_index]) begin
      // the access won the allocation turn and upgraded its line, so the
      // other line left
      count("victim moved");
      if (offset > 0)
        fail($sformatf("the victim was upgraded although the access came %0d cycles after Y", offset
             ));
      return;
    end
    if (stou_seen(victim, alloc))
      fail("StoU of the line after it was chosen as a victim: an upgrade of the victim's way");
    for (int i = 0; i < answer_count(); i++) begin
      longint p = decided_at(i);
      int status = answer_status(i);
      int cause = answer_cause(i);
      string what = $sformatf(
          "%s of the victim decided in cycle r%s (eviction r%s)",
          access_name(),
          sign(
              p - at_r
          ),
          sign(
              evict_at - at_r
          )
      );
      if (p > evict_at + 2) break;
      if (p >= alloc) mark(fig, p - evict_at);
      if (cause == int'(DC_CAUSE_LEAVING)) count({fig, " LEAVING"});
      if (cause == int'(DC_CAUSE_LEAVING) && p == evict_at) count({fig, " LEAVING in S1"});
      if (p == alloc && status == ST_MISS)
        fail({what, ": allocated in the cycle of Y's allocation"});
      else if (p > alloc && p <= evict_at && cause != int'(DC_CAUSE_LEAVING))
        fail($sformatf(
             "%s: answered %s %s, expected LEAVING",
             what,
             kind == ACCESS_LOCKED ? ld_status(
                 status
             ) : dr_status(
                 status
             ),
             cause_name(
                 cause
             )
             ));
      else if (p > evict_at && cause == int'(DC_CAUSE_LEAVING))
        fail({what, ": LEAVING after the line was invalidated"});
    end
  endfunction

  // A locked load in L1 or L2 holds the eviction off, and a drain in S1
  // keeps it out of S0, so the cycles just before the eviction cannot be
  // reached and are not required.
  function void leaving_end();
    $display("FIGURE model_leaving_lock_locked_leaving %0d", seen_of("locked LEAVING"));
    $display("FIGURE model_leaving_lock_locked_leaving_in_evict_s1 %0d", seen_of(
             "locked LEAVING in S1"));
    $display("FIGURE model_leaving_lock_store_leaving %0d", seen_of("store LEAVING"));
    $display("FIGURE model_leaving_lock_locked_positions %s", positions("locked"));
    $display("FIGURE model_leaving_lock_store_positions %s", positions("store"));
    $display("FIGURE model_leaving_lock_victim_moved %0d", seen_of("victim moved"));
    for (longint p = 0; p <= 2; p++)
    if (!marked("locked", p)) fail($sformatf("no locked load decided at eviction%s", sign(p)));
    for (longint p = 1; p <= 2; p++)
    if (!marked("store", p)) fail($sformatf("no store decided at eviction%s", sign(p)));
    if (seen_of("locked LEAVING in S1") == 0) fail("no locked load met the eviction's S1");
    if (seen_of("locked LEAVING") == seen_of("locked LEAVING in S1"))
      fail("no locked load replayed LEAVING before the eviction's S1");
    if (seen_of("store LEAVING") == 0) fail("no store retried LEAVING");
    go(900, "sweep");
  endfunction

  // =========================================================================
  // Access to a line whose MSHR has filled, GrantAck held
  // =========================================================================
  // Trial 0 learns the cycles from the freed Grant to the fill. Then a
  // locked load and a store, to a line granted S and granted U, are
  // requested from two cycles before to four after the fill, while E stays
  // low. The last two trials keep the seven other MSHRs busy.
  function void filled_match();
    case (step)
      0: begin
        int i = iter - 1;
        if (iter == 0) iters = 31;
        kind    = iter == 0 ? ACCESS_NONE : (i < 28 ? (i / 14 == 0 ? ACCESS_LOCKED : ACCESS_STORE) :
                                             (i == 28 ? ACCESS_LOCKED : ACCESS_STORE));
        grant_u = iter != 0 && i < 28 && (i / 7) % 2 == 1;
        offset = (iter == 0 || i >= 28) ? 1 : longint'(i) % 7 - 2;
        full = iter != 0 && i >= 28;
        knobs.grant_u_pct = grant_u ? 100 : 0;
        ln_set.delete();
        ln_set.push_back(fresh_line(take_set()));
        hold_new = 1'b1;
        ld_list.delete();
        ld_list.push_back(load(1, {ln_set[0], 6'h00}, "first miss to X"));
        if (full)
          for (int m = 1; m < DC_MSHRS; m++) begin
            ln_set.push_back(fresh_line(take_set()));
            ld_list.push_back(load(1, {ln_set[$], 6'h00}, "miss keeping an MSHR busy"));
          end
        go(1, "X missed", 400);
      end
      1:
      if (answered_all(ld_list) && held_count() == ld_list.size()) begin
        filled_mshr       = ld_list[0].ld.mshr;
        knobs.e_ready_pct = 0;
        free_at           = cycle + 1;
        free_grant(ln_set[0], free_at);
        ld_a    = null;
        st_a    = null;
        fill_at = -1;
        clear_watch();
        plan = free_at + (iter == 0 ? 0 : learned) + offset;
        if (kind == ACCESS_LOCKED) ld_a = amo(0, {ln_set[0], 6'h08}, plan, "locked load of X");
        if (kind == ACCESS_STORE) st_a = store(0, {ln_set[0], 6'h08}, "store to X", plan);
        go(2, "X filled, GrantAck held", 400);
      end
      2: begin
        if (fill_at < 0 && vif.l1fill_valid === 1'b1 && int'(vif.l1fill_mshr) == filled_mshr)
          fill_at = cycle;
        if (fill_at >= 0 && cycle >= fill_at + 40) begin
          filled_judge();
          knobs.e_ready_pct = 100;
          free_grants();
          go(3, "every miss filled", 1500);
        end
      end
      3:
      if (calm()) begin
        read_back(ln_set);
        go(4, "lines read back", 1500);
      end
      4:
      if (calm()) begin
        read_back_done();
        iter++;
        if (iter < iters) go(0, "next trial");
        else filled_end();
      end
      default: ;
    endcase
  endfunction

  function void filled_judge();
    string  what;
    bit     done_early = 1'b0;
    bit     new_mshr = 1'b0;
    bit     missed = 1'b0;
    longint request;
    if (kind == ACCESS_NONE) begin
      learned = fill_at - free_at;
      note($sformatf("learning trial: Grant freed %0d, fill %0d", free_at, fill_at));
      return;
    end
    if (md.mshr_state[filled_mshr] != M_FILLED) fail("the GrantAck was taken while E was held low");
    request = kind == ACCESS_LOCKED ? ld_a.first_req : st_a.first_acc;
    what = $sformatf(
        "trial %0d: %s of X granted %s, %s, first request f%s",
        iter,
        access_name(),
        grant_u ? "U" : "S",
        full ? "every MSHR busy" : "MSHRs free",
        sign(
            request - fill_at
        )
    );
    note($sformatf("%s: answers %s", what, answers()));
    mark({access_name(), grant_u ? " U" : " S"}, request - fill_at);
    for (int i = 0; i < answer_count(); i++) begin
      longint p = decided_at(i);
      int status = answer_status(i);
      if (p < fill_at) continue;
      if (status == ST_MISS && answer_mshr[i] == filled_mshr)
        fail($sformatf("%s: told to wait on MSHR %0d, which has filled", what, filled_mshr));
      if (status == ST_MISS) begin
        missed = 1'b1;
        if (answer_mshr[i] != filled_mshr) new_mshr = 1'b1;
      end
      if (status == ST_HIT && kind == ACCESS_LOCKED) done_early = 1'b1;
      if (status == DR_ACK && kind == ACCESS_STORE) done_early = 1'b1;
    end
    if (full) begin
      if (missed) fail({what, ": a miss with every MSHR busy"});
      if (kind == ACCESS_LOCKED && load_causes(ld_a, DC_CAUSE_MSHR_FULL) == 0)
        fail({what, ": no MSHR_FULL replay"});
      if (kind == ACCESS_STORE && store_causes(st_a, DC_CAUSE_MSHR_FULL) == 0)
        fail({what, ": no MSHR_FULL retry"});
      count("MSHR_FULL");
    end else if (grant_u) begin
      if (!done_early) fail({what, ": no hit or ack while the GrantAck waited"});
      else count("done before the GrantAck");
    end else begin
      if (!new_mshr) fail({what, ": no new MSHR allocated while the GrantAck waited"});
      else if (!stou_seen(ln_set[0], fill_at)) fail({what, ": no StoU of X on A"});
      else count("new MSHR before the GrantAck");
    end
  endfunction

  function void filled_end();
    $display("FIGURE model_filled_match_fill_after_grant %0d", learned);
    $display("FIGURE model_filled_match_new_mshr %0d", seen_of("new MSHR before the GrantAck"));
    $display("FIGURE model_filled_match_done_early %0d", seen_of("done before the GrantAck"));
    $display("FIGURE model_filled_match_mshr_full %0d", seen_of("MSHR_FULL"));
    foreach (reached[k]) $display("FIGURE model_filled_match_requests %s: %s", k, positions(k));
    if (seen_of("new MSHR before the GrantAck") != 14)
      fail("not every access granted S allocated a new MSHR");
    if (seen_of("done before the GrantAck") != 14)
      fail("not every access granted U completed before the GrantAck");
    go(900, "sweep");
  endfunction

  // =========================================================================
  // Probe of a line on its way out
  // =========================================================================
  // V is the only way of its set that no MSHR reserves, so the miss to Y
  // evicts it. Trials 1 to 3 hold C low from the miss to 40 cycles after
  // the eviction and send the probe meanwhile. The other trials place the
  // probe on B from four cycles before to four after the learned eviction
  // cycle, toN and toS.
  function void release_probe();
    case (step)
      0: begin
        int s = take_set();
        if (iter == 0) iters = 22;
        kind = iter >= 1 && iter <= 3 ? 1 : (iter == 0 ? 0 : 2);
        flag = iter == 2 || (iter >= 4 && iter % 2 == 1);
        grant_u = iter != 3;
        offset = iter >= 4 ? (longint'(iter) - 4) / 2 - 4 : 0;
        ln_set.delete();
        for (int i = 0; i < 9; i++) ln_set.push_back(fresh_line(s));
        if (grant_u) void'(store(0, {ln_set[0], 3'(draw(0, 7)), 3'b000}, "V made M"));
        else void'(load(0, {ln_set[0], 6'h00}, "V held in S"));
        go(1, "V held", 400);
      end
      1:       if (calm()) go(2, "probe hold after the fill over", 100);
      2:
      if (cycle >= step_at + 45) begin
        hold_new = 1'b1;
        ld_list.delete();
        for (int i = 1; i < 8; i++)
        ld_list.push_back(load(0, {ln_set[i], 6'h00}, "reserving miss"));
        go(3, "seven ways reserved by MSHRs", 400);
      end
      3:
      if (held_count() == 7 && answered_all(ld_list)) begin
        at_r = cycle + 6;
        ld_b = load(1, {ln_set[8], 6'h00}, "miss to Y", 1'b1, at_r);
        clear_watch();
        evict_at  = -1;
        peer_sent = 1'b0;
        pinned    = 1'b0;
        if (kind == 1) knobs.c_ready_pct = 0;
        if (kind == 2) begin
          peer(1, ln_set[0], flag ? PERM_S : PERM_U);
          peer_sent = 1'b1;
          plan      = at_r + learned + offset;
        end
        go(4, "V evicted and probed", 600);
      end
      4: begin
        nas_dc_cseen pack = c_of(ln_set[0], DC_C_PROBEACK);
        nas_dc_cseen rel = c_of(ln_set[0], DC_C_RELEASE);
        if (kind == 2 && !pinned)
          foreach (home.bq[i])
          if (home.bq[i].line == ln_set[0]) begin
            home.bq[i].ready_at = plan;
            pinned = 1'b1;
          end
        if (evict_at < 0 && md.get(ln_set[0]).last_inv >= at_r - 2)
          evict_at = md.get(ln_set[0]).last_inv;
        if (kind == 1 && evict_at >= 0 && !peer_sent && cycle >= evict_at + 3) begin
          peer(1, ln_set[0], flag ? PERM_S : PERM_U);
          peer_sent = 1'b1;
        end
        if (kind == 1 && evict_at >= 0 && cycle == evict_at + 40) knobs.c_ready_pct = 100;
        if (kind == 0 && rel != null && cycle >= rel.at + 4) begin
          learned = evict_at - at_r;
          note($sformatf(
               "learning trial: Y requested %0d, V invalidated %0d, Release %0d",
               at_r,
               evict_at,
               rel.at
               ));
          free_grants();
          go(5, "misses filled", 1500);
        end
        if (kind != 0 && pack != null && cycle >= pack.at + 4 && cycle >= evict_at + 42) begin
          release_judge(pack, rel);
          free_grants();
          go(5, "misses filled", 1500);
        end
      end
      5:
      if (calm()) begin
        if (kind != 0) begin
          addr_t a;
          foreach (expected[x]) if (line_of(x) == ln_set[0]) a = x;
          if (peer_word(a, 1) !== exp_word(a))
            fail($sformatf(
                 "peer got %h for word %h of V, expected %h", peer_word(a, 1), a, exp_word(a)));
        end
        read_back(ln_set);
        go(6, "set read back", 1500);
      end
      6:
      if (calm()) begin
        read_back_done();
        iter++;
        if (iter < iters) go(0, "next trial");
        else release_end();
      end
      default: ;
    endcase
  endfunction

  function void release_judge(nas_dc_cseen pack, nas_dc_cseen rel);
    longint taken = b_taken.exists(ln_set[0]) ? b_taken[ln_set[0]] : -1;
    string  what;
    what = $sformatf(
        "trial %0d: V in %s, probe %s %s, taken e%s, ProbeAck e%s held %s left %s data %0d, Release %s",
        iter,
        grant_u ? "M" : "S",
        flag ? "toS" : "toN",
        kind == 1 ? "with C held" : $sformatf(
            "planned e%s", sign(plan - at_r - learned)
        ),
        sign(
            taken - evict_at
        ),
        sign(
            pack.at - evict_at
        ),
        perm_name(
            pack.held
        ),
        perm_name(
            pack.left
        ),
        pack.has_data,
        rel == null ? "none" : $sformatf(
            "e%s held %s data %0d", sign(rel.at - evict_at), perm_name(rel.held), rel.has_data
        )
    );
    note(what);
    if (kind == 2 && taken != plan)
      fail($sformatf("%s: probe taken in cycle %0d, planned %0d", what, taken, plan));
    if (rel != null && rel.at < pack.at) begin
      count("ProbeAck after the Release");
      mark("after", taken - evict_at);
      if (pack.held != PERM_N || pack.left != PERM_N || pack.has_data)
        fail({what, ": a ProbeAck after the Release must report held N, left N, no data"});
    end else if (rel != null) begin
      count("probe served before the eviction");
      mark("before", taken - evict_at);
      if (pack.left != PERM_S || rel.held != PERM_S)
        fail({what, ": the ProbeAck passed the Release of its line"});
    end else begin
      count("probe took the line");
      mark("took", taken - evict_at);
      if (pack.held == PERM_N || pack.left != PERM_N)
        fail({what, ": no Release, but the ProbeAck did not take the line"});
    end
    if (kind == 1 && (rel == null || rel.at > pack.at || rel.at < evict_at + 40))
      fail({what, ": the Release did not wait on C ahead of the ProbeAck"});
    if (rel != null && taken > evict_at && rel.at > pack.at)
      fail({what, ": probe taken after the eviction answered before the Release"});
  endfunction

  function void release_end();
    $display("FIGURE model_release_probe_evict_after_miss %0d", learned);
    $display("FIGURE model_release_probe_after_release %0d", seen_of("ProbeAck after the Release"));
    $display("FIGURE model_release_probe_before_eviction %0d", seen_of(
             "probe served before the eviction"));
    $display("FIGURE model_release_probe_took_line %0d", seen_of("probe took the line"));
    foreach (reached[k]) $display("FIGURE model_release_probe_taken_%s %s", k, positions(k));
    if (seen_of("ProbeAck after the Release") < 4)
      fail("fewer than four probes answered after the Release of their line");
    go(900, "sweep");
  endfunction

  // =========================================================================
  // Two Grants of one tag row on consecutive D cycles
  // =========================================================================
  // Six sets, four trials each, filling ways 0 and 1, 2 and 3, 4 and 5,
  // then 6 and 7. A set fixes the kinds (two misses, an upgrade of the
  // lower way and a miss, or two upgrades) and which way's Grant goes first.
  // An upgrade is a store to a line held in S, granted without data.
  function void tag_rows();
    int    group = iter / 4;
    bit    upgrade_a = group >= 2;
    bit    upgrade_b = group >= 4;
    bit    higher_first = group % 2 == 1;
    line_t first;
    line_t second;
    case (step)
      0: begin
        if (iter == 0) iters = 24;
        if (iter % 4 == 0) begin
          ln_set.delete();
          next_set = 10 + group;
        end
        ln_set.push_back(fresh_line(next_set));
        ln_set.push_back(fresh_line(next_set));
        if (upgrade_a) void'(load(0, {ln_set[$-1], 6'h00}, "A held in S"));
        go(1, "A held in S", 400);
      end
      1:
      if (calm()) begin
        if (upgrade_b) void'(load(0, {ln_set[$], 6'h00}, "B held in S"));
        go(2, "B held in S", 400);
      end
      2:
      if (calm()) begin
        hold_new = 1'b1;
        if (upgrade_a) void'(store(0, {ln_set[$-1], 3'(draw(0, 7)), 3'b000}, "upgrade of A"));
        else void'(load(0, {ln_set[$-1], 6'h08}, "miss A"));
        if (upgrade_b) void'(store(1, {ln_set[$], 3'(draw(0, 7)), 3'b000}, "upgrade of B"));
        else void'(load(0, {ln_set[$], 6'h30}, "miss B", 1'b1, cycle + 2));
        go(3, "two Grants of one tag row held", 400);
      end
      3:
      if (held(ln_set[$-1]) && held(ln_set[$])) begin
        first  = higher_first ? ln_set[$] : ln_set[$-1];
        second = higher_first ? ln_set[$-1] : ln_set[$];
        clear_watch();
        free_grant(first, cycle + 1);
        free_grant(second, cycle + 2);
        hold_new = 1'b0;
        go(4, "Grants returned", 600);
      end
      4:
      if (calm()) begin
        tag_judge();
        read_back(ln_set);
        for (int w = 1; w < 8; w++) begin
          ld_list.push_back(load(w % 2, {ln_set[$-1], 3'(w), 3'b000}, "word of A"));
          ld_list.push_back(load(w % 2, {ln_set[$], 3'(w), 3'b000}, "word of B"));
        end
        go(5, "lines of the set read back", 1500);
      end
      5:
      if (calm()) begin
        read_back_done();
        foreach (ld_list[i])
        if (ld_list[i].misses != 0)
          fail($sformatf("%s missed after its line was filled, so its tag was lost", ld_list[i].name
               ));
        iter++;
        if (iter < iters) go(0, "next trial");
        else begin
          $display("FIGURE model_tag_rows_trials %0d", iters);
          $display("FIGURE model_tag_rows_back_to_back %0d", seen_of("back to back"));
          if (seen_of("back to back") != iters)
            fail("not every pair of Grants came on consecutive D cycles");
          go(900, "sweep");
        end
      end
      default: ;
    endcase
  endfunction

  function void tag_judge();
    int          group = iter / 4;
    bit          higher_first = group % 2 == 1;
    nas_dc_gseen ga = grant_of(ln_set[$-1]);
    nas_dc_gseen gb = grant_of(ln_set[$]);
    nas_dc_gseen g1 = higher_first ? gb : ga;
    nas_dc_gseen g2 = higher_first ? ga : gb;
    string       what;
    if (ga == null || gb == null) begin
      fail($sformatf("trial %0d: a Grant of the pair was not seen", iter));
      return;
    end
    what = $sformatf(
        "trial %0d: set %0d ways %0d and %0d, %s Grant first, A %s D %0d-%0d, B %s D %0d-%0d",
        iter,
        set_of(
            ln_set[$]
        ),
        2 * (iter % 4),
        2 * (iter % 4) + 1,
        higher_first ? "higher way's" : "lower way's",
        ga.has_data ? "data" : "no data",
        ga.first,
        ga.last,
        gb.has_data ? "data" : "no data",
        gb.first,
        gb.last
    );
    note(what);
    if (ga.has_data == (group >= 2) || gb.has_data == (group >= 4))
      fail({what, ": a Grant with or without data against the plan"});
    if (g2.first != g1.last + 1) fail({what, ": the Grants are not on consecutive D cycles"});
    else count("back to back");
  endfunction
endclass
