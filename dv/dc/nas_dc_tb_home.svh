// =============================================================================
// nas_dc_tb_home.svh : home agent, directory, memory and peer caches
// =============================================================================

// ===========================================================================
// Transaction of one line at the home
// ===========================================================================
localparam int T_WAIT = 0;
localparam int T_PROBE = 1;
localparam int T_GRANT = 2;
localparam int T_ACK = 3;

class nas_dc_txn;
  int     requester;
  int     want;
  bit     is_release;
  int     grow;
  int     mshr;
  int     stage;
  longint start_at;
  bit     dut_probe;
  longint peer_due   [AGENTS];
  bit     peer_cap   [AGENTS];
  int     sink;
  longint opened;

  function new();
    foreach (peer_due[a]) peer_due[a] = -1;
    sink = -1;
    mshr = -1;
  endfunction
endclass

class nas_dc_bmsg;
  line_t  line;
  bit     cap;
  longint ready_at;
endclass

class nas_dc_dmsg;
  bit     kind;
  line_t  line;
  int     mshr;
  int     wb;
  bit     grant_u;
  int     sink;
  bit     has_data;
  ldata_t data;
  longint ready_at;
endclass

// One C message, checked once the drains accepted before it are answered
class nas_dc_cmsg;
  bit     kind;
  line_t  line;
  int     held;
  int     left;
  bit     has_data;
  int     wb;
  ldata_t data;
  longint first;
  ldata_t exp_copy;
  bit     exp_dirty;
  bit     done;
endclass

// ===========================================================================
// Home agent
// ===========================================================================
class nas_dc_home;
  virtual nas_dc_if vif;
  nas_dc_knobs      knobs;
  nas_dc_stats      stats;
  nas_dc_model      md;

  line_t            pool          [            $];
  nas_dc_bmsg       bq            [            $];
  nas_dc_dmsg       dq            [            $];
  int               d_beat;
  bit               d_drive;
  int               d_wait;
  nas_dc_line       probe_fifo    [            $];
  bit               probe_cap_fifo[            $];
  longint           probe_at_fifo [            $];

  // C channel
  nas_dc_cmsg       c_cur;
  bit               c_pending;
  longint           c_first;
  nas_dc_cmsg       c_checks      [            $];

  // GrantAck, ReleaseAck bookkeeping
  bit               sink_busy     [        SINKS];
  bit               sink_last     [        SINKS];
  int               sink_mshr     [        SINKS];
  line_t            sink_line     [        SINKS];
  bit               wb_busy       [DC_WB_ENTRIES];
  line_t            wb_line       [DC_WB_ENTRIES];

  // previous cycle of every channel
  bit               a_stall;
  bit               c_stall;
  bit               e_stall;
  longint           txns_done;
  longint           last_progress;
  bit               peers_on;

  function new(virtual nas_dc_if v, nas_dc_knobs k, nas_dc_stats s, nas_dc_model m);
    vif   = v;
    knobs = k;
    stats = s;
    md    = m;
    reset();
  endfunction

  function void reset();
    bq.delete();
    dq.delete();
    d_beat  = 0;
    d_drive = 1'b0;
    d_wait  = 0;
    probe_fifo.delete();
    probe_cap_fifo.delete();
    probe_at_fifo.delete();
    c_cur = null;
    c_pending = 1'b0;
    c_checks.delete();
    foreach (sink_busy[i]) sink_busy[i] = 1'b0;
    foreach (wb_busy[i]) wb_busy[i] = 1'b0;
    a_stall  = 1'b0;
    c_stall  = 1'b0;
    e_stall  = 1'b0;
    peers_on = 1'b1;
  endfunction

  function bit idle();
    if (bq.size() != 0 || dq.size() != 0 || probe_fifo.size() != 0 || c_pending) return 1'b0;
    foreach (md.lines[l]) if (md.lines[l].busy() || md.lines[l].waiting.size() != 0) return 1'b0;
    foreach (wb_busy[i]) if (wb_busy[i]) return 1'b0;
    return 1'b1;
  endfunction

  function void progress();
    last_progress = cycle;
  endfunction

  // =========================================================================
  // Drive
  // =========================================================================
  function void drive_idle();
    vif.link_a_ready = 1'($urandom());
    vif.link_c_ready = 1'($urandom());
    vif.link_e_ready = 1'($urandom());
    vif.link_b_valid = 1'b0;
    vif.link_b_line  = 50'({$urandom(), $urandom()});
    vif.link_b_cap   = 1'($urandom());
    vif.link_d_valid = 1'b0;
    vif.link_d_kind  = 1'($urandom());
    vif.link_d_mshr  = 3'($urandom());
    vif.link_d_wb    = 1'($urandom());
    vif.link_d_unique = 1'($urandom());
    vif.link_d_sink  = 4'($urandom());
    vif.link_d_has_data = 1'($urandom());
    vif.link_d_beat  = 1'($urandom());
    vif.link_d_data  = {8{$urandom()}};
  endfunction

  function void drive();
    // ready of A, C and E never waits for a transfer on A or D
    vif.link_a_ready = pct(knobs.a_ready_pct);
    vif.link_c_ready = pct(knobs.c_ready_pct);
    vif.link_e_ready = pct(knobs.e_ready_pct);

    // B: one probe at a time, held until taken
    if (bq.size() != 0 && bq[0].ready_at <= cycle) begin
      vif.link_b_valid = 1'b1;
      vif.link_b_line  = bq[0].line;
      vif.link_b_cap   = bq[0].cap;
    end else begin
      vif.link_b_valid = 1'b0;
      vif.link_b_line  = 50'({$urandom(), $urandom()});
      vif.link_b_cap   = 1'($urandom());
    end

    // D: beats of one message back to back, idle cycles allowed between
    if (d_drive) begin
      // held from the previous cycle
    end else if (dq.size() != 0 && dq[0].ready_at <= cycle && !pct(knobs.d_beat_gap_pct)) begin
      d_drive = 1'b1;
    end
    if (d_drive) begin
      vif.link_d_valid    = 1'b1;
      vif.link_d_kind     = dq[0].kind;
      vif.link_d_mshr     = 3'(dq[0].mshr);
      vif.link_d_wb       = 1'(dq[0].wb);
      vif.link_d_unique   = dq[0].grant_u;
      vif.link_d_sink     = 4'(dq[0].sink);
      vif.link_d_has_data = dq[0].has_data;
      vif.link_d_beat     = 1'(d_beat);
      vif.link_d_data     = dq[0].has_data ? dq[0].data[d_beat*256+:256] : {8{$urandom()}};
    end else begin
      vif.link_d_valid = 1'b0;
    end
  endfunction

  // =========================================================================
  // Sample: link transfers of this cycle
  // =========================================================================
  function void sample ();
    sample_a();
    sample_b();
    sample_c();
    sample_d();
    sample_e();
    check_c();
    step();
    peer_traffic();
    check_directory();
  endfunction

  function void sample_a();
    nas_dc_line ln;
    nas_dc_txn  t;
    int         m;
    if (vif.link_a_valid !== 1'b1) begin
      if (vif.link_a_valid !== 1'b0) fail("link A valid unknown");
      a_stall = 1'b0;
      return;
    end
    if (vif.link_a_ready !== 1'b1) begin
      a_stall = 1'b1;
      return;
    end
    a_stall = 1'b0;
    progress();
    ln = md.get(vif.link_a_line);
    m  = int'(vif.link_a_mshr);
    stats.bump($sformatf("acquire_grow%0d", int'(vif.link_a_grow)));
    log($sformatf("A acquire line %h grow %0d mshr %0d", vif.link_a_line, int'(vif.link_a_grow), m
        ));
    if (!(int'(vif.link_a_grow) inside {GROW_NTOS, GROW_NTOU, GROW_STOU}))
      fail($sformatf("Acquire with grow %0d", int'(vif.link_a_grow)));
    foreach (wb_busy[i])
    if (wb_busy[i] && wb_line[i] == vif.link_a_line)
      fail($sformatf(
           "Acquire of line %h while its Release in buffer %0d waits for the ReleaseAck",
           vif.link_a_line,
           i
           ));
    if (md.mshr_acq_out[m]) fail($sformatf("second Acquire on MSHR %0d before its Grant", m));
    for (int o = 0; o < DC_MSHRS; o++)
    if (o != m && md.mshr_acq_out[o] && md.mshr_line[o] == vif.link_a_line)
      fail($sformatf(
           "Acquire of line %h on MSHR %0d while MSHR %0d acquires it", vif.link_a_line, m, o));
    if (md.mshr_state[m] == M_FILLED)
      fail($sformatf("Acquire on MSHR %0d after its fill and before its GrantAck", m));
    if (md.mshr_has_line[m] && md.mshr_line[m] != vif.link_a_line)
      fail($sformatf(
           "Acquire of line %h on MSHR %0d, which a miss named for line %h",
           vif.link_a_line,
           m,
           md.mshr_line[m]
           ));
    md.mshr_acq_out[m]  = 1'b1;
    md.mshr_grow[m]     = int'(vif.link_a_grow);
    md.mshr_line[m]     = vif.link_a_line;
    md.mshr_has_line[m] = 1'b1;
    md.mshr_granted[m]  = 1'b0;
    if (int'(vif.link_a_grow) == GROW_STOU) ln.upgrade_mshr = m;
    t           = new();
    t.requester = 0;
    t.grow      = int'(vif.link_a_grow);
    t.mshr      = m;
    if (t.grow == GROW_NTOU || t.grow == GROW_STOU || pct(knobs.grant_u_pct)) t.want = PERM_U;
    else t.want = PERM_S;
    t.opened = cycle;
    if (ln.probes_out != 0) stats.bump("acquire_crosses_probe");
    foreach (bq[i]) if (bq[i].line == ln.line) stats.bump("acquire_crosses_probe");
    ln.waiting.push_back(t);
  endfunction

  function void sample_b();
    nas_dc_line ln;
    if (vif.link_b_ready !== 1'b0 && vif.link_b_ready !== 1'b1) fail("link B ready unknown");
    if (vif.link_b_valid !== 1'b1) return;
    if (vif.link_b_ready !== 1'b1) begin
      if (probe_fifo.size() == 0)
        fail($sformatf("B ready low with the probe queue empty (probe of line %h)", vif.link_b_line
             ));
      return;
    end
    progress();
    stats.bump(vif.link_b_cap ? "probe_ton" : "probe_tos");
    log($sformatf("B probe line %h cap %0d", vif.link_b_line, vif.link_b_cap));
    ln = md.get(vif.link_b_line);
    probe_fifo.push_back(ln);
    probe_cap_fifo.push_back(vif.link_b_cap);
    probe_at_fifo.push_back(cycle);
    ln.probes_out++;
    ln.probes_seen++;
    void'(bq.pop_front());
  endfunction

  // -------------------------------------------------------------------------
  // C: ProbeAck and Release
  // -------------------------------------------------------------------------
  function void sample_c();
    nas_dc_line ln;
    bit         start;
    if (vif.link_c_valid !== 1'b1) begin
      if (vif.link_c_valid !== 1'b0) fail("link C valid unknown");
      c_stall = 1'b0;
      return;
    end
    start = !c_stall;
    if (start && vif.link_c_beat == 1'b0) c_first = cycle;
    if (start && vif.link_c_beat == 1'b0) begin
      // first cycle of a message: what the cache must send, as of now
      ln = md.get(vif.link_c_line);
      if (int'(vif.link_c_held) == PERM_U) begin
        ln.close_unique(cycle);
        ln.last_giveup = cycle;
        if (md.lock_active && md.lock_line == vif.link_c_line)
          fail($sformatf("line %h leaves U on C while it is locked", vif.link_c_line));
      end
    end
    c_stall = vif.link_c_ready !== 1'b1;
    if (c_stall) return;
    progress();
    take_c_beat();
  endfunction

  function void take_c_beat();
    nas_dc_line ln = md.get(vif.link_c_line);
    if (!c_pending) begin
      if (vif.link_c_beat != 1'b0) fail("C message starts with beat 1");
      c_cur           = new();
      c_cur.kind      = vif.link_c_kind;
      c_cur.line      = vif.link_c_line;
      c_cur.held      = int'(vif.link_c_held);
      c_cur.left      = int'(vif.link_c_left);
      c_cur.has_data  = vif.link_c_has_data;
      c_cur.wb        = int'(vif.link_c_wb);
      c_cur.first     = c_first;
      c_cur.exp_copy  = ln.copy;
      c_cur.exp_dirty = ln.dirty && ln.dir[0] == PERM_U;
      if (vif.link_c_has_data) begin
        c_cur.data[255:0] = vif.link_c_data;
        c_pending = 1'b1;
        return;
      end
    end else begin
      if (vif.link_c_beat != 1'b1 || vif.link_c_kind != c_cur.kind || vif.link_c_line != c_cur.line ||
            int'(vif.link_c_held) != c_cur.held || int'(vif.link_c_left) != c_cur.left || vif.link_c_has_data != 1'b1 ||
            (c_cur.kind == DC_C_RELEASE && int'(vif.link_c_wb) != c_cur.wb))
        fail($sformatf(
             "C beat 1 of line %h does not continue its message (beat %0d line %h kind %0d)",
             c_cur.line,
             vif.link_c_beat,
             vif.link_c_line,
             vif.link_c_kind
             ));
      c_cur.data[511:256] = vif.link_c_data;
      c_pending = 1'b0;
    end
    c_message(c_cur);
  endfunction

  function void c_message(nas_dc_cmsg msg);
    nas_dc_line ln = md.get(msg.line);
    string      what;
    what = $sformatf(
        "%s of line %h held %s left %s data %0d",
        msg.kind ? "Release" : "ProbeAck",
        msg.line,
        perm_name(
            msg.held
        ),
        perm_name(
            msg.left
        ),
        msg.has_data
    );
    log({"C ", what});
    stats.bump(
        msg.kind ? (msg.has_data ? "release_data" : "release_clean") :
                 (msg.has_data ? "probeack_data" : "probeack_clean"));
    if (msg.held > PERM_U || msg.left > PERM_S) fail({what, ": bad held or left code"});
    if (msg.held != ln.dir[0])
      fail($sformatf("%s: the directory lists the cache in %s", what, perm_name(ln.dir[0])));
    if (msg.has_data && msg.held != PERM_U) fail({what, ": data from a line not held in U"});
    if (msg.kind == DC_C_RELEASE) begin
      if (msg.left != PERM_N) fail({what, ": a Release must leave N"});
      if (msg.held == PERM_N) fail({what, ": Release of a line not held"});
      if (!ln.named) fail({what, ": Release of a line whose invalidation was not named"});
      if (ln.txn != null && ln.txn.dut_probe) stats.bump("release_crosses_probe");
      if (wb_busy[msg.wb])
        fail($sformatf("%s: buffer %0d still waits for its ReleaseAck", what, msg.wb));
      for (int m = 0; m < DC_MSHRS; m++)
      if (md.mshr_acq_out[m] && md.mshr_line[m] == msg.line && md.mshr_grow[m] == GROW_STOU)
        fail($sformatf("%s: the line is evicted while MSHR %0d upgrades it", what, m));
      wb_busy[msg.wb] = 1'b1;
      wb_line[msg.wb] = msg.line;
      push_rack(msg.wb, msg.line);
      ln.dir[0] = PERM_N;
    end else begin
      if (probe_fifo.size() == 0) begin
        fail({what, ": no probe is outstanding"});
      end else begin
        if (probe_fifo[0].line != msg.line)
          fail($sformatf("%s: the oldest outstanding probe is of line %h", what, probe_fifo[0].line
               ));
        else check_report(msg, probe_cap_fifo[0], what);
        if (probe_at_fifo[0] > ln.hold_fill && probe_at_fifo[0] < ln.hold_fill + DC_PROBE_HOLD)
          stats.bump("probe_in_hold");
        if (probe_at_fifo[0] > ln.hold_fill && msg.first < ln.hold_fill + DC_PROBE_HOLD)
          fail($sformatf(
               "%s: answered in cycle %0d, %0d cycles after the fill for a write in cycle %0d",
               what,
               msg.first,
               msg.first - ln.hold_fill,
               ln.hold_fill
               ));
        probe_fifo[0].probes_out--;
        void'(probe_fifo.pop_front());
        void'(probe_cap_fifo.pop_front());
        void'(probe_at_fifo.pop_front());
      end
      if (msg.left == PERM_N && msg.held != PERM_N && !ln.named)
        fail({what, ": the line leaves the cache but its invalidation was not named"});
      ln.dir[0] = msg.left;
      if (ln.txn != null && ln.txn.dut_probe) ln.txn.dut_probe = 1'b0;
    end
    if (msg.kind == DC_C_PROBEACK && msg.held == PERM_N) stats.bump("probeack_not_held");
    if (msg.has_data) ln.mem = msg.data;
    if (msg.held == PERM_U) ln.dirty = 1'b0;
    if (msg.left == PERM_N && msg.held != PERM_N) begin
      ln.hit_ok  = 1'b0;
      ln.present = 1'b0;
    end
    c_checks.push_back(msg);
  endfunction

  function void check_report(nas_dc_cmsg msg, bit cap, string what);
    int exp_left;
    if (cap == DC_CAP_TON) exp_left = PERM_N;
    else exp_left = (msg.held == PERM_N) ? PERM_N : PERM_S;
    if (msg.left != exp_left)
      fail($sformatf("%s: probe %s expects left %s", what, cap ? "toN" : "toS", perm_name(exp_left)
           ));
  endfunction

  // Data and dirty state of a C message, once every drain accepted before
  // its first cycle has been answered.
  function void check_c();
    while (c_checks.size() != 0 && c_checks[0].first + 2 <= cycle) begin
      nas_dc_cmsg msg = c_checks.pop_front();
      md.late_line(msg.exp_copy, msg.exp_dirty, msg.line, msg.first - 1);
      if (msg.held != PERM_U) continue;
      if (msg.has_data != msg.exp_dirty)
        fail($sformatf(
             "%s of line %h (first cycle %0d): has_data %0d, but the line is %s",
             msg.kind ? "Release" : "ProbeAck",
             msg.line,
             msg.first,
             msg.has_data,
             msg.exp_dirty ? "dirty (M)" : "clean (E)"
             ));
      else if (msg.has_data && msg.data != msg.exp_copy)
        fail($sformatf(
             "%s of line %h (first cycle %0d): data %h, expected %h",
             msg.kind ? "Release" : "ProbeAck",
             msg.line,
             msg.first,
             msg.data,
             msg.exp_copy
             ));
    end
  endfunction

  // -------------------------------------------------------------------------
  // D: Grant and ReleaseAck
  // -------------------------------------------------------------------------
  function void sample_d();
    nas_dc_dmsg d;
    nas_dc_line ln;
    if (!d_drive) return;
    d = dq[0];
    if (vif.link_d_ready !== 1'b1) begin
      if (vif.link_d_ready !== 1'b0) fail("link D ready unknown");
      d_wait++;
      if (d.kind == DC_D_RELEASEACK) fail("D ready low for a ReleaseAck");
      else if (d_wait > 1)
        fail($sformatf("Grant beat %0d of MSHR %0d waits %0d cycles on D", d_beat, d.mshr, d_wait));
      return;
    end
    d_wait = 0;
    progress();
    d_drive = 1'b0;
    if (d.kind == DC_D_RELEASEACK) begin
      log($sformatf("D ReleaseAck buffer %0d line %h", d.wb, d.line));
      wb_busy[d.wb] = 1'b0;
      void'(dq.pop_front());
      return;
    end
    if (d.has_data && d_beat == 0) begin
      d_beat = 1;
      return;
    end
    d_beat = 0;
    void'(dq.pop_front());
    log($sformatf(
        "D Grant line %h MSHR %0d unique %0d data %0d sink %0d",
        d.line,
        d.mshr,
        d.grant_u,
        d.has_data,
        d.sink
        ));
    stats.bump(d.grant_u ? "grant_u" : "grant_s");
    ln = md.get(d.line);
    if (d.has_data) ln.copy = d.data;
    ln.dirty  = 1'b0;
    ln.hit_ok = 1'b1;
    ln.named  = 1'b0;
    if (d.grant_u) ln.open_unique(cycle);
    ln.upgrade_mshr = -1;
    md.mshr_acq_out[d.mshr]    = 1'b0;
    md.mshr_granted[d.mshr]    = 1'b1;
    md.mshr_granted_at[d.mshr] = cycle;
    sink_last[d.sink] = 1'b1;
  endfunction

  function void sample_e();
    int s;
    if (vif.link_e_valid !== 1'b1) begin
      if (vif.link_e_valid !== 1'b0) fail("link E valid unknown");
      return;
    end
    if (vif.link_e_ready !== 1'b1) return;
    progress();
    s = int'(vif.link_e_sink);
    log($sformatf("E GrantAck sink %0d", s));
    if (!sink_busy[s] || !sink_last[s]) begin
      fail($sformatf("GrantAck with sink %0d, which names no Grant whose last beat was sent", s));
      return;
    end
    sink_busy[s] = 1'b0;
    sink_last[s] = 1'b0;
    if (md.mshr_state[sink_mshr[s]] == M_NAMED) md.mshr_free_on_fill[sink_mshr[s]] = 1'b1;
    else md.free_mshr(sink_mshr[s]);
    finish_txn(md.get(sink_line[s]));
  endfunction

  // =========================================================================
  // Transactions
  // =========================================================================
  function void push_rack(int wb, line_t l);
    nas_dc_dmsg d = new();
    d.kind     = DC_D_RELEASEACK;
    d.wb       = wb;
    d.line     = l;
    d.ready_at = later(1, 1 + knobs.rack_delay_max);
    dq.push_back(d);
  endfunction

  function void finish_txn(nas_dc_line ln);
    txns_done++;
    ln.txn = null;
    progress();
  endfunction

  function int free_sink();
    for (int s = 0; s < SINKS; s++) if (!sink_busy[s]) return s;
    return -1;
  endfunction

  function void step();
    foreach (md.lines[l]) step_line(md.lines[l]);
  endfunction

  function void step_line(nas_dc_line ln);
    nas_dc_txn t;
    if (ln.txn == null) begin
      if (ln.waiting.size() == 0) return;
      ln.txn = ln.waiting.pop_front();
      ln.txn.stage    = T_WAIT;
      ln.txn.start_at = later(knobs.grant_delay_min / 2, knobs.grant_delay_max / 2);
    end
    t = ln.txn;
    case (t.stage)
      T_WAIT:  if (cycle >= t.start_at) start_probes(ln, t);
      T_PROBE: collect_probes(ln, t);
      T_GRANT: grant(ln, t);
      default: ;
    endcase
  endfunction

  function void start_probes(nas_dc_line ln, nas_dc_txn t);
    nas_dc_bmsg b;
    t.stage = T_PROBE;
    if (t.is_release) return;

    // An Acquire may pass the ProbeAck of the same line on its way, so the
    // directory is compared when the home takes the Acquire up.
    if (t.requester == 0 && t.grow != GROW_STOU && ln.dir[0] != PERM_N)
      fail($sformatf(
           "Acquire grow %0d of line %h, which the cache holds in %s",
           t.grow,
           ln.line,
           perm_name(
               ln.dir[0]
           )
           ));
    if (t.requester == 0 && t.grow == GROW_STOU && ln.dir[0] == PERM_U)
      fail($sformatf("Acquire StoU of line %h, which the cache holds in U", ln.line));
    for (int a = 0; a < AGENTS; a++) begin
      bit need, cap;
      if (a == t.requester || ln.dir[a] == PERM_N) continue;
      need = (t.want == PERM_U) || (ln.dir[a] == PERM_U);
      cap  = (t.want == PERM_U) ? DC_CAP_TON : DC_CAP_TOS;
      if (!need) continue;
      if (a == 0) begin
        b          = new();
        b.line     = ln.line;
        b.cap      = cap;
        b.ready_at = later(0, knobs.b_gap_max);
        bq.push_back(b);
        t.dut_probe = 1'b1;
      end else begin
        t.peer_due[a] = later(1, 8);
        t.peer_cap[a] = cap;
      end
    end
  endfunction

  function void collect_probes(nas_dc_line ln, nas_dc_txn t);
    bit waiting = t.dut_probe;
    for (int a = 1; a < AGENTS; a++) begin
      if (t.peer_due[a] < 0) continue;
      if (t.peer_due[a] > cycle) begin
        waiting = 1'b1;
        continue;
      end
      if (ln.peer_dirty[a]) ln.mem = ln.peer_data[a];
      ln.peer_dirty[a] = 1'b0;
      ln.dir[a] = (t.peer_cap[a] == DC_CAP_TON) ? PERM_N : PERM_S;
      t.peer_due[a] = -1;
    end
    if (!waiting) begin
      t.stage    = T_GRANT;
      t.start_at = later(knobs.grant_delay_min / 2, knobs.grant_delay_max / 2);
    end
  endfunction

  function void grant(nas_dc_line ln, nas_dc_txn t);
    nas_dc_dmsg d;
    int         p = t.requester;
    if (cycle < t.start_at) return;
    if (p != 0) begin
      if (t.is_release) begin
        if (ln.peer_dirty[p]) ln.mem = ln.peer_data[p];
        ln.peer_dirty[p] = 1'b0;
        ln.dir[p] = PERM_N;
      end else begin
        ln.dir[p]        = t.want;
        ln.peer_data[p]  = ln.mem;
        ln.peer_dirty[p] = 1'b0;
        if (t.want == PERM_U && pct(knobs.peer_write_pct)) peer_write(ln, p);
      end
      stats.bump(
          t.is_release ? "peer_release" : (t.want == PERM_U ? "peer_acquire_u" : "peer_acquire_s"));
      finish_txn(ln);
      return;
    end
    if (free_sink() < 0) return;
    d          = new();
    d.kind     = DC_D_GRANT;
    d.line     = ln.line;
    d.mshr     = t.mshr;
    d.grant_u  = (t.want == PERM_U);
    d.sink     = free_sink();
    d.has_data = (ln.dir[0] == PERM_N);
    if (t.grow == GROW_STOU && d.has_data) stats.bump("stou_granted_with_data");
    d.data     = ln.mem;
    d.ready_at = cycle;
    if (!d.has_data && ln.dir[0] != PERM_S)
      fail($sformatf(
           "home: dataless Grant of line %h to a cache in %s", ln.line, perm_name(ln.dir[0])));
    sink_busy[d.sink] = 1'b1;
    sink_last[d.sink] = 1'b0;
    sink_mshr[d.sink] = t.mshr;
    sink_line[d.sink] = ln.line;
    ln.dir[0] = t.want;
    t.sink    = d.sink;
    t.stage   = T_ACK;
    dq.push_back(d);
  endfunction

  // =========================================================================
  // Peers
  // =========================================================================
  function void peer_write(nas_dc_line ln, int p);
    int w = draw(0, 7);
    ln.peer_data[p][w*64+:64] = rand64();
    ln.peer_dirty[p] = 1'b1;
    stats.bump("peer_write");
  endfunction

  function void peer_request(int p, line_t l, int want, bit is_release);
    nas_dc_txn  t = new();
    nas_dc_line ln = md.get(l);
    t.requester  = p;
    t.want       = want;
    t.is_release = is_release;
    t.opened     = cycle;
    ln.waiting.push_back(t);
  endfunction

  function void peer_traffic();
    nas_dc_line ln;
    int         p;
    if (!peers_on || pool.size() == 0 || !pct(knobs.peer_rate)) return;
    p  = draw(1, PEERS);
    ln = md.get(pool[draw(0, knobs.hot_lines>0?knobs.hot_lines-1 : pool.size()-1)]);
    if (ln.waiting.size() >= 2) return;
    foreach (ln.waiting[i]) if (ln.waiting[i].requester == p) return;
    if (ln.txn != null && ln.txn.requester == p) return;
    case (ln.dir[p])
      PERM_N: peer_request(p, ln.line, pct(50) ? PERM_U : PERM_S, 1'b0);
      PERM_S: peer_request(p, ln.line, PERM_U, pct(50));
      default:
      if (pct(knobs.peer_write_pct) && ln.txn == null) peer_write(ln, p);
      else peer_request(p, ln.line, PERM_N, 1'b1);
    endcase
  endfunction

  // Take every line away from the cache, so that its dirty data comes home.
  function void collect_all();
    foreach (md.lines[l]) if (md.lines[l].dir[0] != PERM_N) peer_request(1, l, PERM_U, 1'b0);
  endfunction

  // =========================================================================
  // Single writer
  // =========================================================================
  function void check_directory();
    foreach (md.lines[l]) begin
      int holders = 0, uniques = 0;
      for (int a = 0; a < AGENTS; a++) begin
        holders += (md.lines[l].dir[a] != PERM_N);
        uniques += (md.lines[l].dir[a] == PERM_U);
      end
      if (uniques > 1 || (uniques == 1 && holders > 1))
        fail($sformatf(
             "line %h: more than one holder with a unique copy (cache %s, peers %s %s)",
             l,
             perm_name(
                 md.lines[l].dir[0]
             ),
             perm_name(
                 md.lines[l].dir[1]
             ),
             perm_name(
                 md.lines[l].dir[2]
             )
             ));
    end
  endfunction
endclass
