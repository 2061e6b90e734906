// =============================================================================
// nas_dc_tb_directed.svh : directed tests of the cache review cases
// =============================================================================

// ===========================================================================
// Tracked accesses
// ===========================================================================
class nas_dc_dstore;
  nas_dc_store st;
  string       name;
  int          seq;
  longint      first_acc;
  int          status     [$];
  int          cause      [$];
  longint      acc_at     [$];
  bit          acked;
  longint      ack_at;
  int          refused;
  int          flight_max;
endclass

class nas_dc_dload;
  nas_dc_load   ld;
  string        name;
  bit           check;
  longint       first_req;
  int           status       [$];
  int           cause        [$];
  longint       resp_at      [$];
  int           misses;
  int           delays;
  bit           hit_seen;
  longint       hit_req;
  bit           unlock_taken;
  nas_dc_dstore unlock;
endclass

// ===========================================================================
// Directed tests
// ===========================================================================
class nas_dc_directed extends nas_dc_env;
  bit                  mine;
  int                  step;
  longint              step_at;
  longint              step_limit;
  string               step_what;
  bit                  reset_seen;

  // tracking
  nas_dc_dload         loads           [          $];
  nas_dc_dstore        stores          [          $];
  nas_dc_dload         lreq            [DC_LD_PORTS] [$];
  longint              lreq_at         [DC_LD_PORTS] [$];
  nas_dc_dstore        dacc            [          $];
  longint              dacc_at         [          $];
  bit           [63:0] expected        [     addr_t];
  bit                  used            [     line_t];
  int                  store_seq;

  // home holds
  bit                  hold_new;
  nas_dc_txn           held_txns       [          $];
  line_t               held_lines      [          $];
  nas_dc_txn           freed_txns      [          $];
  bit                  hold_racks;
  nas_dc_dmsg          held_racks      [          $];
  bit                  hold_unlock;
  nas_dc_dstore        unlocks         [          $];
  bit                  unlock_plus_one;

  // test state
  int                  iter;
  int                  iters;
  line_t               ln_x;
  line_t               ln_set          [          $];
  addr_t               addr_set        [          $];
  nas_dc_dload         ld_a;
  nas_dc_dload         ld_b;
  nas_dc_dload         ld_list         [          $];
  nas_dc_dstore        st_a;
  nas_dc_dstore        st_list         [          $];
  longint              at_r;
  longint              at_b;
  longint              at_pack;
  longint              at_first;
  longint              at_grant_a;
  longint              at_grant_b;
  longint              offset;
  bit                  flag;
  bit                  pinned;
  int                  seen[string];
  int                  peer_amos;
  bit                  peer_has;
  longint              amo_cycles_max;
  int                  amo_misses_max;
  real                 rate;
  longint              pack_at         [     line_t];
  longint              probe_at        [     line_t];
  int                  no_victim_seen;
  longint              inv_at;
  string               lock_hit_offsets;
  string               lock_hit_missed;

  // C6 progress bound
  localparam longint C6_CYCLES_MAX = 200;
  localparam int C6_MISSES_MAX = 2;

  function new(virtual nas_dc_if v);
    super.new(v);
  endfunction

  // =========================================================================
  // Start
  // =========================================================================
  function bit directed(string name);
    if (name inside {"drain_no_victim", "lock_state_write"}) return 1'b1;
    return name inside {"c1_probe_lock", "c2_victim_store", "c3_tag_merge", "c4_bank_rows",
                        "c5_window", "c6_amo_pingpong", "mshr_full", "wb_full", "set_reserved",
                        "lock_probes", "reset_first_access", "bank_starve", "wq_read_wait",
                        "plru_victim"};
  endfunction

  // The same start as the environment's, with quiet knobs, and the base
  // scripts parked past their last phase.
  function void start();
    string name;
    if (!$value$plusargs("test=%s", name) || !directed(name)) begin
      super.start();
      return;
    end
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
    if (test == "c2_victim_store" || test == "c3_tag_merge") knobs.grant_u_pct = 0;
    step       = 0;
    step_at    = 0;
    step_limit = NEVER;
    step_what  = "start";
    core.drive_idle();
    home.drive_idle();
  endfunction

  // =========================================================================
  // Cycle
  // =========================================================================
  function void sample ();
    super.sample();
    if (!mine || finished) return;
    if (vif.rst_n !== 1'b1) begin
      if (!reset_seen) forget();
      reset_seen = 1'b1;
      return;
    end
    reset_seen = 1'b0;
    if (rel_edges < 3) return;
    if (rel_edges == 3) begin
      if (test == "reset_first_access" && resets > 0) first_cycle_accesses();
      return;
    end
    if (core.gen_on) fail("random traffic started in a directed test");
    track();
    holds();
    case (test)
      "c1_probe_lock":      c1_probe_lock();
      "c2_victim_store":    c2_victim_store();
      "c3_tag_merge":       c3_tag_merge();
      "c4_bank_rows":       c4_bank_rows();
      "c5_window":          c5_window();
      "c6_amo_pingpong":    c6_amo_pingpong();
      "mshr_full":          mshr_full();
      "wb_full":            wb_full();
      "set_reserved":       set_reserved();
      "lock_probes":        lock_probes();
      "reset_first_access": reset_first_access();
      "drain_no_victim":    drain_no_victim();
      "lock_state_write":   lock_state_write();
      "bank_starve":        bank_starve();
      "wq_read_wait":       wq_read_wait();
      "plru_victim":        plru_victim();
      default:              ;
    endcase
    if (step >= 900) sweep();
    if (!finished && cycle - step_at > step_limit)
      fail($sformatf("step %0d (%s) not done within %0d cycles", step, step_what, step_limit));
  endfunction

  function void finish();
    if (mine) begin
      $display("NOTE  %s reached step %0d: %s", test, step, step_what);
      if (!failed)
        foreach (stores[i])
        if (!stores[i].acked && stores[i].seq >= 0)
          fail($sformatf("store %s to %h never acked", stores[i].name, stores[i].st.addr));
    end
    super.finish();
  endfunction

  // =========================================================================
  // Steps
  // =========================================================================
  function void go(int next, string what, longint limit = 3000);
    step       = next;
    step_at    = cycle;
    step_limit = limit;
    step_what  = what;
    if (trace) note($sformatf("%s step %0d: %s", test, step, what));
  endfunction

  function bit calm();
    return quiet_now() && held_racks.size() == 0;
  endfunction

  function void count(string what);
    if (!seen.exists(what)) seen[what] = 0;
    seen[what]++;
  endfunction

  function int seen_of(string what);
    return seen.exists(what) ? seen[what] : 0;
  endfunction

  // =========================================================================
  // Stimulus
  // =========================================================================
  function line_t fresh_line(int set);
    line_t l;
    do begin
      l = {44'({$urandom(), $urandom()}), 6'(set)};
    end while (used.exists(
        l
    ));
    used[l] = 1'b1;
    return l;
  endfunction

  function nas_dc_dload track_load(nas_dc_load ld, string name, bit check);
    nas_dc_dload w = new();
    w.ld        = ld;
    w.name      = name;
    w.check     = check;
    w.first_req = -1;
    w.hit_req   = -1;
    loads.push_back(w);
    return w;
  endfunction

  function nas_dc_dload load(int port, addr_t addr, string name, bit check = 1'b1, longint at = -1);
    nas_dc_load ld = core.push_load(port, addr);
    if (at >= 0) ld.ready_at = at;
    return track_load(ld, name, check);
  endfunction

  function nas_dc_dstore track_store(nas_dc_store st, string name);
    nas_dc_dstore w = new();
    w.st        = st;
    w.name      = name;
    w.seq       = store_seq++;
    w.first_acc = -1;
    w.ack_at    = -1;
    stores.push_back(w);
    return w;
  endfunction

  function nas_dc_dstore store(int thread, addr_t addr, string name, longint at = -1,
                               bit [7:0] mask = 8'h00);
    nas_dc_store st;
    if (mask == 8'h00) mask = core.rand_mask();
    st = core.push_store(thread, addr, rand64(), mask);
    if (at >= 0) st.ready_at = at;
    return track_store(st, name);
  endfunction

  // An AMO as the LSU runs it, with the locked load requested at cycle at.
  function nas_dc_dload amo(int thread, addr_t addr, longint at, string name);
    nas_dc_load ld;
    core.amo_state[thread]     = A_LOAD;
    core.amo_addr[thread]      = addr;
    core.amo_mask_kind[thread] = draw(0, 2);
    stats.bump("amo");
    ld          = core.push_load(0, addr, 1'b1);
    ld.thread   = 1'(thread);
    ld.amo      = 1'b1;
    ld.ready_at = at;
    return track_load(ld, name, 1'b1);
  endfunction

  function void peer(int p, line_t l, int want);
    home.peer_request(p, l, want, 1'b0);
  endfunction

  function bit peer_pending(line_t l, int p);
    nas_dc_line ln = md.get(l);
    if (ln.txn != null && ln.txn.requester == p) return 1'b1;
    foreach (ln.waiting[i]) if (ln.waiting[i].requester == p) return 1'b1;
    return 1'b0;
  endfunction

  function void probe_now(line_t l, bit cap, longint at);
    nas_dc_bmsg b = new();
    b.line     = l;
    b.cap      = cap;
    b.ready_at = at;
    home.bq.push_back(b);
  endfunction

  // =========================================================================
  // Expected words
  // =========================================================================
  function bit [63:0] exp_word(addr_t addr);
    addr_t a = {addr[DC_PA_W-1:3], 3'b000};
    if (expected.exists(a)) return expected[a];
    return init_word(a);
  endfunction

  function bit [63:0] init_word(addr_t addr);
    ldata_t data = init_line(line_of(addr));
    return data[word_of(addr)*64+:64];
  endfunction

  function bit [63:0] home_word(addr_t addr);
    nas_dc_line ln = md.get(line_of(addr));
    return ln.mem[word_of(addr)*64+:64];
  endfunction

  function bit [63:0] peer_word(addr_t addr, int p);
    nas_dc_line ln = md.get(line_of(addr));
    return ln.peer_data[p][word_of(addr)*64+:64];
  endfunction

  function bit peer_holds(line_t l, int p);
    nas_dc_line ln = md.get(l);
    return ln.dir[p] != PERM_N;
  endfunction

  // A reset of cache and home discards the cache's dirty data, so every
  // word falls back to what the home holds.
  function void forget();
    for (int p = 0; p < DC_LD_PORTS; p++) begin
      lreq[p].delete();
      lreq_at[p].delete();
    end
    dacc.delete();
    dacc_at.delete();
    foreach (stores[i]) if (!stores[i].acked) stores[i].seq = -1;
    foreach (expected[a]) expected[a] = home_word(a);
    held_txns.delete();
    held_lines.delete();
    freed_txns.delete();
    held_racks.delete();
    hold_new   = 1'b0;
    hold_racks = 1'b0;
  endfunction

  // =========================================================================
  // Requests and answers of tracked accesses
  // =========================================================================
  function nas_dc_dload find_load(nas_dc_load ld);
    for (int i = loads.size() - 1; i >= 0; i--) if (loads[i].ld == ld) return loads[i];
    return null;
  endfunction

  function nas_dc_dstore find_store(nas_dc_store st);
    for (int i = stores.size() - 1; i >= 0; i--) if (stores[i].st == st) return stores[i];
    return null;
  endfunction

  function void track();
    for (int p = 0; p < DC_LD_PORTS; p++) begin
      if (lreq_at[p].size() != 0 && lreq_at[p][0] == cycle - 2) begin
        nas_dc_dload w = lreq[p].pop_front();
        void'(lreq_at[p].pop_front());
        if (vif.l1ld_resp_valid[p] === 1'b1) load_answer(w, p);
      end
      if (core.req[p] != null) begin
        nas_dc_dload w = find_load(core.req[p]);
        if (w != null) begin
          if (w.first_req < 0) w.first_req = cycle;
          lreq[p].push_back(w);
          lreq_at[p].push_back(cycle);
        end
      end
    end
    if (dacc_at.size() != 0 && dacc_at[0] == cycle - 2) begin
      nas_dc_dstore w = dacc.pop_front();
      void'(dacc_at.pop_front());
      if (vif.l1dr_resp_valid === 1'b1) drain_answer(w);
    end
    if (core.dflight.size() != 0 && core.dflight[$].acc == cycle) begin
      nas_dc_dstore w = find_store(core.dflight[$].st);
      if (w != null) begin
        if (w.first_acc < 0) w.first_acc = cycle;
        w.acc_at.push_back(cycle);
        dacc.push_back(w);
        dacc_at.push_back(cycle);
      end
    end
    for (int t = 0; t < DC_THREADS; t++) if (core.amo_state[t] == A_LOCKED) take_unlock(t);
  endfunction

  function void load_answer(nas_dc_dload w, int p);
    int        status = int'(vif.l1ld_resp_status[p*2+:2]);
    int        cause = int'(vif.obs_ld_cause[p*4+:4]);
    bit [63:0] data = vif.l1ld_resp_data[p*64+:64];
    bit [63:0] want;
    w.status.push_back(status);
    w.cause.push_back(cause);
    w.resp_at.push_back(cycle);
    if (status == ST_MISS) w.misses++;
    if (status != ST_HIT) return;
    w.hit_seen = 1'b1;
    w.hit_req  = cycle - 2;
    want       = exp_word(w.ld.addr);
    if (w.check && data !== want)
      fail($sformatf("%s: load of %h returned %h, expected %h", w.name, w.ld.addr, data, want));
  endfunction

  function void drain_answer(nas_dc_dstore w);
    int status = int'(vif.l1dr_resp_status);
    int cause = int'(vif.obs_dr_cause);
    int flight = 0;
    int t = int'(w.st.thread);
    w.status.push_back(status);
    w.cause.push_back(cause);
    if (status == DR_ACK) begin
      addr_t a = {w.st.addr[DC_PA_W-1:3], 3'b000};
      expected[a] = merge_word(exp_word(a), w.st.data, w.st.mask);
      w.acked     = 1'b1;
      w.ack_at    = cycle;
      foreach (stores[i])
      if (stores[i].seq >= 0 && stores[i].seq < w.seq && int'(stores[i].st.thread) == t &&
          !stores[i].acked)
        fail($sformatf("%s acked before the older store %s of thread %0d", w.name, stores[i].name, t
             ));
      return;
    end
    if (cause == int'(DC_CAUSE_WINDOW)) return;
    w.refused++;
    foreach (core.dflight[i]) if (int'(core.dflight[i].st.thread) == t) flight++;
    if (flight > w.flight_max) w.flight_max = flight;
  endfunction

  // The unlocking write that the driver queued after a locked hit
  function void take_unlock(int t);
    nas_dc_dload  amo_ld = null;
    nas_dc_dstore w;
    foreach (loads[i])
    if (loads[i].ld.amo && loads[i].ld.thread == 1'(t) && loads[i].hit_seen && !loads[i].unlock_taken)
      amo_ld = loads[i];
    if (amo_ld == null) return;
    for (int i = 0; i < core.prog[t].size(); i++) begin
      if (core.prog[t][i].kind != DC_KIND_UNLOCK || find_store(core.prog[t][i]) != null) continue;
      w = track_store(core.prog[t][i], {amo_ld.name, " unlock"});
      amo_ld.unlock_taken = 1'b1;
      if (unlock_plus_one) begin
        w.st.data = amo_ld.ld.value + 64'd1;
        w.st.mask = 8'hff;
      end
      if (hold_unlock) w.st.ready_at = NEVER;
      unlocks.push_back(w);
      amo_ld.unlock = w;
    end
  endfunction

  function void free_unlocks();
    hold_unlock = 1'b0;
    foreach (unlocks[i])
    if (!unlocks[i].acked && unlocks[i].seq >= 0) unlocks[i].st.ready_at = cycle + 1;
  endfunction

  // =========================================================================
  // Holds of Grants and ReleaseAcks at the home
  // =========================================================================
  function bit txn_known(nas_dc_txn t);
    foreach (held_txns[i]) if (held_txns[i] == t) return 1'b1;
    foreach (freed_txns[i]) if (freed_txns[i] == t) return 1'b1;
    return 1'b0;
  endfunction

  function void holds();
    if (hold_new)
      foreach (md.lines[l]) begin
        nas_dc_txn t = md.lines[l].txn;
        if (t == null || t.requester != 0 || t.stage != T_WAIT || txn_known(t)) continue;
        t.start_at = NEVER;
        held_txns.push_back(t);
        held_lines.push_back(l);
      end
    if (hold_racks)
      for (int i = home.dq.size() - 1; i >= 0; i--) begin
        if (home.dq[i].kind != DC_D_RELEASEACK) continue;
        if (i == 0 && (home.d_drive || home.d_beat != 0)) continue;
        held_racks.push_front(home.dq[i]);
        home.dq.delete(i);
      end
  endfunction

  function int held_count();
    return held_txns.size();
  endfunction

  function bit held(line_t l);
    foreach (held_lines[i]) if (held_lines[i] == l) return 1'b1;
    return 1'b0;
  endfunction

  function void free_grant(line_t l, longint at);
    for (int i = held_txns.size() - 1; i >= 0; i--)
    if (held_lines[i] == l) begin
      held_txns[i].start_at = at;
      freed_txns.push_back(held_txns[i]);
      held_txns.delete(i);
      held_lines.delete(i);
    end
  endfunction

  function void free_grants();
    hold_new = 1'b0;
    while (held_lines.size() != 0) free_grant(held_lines[0], cycle + 1);
  endfunction

  function void free_racks();
    hold_racks = 1'b0;
    foreach (held_racks[i]) begin
      held_racks[i].ready_at = cycle + 1;
      home.dq.push_back(held_racks[i]);
    end
    held_racks.delete();
  endfunction

  // =========================================================================
  // Answers
  // =========================================================================
  function string ld_status(int status);
    case (status)
      ST_HIT:    return "hit";
      ST_MISS:   return "miss";
      ST_REPLAY: return "replay";
      default:   return $sformatf("status %0d", status);
    endcase
  endfunction

  function string dr_status(int status);
    case (status)
      DR_ACK:   return "ack";
      DR_MISS:  return "miss";
      DR_RETRY: return "retry";
      default:  return $sformatf("status %0d", status);
    endcase
  endfunction

  function string load_answers(nas_dc_dload w);
    string s = "";
    foreach (w.status[i]) begin
      s = {s, i == 0 ? "" : ", ", ld_status(w.status[i])};
      if (w.cause[i] != 0) s = {s, " ", cause_name(w.cause[i])};
      if (i == 7 && w.status.size() > 9) begin
        s = {s, $sformatf(" ... (%0d answers)", w.status.size())};
        break;
      end
    end
    return s;
  endfunction

  function string store_answers(nas_dc_dstore w);
    string s = "";
    foreach (w.status[i]) begin
      s = {s, i == 0 ? "" : ", ", dr_status(w.status[i])};
      if (w.cause[i] != 0) s = {s, " ", cause_name(w.cause[i])};
      if (i == 7 && w.status.size() > 9) begin
        s = {s, $sformatf(" ... (%0d answers)", w.status.size())};
        break;
      end
    end
    return s;
  endfunction

  // An answer lost to another requester's allocation turn is skipped.
  function void expect_load(nas_dc_dload w, int status, bit [DC_CAUSE_W-1:0] cause);
    int i = 0;
    while (i < w.cause.size() && w.cause[i] == int'(DC_CAUSE_ALLOC)) i++;
    if (i >= w.status.size()) fail($sformatf("%s: no answer other than ALLOC", w.name));
    else if (w.status[i] != status || w.cause[i] != int'(cause))
      fail($sformatf(
           "%s: answered %s %s, expected %s %s",
           w.name,
           ld_status(
               w.status[i]
           ),
           cause_name(
               w.cause[i]
           ),
           ld_status(
               status
           ),
           cause_name(
               int'(cause)
           )
           ));
    else
      note($sformatf("%s: %s %s as expected", w.name, ld_status(status), cause_name(int'(cause))));
  endfunction

  function void expect_store(nas_dc_dstore w, int status, bit [DC_CAUSE_W-1:0] cause);
    int i = 0;
    while (i < w.cause.size() && w.cause[i] == int'(DC_CAUSE_ALLOC)) i++;
    if (i >= w.status.size()) fail($sformatf("%s: no answer other than ALLOC", w.name));
    else if (w.status[i] != status || w.cause[i] != int'(cause))
      fail($sformatf(
           "%s: answered %s %s, expected %s %s",
           w.name,
           dr_status(
               w.status[i]
           ),
           cause_name(
               w.cause[i]
           ),
           dr_status(
               status
           ),
           cause_name(
               int'(cause)
           )
           ));
    else
      note($sformatf("%s: %s %s as expected", w.name, dr_status(status), cause_name(int'(cause))));
  endfunction

  function int load_causes(nas_dc_dload w, bit [DC_CAUSE_W-1:0] cause);
    int n = 0;
    foreach (w.cause[i]) n += (w.cause[i] == int'(cause));
    return n;
  endfunction

  function int store_causes(nas_dc_dstore w, bit [DC_CAUSE_W-1:0] cause);
    int n = 0;
    foreach (w.cause[i]) n += (w.cause[i] == int'(cause));
    return n;
  endfunction

  function bit answered_all(nas_dc_dload list[$]);
    foreach (list[i]) if (list[i].status.size() == 0) return 1'b0;
    return 1'b1;
  endfunction

  // Loads of every word the test wrote, plus word 0 of the given lines
  function void read_back(line_t lines_to_read[$]);
    int p = 0;
    ld_list.delete();
    foreach (expected[a]) begin
      ld_list.push_back(load(p, a, $sformatf("read-back %h", a)));
      p ^= 1;
    end
    foreach (lines_to_read[i]) begin
      ld_list.push_back(
          load(p, {lines_to_read[i], 6'h00}, $sformatf("read-back %h", {lines_to_read[i], 6'h00})));
      p ^= 1;
    end
  endfunction

  function void read_back_done();
    foreach (ld_list[i]) if (!ld_list[i].hit_seen) fail($sformatf("%s: no hit", ld_list[i].name));
  endfunction

  function string rel(longint at, longint base);
    if (at < 0) return "none";
    return at >= base ? $sformatf("r+%0d", at - base) : $sformatf("r-%0d", base - at);
  endfunction

  // =========================================================================
  // End: every line taken back and compared at the home
  // =========================================================================
  function void sweep();
    case (step)
      900: begin
        home.collect_all();
        go(901, "every line taken back by a peer", 3000);
      end
      901:
      if (calm()) begin
        int words = 0;
        foreach (expected[a]) begin
          bit [63:0] got = home_word(a);
          words++;
          if (got !== expected[a])
            fail($sformatf("word %h at the home is %h, expected %h", a, got, expected[a]));
        end
        note($sformatf("%0d written words compared at the home after every line came back", words));
        finished = 1'b1;
      end
      default: ;
    endcase
  endfunction

  // =========================================================================
  // C1: probe of the AMO's line around the locked load
  // =========================================================================
  function void c1_probe_lock();
    addr_t word0 = {ln_x, 6'h00};
    case (step)
      0: begin
        iters = 20;
        ln_x  = fresh_line(9);
        void'(store(0, {ln_x, 6'h08}, "setup store"));
        go(1, "line held in M", 600);
      end
      1: if (calm()) go(2, "probe hold after the fill over", 100);
      2:
      if (cycle >= step_at + 45) begin
        offset  = longint'(iter) % 10 - 3;
        flag    = iter < 10;
        at_r    = cycle + 20;
        ld_a    = amo(iter % 2, word0, at_r, $sformatf("AMO %0d", iter));
        pinned  = 1'b0;
        at_b    = -1;
        at_pack = -1;
        peer(1, ln_x, flag ? PERM_U : PERM_S);
        go(3, $sformatf("AMO, probe %s at r%s%0d", flag ? "toN" : "toS", offset < 0 ? "" : "+", offset),
           1500);
      end
      3: begin
        if (!pinned)
          foreach (home.bq[i])
          if (home.bq[i].line == ln_x) begin
            home.bq[i].ready_at = at_r + offset;
            pinned = 1'b1;
          end
        if (vif.link_b_valid === 1'b1 && vif.link_b_ready === 1'b1 && vif.link_b_line == ln_x &&
            at_b < 0)
          at_b = cycle;
        if (vif.link_c_valid === 1'b1 && vif.link_c_kind == DC_C_PROBEACK &&
            vif.link_c_line == ln_x && at_pack < 0)
          at_pack = cycle;
        if (calm()) begin
          c1_report();
          peer(1, ln_x, PERM_S);
          go(4, "peer read", 600);
        end
      end
      4:
      if (calm()) begin
        bit [63:0] got = peer_word({ln_x, 6'h00}, 1);
        if (got !== exp_word(word0))
          fail($sformatf("peer read %h of the AMO word after AMO %0d, expected %h", got, iter,
                         exp_word(word0)));
        iter++;
        if (iter < iters) begin
          void'(store(0, {ln_x, 3'(draw(1, 7)), 3'b000}, "store to take the line back"));
          go(1, "line held in M again", 600);
        end else begin
          $display("FIGURE c1_probe_waited_for_lock %0d", seen_of("probe waited for the lock"));
          $display("FIGURE c1_probe_before_lock %0d", seen_of("probe before the locked hit"));
          if (seen_of("probe waited for the lock") == 0)
            fail("no probe arrived while the lock or the locked load was in flight");
          go(900, "sweep");
        end
      end
      default: ;
    endcase
  endfunction

  function void c1_report();
    longint lock_to = -1;
    string  what;
    if (ld_a.unlock != null && ld_a.unlock.acc_at.size() != 0) lock_to = ld_a.unlock.acc_at[$];
    what = $sformatf(
        "AMO %0d probe %s planned r%s%0d: probe taken %s, ProbeAck %s, locked hit request %s, unlock %s, answers %s",
        iter,
        flag ? "toN" : "toS",
        offset < 0 ? "" : "+",
        offset,
        rel(
            at_b, at_r
        ),
        rel(
            at_pack, at_r
        ),
        rel(
            ld_a.hit_req, at_r
        ),
        rel(
            lock_to, at_r
        ),
        load_answers(
            ld_a
        )
    );
    note(what);
    if (ld_a.first_req != at_r)
      fail($sformatf("locked load requested in cycle %0d, planned %0d", ld_a.first_req, at_r));
    if (at_b != at_r + offset)
      fail($sformatf("probe taken in cycle %0d, planned %0d", at_b, at_r + offset));
    if (!ld_a.hit_seen || lock_to < 0) fail({"AMO did not complete: ", what});
    else if (at_pack >= ld_a.hit_req && at_pack <= lock_to)
      fail({"ProbeAck of the locked line inside the lock: ", what});
    else if (at_pack > lock_to) count("probe waited for the lock");
    else count("probe before the locked hit");
  endfunction

  // =========================================================================
  // C2: store and locked load to a victim that is leaving
  // =========================================================================
  // The set holds V and W in S, six ways reserved by MSHRs, so the next miss
  // chooses V or W. The first trial only learns which one, since a fresh set
  // starts from the same pseudo-LRU state.
  function void c2_victim_store();
    int    kind = (iter - 1) / 6;
    line_t target;
    case (step)
      0: begin
        iters = 13;
        ln_set.delete();
        for (int i = 0; i < 9; i++) ln_set.push_back(fresh_line(46 + iter));
        ld_list.delete();
        ld_list.push_back(load(0, {ln_set[0], 6'h00}, "V"));
        ld_list.push_back(load(0, {ln_set[1], 6'h00}, "W"));
        go(1, "V and W held in S", 400);
      end
      1:
      if (calm()) begin
        hold_new = 1'b1;
        ld_list.delete();
        for (int i = 2; i < 8; i++)
        ld_list.push_back(load(0, {ln_set[i], 6'h00}, "reserving miss"));
        go(2, "six ways reserved by MSHRs", 400);
      end
      2:
      if (held_count() == 6 && answered_all(ld_list)) begin
        at_r   = cycle + 4;
        ld_b   = load(1, {ln_set[8], 6'h00}, "miss with a valid victim", 1'b1, at_r);
        ld_a   = null;
        st_a   = null;
        offset = (longint'(iter) - 1) % 6 - 1;
        target = flag ? ln_set[1] : ln_set[0];
        if (iter > 0 && kind == 0)
          st_a = store(0, {target, 3'(draw(0, 7)), 3'b000}, "store to the victim", at_r + offset);
        if (iter > 0 && kind == 1)
          ld_a = amo(
              0, {target, 3'(draw(0, 7)), 3'b000}, at_r + offset, "locked load of the victim"
          );
        go(3, "victim chosen and evicted", 400);
      end
      3:
      if ((md.get(
              ln_set[0]
          ).last_inv >= at_r || md.get(
              ln_set[1]
          ).last_inv >= at_r) && ld_b.status.size() != 0 && (st_a == null || st_a.status.size() != 0
              ) && (ld_a == null || ld_a.status.size() != 0)) begin
        longint v_at = md.get(ln_set[0]).last_inv;
        longint w_at = md.get(ln_set[1]).last_inv;
        bit w_left = w_at >= at_r && !(v_at >= at_r && v_at < w_at);
        if (iter == 0) begin
          flag = w_left;
          note($sformatf("a miss in a fresh set chooses %s", w_left ? "W" : "V"));
        end else if (w_left != flag) begin
          note($sformatf(
               "trial %0d: the victim is %s, not as in the first trial", iter, w_left ? "W" : "V"));
          count("victim moved");
        end
        free_grants();
        go(4, "misses filled", 1500);
      end
      4:
      if (calm()) begin
        line_t rest[$];
        foreach (ln_set[i]) rest.push_back(ln_set[i]);
        read_back(rest);
        go(5, "set read back", 1500);
      end
      5:
      if (calm()) begin
        read_back_done();
        if (st_a != null) begin
          note($sformatf(
               "trial %0d store at r%s%0d: %s",
               iter,
               offset < 0 ? "" : "+",
               offset,
               store_answers(
                   st_a
               )
               ));
          if (store_causes(st_a, DC_CAUSE_LEAVING) != 0) count("store LEAVING");
        end
        if (ld_a != null) begin
          note($sformatf(
               "trial %0d locked load at r%s%0d: %s",
               iter,
               offset < 0 ? "" : "+",
               offset,
               load_answers(
                   ld_a
               )
               ));
          if (load_causes(ld_a, DC_CAUSE_LEAVING) != 0) count("locked LEAVING");
        end
        iter++;
        if (iter < iters) go(0, "next trial");
        else begin
          $display("FIGURE c2_store_leaving_trials %0d", seen_of("store LEAVING"));
          $display("FIGURE c2_locked_leaving_trials %0d", seen_of("locked LEAVING"));
          if (seen_of("store LEAVING") == 0) fail("no store met its line leaving");
          if (seen_of("locked LEAVING") == 0) fail("no locked load met its line leaving");
          go(900, "sweep");
        end
      end
      default: ;
    endcase
  endfunction

  // =========================================================================
  // C3: two fills of one tag row
  // =========================================================================
  // Each set takes four trials, which fill ways 0 and 1, then 2 and 3, and
  // so on, because a miss takes the lowest invalid way. In the last two sets
  // line A is held in S first and its store upgrades it with a Grant without
  // data.
  function void c3_tag_merge();
    int    gaps[3] = '{1, 3, 5};
    line_t first;
    line_t second;
    case (step)
      0: begin
        iters = 32;
        if (iter % 4 == 0) ln_set.delete();
        ln_set.push_back(fresh_line(10 + iter / 4));
        ln_set.push_back(fresh_line(10 + iter / 4));
        if (iter >= 24) begin
          void'(load(0, {ln_set[$-1], 6'h08}, "A held in S"));
          go(4, "A held in S", 300);
        end else begin
          hold_new = 1'b1;
          ld_a     = load(0, {ln_set[$-1], 6'h08}, "miss A");
          ld_b     = load(0, {ln_set[$], 6'h30}, "miss B");
          go(1, "two misses of one tag row outstanding", 300);
        end
      end
      4:
      if (calm()) begin
        hold_new = 1'b1;
        void'(store(0, {ln_set[$-1], 6'h08}, "upgrade of A"));
        ld_b = load(0, {ln_set[$], 6'h30}, "miss B");
        go(1, "upgrade and miss of one tag row outstanding", 300);
      end
      1:
      if (held(ln_set[$-1]) && held(ln_set[$])) begin
        flag   = iter < 24 ? 1'((iter / 4) % 2) : 1'(iter % 2);
        offset = iter < 24 ? longint'(gaps[iter/8]) : longint'(gaps[(iter/2)%3]);
        first  = flag ? ln_set[$] : ln_set[$-1];
        second = flag ? ln_set[$-1] : ln_set[$];
        free_grant(first, cycle + 1);
        free_grant(second, cycle + 1 + offset);
        hold_new   = 1'b0;
        at_grant_a = -1;
        at_grant_b = -1;
        go(2, "Grants returned", 300);
      end
      2: begin
        if (vif.link_d_valid === 1'b1 && vif.link_d_ready === 1'b1 && vif.link_d_kind == DC_D_GRANT &&
            (vif.link_d_beat == 1'b1 || vif.link_d_has_data == 1'b0)) begin
          line_t l = md.mshr_line[vif.link_d_mshr];
          if (l == ln_set[$-1]) at_grant_a = cycle;
          if (l == ln_set[$]) at_grant_b = cycle;
        end
        if (calm()) begin
          if (at_grant_a < 0 || at_grant_b < 0 ||
              (flag ? at_grant_b > at_grant_a : at_grant_a > at_grant_b))
            fail($sformatf("Grants not in the planned order (A %0d, B %0d)", at_grant_a, at_grant_b
                 ));
          read_back(ln_set);
          go(3, "lines of the set read back", 600);
        end
      end
      3:
      if (calm()) begin
        string kind = iter < 24 ? "two misses" : "upgrade and miss";
        read_back_done();
        foreach (ld_list[i])
        if (ld_list[i].misses != 0)
          fail($sformatf("%s missed after its line was filled, so its tag was lost", ld_list[i].name
               ));
        note($sformatf(
             "trial %0d: %s, set %0d ways %0d and %0d, %s Grant first, last beats %0d apart, %0d lines hit",
             iter,
             kind,
             10 + iter / 4,
             2 * (iter % 4),
             2 * (iter % 4) + 1,
             flag ? "B" : "A",
             flag ? at_grant_a - at_grant_b : at_grant_b - at_grant_a,
             ln_set.size()
             ));
        iter++;
        if (iter < iters) go(0, "next trial");
        else go(900, "sweep");
      end
      default: ;
    endcase
  endfunction

  // =========================================================================
  // C4: stores alternating between two rows of one bank
  // =========================================================================
  // Element i of array a or b, or with a stride of two lines, so that every
  // element is in a row of its own on bank 0.
  function addr_t elem(bit second, int i, bit spread = 1'b0);
    line_t l = second ? ln_set[1] : ln_set[0];
    return {l[DC_LINE_W-1:DC_SET_W], 12'(spread ? 128 * i : 8 * i)};
  endfunction

  function void c4_bank_rows();
    int n = 32;
    string names[4] = '{
        "c4_bank_rows_one_thread",
        "c4_bank_rows_two_threads",
        "c4_bank_rows_with_loads",
        "c4_bank_rows_row_per_store"
    };
    case (step)
      0: begin
        ln_set.delete();
        ln_set.push_back(fresh_line(0));
        ln_set.push_back(fresh_line(0));
        for (int i = 0; i < n; i++) begin
          if (i % 8 == 0) void'(store(0, elem(0, i), "a line"));
          if (i % 8 == 0) void'(store(0, elem(1, i), "b line"));
          void'(store(0, elem(0, i, 1'b1), "a line"));
          void'(store(0, elem(1, i, 1'b1), "b line"));
        end
        go(1, "arrays held in M", 2000);
      end
      1:
      if (calm()) begin
        core.first_accept = -1;
        meas_start        = core.dr_accepts;
        meas_replays      = core.ld_replays[0] + core.ld_replays[1];
        for (int i = 0; i < n; i++) begin
          void'(store(0, elem(0, i, iter == 3), "a[i]"));
          void'(store(int'(iter == 1), elem(1, i, iter == 3), "b[i]"));
          if (iter == 2)
            for (int p = 0; p < DC_LD_PORTS; p++)
            void'(load(p, elem(1'(draw(0, 1)), draw(0, n - 1)), "load beside the stores", 1'b0));
        end
        go(2, names[iter], 2000);
      end
      2:
      if (calm()) begin
        longint accepted = core.dr_accepts - meas_start;
        rate = real'(2 * n) / real'(core.last_accept - core.first_accept + 1);
        $display("FIGURE %s %0.2f (%0d acceptances for %0d stores, %0d load replays)", names[iter],
                 rate, accepted, 2 * n, core.ld_replays[0] + core.ld_replays[1] - meas_replays);
        if (accepted != longint'(2 * n))
          fail($sformatf(
               "%s: %0d acceptances for %0d stores to lines in M", names[iter], accepted, 2 * n));
        if (iter != 2 && rate < 0.45)
          fail($sformatf("%s: %0.2f drains a cycle, expected about 0.5", names[iter], rate));
        read_back(ln_set);
        go(3, "arrays read back", 1000);
      end
      3:
      if (calm()) begin
        read_back_done();
        iter++;
        if (iter < 4) go(1, "next pass");
        else go(900, "sweep");
      end
      default: ;
    endcase
  endfunction

  // =========================================================================
  // C5: refusal windows while the writeback buffer is full
  // =========================================================================
  function void c5_window();
    case (step)
      0: begin
        ln_set.delete();
        for (int i = 0; i < 8; i++) begin
          ln_set.push_back(fresh_line(33));
          void'(store(0, {ln_set[i], 6'h00}, "filling store"));
        end
        go(1, "set full of lines in M", 1000);
      end
      1:
      if (calm()) begin
        hold_racks = 1'b1;
        ld_list.delete();
        for (int i = 0; i < 2; i++) begin
          ln_set.push_back(fresh_line(33));
          ld_list.push_back(load(0, {ln_set[$], 6'h00}, "evicting miss"));
        end
        go(2, "two dirty evictions wait for their ReleaseAcks", 400);
      end
      2:
      if (home.wb_busy[0] && home.wb_busy[1] && held_racks.size() == 2 && ld_list[0].hit_seen &&
          ld_list[1].hit_seen) begin
        ln_set.push_back(fresh_line(33));
        st_list.delete();
        st_list.push_back(store(0, {ln_set[$], 6'h00}, "S1 miss needing a victim"));
        st_list.push_back(store(0, {ln_set[0], 6'h10}, "S2"));
        st_list.push_back(store(0, {ln_set[0], 6'h10}, "S3 same word as S2"));
        st_list.push_back(store(0, {ln_set[1], 6'h18}, "S4"));
        go(3, "S1 refused with drains in flight", 200);
      end
      3:
      if (st_list[0].refused != 0) begin
        expect_store(st_list[0], DR_RETRY, DC_CAUSE_WB_FULL);
        st_list.push_back(store(1, {ln_set[2], 6'h20}, "T1 other thread"));
        st_list.push_back(store(1, {ln_set[3], 6'h28}, "T2 other thread"));
        st_list.push_back(store(1, {home.wb_line[0], 6'h08}, "T3 line in the buffer"));
        go(4, "window retries while the buffer is full", 400);
      end
      4:
      if (cycle >= step_at + 150) begin
        at_r = cycle;
        free_racks();
        go(5, "every store drained", 1500);
      end
      5:
      if (calm()) begin
        read_back(ln_set);
        go(6, "set read back", 1500);
      end
      6:
      if (calm()) begin
        int windows = 0;
        read_back_done();
        foreach (st_list[i]) begin
          note($sformatf("%s: %s", st_list[i].name, store_answers(st_list[i])));
          windows += store_causes(st_list[i], DC_CAUSE_WINDOW);
        end
        $display("FIGURE c5_s1_refusals_wb_full %0d", store_causes(st_list[0], DC_CAUSE_WB_FULL));
        $display("FIGURE c5_drains_in_flight_at_refusal %0d", st_list[0].flight_max);
        $display("FIGURE c5_window_retries %0d", windows);
        if (store_causes(st_list[0], DC_CAUSE_WB_FULL) < 2)
          fail("S1 was not refused twice for a full writeback buffer");
        if (st_list[0].flight_max < 2)
          fail("fewer than two drains of the thread in flight at the refusal of S1");
        if (windows < 4) fail("fewer than four WINDOW retries behind S1");
        for (int i = 4; i < 6; i++)
        if (!st_list[i].acked || st_list[i].ack_at >= at_r)
          fail($sformatf("%s was not acked while the other thread was refused", st_list[i].name));
        if (store_causes(st_list[6], DC_CAUSE_WB_LINE) == 0)
          fail("T3 to a line in the writeback buffer was never retried WB_LINE");
        go(900, "sweep");
      end
      default: ;
    endcase
  endfunction

  // =========================================================================
  // C6: AMOs against a peer on one line
  // =========================================================================
  // Bound: each AMO of the cache reaches its locked hit within
  // C6_CYCLES_MAX cycles of its first locked-load request, with at most
  // C6_MISSES_MAX misses. After its fill the line stays for the probe hold,
  // and the retry comes 6 to 20 cycles after the fill.
  function void c6_amo_pingpong();
    addr_t      word0 = {ln_x, 6'h00};
    nas_dc_line ln;
    case (step)
      0: begin
        iters           = 24;
        ln_x            = fresh_line(20);
        unlock_plus_one = 1'b1;
        ld_a            = null;
        go(1, "AMOs against the peer", 40000);
      end
      1: begin
        c6_peer(1'b1);
        if (ld_a != null && !ld_a.ld.done && ld_a.ld.state == L_READY && ld_a.ld.mshr >= 0 &&
            ld_a.delays < ld_a.misses) begin
          ld_a.ld.ready_at = cycle + longint'(draw(6, 20));
          ld_a.delays++;
        end
        if (ld_a != null && ld_a.hit_seen && ld_a.delays >= 0) begin
          longint took = ld_a.hit_req - ld_a.first_req;
          if (took > amo_cycles_max) amo_cycles_max = took;
          if (ld_a.misses > amo_misses_max) amo_misses_max = ld_a.misses;
          if (ld_a.misses != 0) count("AMO took the line back");
          if (took > C6_CYCLES_MAX || ld_a.misses > C6_MISSES_MAX)
            fail($sformatf(
                 "%s took %0d cycles and %0d misses, bound %0d and %0d: %s",
                 ld_a.name,
                 took,
                 ld_a.misses,
                 C6_CYCLES_MAX,
                 C6_MISSES_MAX,
                 load_answers(
                     ld_a
                 )
                 ));
          ld_a.delays = -1;
        end
        if (ld_a != null && !ld_a.hit_seen && ld_a.first_req >= 0 &&
            cycle - ld_a.first_req > C6_CYCLES_MAX)
          fail($sformatf(
               "%s has no locked hit %0d cycles after its first request: %s",
               ld_a.name,
               cycle - ld_a.first_req,
               load_answers(
                   ld_a
               )
               ));
        if ((ld_a == null || (ld_a.unlock != null && ld_a.unlock.acked)) &&
            core.amo_state[0] == A_IDLE && core.amo_state[1] == A_IDLE) begin
          if (iter == iters) go(2, "peer stops", 600);
          else begin
            ld_a = amo(iter % 2, word0, cycle + longint'(draw(1, 8)),
                       $sformatf("cache AMO %0d", iter));
            iter++;
          end
        end
      end
      2: begin
        c6_peer(1'b0);
        if (calm()) begin
          if (peer_holds(ln_x, 1)) home.peer_request(1, ln_x, PERM_N, 1'b1);
          go(3, "peer released the line", 600);
        end
      end
      3:
      if (calm()) begin
        bit [63:0] first = init_word({ln_x, 6'h00});
        bit [63:0] got = home_word({ln_x, 6'h00});
        $display("FIGURE c6_cache_amos %0d", iters);
        $display("FIGURE c6_peer_amos %0d", peer_amos);
        $display("FIGURE c6_amo_cycles_max %0d (bound %0d)", amo_cycles_max, C6_CYCLES_MAX);
        $display("FIGURE c6_amo_misses_max %0d (bound %0d)", amo_misses_max, C6_MISSES_MAX);
        if (got !== first + 64'(iters) + 64'(peer_amos))
          fail($sformatf(
               "counter %h after %0d cache and %0d peer increments from %h",
               got,
               iters,
               peer_amos,
               first
               ));
        $display("FIGURE c6_cache_amos_after_a_miss %0d", seen_of("AMO took the line back"));
        if (peer_amos < iters / 4 || seen_of("AMO took the line back") < iters / 4)
          fail($sformatf(
               "too little contention: %0d peer AMOs, %0d cache AMOs after a miss",
               peer_amos,
               seen_of(
                   "AMO took the line back"
               )
               ));
        go(900, "sweep");
      end
      default: ;
    endcase
  endfunction

  // The peer increments word 0 each time it is granted the line, and asks
  // for it again as soon as it has lost it.
  function void c6_peer(bit again);
    nas_dc_line ln = md.get(ln_x);
    addr_t      word0 = {ln_x, 6'h00};
    if (ln.dir[1] == PERM_U) begin
      if (!peer_has) begin
        bit [63:0] got = ln.peer_data[1][63:0];
        if (got !== exp_word(word0))
          fail($sformatf("peer granted word %h, expected %h", got, exp_word(word0)));
        ln.peer_data[1][63:0] = got + 64'd1;
        ln.peer_dirty[1]      = 1'b1;
        expected[word0]       = got + 64'd1;
        peer_amos++;
        peer_has = 1'b1;
      end
    end else begin
      peer_has = 1'b0;
      if (again && !peer_pending(ln_x, 1)) peer(1, ln_x, PERM_U);
    end
  endfunction

  // =========================================================================
  // MSHR_FULL
  // =========================================================================
  function void mshr_full();
    case (step)
      0: begin
        hold_new = 1'b1;
        ln_set.delete();
        ld_list.delete();
        for (int i = 0; i < DC_MSHRS; i++) begin
          ln_set.push_back(fresh_line(16 + i));
          ld_list.push_back(load(0, {ln_set[i], 6'h00}, $sformatf("miss %0d", i)));
        end
        go(1, "eight misses outstanding", 400);
      end
      1:
      if (held_count() == DC_MSHRS && vif.obs_mshr_busy === 8'hff && answered_all(ld_list)) begin
        ln_set.push_back(fresh_line(30));
        ld_a = load(1, {ln_set[$], 6'h00}, "ninth miss");
        go(2, "ninth miss answered", 100);
      end
      2:
      if (ld_a.status.size() != 0) begin
        expect_load(ld_a, ST_REPLAY, DC_CAUSE_MSHR_FULL);
        ld_b = load(1, {ln_set[0], 6'h10}, "load of a line an MSHR holds");
        ln_set.push_back(fresh_line(31));
        st_a = store(0, {ln_set[$], 6'h00}, "drain miss with every MSHR busy");
        go(3, "merge and drain answered", 100);
      end
      3:
      if (ld_b.status.size() != 0 && st_a.status.size() != 0 && cycle >= step_at + 30) begin
        expect_load(ld_b, ST_MISS, DC_CAUSE_NONE);
        if (ld_b.ld.mshr != ld_list[0].ld.mshr)
          fail($sformatf(
               "load of a line that MSHR %0d holds named MSHR %0d", ld_list[0].ld.mshr, ld_b.ld.mshr
               ));
        expect_store(st_a, DR_RETRY, DC_CAUSE_MSHR_FULL);
        note($sformatf("ninth miss while full: %s", load_answers(ld_a)));
        free_grants();
        go(4, "every miss filled", 1500);
      end
      4:
      if (calm()) begin
        read_back(ln_set);
        go(5, "lines read back", 1000);
      end
      5:
      if (calm()) begin
        read_back_done();
        $display("FIGURE mshr_full_busy_max %0d", mshr_max);
        go(900, "sweep");
      end
      default: ;
    endcase
  endfunction

  // =========================================================================
  // WB_FULL
  // =========================================================================
  function void wb_full();
    case (step)
      0: begin
        ln_set.delete();
        for (int i = 0; i < 8; i++) begin
          ln_set.push_back(fresh_line(34));
          void'(store(0, {ln_set[i], 6'h00}, "filling store"));
        end
        go(1, "set full of lines in M", 1000);
      end
      1:
      if (calm()) begin
        hold_racks = 1'b1;
        ld_list.delete();
        for (int i = 0; i < 2; i++) begin
          ln_set.push_back(fresh_line(34));
          ld_list.push_back(load(0, {ln_set[$], 6'h00}, "evicting miss"));
        end
        go(2, "both buffer entries wait for ReleaseAcks", 400);
      end
      2:
      if (home.wb_busy[0] && home.wb_busy[1] && held_racks.size() == 2 && ld_list[0].hit_seen &&
          ld_list[1].hit_seen) begin
        ln_set.push_back(fresh_line(34));
        ld_a = load(1, {ln_set[$], 6'h00}, "miss with the buffer full");
        go(3, "load answered", 100);
      end
      3:
      if (ld_a.status.size() != 0) begin
        expect_load(ld_a, ST_REPLAY, DC_CAUSE_WB_FULL);
        ln_set.push_back(fresh_line(34));
        st_a = store(1, {ln_set[$], 6'h00}, "drain miss with the buffer full");
        go(4, "drain answered", 100);
      end
      4:
      if (st_a.status.size() != 0) begin
        expect_store(st_a, DR_RETRY, DC_CAUSE_WB_FULL);
        go(5, "buffer held", 100);
      end
      5:
      if (cycle >= step_at + 40) begin
        note($sformatf("load while full: %s", load_answers(ld_a)));
        note($sformatf("drain while full: %s", store_answers(st_a)));
        free_racks();
        go(6, "every miss filled", 1500);
      end
      6:
      if (calm()) begin
        read_back(ln_set);
        go(7, "lines read back", 1500);
      end
      7:
      if (calm()) begin
        read_back_done();
        go(900, "sweep");
      end
      default: ;
    endcase
  endfunction

  // =========================================================================
  // NO_VICTIM
  // =========================================================================
  // Eight MSHRs cannot reserve all eight ways and leave one MSHR free, and
  // MSHR_FULL is checked first. Seven ways are reserved by MSHRs and the
  // eighth holds the locked line.
  function void set_reserved();
    case (step)
      0: begin
        ln_set.delete();
        ln_set.push_back(fresh_line(35));
        void'(store(0, {ln_set[0], 6'h08}, "setup store"));
        go(1, "line held in M", 600);
      end
      1:
      if (calm()) begin
        hold_unlock = 1'b1;
        ld_a        = amo(0, {ln_set[0], 6'h00}, cycle + 2, "AMO holding the lock");
        go(2, "lock held", 300);
      end
      2:
      if (core.amo_state[0] == A_LOCKED && ld_a.unlock != null) begin
        hold_new = 1'b1;
        ld_list.delete();
        for (int i = 0; i < 7; i++) begin
          ln_set.push_back(fresh_line(35));
          ld_list.push_back(load(1, {ln_set[$], 6'h00}, "reserving miss"));
        end
        go(3, "seven ways reserved by MSHRs", 400);
      end
      3:
      if (held_count() == 7 && answered_all(ld_list)) begin
        ln_set.push_back(fresh_line(35));
        ld_b = load(1, {ln_set[$], 6'h00}, "miss with no victim");
        go(4, "miss answered", 100);
      end
      4:
      if (ld_b.status.size() != 0) begin
        expect_load(ld_b, ST_REPLAY, DC_CAUSE_NO_VICTIM);
        ln_set.push_back(fresh_line(35));
        ld_list.push_back(amo(1, {ln_set[$], 6'h00}, cycle + 1, "locked load with no victim"));
        go(5, "locked load answered", 100);
      end
      5:
      if (ld_list[$].status.size() != 0) begin
        expect_load(ld_list[$], ST_REPLAY, DC_CAUSE_NO_VICTIM);
        go(6, "set held", 100);
      end
      6:
      if (cycle >= step_at + 30) begin
        note($sformatf("miss with no victim: %s", load_answers(ld_b)));
        free_unlocks();
        free_grants();
        go(7, "every miss filled", 1500);
      end
      7:
      if (calm()) begin
        read_back(ln_set);
        go(8, "lines read back", 1500);
      end
      8:
      if (calm()) begin
        read_back_done();
        go(900, "sweep");
      end
      default: ;
    endcase
  endfunction

  // =========================================================================
  // NO_VICTIM for a drain
  // =========================================================================
  // The lock cannot close the eighth way for a drain, since no drain is sent
  // from the locked hit to the unlock. The way of a locked load in flight
  // closes it instead: seven ways are reserved by MSHRs, and the store is
  // accepted one cycle before or after the locked load's request.
  function void drain_no_victim();
    case (step)
      0: begin
        iters = 2;
        ln_set.delete();
        ln_set.push_back(fresh_line(36 + iter));
        void'(store(0, {ln_set[0], 6'h08}, "setup store"));
        go(1, "line held in M", 600);
      end
      1:
      if (calm()) begin
        hold_new = 1'b1;
        ld_list.delete();
        for (int i = 0; i < 7; i++) begin
          ln_set.push_back(fresh_line(36 + iter));
          ld_list.push_back(load(1, {ln_set[$], 6'h00}, "reserving miss"));
        end
        go(2, "seven ways reserved by MSHRs", 400);
      end
      2:
      if (held_count() == 7 && answered_all(ld_list)) begin
        offset      = iter == 0 ? -1 : 1;
        at_r        = cycle + 10;
        hold_unlock = 1'b1;
        ld_a        = amo(0, {ln_set[0], 6'h00}, at_r, "locked load of the eighth way");
        ln_set.push_back(fresh_line(36 + iter));
        st_a = store(1, {ln_set[$], 3'(draw(0, 7)), 3'b000}, "store with no victim", at_r + offset);
        go(3, "store answered", 100);
      end
      3: begin
        // The driver sends no drain while a locked load is in flight, so
        // the store after the request is let through by hand.
        if (offset > 0 && cycle == at_r && core.amo_state[0] == A_ISSUED)
          core.amo_state[0] = A_LOAD;
        if (offset > 0 && cycle == at_r + 1 && core.amo_state[0] == A_LOAD &&
            ld_a.ld.state == L_FLIGHT)
          core.amo_state[0] = A_ISSUED;
        if (ld_a.status.size() != 0 && st_a.status.size() != 0) begin
          note($sformatf(
               "trial %0d store at r%s%0d: %s; locked load: %s",
               iter,
               offset < 0 ? "" : "+",
               offset,
               store_answers(
                   st_a
               ),
               load_answers(
                   ld_a
               )
               ));
          if (ld_a.first_req != at_r)
            fail($sformatf(
                 "locked load requested in cycle %0d, planned %0d", ld_a.first_req, at_r));
          if (st_a.first_acc != at_r + offset)
            fail($sformatf(
                 "store accepted in cycle %0d, planned %0d", st_a.first_acc, at_r + offset));
          if (offset > 0) expect_store(st_a, DR_RETRY, DC_CAUSE_NO_VICTIM);
          no_victim_seen += store_causes(st_a, DC_CAUSE_NO_VICTIM);
          go(4, "set held", 100);
        end
      end
      4:
      if (cycle >= step_at + 30) begin
        free_unlocks();
        free_grants();
        go(5, "every miss filled", 1500);
      end
      5:
      if (calm()) begin
        read_back(ln_set);
        go(6, "lines read back", 1500);
      end
      6:
      if (calm()) begin
        read_back_done();
        if (!st_a.acked) fail("the store with no victim was never acked");
        iter++;
        if (iter < iters) go(0, "next trial");
        else begin
          $display("FIGURE drain_no_victim_retries %0d", no_victim_seen);
          if (no_victim_seen == 0) fail("no drain was retried NO_VICTIM");
          go(900, "sweep");
        end
      end
      default: ;
    endcase
  endfunction

  // =========================================================================
  // A probe's state write in the locked load's second cycle
  // =========================================================================
  function void lock_state_write();
    addr_t word0 = {ln_x, 6'h00};
    if (vif.l1inv_valid === 1'b1 && vif.l1inv_line == ln_x && inv_at < 0) inv_at = cycle;
    case (step)
      0: begin
        iters = 12;
        ln_x  = fresh_line(12);
        void'(store(0, {ln_x, 6'h08}, "setup store"));
        go(1, "line held in M", 600);
      end
      1: if (calm()) go(2, "probe hold after the fill over", 100);
      2:
      if (cycle >= step_at + 45) begin
        offset  = -1 - longint'(iter) % 6;
        flag    = iter < 6;
        at_r    = cycle + 20;
        ld_a    = amo(iter % 2, word0, at_r, $sformatf("AMO %0d", iter));
        pinned  = 1'b0;
        at_b    = -1;
        inv_at  = -1;
        peer(1, ln_x, flag ? PERM_U : PERM_S);
        go(3, $sformatf("AMO, probe %s at r%0d", flag ? "toN" : "toS", offset), 1500);
      end
      3: begin
        if (!pinned)
          foreach (home.bq[i])
          if (home.bq[i].line == ln_x) begin
            home.bq[i].ready_at = at_r + offset;
            pinned = 1'b1;
          end
        if (vif.link_b_valid === 1'b1 && vif.link_b_ready === 1'b1 && vif.link_b_line == ln_x &&
            at_b < 0)
          at_b = cycle;
        if (calm()) begin
          lock_state_report();
          peer(1, ln_x, PERM_S);
          go(4, "peer read", 600);
        end
      end
      4:
      if (calm()) begin
        bit [63:0] got = peer_word(word0, 1);
        if (got !== exp_word(word0))
          fail($sformatf("peer read %h of the AMO word after AMO %0d, expected %h", got, iter,
                         exp_word(word0)));
        iter++;
        if (iter < iters) begin
          void'(store(0, {ln_x, 3'(draw(1, 7)), 3'b000}, "store to take the line back"));
          go(1, "line held in M again", 600);
        end else begin
          $display("FIGURE lock_state_write_held_off_offsets%s",
                   lock_hit_offsets == "" ? " none" : lock_hit_offsets);
          if (lock_hit_missed != "")
            fail({"state write in the locked load's second or third cycle without a replay:",
                  lock_hit_missed});
          if (seen_of("state write met") == 0)
            fail("no probe's state write met a locked load in its second or third cycle");
          go(900, "sweep");
        end
      end
      default: ;
    endcase
  endfunction

  // A probe toN shows its state write on the invalidation port. One in the
  // second or third cycle of the locked load must make it replay, LOCK_HIT or
  // BANK, because the probe's line read holds the load's bank in the cycle of
  // its state write.
  function void lock_state_report();
    string what;
    bit    met = flag && inv_at >= at_r + 1 && inv_at <= at_r + 2;
    bit    lock_hit = ld_a.status.size() != 0 && ld_a.status[0] == ST_REPLAY &&
        (ld_a.cause[0] == int'(DC_CAUSE_LOCK_HIT) || ld_a.cause[0] == int'(DC_CAUSE_BANK));
    what = $sformatf(
        "AMO %0d probe %s planned r%0d: probe taken %s, invalidation %s, locked hit request %s, answers %s",
        iter,
        flag ? "toN" : "toS",
        offset,
        rel(
            at_b, at_r
        ),
        rel(
            inv_at, at_r
        ),
        rel(
            ld_a.hit_req, at_r
        ),
        load_answers(
            ld_a
        )
    );
    note(what);
    if (ld_a.first_req != at_r)
      fail($sformatf("locked load requested in cycle %0d, planned %0d", ld_a.first_req, at_r));
    if (at_b != at_r + offset)
      fail($sformatf("probe taken in cycle %0d, planned %0d", at_b, at_r + offset));
    if (!ld_a.hit_seen || ld_a.unlock == null || !ld_a.unlock.acked)
      fail({"AMO did not complete: ", what});
    if (met) count("state write met");
    if (lock_hit && met) begin
      count("held off");
      lock_hit_offsets = $sformatf("%s %s r%0d", lock_hit_offsets, flag ? "toN" : "toS", offset);
    end else if (met) begin
      lock_hit_missed = $sformatf(
          "%s AMO %0d (invalidation %s, first answer %s)",
          lock_hit_missed,
          iter,
          rel(
              inv_at, at_r
          ),
          load_answers(
              ld_a
          )
      );
    end
  endfunction

  // =========================================================================
  // Probes while the lock is held
  // =========================================================================
  function void watch_probeacks();
    if (vif.link_c_valid === 1'b1 && vif.link_c_kind == DC_C_PROBEACK && !pack_at.exists(
            vif.link_c_line
        ))
      pack_at[vif.link_c_line] = cycle;
    if (vif.link_b_valid === 1'b1 && vif.link_b_ready === 1'b1 && !probe_at.exists(vif.link_b_line))
      probe_at[vif.link_b_line] = cycle;
    if (vif.link_b_valid === 1'b1 && vif.link_b_ready === 1'b0) count("B backed up");
  endfunction

  function longint pack_of(line_t l);
    return pack_at.exists(l) ? pack_at[l] : -1;
  endfunction

  function void lock_probes();
    // X, Y1, Y2, Z, W
    watch_probeacks();
    case (step)
      0: begin
        ln_set.delete();
        for (int i = 0; i < 5; i++) begin
          ln_set.push_back(fresh_line(40 + i));
          void'(store(0, {ln_set[i], 6'h08}, "setup store"));
        end
        go(1, "lines held in M", 1000);
      end
      1:       if (calm()) go(2, "probe hold after the fills over", 100);
      2:
      if (cycle >= step_at + 45) begin
        hold_unlock = 1'b1;
        ld_a        = amo(0, {ln_set[0], 6'h00}, cycle + 2, "AMO holding the lock");
        go(3, "lock held", 300);
      end
      3:
      if (core.amo_state[0] == A_LOCKED && ld_a.unlock != null) begin
        pack_at.delete();
        probe_at.delete();
        peer(1, ln_set[1], PERM_U);
        peer(2, ln_set[2], PERM_S);
        go(4, "probes of other lines answered under the lock", 300);
      end
      4:
      if (pack_of(ln_set[1]) >= 0 && pack_of(ln_set[2]) >= 0) begin
        peer(1, ln_set[0], PERM_U);
        at_b = -1;
        go(5, "probe of the locked line taken", 200);
      end
      5: begin
        if (vif.link_b_valid === 1'b1 && vif.link_b_ready === 1'b1 && vif.link_b_line == ln_set[0])
          at_b = cycle;
        if (at_b >= 0 && cycle == at_b + 5) peer(2, ln_set[3], PERM_U);
        if (at_b >= 0 && cycle == at_b + 10) begin
          peer(1, ln_set[4], PERM_S);
          go(6, "later probes queued behind it", 200);
        end
      end
      6:
      if (cycle >= step_at + 60) begin
        if (pack_of(ln_set[0]) >= 0 || pack_of(ln_set[3]) >= 0 || pack_of(ln_set[4]) >= 0)
          fail("a probe of or behind the locked line was answered while the lock was held");
        $display("FIGURE lock_probes_b_backed_up_cycles %0d", seen_of("B backed up"));
        if (seen_of("B backed up") == 0) fail("B never backed up behind the waiting probe");
        at_r = cycle;
        free_unlocks();
        go(7, "probes answered after the unlock", 600);
      end
      7:
      if (calm()) begin
        longint unlock_at = ld_a.unlock.acc_at[$];
        bit [63:0] got = peer_word({ln_set[0], 6'h00}, 1);
        note($sformatf(
             "lock from %0d to %0d, ProbeAcks: Y1 %0d, Y2 %0d, X %0d, Z %0d, W %0d",
             ld_a.hit_req,
             unlock_at,
             pack_of(
                 ln_set[1]
             ),
             pack_of(
                 ln_set[2]
             ),
             pack_of(
                 ln_set[0]
             ),
             pack_of(
                 ln_set[3]
             ),
             pack_of(
                 ln_set[4]
             )
             ));
        note($sformatf(
             "probes taken: X %0d, Z %0d, W %0d",
             probe_at[ln_set[0]],
             probe_at[ln_set[3]],
             probe_at[ln_set[4]]
             ));
        if (pack_of(ln_set[1]) >= unlock_at || pack_of(ln_set[2]) >= unlock_at)
          fail("a probe of another line waited for the unlock");
        if (pack_of(ln_set[0]) <= unlock_at)
          fail("the probe of the locked line was answered before the unlock");
        if (!(probe_at[ln_set[0]] < probe_at[ln_set[3]] && probe_at[ln_set[3]] < probe_at[ln_set[4]]))
          fail("probes of X, Z and W not taken in the order sent");
        if (!(pack_of(ln_set[0]) < pack_of(ln_set[3]) && pack_of(ln_set[3]) < pack_of(ln_set[4])))
          fail("probes not answered in their order of arrival");
        if (got !== exp_word({ln_set[0], 6'h00}))
          fail($sformatf(
               "peer read %h of the AMO word, expected %h", got, exp_word({ln_set[0], 6'h00})));
        go(900, "sweep");
      end
      default: ;
    endcase
  endfunction

  // =========================================================================
  // Reset in traffic, then accesses in the first working cycle
  // =========================================================================
  function void first_cycle_accesses();
    if (step != 3) return;
    at_first = cycle + 1;
    ld_a     = load(0, {ln_set[0], 6'h00}, "load in the first working cycle");
    ld_b     = load(1, {ln_set[2], 6'h18}, "port 1 load in the first working cycle");
    st_a     = store(0, {ln_set[1], 6'h08}, "drain in the first working cycle");
    probe_now(ln_set[3], DC_CAP_TON, at_first);
    at_b = -1;
    go(4, "first working cycle", 600);
  endfunction

  function void reset_first_access();
    case (step)
      0: begin
        ln_set.delete();
        for (int i = 0; i < 4; i++) ln_set.push_back(fresh_line(20 + i));
        void'(store(0, {ln_set[0], 6'h00}, "setup store A"));
        void'(store(1, {ln_set[1], 6'h08}, "setup store B"));
        void'(load(0, {ln_set[2], 6'h00}, "setup load C"));
        go(1, "lines held", 600);
      end
      1:
      if (calm()) begin
        for (int i = 0; i < 3; i++) ln_set.push_back(fresh_line(20 + 4 * i));
        void'(store(0, {ln_set[0], 6'h10}, "store hit in flight"));
        void'(store(1, {ln_set[4], 6'h00}, "store miss in flight"));
        void'(load(0, {ln_set[5], 6'h00}, "load miss in flight", 1'b0));
        void'(load(1, {ln_set[6], 6'h00}, "load miss in flight", 1'b0));
        peer(1, ln_set[1], PERM_S);
        at_r = longint'(draw(1, 12));
        go(2, "traffic in flight", 100);
      end
      2:
      if (seed % 2 == 1 ? home.d_beat == 1 || cycle >= step_at + 20 : cycle >= step_at + at_r) begin
        int    dr = core.dflight.size();
        string grant = "no Grant half sent";
        if (home.d_beat == 1) grant = "between the beats of a Grant";
        reset_at.push_back(cycle + 1);
        note($sformatf(
             "reset with %0d drains, %0d D messages, %0d probes in flight, %s",
             dr,
             home.dq.size(),
             home.probe_fifo.size() + home.bq.size(),
             grant
             ));
        go(3, "reset", 200);
      end
      4: begin
        if (vif.link_b_valid === 1'b1 && vif.link_b_ready === 1'b1 && vif.link_b_line == ln_set[3] &&
            at_b < 0)
          at_b = cycle;
        if (calm() && cycle > at_first + 2) begin
          note($sformatf(
               "first working cycle %0d: load %s, port 1 load %s, drain %s, probe taken %0d",
               at_first,
               load_answers(
                   ld_a
               ),
               load_answers(
                   ld_b
               ),
               store_answers(
                   st_a
               ),
               at_b
               ));
          if (ld_a.first_req != at_first || ld_b.first_req != at_first)
            fail("a load was not requested in the first working cycle");
          if (ld_a.resp_at.size() == 0 || ld_a.resp_at[0] != at_first + 2 ||
              ld_b.resp_at.size() == 0 || ld_b.resp_at[0] != at_first + 2)
            fail("a load of the first working cycle was not answered two cycles later");
          if (st_a.first_acc != at_first)
            fail("the drain was not accepted in the first working cycle");
          if (at_b != at_first) fail("the probe was not accepted in the first working cycle");
          if (!ld_a.hit_seen || !ld_b.hit_seen || !st_a.acked)
            fail("an access of the first working cycle did not complete");
          read_back(ln_set);
          go(5, "lines read back", 1500);
        end
      end
      5:
      if (calm()) begin
        read_back_done();
        go(900, "sweep");
      end
      default: ;
    endcase
  endfunction
  // =========================================================================
  // Bank refusal bound and the write queue's read wait
  // =========================================================================
  nas_dc_dload starve_load;
  longint      starve_plan;
  int          starve_answers;
  int          starve_streak;
  int          starve_streak_max;
  int          starve_rounds;

  // Keeps a port asking every cycle with loads of one word
  function void keep_loading(int port, addr_t addr);
    int ready = 0;
    foreach (core.pend[port][i])
    ready += (core.pend[port][i].state == L_READY && core.pend[port][i].ready_at <= cycle + 1);
    for (int i = ready; i < 4; i++) void'(core.push_load(port, addr));
  endfunction

  function int stores_open();
    int n = 0;
    foreach (stores[i]) n += (stores[i].seq >= 0 && !stores[i].acked);
    return n;
  endfunction

  // =========================================================================
  // Bank starvation: a load port against an urgent write-queue head
  // =========================================================================
  // Port 1 reads one row of bank 0 every cycle and both threads store to six
  // other rows of that bank, so the head gets the bank only when it is urgent,
  // and port 1 replays BANK in exactly those cycles. Port 0 asks for a third
  // row of the bank only in the next such cycle. After four refusals in a row
  // the write queue keeps off, and only the turn of port 1 can refuse it once
  // more.
  function void bank_starve();
    case (step)
      0: begin
        ln_set.delete();
        for (int i = 0; i < 8; i++) ln_set.push_back(fresh_line(2 * i + 2));
        foreach (ln_set[i]) void'(store(i % 2, {ln_set[i], 6'h00}, "setup store"));
        go(1, "lines held in M", 2000);
      end
      1:
      if (calm()) begin
        starve_load       = load(0, {ln_set[0], 6'h10}, "port 0 load", 1'b1, NEVER);
        starve_plan       = NEVER;
        starve_answers    = 0;
        starve_streak     = 0;
        starve_streak_max = 0;
        starve_rounds     = 0;
        go(2, "port 0 refused four times in a row", 8000);
      end
      2: begin
        keep_loading(1, {ln_set[1], 6'h08});
        if (stores_open() < 8)
          for (int i = 0; i < 8; i++)
          void'(store(i % 2, {ln_set[2+draw(0, 5)], 3'(draw(0, 3)), 3'b000}, "store to bank 0"));
        if (vif.l1ld_resp_valid[1] === 1'b1 && int'(vif.l1ld_resp_status[3:2]) == ST_REPLAY &&
            int'(vif.obs_ld_cause[7:4]) == int'(DC_CAUSE_BANK))
          starve_plan = cycle + 7;
        if (starve_load.status.size() > starve_answers) begin
          starve_answers = starve_load.status.size();
          if (starve_load.status[$] == ST_HIT) begin
            if (starve_streak >= DC_LD_BANK_MAX) starve_rounds++;
            if (starve_rounds < 4) begin
              starve_load    = load(0, {ln_set[0], 6'h10}, "port 0 load", 1'b1, NEVER);
              starve_answers = 0;
            end
            starve_streak = 0;
          end else if (starve_load.cause[$] == int'(DC_CAUSE_BANK)) begin
            starve_streak++;
            if (starve_streak > starve_streak_max) starve_streak_max = starve_streak;
            if (starve_streak > DC_LD_BANK_MAX + 1)
              fail($sformatf(
                   "port 0 refused its bank %0d times in a row, expected at most %0d",
                   starve_streak,
                   DC_LD_BANK_MAX + 1
                   ));
          end
        end
        if (!starve_load.ld.done && starve_load.ld.state == L_READY)
          starve_load.ld.ready_at = starve_plan > cycle ? starve_plan : NEVER;
        if (starve_rounds >= 4) go(3, "traffic drained", 3000);
      end
      3:
      if (calm()) begin
        $display("FIGURE bank_starve_rounds %0d (refusals in a row at most %0d)", starve_rounds,
                 starve_streak_max);
        read_back(ln_set);
        go(4, "lines read back", 1000);
      end
      4:
      if (calm()) begin
        read_back_done();
        go(900, "sweep");
      end
      default: ;
    endcase
  endfunction

  // =========================================================================
  // Write-queue read passed by writes
  // =========================================================================
  // Three rows of bank 0 stay in the queue as clean copies, so a store to
  // one of them needs a write only. Port 0 reads bank 2 every cycle, so the
  // read of a fourth row, in bank 2, waits while stores to the three rows
  // keep one write ready each cycle. The queue's checker bounds the writes
  // that pass the read.
  function void wq_read_wait();
    case (step)
      0: begin
        ln_set.delete();
        ln_set.push_back(fresh_line(2));
        ln_set.push_back(fresh_line(4));
        ln_set.push_back(fresh_line(6));
        ln_set.push_back(fresh_line(3));
        ln_set.push_back(fresh_line(5));
        foreach (ln_set[i]) void'(store(0, {ln_set[i], 6'h20}, "setup store"));
        go(1, "lines held in M", 2000);
      end
      1:
      if (calm()) begin
        for (int i = 0; i < 3; i++) void'(store(0, {ln_set[i], 6'h08}, "store to a row"));
        go(2, "clean copies of three rows", 1000);
      end
      2:
      if (calm()) begin
        iter = 0;
        go(3, "loads on bank 2", 100);
      end
      3: begin
        keep_loading(0, {ln_set[4], 6'h10});
        if (cycle >= step_at + 4) begin
          void'(store(1, {ln_set[0], 6'h10}, "store to a clean row"));
          void'(store(1, {ln_set[3], 6'h00}, "store that needs a read"));
          for (int i = 1; i < 31; i++)
          void'(store(1, {ln_set[i%3], 3'(draw(0, 3)), 3'b000}, "store to a clean row"));
          go(4, "stores to the clean rows", 2000);
        end
      end
      4: begin
        keep_loading(0, {ln_set[4], 6'h10});
        if (stores_open() == 0) begin
          iter++;
          if (iter < 4) go(3, "loads on bank 2", 100);
          else go(5, "loads drained", 1000);
        end
      end
      5:
      if (calm()) begin
        read_back(ln_set);
        go(6, "lines read back", 1000);
      end
      6:
      if (calm()) begin
        read_back_done();
        go(900, "sweep");
      end
      default: ;
    endcase
  endfunction

  // =========================================================================
  // Pseudo-LRU victim
  // =========================================================================
  // One set is filled way by way, so the lowest invalid way gives each line
  // its way. Then load hits touch the ways in a drawn order, and a miss must
  // evict the line that the checker's own tree names.
  line_t       plru_line       [DC_WAYS];
  bit    [6:0] plru_tree;
  int          plru_order      [      $];
  int          plru_victim_way;
  line_t       plru_lost       [      $];
  line_t       plru_released   [      $];
  int          plru_rounds;
  int          plru_upper;

  function void plru_touch(int way);
    int node = 0;
    for (int level = 2; level >= 0; level--) begin
      bit side = way[level];
      plru_tree[node] = !side;
      node = 2 * node + 1 + int'(side);
    end
  endfunction

  function int plru_pick();
    int node = 0;
    int way = 0;
    for (int level = 0; level < 3; level++) begin
      bit side = plru_tree[node];
      way  = 2 * way + int'(side);
      node = 2 * node + 1 + int'(side);
    end
    return way;
  endfunction

  function void plru_watch();
    if (vif.l1inv_valid === 1'b1) plru_lost.push_back(vif.l1inv_line);
    if (vif.link_c_valid === 1'b1 && vif.link_c_ready === 1'b1 && vif.link_c_kind == DC_C_RELEASE &&
        vif.link_c_beat == 1'b0)
      plru_released.push_back(vif.link_c_line);
  endfunction

  function void plru_victim();
    int    set = 13;
    int    way;
    addr_t addr;
    plru_watch();
    case (step)
      0: begin
        plru_tree   = '0;
        plru_rounds = 0;
        plru_upper  = 0;
        iter        = 0;
        go(1, "set filled way by way", 100);
      end
      1:
      if (calm()) begin
        if (iter < DC_WAYS) begin
          plru_line[iter] = fresh_line(set);
          ld_a = load(iter % 2, {plru_line[iter], 6'h00}, $sformatf("fill of way %0d", iter));
          go(2, $sformatf("fill of way %0d", iter), 600);
        end else begin
          go(3, "touch order", 100);
        end
      end
      2:
      if (ld_a.hit_seen && calm()) begin
        if (plru_lost.size() != 0) fail("a line was lost while the set still had an invalid way");
        plru_touch(iter);
        iter++;
        go(1, "set filled way by way", 100);
      end
      3: begin
        int touches = draw(1, DC_WAYS);
        int pool[$];
        for (int w = 0; w < DC_WAYS; w++) pool.push_back(w);
        plru_order.delete();
        for (int i = 0; i < touches; i++) begin
          int k = draw(0, pool.size() - 1);
          plru_order.push_back(pool[k]);
          pool.delete(k);
        end
        iter = 0;
        go(4, "load hits in the drawn order", 100);
      end
      4:
      if (calm()) begin
        if (iter < plru_order.size()) begin
          way  = plru_order[iter];
          addr = {plru_line[way], 3'(draw(0, 7)), 3'b000};
          ld_a = load(draw(0, 1), addr, $sformatf("touch of way %0d", way));
          go(5, "touch", 600);
        end else begin
          plru_victim_way = plru_pick();
          plru_lost.delete();
          plru_released.delete();
          ld_b = load(draw(0, 1), {fresh_line(set), 6'h00}, "miss in the full set");
          go(6, "eviction of the tree's victim", 1000);
        end
      end
      5:
      if (ld_a.hit_seen && calm()) begin
        if (ld_a.status.size() != 1 || ld_a.status[0] != ST_HIT)
          fail($sformatf("%s: answered %s, expected one hit", ld_a.name, load_answers(ld_a)));
        plru_touch(plru_order[iter]);
        iter++;
        go(4, "load hits in the drawn order", 100);
      end
      6:
      if (ld_b.hit_seen && calm()) begin
        line_t want = plru_line[plru_victim_way];
        if (plru_lost.size() != 1 || plru_lost[0] != want)
          fail($sformatf(
               "round %0d: invalidated %p, expected line %h of way %0d (tree %b)",
               plru_rounds,
               plru_lost,
               want,
               plru_victim_way,
               plru_tree
               ));
        else if (plru_released.size() != 1 || plru_released[0] != want)
          fail($sformatf(
               "round %0d: released %p, expected line %h of way %0d",
               plru_rounds,
               plru_released,
               want,
               plru_victim_way
               ));
        plru_line[plru_victim_way] = line_of(ld_b.ld.addr);
        plru_touch(plru_victim_way);
        plru_upper += plru_victim_way >= DC_WAYS / 2;
        plru_rounds++;
        if (plru_rounds < 24) begin
          go(3, "touch order", 100);
        end else begin
          $display("FIGURE plru_victim_rounds %0d (victims in ways 4 to 7: %0d)", plru_rounds,
                   plru_upper);
          if (plru_upper == 0) fail("no victim in ways 4 to 7");
          go(900, "sweep");
        end
      end
      default: ;
    endcase
  endfunction

endclass
