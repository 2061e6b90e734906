// =============================================================================
// nas_dc_tb_core.svh : core-side driver and checks of loads and drains
// =============================================================================

localparam int L_READY = 0;
localparam int L_FLIGHT = 1;
localparam int L_WAIT_FILL = 2;

localparam int A_IDLE = 0;
localparam int A_DRAIN = 1;
localparam int A_LOAD = 2;
localparam int A_ISSUED = 3;
localparam int A_LOCKED = 4;

// ===========================================================================
// Load, store and their requests in flight
// ===========================================================================
class nas_dc_load;
  int            port;
  bit            lock;
  bit            noise_lock;
  bit            thread;
  addr_t         addr;
  int            state;
  longint        ready_at;
  int            mshr;
  int            tries;
  int            bank_streak;
  bit            amo;
  bit            done;
  bit            hit;
  bit     [63:0] value;
endclass

class nas_dc_ldreq;
  nas_dc_load        ld;
  longint            at;
  bit                hit_ok;
  bit                present;
  bit         [63:0] word;
endclass

class nas_dc_store;
  addr_t         addr;
  bit     [63:0] data;
  bit     [ 7:0] mask;
  bit     [ 1:0] kind;
  bit            thread;
  longint        ready_at;
  bit            done;
  bit            acked;
  int            tries;
endclass

class nas_dc_drreq;
  nas_dc_store st;
  longint      acc;
  bit          held_u;
  longint      probes_seen;
endclass

// ===========================================================================
// Core side
// ===========================================================================
class nas_dc_core;
  virtual nas_dc_if vif;
  nas_dc_knobs      knobs;
  nas_dc_stats      stats;
  nas_dc_model      md;

  line_t            pool            [          $];
  bit               gen_on;
  bit               operating;
  longint           last_progress;

  // loads
  nas_dc_load       pend            [DC_LD_PORTS] [$];
  nas_dc_ldreq      flight          [DC_LD_PORTS] [$];
  nas_dc_load       req             [DC_LD_PORTS];
  bit               port0_prev;
  longint           ld_hits;
  longint           ld_replays      [DC_LD_PORTS];
  longint           ld_requests     [DC_LD_PORTS];
  int               bank_streak_max;
  int               ld_tries_max;
  int               dr_tries_max;
  int               last_status     [DC_LD_PORTS];
  int               last_cause      [DC_LD_PORTS];
  longint           last_at         [DC_LD_PORTS];

  // drains
  nas_dc_store      prog            [ DC_THREADS] [$];
  int               next_send       [ DC_THREADS];
  int               wait_mshr       [ DC_THREADS];
  bit               rewound         [ DC_THREADS];
  nas_dc_store      presented;
  nas_dc_drreq      dflight         [          $];
  int               rr;
  longint           dr_accepts;
  longint           dr_acks;
  longint           first_accept;
  longint           last_accept;

  // AMO of each thread
  int               amo_state       [ DC_THREADS];
  addr_t            amo_addr        [ DC_THREADS];
  int               amo_mask_kind   [ DC_THREADS];

  function new(virtual nas_dc_if v, nas_dc_knobs k, nas_dc_stats s, nas_dc_model m);
    vif   = v;
    knobs = k;
    stats = s;
    md    = m;
    reset();
  endfunction

  // The driver forgets every request in flight, as the LSU does in reset.
  function void reset();
    for (int p = 0; p < DC_LD_PORTS; p++) begin
      pend[p].delete();
      flight[p].delete();
      req[p] = null;
    end
    for (int t = 0; t < DC_THREADS; t++) begin
      prog[t].delete();
      next_send[t] = 0;
      wait_mshr[t] = -1;
      rewound[t]   = 1'b0;
    end
    presented = null;
    dflight.delete();
    port0_prev = 1'b0;
    for (int t = 0; t < DC_THREADS; t++) amo_state[t] = A_IDLE;
    operating = 1'b0;
  endfunction

  function bit idle();
    for (int p = 0; p < DC_LD_PORTS; p++)
    if (pend[p].size() != 0 || flight[p].size() != 0) return 1'b0;
    for (int t = 0; t < DC_THREADS; t++) if (prog[t].size() != 0) return 1'b0;
    for (int t = 0; t < DC_THREADS; t++) if (amo_state[t] != A_IDLE) return 1'b0;
    return dflight.size() == 0 && presented == null;
  endfunction

  function void progress();
    last_progress = cycle;
  endfunction

  // =========================================================================
  // Stimulus
  // =========================================================================
  function addr_t pick_addr();
    line_t l = pool[draw(0, knobs.hot_lines>0?knobs.hot_lines-1 : pool.size()-1)];
    return {l, 3'(draw(0, 7)), 3'b000};
  endfunction

  function nas_dc_load push_load(int port, addr_t addr, bit lock = 1'b0);
    nas_dc_load ld = new();
    ld.port     = port;
    ld.lock     = lock;
    ld.thread   = 1'($urandom());
    ld.addr     = addr;
    ld.state    = L_READY;
    ld.ready_at = cycle;
    ld.mshr     = -1;
    pend[port].push_back(ld);
    return ld;
  endfunction

  function nas_dc_store push_store(int thread, addr_t addr, bit [63:0] data, bit [7:0] mask,
                                   bit [1:0] kind = DC_KIND_STORE);
    nas_dc_store st = new();
    st.addr     = addr;
    st.data     = data;
    st.mask     = mask;
    st.kind     = kind;
    st.thread   = 1'(thread);
    st.ready_at = cycle;
    prog[thread].push_back(st);
    return st;
  endfunction

  function bit [7:0] rand_mask();
    case (draw(
        0, 3
    ))
      0: return 8'hff;
      1: return 8'h0f << (4 * draw(0, 1));
      2: return 8'h01 << draw(0, 7);
      default: begin
        bit [7:0] m = 8'($urandom());
        return (m == 0) ? 8'h80 : m;
      end
    endcase
  endfunction

  function void generate_traffic();
    if (!gen_on) return;
    for (int p = 0; p < DC_LD_PORTS; p++)
    if (pend[p].size() < knobs.ld_outstanding && pct(knobs.ld_rate[p])) begin
      nas_dc_load ld = push_load(p, pick_addr());
      ld.noise_lock = (p == 1) && pct(10);
    end
    for (int t = 0; t < DC_THREADS; t++) begin
      if (amo_state[t] != A_IDLE) continue;
      if (prog[t].size() < 8 && pct(knobs.dr_rate))
        void'(push_store(
            t, pick_addr(), rand64(), rand_mask(), pct(knobs.dr_sc_pct) ? DC_KIND_SC : DC_KIND_STORE
        ));
    end
    for (int t = 0; t < DC_THREADS; t++)
    if (amo_state[t] == A_IDLE && pct(knobs.amo_rate)) start_amo(t, pick_addr());
  endfunction

  function void start_amo(int thread, addr_t addr);
    amo_state[thread]     = A_DRAIN;
    amo_addr[thread]      = addr;
    amo_mask_kind[thread] = draw(0, 2);
    stats.bump("amo");
  endfunction

  function bit amo_in(int state);
    for (int t = 0; t < DC_THREADS; t++) if (amo_state[t] == state) return 1'b1;
    return 1'b0;
  endfunction

  // =========================================================================
  // Drive
  // =========================================================================
  function void drive_idle();
    vif.l1ld_req_valid  = 2'($urandom());
    vif.l1ld_req_addr   = 112'({$urandom(), $urandom(), $urandom(), $urandom()});
    vif.l1ld_req_thread = 2'($urandom());
    vif.l1ld_req_lock   = 2'($urandom());
    vif.l1dr_req_valid  = 1'($urandom());
    vif.l1dr_req_thread = 1'($urandom());
    vif.l1dr_req_kind   = 2'($urandom());
    vif.l1dr_req_addr   = 56'({$urandom(), $urandom()});
    vif.l1dr_req_data   = rand64();
    vif.l1dr_req_mask   = 8'($urandom());
    for (int p = 0; p < DC_LD_PORTS; p++) req[p] = null;
    presented = null;
  endfunction

  function void drive();
    drive_loads();
    drive_drain();
  endfunction

  // A locked load waits for an idle cycle of port 0 and for a free drain
  // port, since no drain may follow its hit.
  function bit lock_waiting();
    for (int i = 0; i < pend[0].size(); i++)
    if (pend[0][i].lock && pend[0][i].state == L_READY && pend[0][i].ready_at <= cycle) return 1'b1;
    return 1'b0;
  endfunction

  function void drive_loads();
    bit lock_turn = lock_waiting();
    for (int p = 0; p < DC_LD_PORTS; p++) begin
      req[p] = null;
      for (int i = 0; i < pend[p].size(); i++) begin
        nas_dc_load ld = pend[p][i];
        if (ld.state != L_READY || ld.ready_at > cycle) continue;
        if (p == 0 && lock_turn && !ld.lock) continue;
        if (ld.lock && (port0_prev || presented != null || amo_state[ld.thread] != A_LOAD))
          continue;
        req[p] = ld;
        break;
      end
    end
    for (int p = 0; p < DC_LD_PORTS; p++) begin
      if (req[p] != null) begin
        vif.l1ld_req_valid[p]       = 1'b1;
        vif.l1ld_req_addr[p*56+:56] = req[p].addr;
        vif.l1ld_req_thread[p]      = req[p].thread;
        vif.l1ld_req_lock[p]        = req[p].lock || req[p].noise_lock;
        req[p].state                = L_FLIGHT;
        req[p].tries++;
        if (req[p].tries == TRIES_MAX + 1)
          fail($sformatf(
               "load port %0d addr %h sent %0d times without a hit", p, req[p].addr, TRIES_MAX));
        if (req[p].lock) amo_state[req[p].thread] = A_ISSUED;
      end else begin
        vif.l1ld_req_valid[p]       = 1'b0;
        vif.l1ld_req_addr[p*56+:56] = 56'({$urandom(), $urandom()});
        vif.l1ld_req_thread[p]      = 1'($urandom());
        vif.l1ld_req_lock[p]        = 1'($urandom());
      end
    end
    port0_prev = req[0] != null;
  endfunction

  function bit can_send(int t);
    nas_dc_store st;
    if (wait_mshr[t] >= 0) return 1'b0;
    if (next_send[t] >= prog[t].size()) return 1'b0;
    st = prog[t][next_send[t]];
    if (st.ready_at > cycle) return 1'b0;
    if (amo_in(A_ISSUED)) return 1'b0;
    if (amo_in(A_LOCKED)) return st.kind == DC_KIND_UNLOCK && amo_state[t] == A_LOCKED;
    if (lock_waiting()) return 1'b0;
    if (st.kind == DC_KIND_UNLOCK) return 1'b0;
    // an SC goes alone: every older store acked, nothing younger before its answer
    if (prog[t][0].kind == DC_KIND_SC && next_send[t] > 0) return 1'b0;
    if (st.kind == DC_KIND_SC) begin
      if (next_send[t] != 0) return 1'b0;
      foreach (dflight[i]) if (int'(dflight[i].st.thread) == t) return 1'b0;
    end
    return 1'b1;
  endfunction

  function void drive_drain();
    if (presented != null && rewound[presented.thread]) presented = null;
    for (int t = 0; t < DC_THREADS; t++) rewound[t] = 1'b0;
    if (presented == null) begin
      for (int k = 0; k < DC_THREADS; k++) begin
        int t = (rr + k) % DC_THREADS;
        if (can_send(t)) begin
          presented = prog[t][next_send[t]];
          rr        = t + 1;
          break;
        end
      end
    end
    if (presented != null) begin
      vif.l1dr_req_valid  = 1'b1;
      vif.l1dr_req_thread = presented.thread;
      vif.l1dr_req_kind   = presented.kind;
      vif.l1dr_req_addr   = presented.addr;
      vif.l1dr_req_data   = presented.data;
      vif.l1dr_req_mask   = presented.mask;
    end else begin
      vif.l1dr_req_valid  = 1'b0;
      vif.l1dr_req_thread = 1'($urandom());
      vif.l1dr_req_kind   = 2'($urandom());
      vif.l1dr_req_addr   = 56'({$urandom(), $urandom()});
      vif.l1dr_req_data   = rand64();
      vif.l1dr_req_mask   = 8'($urandom());
    end
  endfunction

  // =========================================================================
  // Sample
  // =========================================================================
  function void sample_fill();
    int m;
    if (vif.l1fill_valid !== 1'b1) begin
      if (vif.l1fill_valid !== 1'b0) fail("l1fill_valid unknown");
      return;
    end
    m = int'(vif.l1fill_mshr);
    log($sformatf("fill MSHR %0d", m));
    progress();
    md.on_fill(m);
    for (int p = 0; p < DC_LD_PORTS; p++)
    for (int i = 0; i < pend[p].size(); i++)
    if (pend[p][i].state == L_WAIT_FILL && pend[p][i].mshr == m) begin
      pend[p][i].state    = L_READY;
      pend[p][i].ready_at = cycle + 1;
    end
    for (int t = 0; t < DC_THREADS; t++) if (wait_mshr[t] == m) wait_mshr[t] = -1;
  endfunction

  function void sample_inv();
    if (vif.l1inv_valid !== 1'b1) begin
      if (vif.l1inv_valid !== 1'b0) fail("l1inv_valid unknown");
      return;
    end
    log($sformatf("invalidate line %h", vif.l1inv_line));
    md.on_invalidate(vif.l1inv_line);
  endfunction

  // -------------------------------------------------------------------------
  // Load requests and responses
  // -------------------------------------------------------------------------
  function void sample_load_req();
    for (int p = 0; p < DC_LD_PORTS; p++) begin
      nas_dc_ldreq rq;
      nas_dc_line  ln;
      if (req[p] == null) continue;
      ld_requests[p]++;
      ln         = md.get(line_of(req[p].addr));
      rq         = new();
      rq.ld      = req[p];
      rq.at      = cycle;
      rq.hit_ok  = ln.hit_ok;
      rq.present = ln.present;
      rq.word    = ln.copy[word_of(req[p].addr)*64+:64];
      flight[p].push_back(rq);
    end
  endfunction

  function bit plain_cause(int c);
    return c >= int'(DC_CAUSE_TAG_WRITE) && c <= int'(DC_CAUSE_ALLOC);
  endfunction

  function void sample_load_resp();
    for (int p = 0; p < DC_LD_PORTS; p++) begin
      nas_dc_ldreq rq;
      nas_dc_load  ld;
      bit          expect_resp;
      int status, cause, m;
      bit held;
      bit [63:0] data, exp_word;
      string what;
      expect_resp = flight[p].size() != 0 && flight[p][0].at == cycle - 2;
      if (vif.l1ld_resp_valid[p] !== expect_resp) begin
        if ($isunknown(vif.l1ld_resp_valid[p])) fail($sformatf("l1ld_resp_valid[%0d] unknown", p));
        else if (expect_resp)
          fail($sformatf("no response on load port %0d to the request of cycle %0d", p, cycle - 2));
        else
          fail($sformatf("response on load port %0d without a request in cycle %0d", p, cycle - 2));
      end
      if (!expect_resp) continue;
      rq = flight[p].pop_front();
      ld = rq.ld;
      if (vif.l1ld_resp_valid[p] !== 1'b1) begin
        ld.state    = L_READY;
        ld.ready_at = cycle + 3;
        continue;
      end
      status = int'(vif.l1ld_resp_status[p*2+:2]);
      cause = int'(vif.obs_ld_cause[p*4+:4]);
      m = int'(vif.l1ld_resp_mshr[p*4+:4]);
      data = vif.l1ld_resp_data[p*64+:64];
      last_status[p] = status;
      last_cause[p] = cause;
      last_at[p] = rq.at;
      what = $sformatf(
          "%s load port %0d addr %h (request cycle %0d)",
          ld.lock ? "locked" : "plain",
          p,
          ld.addr,
          rq.at
      );
      if ($isunknown({status, cause})) begin
        fail({what, ": status or cause unknown"});
        continue;
      end
      // In the cycle of its line's invalidation a load may be answered
      // as if the line were already gone.
      held = rq.present && md.get(line_of(ld.addr)).last_inv != rq.at;
      if (rq.present && !held && status != ST_HIT) stats.bump("load_in_inv_cycle_not_hit");
      log($sformatf(
          "%s: status %0d cause %s mshr %0d data %h", what, status, cause_name(cause), m, data));
      if (status == ST_REPLAY) begin
        if (!(plain_cause(
                cause
            ) || (ld.lock && cause >= int'(DC_CAUSE_LEAVING) && cause <= int'(DC_CAUSE_LOCK_BUSY))))
          fail($sformatf("%s: replay with cause %s", what, cause_name(cause)));
        else stats.ld_cause[p][cause]++;
      end else if (cause != int'(DC_CAUSE_NONE)) begin
        fail($sformatf("%s: status %0d with cause %s", what, status, cause_name(cause)));
      end
      case (status)
        ST_HIT: begin
          exp_word = md.late_word(rq.word, ld.addr, rq.at - 1);
          if (!rq.hit_ok) fail({what, ": hit on a line that the cache does not hold"});
          else if (data !== exp_word)
            fail($sformatf("%s: hit data %h, expected %h", what, data, exp_word));
          if (ld.lock && !md.get(line_of(ld.addr)).unique_at(rq.at))
            fail({what, ": locked hit on a line not held in U"});
          if (cycle - rq.at > longint'(md.hit_latency_max))
            md.hit_latency_max = int'(cycle - rq.at);
          ld_hits++;
          progress();
          if (ld.tries > ld_tries_max) ld_tries_max = ld.tries;
          ld.hit   = 1'b1;
          ld.value = data;
          finish_load(ld);
          if (ld.lock) locked_hit(rq);
        end
        ST_MISS: begin
          md.on_miss_name(m, line_of(ld.addr), what, ld.lock);
          if (!ld.lock && held) fail({what, ": miss on a line that the cache holds"});
          stats.bump(ld.lock ? "load_miss_locked" : "load_miss");
          ld.state = L_WAIT_FILL;
          ld.mshr  = m;
          if (md.filled_by(m, cycle)) begin
            stats.bump("load_miss_in_fill_cycle");
            ld.state    = L_READY;
            ld.ready_at = cycle + 1;
          end
          if (ld.lock) amo_state[ld.thread] = A_LOAD;
        end
        ST_REPLAY: begin
          if (!ld.lock && held && cause >= int'(DC_CAUSE_MSHR_FULL) && cause <= int'(DC_CAUSE_ALLOC))
            fail($sformatf("%s: replay %s on a line that the cache holds", what, cause_name(cause)
                 ));
          ld_replays[p]++;
          ld.bank_streak = (cause == int'(DC_CAUSE_BANK)) ? ld.bank_streak + 1 : 0;
          if (ld.bank_streak > bank_streak_max) bank_streak_max = ld.bank_streak;
          ld.state    = L_READY;
          ld.ready_at = later(3, 5);
          if (ld.lock) amo_state[ld.thread] = A_LOAD;
        end
        default: fail($sformatf("%s: status %0d", what, status));
      endcase
    end
  endfunction

  function void finish_load(nas_dc_load ld);
    for (int i = 0; i < pend[ld.port].size(); i++)
    if (pend[ld.port][i] == ld) begin
      pend[ld.port].delete(i);
      break;
    end
    ld.done = 1'b1;
  endfunction

  function void locked_hit(nas_dc_ldreq rq);
    bit [63:0]   value;
    bit [7:0]    mask;
    nas_dc_store unlock;
    md.on_locked_hit(line_of(rq.ld.addr), rq.at);
    stats.bump("amo_locked_hit");
    value = rq.ld.value + rand64();
    case (amo_mask_kind[rq.ld.thread])
      0: mask = 8'hff;
      1: mask = 8'h0f;
      default: mask = 8'hf0;
    endcase
    unlock = push_store(int'(rq.ld.thread), rq.ld.addr, value, mask, DC_KIND_UNLOCK);
    unlock.ready_at = later(knobs.unlock_delay_min, knobs.unlock_delay_max);
    amo_state[rq.ld.thread] = A_LOCKED;
  endfunction

  // -------------------------------------------------------------------------
  // Drains
  // -------------------------------------------------------------------------
  function void sample_drain_accept();
    nas_dc_drreq dr;
    if (vif.l1dr_req_ready !== 1'b1) begin
      if (vif.l1dr_req_ready !== 1'b0) fail("l1dr_req_ready unknown");
      return;
    end
    if (presented == null) return;
    dr     = new();
    dr.st  = presented;
    dr.acc = cycle;
    presented.tries++;
    if (presented.tries == TRIES_MAX + 1)
      fail($sformatf(
           "drain thread %0d addr %h sent %0d times without an ack",
           presented.thread,
           presented.addr,
           TRIES_MAX
           ));
    begin
      nas_dc_line ln = md.get(line_of(presented.addr));
      dr.held_u = ln.present && ln.dir[0] == PERM_U && ln.probes_out == 0 &&
          !md.line_pending(ln.line);
      dr.probes_seen = ln.probes_seen;
    end
    dflight.push_back(dr);
    if (prog[presented.thread][next_send[presented.thread]] != presented)
      fail("testbench: the drain presented is not the next store of its thread");
    next_send[presented.thread]++;
    dr_accepts++;
    if (first_accept < 0) first_accept = cycle;
    last_accept = cycle;
    log($sformatf(
        "drain accepted: thread %0d kind %0d addr %h data %h mask %h",
        presented.thread,
        presented.kind,
        presented.addr,
        presented.data,
        presented.mask
        ));
    if (presented.kind == DC_KIND_UNLOCK) amo_state[presented.thread] = A_IDLE;
    presented = null;
  endfunction

  function int index_of(nas_dc_store st);
    for (int i = 0; i < prog[st.thread].size(); i++) if (prog[st.thread][i] == st) return i;
    return -1;
  endfunction

  function void sample_drain_resp();
    nas_dc_drreq dr;
    nas_dc_store st;
    nas_dc_line  ln;
    bit expect_resp, in_window;
    int status, cause, m, t, idx;
    string what;
    expect_resp = dflight.size() != 0 && dflight[0].acc == cycle - 2;
    if (vif.l1dr_resp_valid !== expect_resp) begin
      if ($isunknown(vif.l1dr_resp_valid)) fail("l1dr_resp_valid unknown");
      else if (expect_resp)
        fail($sformatf("no response to the drain accepted in cycle %0d", cycle - 2));
      else fail($sformatf("drain response without an acceptance in cycle %0d", cycle - 2));
    end
    if (!expect_resp) return;
    dr = dflight.pop_front();
    st = dr.st;
    t = int'(st.thread);
    ln = md.get(line_of(st.addr));
    status = int'(vif.l1dr_resp_status);
    cause = int'(vif.obs_dr_cause);
    m = int'(vif.l1dr_resp_mshr);
    what = $sformatf(
        "drain thread %0d kind %0d addr %h mask %h (accepted %0d)",
        t,
        st.kind,
        st.addr,
        st.mask,
        dr.acc
    );
    in_window = dr.acc > md.win_lo[t] && dr.acc <= md.win_hi[t] && st.kind != DC_KIND_UNLOCK;
    if (vif.l1dr_resp_valid !== 1'b1 || $isunknown({status, cause})) begin
      if (vif.l1dr_resp_valid === 1'b1) fail({what, ": status or cause unknown"});
      status = DR_RETRY;
      cause  = int'(DC_CAUSE_NONE);
    end
    log($sformatf("%s: status %0d cause %s mshr %0d", what, status, cause_name(cause), m));

    // cause
    if (status == DR_RETRY) begin
      if (in_window && cause != int'(DC_CAUSE_WINDOW))
        fail($sformatf("%s: retry inside a refusal window with cause %s", what, cause_name(cause)));
      else if (!in_window && !(cause >= int'(DC_CAUSE_MSHR_FULL) && cause <= int'(DC_CAUSE_LEAVING)))
        fail($sformatf("%s: retry with cause %s", what, cause_name(cause)));
      else stats.dr_cause[cause]++;
    end else if (cause != int'(DC_CAUSE_NONE)) begin
      fail($sformatf("%s: status %0d with cause %s", what, status, cause_name(cause)));
    end
    if (in_window && status != DR_RETRY)
      fail($sformatf(
           "%s: answered %0d inside the refusal window (%0d, %0d]",
           what,
           status,
           md.win_lo[t],
           md.win_hi[t]
           ));
    if (st.kind == DC_KIND_UNLOCK && status != DR_ACK)
      fail({what, ": an unlocking write must be acked"});

    case (status)
      DR_ACK: begin
        if (!ln.unique_at(dr.acc)) fail({what, ": acked on a line not held in U"});
        md.apply_write(dr.acc, st.addr, st.data, st.mask);
        if (st.kind == DC_KIND_UNLOCK) md.on_unlock(dr.acc);
        stats.bump(st.kind == DC_KIND_SC ? "sc_ack" : "drain_ack");
        dr_acks++;
        progress();
        if (st.tries > dr_tries_max) dr_tries_max = st.tries;
        idx = index_of(st);
        if (idx >= 0) begin
          prog[t].delete(idx);
          if (idx < next_send[t]) next_send[t]--;
        end
        return;
      end
      DR_MISS: begin
        md.on_miss_name(m, line_of(st.addr), what, 1'b1);
        if (dr.held_u && ln.probes_seen == dr.probes_seen && ln.last_inv < dr.acc && !in_window)
          fail({what, ": miss on a line that the cache holds in U"});
        stats.bump("drain_miss");
      end
      DR_RETRY: stats.bump("drain_retry");
      default:  fail($sformatf("%s: status %0d", what, status));
    endcase

    // refused: the thread goes back to this store
    idx = index_of(st);
    if (idx >= 0 && idx < next_send[t]) next_send[t] = idx;
    rewound[t] = 1'b1;
    if (in_window) return;
    md.win_lo[t] = dr.acc;
    md.win_hi[t] = cycle;
    wait_mshr[t] = -1;
    if (status == DR_MISS && !md.filled_by(m, cycle)) wait_mshr[t] = m;
    if (st.kind == DC_KIND_SC && idx >= 0 && pct(50)) begin
      // the reservation is gone: the SC fails without being sent again
      prog[t].delete(idx);
      wait_mshr[t] = -1;
      stats.bump("sc_failed");
    end
  endfunction

  // =========================================================================
  // AMO sequence
  // =========================================================================
  function void step();
    for (int t = 0; t < DC_THREADS; t++)
    if (amo_state[t] == A_DRAIN && prog[t].size() == 0) begin
      bit busy = 1'b0;
      foreach (dflight[i]) if (int'(dflight[i].st.thread) == t) busy = 1'b1;
      if (!busy) begin
        nas_dc_load ld = push_load(0, amo_addr[t], 1'b1);
        ld.thread    = 1'(t);
        ld.amo       = 1'b1;
        amo_state[t] = A_LOAD;
      end
    end
    generate_traffic();
  endfunction
endclass
