// =============================================================================
// nas_tb_l1.svh : L1 data cache model and drain checks
// =============================================================================

  typedef class nas_rob;
  typedef class nas_atomic_ref;
  typedef class nas_atomic_inst;
  typedef class nas_atomic_op;

  // Invalidation sent by the second core. The write it carries is drawn
  // from the knobs, left out, an increment of the shared counter, or the
  // given bytes.
  localparam int INV_KNOBS     = 0;
  localparam int INV_NO_WRITE  = 1;
  localparam int INV_INCREMENT = 2;
  localparam int INV_BYTES     = 3;

  class nas_inv;
    bit [49:0] line;
    int        write;
    bit [55:0] addr;
    int        bytes;
    bit [63:0] value;
  endclass

  class nas_dr_resp;
    longint   at;
    bit [1:0] status;
    bit [3:0] mshr;
    int       thread;
    int       idx;
    int       refusal;
    nas_inst  store;
    bit       refused_thread;
  endclass

  class nas_l1;
    virtual nas_lsu_if vif;
    nas_knobs          knobs;
    nas_stats          stats;

    // memory image
    bit [7:0]          mem[bit [55:0]];
    int                mem_stamp[bit [55:0]];
    bit                remote[bit [55:0]];
    int                next_stamp;

    // lines
    bit                present[bit [49:0]];
    bit [49:0]         recent[$];

    // MSHRs and fills
    bit                mshr_busy[MSHRS];
    bit [49:0]         mshr_line[MSHRS];
    longint            mshr_fill[MSHRS];
    int                fill_at[longint];

    // load ports
    nas_l1_req         ld_pend[PIPES][$];
    nas_l1_req         ld_hist[PIPES][$];
    bit                prev_sel[PIPES];

    // drain
    nas_inst           cs[THREADS][$];
    int                send_ptr[THREADS];
    bit                refused[THREADS];
    int                refused_idx[THREADS];
    bit                refused_miss[THREADS];
    int                refused_mshr[THREADS];
    longint            refused_resp[THREADS];
    longint            refused_fill[THREADS];
    longint            last_refusal[THREADS];
    int                refusal_id[THREADS];
    int                starve[THREADS];
    nas_dr_resp        dr_pend[$];

    // drain request held from the previous cycle
    bit                prev_valid;
    bit                prev_ready;
    bit                prev_thread;
    bit [55:0]         prev_addr;
    bit [63:0]         prev_data;
    bit [7:0]          prev_mask;
    bit [1:0]          prev_kind;
    longint            hold_start;

    // pins driven this cycle
    bit                drv_fill;
    int                drv_fill_mshr;
    bit                drv_inv;
    bit [49:0]         drv_inv_line;
    bit                drv_dr_ready;
    nas_dr_resp        drv_dr_resp;
    longint            last_ack;

    // cycles of the recent drain acks of each thread, stores, SCs and
    // unlocking drains alike
    longint            ack_at[THREADS][$];

    // drain port control of the directed tests
    bit                dr_overlap;
    bit                dr_hold;

    // models of the ROB and of the reservations, for LR, SC and AMO
    nas_rob            rob;
    nas_atomic_ref     aref;

    // invalidations: planned by cycle, deferred by a lock, last per line
    nas_inv            inv_plan[longint];
    nas_inv            deferred[$];
    nas_inv            drv_inv_item;
    longint            last_inv[bit [49:0]];

    // line lock of an AMO, from its locked hit to its unlocking drain
    bit                lock_valid;
    int                lock_thread;
    bit [49:0]         lock_line;
    longint            lock_at;
    nas_atomic_inst    lock_inst;
    int                lock_stamp[8];

    // SC refused with a miss, resent only after its fill; a retry forced
    // on the next SC drain by a directed test
    bit                sc_force_retry;
    bit                sc_miss[THREADS];
    int                sc_mshr[THREADS];
    longint            sc_fill[THREADS];

    // shared counter that the second core increments on invalidations
    bit                cnt_on;
    bit [55:0]         cnt_addr;
    int                cnt_bytes;
    longint            cnt_remote;

    function new(virtual nas_lsu_if v, nas_knobs k, nas_stats s);
      vif        = v;
      knobs      = k;
      stats      = s;
      next_stamp = 1;
      reset_port_state();
    endfunction

    // The L1 forgets its MSHRs, drain state and answers in flight together
    // with the block, so that a refused store lost in reset does not block
    // the thread's later drains.
    function void reset_port_state();
      for (int p = 0; p < PIPES; p++) begin
        ld_pend[p].delete();
        ld_hist[p].delete();
        prev_sel[p] = 1'b0;
      end
      for (int m = 0; m < MSHRS; m++) mshr_busy[m] = 1'b0;
      fill_at.delete();
      for (int t = 0; t < THREADS; t++) begin
        cs[t].delete();
        ack_at[t].delete();
        send_ptr[t]     = 0;
        refused[t]      = 1'b0;
        refused_resp[t] = NEVER;
        refused_fill[t] = NEVER;
        last_refusal[t] = -1;
        starve[t]       = 0;
      end
      dr_pend.delete();
      dr_hold    = 1'b0;
      prev_valid = 1'b0;
      drv_fill   = 1'b0;
      drv_inv    = 1'b0;
      drv_dr_resp = null;
      reset_atomics();
    endfunction

    function void reset_atomics();
      lock_valid     = 1'b0;
      lock_inst      = null;
      sc_force_retry = 1'b0;
      drv_inv_item = null;
      inv_plan.delete();
      deferred.delete();
      for (int t = 0; t < THREADS; t++) begin
        sc_miss[t] = 1'b0;
        sc_fill[t] = NEVER;
      end
    endfunction

    // =========================================================================
    // Memory image
    // =========================================================================
    function bit [7:0] read_byte(bit [55:0] a);
      return mem.exists(a) ? mem[a] : init_byte(a);
    endfunction

    function int stamp_of(bit [55:0] a);
      return mem_stamp.exists(a) ? mem_stamp[a] : 0;
    endfunction

    function bit line_present(bit [49:0] line);
      if (!present.exists(line)) begin
        present[line] = pct(knobs.pct_present);
        recent.push_back(line);
        if (recent.size() > 48) void'(recent.pop_front());
      end
      return present[line];
    endfunction

    function void force_absent(bit [49:0] line);
      present[line] = 1'b0;
      touch(line);
    endfunction

    function void touch(bit [49:0] line);
      void'(line_present(line));
      foreach (recent[i]) if (recent[i] == line) return;
      recent.push_back(line);
      if (recent.size() > 48) void'(recent.pop_front());
    endfunction

    // =========================================================================
    // MSHRs
    // =========================================================================
    function int mshr_for(bit [49:0] line, longint resp_at);
      int start;
      for (int m = 0; m < MSHRS; m++)
        if (mshr_busy[m] && mshr_line[m] == line && mshr_fill[m] >= resp_at) return m;
      start = $urandom_range(MSHRS - 1, 0);
      for (int i = 0; i < MSHRS; i++) begin
        int     m;
        longint at;
        m = (start + i) % MSHRS;
        if (mshr_busy[m]) continue;
        at = resp_at + longint'(draw(knobs.fill_delay_min, knobs.fill_delay_max));
        while (fill_at.exists(at)) at++;
        mshr_busy[m] = 1'b1;
        mshr_line[m] = line;
        mshr_fill[m] = at;
        fill_at[at]  = m;
        if (at == resp_at) stats.bump("l1_fill_with_miss");
        return m;
      end
      return -1;
    endfunction

    // =========================================================================
    // Drive
    // =========================================================================
    function void drive();
      vif.l1ld_resp_valid  = '0;
      vif.l1ld_resp_status = '0;
      vif.l1ld_resp_data   = '0;
      vif.l1ld_resp_mshr   = '0;
      for (int p = 0; p < PIPES; p++) begin
        vif.l1ld_resp_data[64*p+:64] = rand64();
        vif.l1ld_resp_mshr[4*p+:4]   = 4'($urandom());
        if (ld_pend[p].size() != 0 && ld_pend[p][0].at + 2 == cycle) begin
          nas_l1_req r;
          r = ld_pend[p].pop_front();
          vif.l1ld_resp_valid[p]        = 1'b1;
          vif.l1ld_resp_status[2*p+:2]  = r.status;
          if (r.status == ST_HIT) vif.l1ld_resp_data[64*p+:64] = r.data;
          if (r.status == ST_MISS) vif.l1ld_resp_mshr[4*p+:4] = r.mshr;
        end
      end

      drv_fill = fill_at.exists(cycle);
      vif.l1fill_valid = drv_fill;
      vif.l1fill_mshr  = 4'($urandom());
      if (drv_fill) begin
        drv_fill_mshr    = fill_at[cycle];
        vif.l1fill_mshr  = 4'(drv_fill_mshr);
        fill_at.delete(cycle);
      end

      drv_dr_resp = null;
      vif.l1dr_resp_valid  = 1'b0;
      vif.l1dr_resp_status = 2'($urandom());
      vif.l1dr_resp_mshr   = 4'($urandom());
      if (dr_pend.size() != 0 && dr_pend[0].at == cycle) begin
        drv_dr_resp          = dr_pend.pop_front();
        vif.l1dr_resp_valid  = 1'b1;
        vif.l1dr_resp_status = drv_dr_resp.status;
        vif.l1dr_resp_mshr   = drv_dr_resp.status == ST_MISS ? drv_dr_resp.mshr : 4'h0;
      end

      // The overlap policy accepts a drain only in a cycle that answers an
      // earlier one, or with none in flight, so that a later store meets the
      // refusal of an earlier one and a resend meets that later store's retry.
      drv_dr_ready = pct(knobs.pct_dr_ready);
      if (dr_overlap) drv_dr_ready = drv_dr_resp != null || dr_pend.size() == 0;
      if (dr_hold) drv_dr_ready = 1'b0;
      vif.l1dr_req_ready = drv_dr_ready;

      drive_inval();
      vif.l1inv_valid = drv_inv;
      vif.l1inv_line  = drv_inv ? drv_inv_line : 50'($urandom());
    endfunction

    // Invalidations deferred by a lock go first once it is released, then
    // a planned one, then a random one. One that meets the locked line
    // waits for the unlocking drain.
    function void drive_inval();
      nas_inv v;
      drv_inv      = 1'b0;
      drv_inv_item = null;
      v            = null;
      if (!lock_valid && deferred.size() != 0) begin
        v = deferred.pop_front();
        stats.bump("l1_inv_after_unlock");
        if (inv_plan.exists(cycle)) begin
          inv_plan[cycle+1] = inv_plan[cycle];
          inv_plan.delete(cycle);
        end
      end else if (inv_plan.exists(cycle)) begin
        v = inv_plan[cycle];
        inv_plan.delete(cycle);
      end else if (permille(knobs.permille_inv) && recent.size() != 0) begin
        v       = new();
        v.write = INV_KNOBS;
        if (vif.l1dr_req_valid === 1'b1 && pct(knobs.pct_inv_drain))
          v.line = vif.l1dr_req_addr[55:6];
        else v.line = recent[$urandom_range(recent.size() - 1, 0)];
      end
      if (v != null && lock_valid && v.line == lock_line) begin
        deferred.push_back(v);
        stats.bump("l1_inv_deferred");
        v = null;
      end
      if (v == null) return;
      drv_inv      = 1'b1;
      drv_inv_line = v.line;
      drv_inv_item = v;
    endfunction

    function void plan_inval(longint at, bit [49:0] line, int write, bit [55:0] addr = 56'h0,
                             int bytes = 0, bit [63:0] value = 64'h0);
      nas_inv v;
      v       = new();
      v.line  = line;
      v.write = write;
      v.addr  = addr;
      v.bytes = bytes;
      v.value = value;
      while (inv_plan.exists(at)) at++;
      inv_plan[at] = v;
    endfunction

    // =========================================================================
    // Load requests, answered as of the start of the cycle
    // =========================================================================
    function void sample_loads();
      nas_l1_req req[PIPES];
      bit        lock[PIPES];
      bit [1:0]  sel;
      sel = vif.obs_sel;
      for (int p = 0; p < PIPES; p++) begin
        req[p]  = null;
        lock[p] = 1'b0;
        if (vif.l1ld_req_valid[p] !== 1'b1) continue;
        req[p]        = new();
        req[p].at     = cycle;
        req[p].pipe   = p;
        req[p].thread = vif.l1ld_req_thread[p];
        req[p].word   = vif.l1ld_req_addr[56*p+:56];
        if (vif.l1ld_req_lock[p] !== 1'b0 && vif.l1ld_req_lock[p] !== 1'b1)
          fail($sformatf("l1ld_req_lock[%0d] is unknown", p));
        lock[p] = vif.l1ld_req_lock[p] === 1'b1;
        if (req[p].word[2:0] != 3'd0)
          fail($sformatf("l1ld_req_addr[%0d] %h has bits 2 to 0 set", p, req[p].word));
        // A locked load of an AMO takes port 0 after a cycle in which pipe 0
        // selected nothing.
        if (!lock[p] && !prev_sel[p])
          fail($sformatf("L1 request on pipe %0d without a select on that pipe in the previous cycle", p));
        if (lock[p] && (p != 0 || prev_sel[0]))
          fail($sformatf("locked L1 request on port %0d%s", p,
                         p != 0 ? "" : " in the cycle after a select of pipe 0"));
        if (!line_present(req[p].word[55:6])) req[p].status = ST_MISS;
        else if (lock[p] && drv_inv && drv_inv_line == req[p].word[55:6]) begin
          // The line is lost in this cycle, so a locked read cannot keep it.
          req[p].status = ST_MISS;
          stats.bump("l1_lock_inval_same_cycle");
        end else if (lock[p] && lock_valid) begin
          req[p].status = ST_REPLAY;
          stats.bump("l1_lock_busy");
        end else if (pct(knobs.pct_ld_replay)) req[p].status = ST_REPLAY;
        else req[p].status = ST_HIT;
        touch(req[p].word[55:6]);
      end

      if (req[0] != null && req[1] != null && req[0].word[5:3] == req[1].word[5:3]) begin
        int p;
        stats.bump("l1_bank_conflict");
        if (pct(knobs.pct_bank_replay)) begin
          p = $urandom_range(1, 0);
          if (req[p].status == ST_HIT) begin
            req[p].status = ST_REPLAY;
            stats.bump("l1_bank_replay");
          end
        end
      end

      for (int p = 0; p < PIPES; p++) begin
        if (req[p] == null) continue;
        if (req[p].status == ST_MISS) begin
          int m;
          m = mshr_for(req[p].word[55:6], cycle + 2);
          if (m < 0) req[p].status = ST_REPLAY;
          else req[p].mshr = 4'(m);
        end
        if (req[p].status == ST_HIT) begin
          for (int k = 0; k < 8; k++) begin
            req[p].data[8*k+:8] = read_byte(req[p].word + 56'(k));
            req[p].stamp[k]     = stamp_of(req[p].word + 56'(k));
          end
        end
        case (req[p].status)
          ST_HIT:  stats.bump("l1_load_hit");
          ST_MISS: stats.bump("l1_load_miss");
          default: stats.bump("l1_load_replay");
        endcase
        ld_pend[p].push_back(req[p]);
        ld_hist[p].push_back(req[p]);
        if (ld_hist[p].size() > 24) void'(ld_hist[p].pop_front());
      end
      for (int p = 0; p < PIPES; p++) begin
        if (req[p] == null) continue;
        if (lock[p]) locked_request(req[p]);
        else lr_request(req[p]);
      end
      for (int p = 0; p < PIPES; p++) prev_sel[p] = sel[p];
    endfunction

    // =========================================================================
    // LR requests and locked loads
    // =========================================================================
    // A request of a thread whose head is an LR with its address, to the
    // LR's word, is taken as the LR's and sets the reservation. A younger
    // load to the same word cannot be told apart and sets it too, which
    // only makes the SC check more lenient.
    function void lr_request(nas_l1_req r);
      nas_atomic_inst a;
      a = rob.head_of(int'(r.thread), KIND_LR);
      if (a == null || a.op.trap || !a.op_sent || a.op_cycle >= cycle) return;
      if (r.word != {a.op.addr[55:3], 3'b000}) return;
      aref.lr_request(int'(r.thread), r.word, cycle);
      stats.bump("l1_lr_request");
    endfunction

    // A locked request belongs to the AMO at the head of its thread. A hit
    // locks the line and fixes the old value and the new one.
    function void locked_request(nas_l1_req r);
      int             t;
      nas_atomic_inst a;
      nas_atomic_op   aop;
      bit [55:0]      addr;
      bit [63:0]      old;
      t         = int'(r.thread);
      r.matched = 1'b1;
      a         = rob.head_of(t, KIND_AMO);
      stats.bump("l1_locked_request");
      if (a == null || !a.op_sent || !a.data_sent || a.op_cycle >= cycle || a.data_cycle >= cycle) begin
        fail($sformatf("locked L1 request of thread %0d to %h, but the thread's head is no AMO with its address and data",
                       t, r.word));
        return;
      end
      aop  = rob.aop_of(a.op);
      addr = a.op.addr[55:0];
      if (a.op.trap) fail($sformatf("%s, which traps, made a locked L1 request", a.describe()));
      if (r.word != {addr[55:3], 3'b000})
        fail($sformatf("%s made a locked request to %h", a.describe(), r.word));
      if (a.locked)
        fail($sformatf("%s made another locked request after its locked load hit in cycle %0d",
                       a.describe(), a.lock_at));
      if (!drained(t))
        fail($sformatf("%s made its locked request before the older stores of its thread drained",
                       a.describe()));
      case (r.status)
        ST_MISS: stats.bump("amo_lock_miss");
        ST_REPLAY: stats.bump("amo_lock_replay");
        default: ;
      endcase
      if (r.status != ST_HIT) return;
      old = r.data >> (8 * addr[2:0]);
      if (a.op.size == 2'd2) old = {32'h0, old[31:0]};
      lock_valid  = 1'b1;
      lock_thread = t;
      lock_line   = addr[55:6];
      lock_at     = cycle;
      lock_inst   = a;
      for (int k = 0; k < a.op.bytes(); k++) lock_stamp[k] = stamp_of(addr + 56'(k));
      a.locked    = 1'b1;
      a.lock_at   = cycle;
      a.old_value = old;
      a.op.data   = aref.amo_result(aop.amo_op, a.op.size, old, aop.operand);
      stats.bump("amo_lock_hit");
      log($sformatf("locked hit of %s old %h new %h", a.describe(), old, a.op.data));
    endfunction

    // Most recent unmatched request of a writeback, at least three cycles old.
    function nas_l1_req match_request(int pipe, bit thread, bit [55:0] word);
      for (int i = ld_hist[pipe].size() - 1; i >= 0; i--) begin
        nas_l1_req r;
        r = ld_hist[pipe][i];
        if (r.at > cycle - 3 || r.matched) continue;
        if (r.thread == thread && r.word == word) begin
          r.matched = 1'b1;
          return r;
        end
      end
      return null;
    endfunction

    // =========================================================================
    // Invalidation and the second core's writes
    // =========================================================================
    function void sample_inval();
      bit [55:0] a;
      int        n;
      int        write;
      if (!drv_inv) return;
      stats.bump("l1_invalidate");
      present[drv_inv_line]  = 1'b0;
      last_inv[drv_inv_line] = cycle;
      aref.line_invalidated(drv_inv_line, cycle);
      write = drv_inv_item.write;
      // random writes never touch the shared counter, which is only counted up
      if (write == INV_KNOBS && cnt_on && drv_inv_line == cnt_addr[55:6])
        write = pct(knobs.pct_remote) ? INV_INCREMENT : INV_NO_WRITE;
      case (write)
        INV_KNOBS:
          if (pct(knobs.pct_remote)) begin
            n = draw(1, 8);
            for (int i = 0; i < n; i++) begin
              a         = {drv_inv_line, 6'($urandom())};
              mem[a]    = 8'($urandom());
              mem_stamp[a] = next_stamp;
              remote[a] = 1'b1;
            end
            next_stamp++;
            stats.bump("l1_remote_write");
          end
        INV_INCREMENT: begin
          bit [63:0] v;
          v = read_value(cnt_addr, cnt_bytes) + 64'd1;
          write_remote(cnt_addr, cnt_bytes, v);
          cnt_remote++;
          stats.bump("l1_remote_increment");
        end
        INV_BYTES: begin
          write_remote(drv_inv_item.addr, drv_inv_item.bytes, drv_inv_item.value);
          stats.bump("l1_remote_write");
        end
        default: ;
      endcase
    endfunction

    function bit [63:0] read_value(bit [55:0] a, int bytes);
      bit [63:0] v;
      v = 64'h0;
      for (int k = 0; k < bytes; k++) v[8*k+:8] = read_byte(a + 56'(k));
      return v;
    endfunction

    function void write_remote(bit [55:0] a, int bytes, bit [63:0] v);
      for (int k = 0; k < bytes; k++) begin
        mem[a+56'(k)]       = v[8*k+:8];
        mem_stamp[a+56'(k)] = next_stamp;
        remote[a+56'(k)]    = 1'b1;
      end
      next_stamp++;
    endfunction

    // =========================================================================
    // Fill
    // =========================================================================
    function void sample_fill();
      int m;
      if (!drv_fill) return;
      m = drv_fill_mshr;
      stats.bump("l1_fill");
      mshr_busy[m] = 1'b0;
      present[mshr_line[m]] = 1'b1;
      for (int t = 0; t < THREADS; t++) begin
        if (refused[t] && refused_miss[t] && refused_mshr[t] == m && refused_fill[t] == NEVER)
          refused_fill[t] = cycle;
        if (sc_miss[t] && sc_mshr[t] == m && sc_fill[t] == NEVER) sc_fill[t] = cycle;
      end
    endfunction

    // =========================================================================
    // Drain
    // =========================================================================
    function void store_committed(nas_inst s);
      cs[s.op.thread].push_back(s);
    endfunction

    function bit payload_matches(nas_inst s, bit [55:0] a, bit [63:0] d, bit [7:0] m);
      bit [7:0] exp_mask;
      bit [2:0] off;
      off      = s.op.addr[2:0];
      exp_mask = 8'(((1 << s.op.bytes()) - 1) << off);
      if (a != {s.op.addr[55:3], 3'b000} || m != exp_mask) return 1'b0;
      for (int k = 0; k < s.op.bytes(); k++)
        if (d[8*(int'(off)+k)+:8] != s.op.data[8*k+:8]) return 1'b0;
      return 1'b1;
    endfunction

    function bit eligible(int u);
      if (refused[u]) begin
        if (refused_resp[u] == NEVER) return 1'b0;
        if (refused_miss[u]) return refused_fill[u] != NEVER && cycle >= refused_fill[u] + 6;
        return cycle >= refused_resp[u] + 6;
      end
      return send_ptr[u] < cs[u].size() && cs[u][send_ptr[u]].commit_cycle + 6 <= cycle;
    endfunction

    function void sample_drain();
      bit        v;
      bit        t;
      bit [55:0] a;
      bit [63:0] d;
      bit [7:0]  m;
      bit [1:0]  kind;
      bit        held;
      v    = vif.l1dr_req_valid === 1'b1;
      t    = vif.l1dr_req_thread;
      a    = vif.l1dr_req_addr;
      d    = vif.l1dr_req_data;
      m    = vif.l1dr_req_mask;
      kind = vif.l1dr_req_kind;

      // valid/ready stability, unless a refusal of the thread came meanwhile
      held = 1'b0;
      if (prev_valid && !prev_ready) begin
        bit rewound;
        rewound = last_refusal[prev_thread] >= hold_start && last_refusal[prev_thread] < cycle;
        if (!rewound) begin
          held = 1'b1;
          if (!v) fail("l1dr_req_valid dropped before the request was accepted");
          else if (t != prev_thread || a != prev_addr || d != prev_data || m != prev_mask ||
                   kind != prev_kind)
            fail($sformatf("drain request changed while held: %0d %h %h %h -> %0d %h %h %h",
                           prev_thread, prev_addr, prev_data, prev_mask, t, a, d, m));
        end
      end
      if (v && !held) hold_start = cycle;
      prev_valid  = v;
      prev_ready  = drv_dr_ready;
      prev_thread = t;
      prev_addr   = a;
      prev_data   = d;
      prev_mask   = m;
      prev_kind   = kind;
      if (!v) return;
      if ($isunknown(kind) || kind == 2'd3) fail($sformatf("l1dr_req_kind is %b", kind));
      if (a[2:0] != 3'd0) fail($sformatf("l1dr_req_addr %h has bits 2 to 0 set", a));
      if (!drv_dr_ready) return;

      // While an AMO holds its lock the block sends no other drain. One
      // already waiting on the port when the block saw the locked hit must
      // still be held to its acceptance.
      if (lock_valid && !(kind == 2'd2 && int'(t) == lock_thread) && hold_start > lock_at + 2)
        fail($sformatf("drain of thread %0d (kind %0d, %h) sent in cycle %0d while the AMO of thread %0d holds its lock (locked load in cycle %0d)",
                       t, kind, a, hold_start, lock_thread, lock_at));
      aref.drain_accepted(int'(t), a, cycle);
      case (kind)
        2'd1: accept_sc(int'(t), a, d, m);
        2'd2: accept_unlock(int'(t), a, d, m);
        default: accept_drain(int'(t), a, d, m);
      endcase
    endfunction

    // A drain to a line that is absent, or that was invalidated since the
    // request was first offered, is answered with a miss.
    function bit drain_misses(bit [49:0] line);
      if (!line_present(line)) return 1'b1;
      return last_inv.exists(line) && last_inv[line] >= hold_start;
    endfunction

    function void take_turn(int t);
      for (int u = 0; u < THREADS; u++) begin
        if (u == t) continue;
        if (eligible(u)) starve[u]++;
        else starve[u] = 0;
        if (starve[u] > 2)
          fail($sformatf("thread %0d has waited %0d drains of thread %0d without a turn",
                         u, starve[u], t));
      end
      starve[t] = 0;
    endfunction

    function void accept_drain(int t, bit [55:0] a, bit [63:0] d, bit [7:0] m);
      nas_dr_resp r;
      nas_inst    s;
      int         k;
      log($sformatf("drain accepted thread %0d %h %h %h refused %b", t, a, d, m, refused[t]));
      r        = new();
      r.at     = cycle + 2;
      r.thread = t;
      stats.bump("l1_drain_accept");
      touch(a[55:6]);
      take_turn(t);

      if (refused[t] && drv_dr_resp != null && drv_dr_resp.thread == t &&
          drv_dr_resp.status != ST_ACK && drv_dr_resp.refusal == refusal_id[t])
        stats.bump("l1_drain_in_refusal_answer");

      // A drain cannot be the resend before the refusal was answered, which
      // keeps a later store with the same payload apart from it.
      if (refused[t]) begin
        s = cs[t][refused_idx[t]];
        if (!payload_matches(s, a, d, m) || refused_resp[t] == NEVER || refused_resp[t] >= cycle) begin
          k = -1;
          for (int i = refused_idx[t] + 1; i < cs[t].size(); i++)
            if (payload_matches(cs[t][i], a, d, m)) begin
              k = i;
              break;
            end
          if (k < 0) begin
            fail($sformatf("drain of thread %0d (%h %h %h) matches no committed store", t, a, d,
                           m));
            return;
          end
          // The specification sets no cycle bound on the resend after a
          // retry, so later stores sent after the refusal was answered are
          // counted here and a resend that never comes ends in the watchdog.
          if (refused_resp[t] != NEVER) stats.bump("l1_drain_sent_after_refusal");
          r.status         = ST_RETRY;
          r.idx            = k;
          r.store          = cs[t][k];
          r.refused_thread = 1'b1;
          dr_pend.push_back(r);
          stats.bump("l1_drain_retry_refused");
          return;
        end
        if (refused_miss[t] && (refused_fill[t] == NEVER || refused_fill[t] > cycle))
          fail($sformatf("thread %0d resent %s before the fill of MSHR %0d", t, s.describe(),
                         refused_mshr[t]));
        refused[t] = 1'b0;
        stats.bump("l1_drain_resend");
        if (drv_dr_resp != null && drv_dr_resp.thread == t && drv_dr_resp.refused_thread &&
            drv_dr_resp.at - 2 == refused_resp[t])
          stats.bump("l1_resend_meets_stale_retry");
      end else begin
        if (send_ptr[t] >= cs[t].size()) begin
          fail($sformatf("drain of thread %0d (%h %h %h) with no committed store left", t, a, d,
                         m));
          return;
        end
        s = cs[t][send_ptr[t]];
        if (!payload_matches(s, a, d, m)) begin
          fail($sformatf("drain of thread %0d out of order: expected %s data %h, got %h %h %h",
                         t, s.describe(), s.op.data, a, d, m));
          return;
        end
      end

      if (!s.drain_seen) begin
        s.drain_seen        = 1'b1;
        s.first_drain_cycle = cycle;
      end
      r.idx   = send_ptr[t];
      r.store = s;
      if (drv_inv && drv_inv_line == a[55:6]) stats.bump("l1_drain_inv_same_cycle");
      if (drain_misses(a[55:6])) r.status = ST_MISS;
      else if (pct(knobs.pct_dr_retry)) r.status = ST_RETRY;
      else r.status = ST_ACK;
      if (r.status == ST_MISS) begin
        int mm;
        mm = mshr_for(a[55:6], cycle + 2);
        if (mm < 0) r.status = ST_RETRY;
        else r.mshr = 4'(mm);
      end

      if (r.status == ST_ACK) begin
        for (int i = 0; i < s.op.bytes(); i++) begin
          bit [55:0] b;
          b            = s.op.addr[55:0] + 56'(i);
          mem[b]       = s.op.data[8*i+:8];
          mem_stamp[b] = next_stamp;
          if (remote.exists(b)) remote.delete(b);
        end
        s.write_stamp = next_stamp;
        s.wrote       = 1'b1;
        s.write_cycle = cycle;
        next_stamp++;
        send_ptr[t]++;
        stats.bump("l1_drain_ack");
      end else begin
        refused[t]      = 1'b1;
        refused_idx[t]  = send_ptr[t];
        refused_miss[t] = r.status == ST_MISS;
        refused_mshr[t] = int'(r.mshr);
        refused_resp[t] = NEVER;
        refused_fill[t] = NEVER;
        refusal_id[t]++;
        r.refusal       = refusal_id[t];
        stats.bump(r.status == ST_MISS ? "l1_drain_miss" : "l1_drain_retry");
      end
      dr_pend.push_back(r);
      log($sformatf("drain answer %0d for %s", r.status, s.describe()));
    endfunction

    // =========================================================================
    // SC drains
    // =========================================================================
    // An SC drain comes from the SC at the head of its thread, once the older
    // stores have drained and only while the reservation holds. Its refusal
    // does not make the L1 refuse the thread's later drains.
    function void accept_sc(int t, bit [55:0] a, bit [63:0] d, bit [7:0] m);
      nas_dr_resp     r;
      nas_atomic_inst s;
      r         = new();
      r.at      = cycle + 2;
      r.thread  = t;
      r.refusal = 0;
      stats.bump("l1_drain_accept");
      touch(a[55:6]);
      take_turn(t);
      s = rob.head_of(t, KIND_SC);
      if (s == null) begin
        fail($sformatf("SC drain of thread %0d (%h %h %h) while the thread's head is no SC", t, a,
                       d, m));
        return;
      end
      log($sformatf("SC drain accepted %s %h %h %h", s.describe(), a, d, m));
      if (s.op.trap) fail($sformatf("%s, which traps, was sent to the L1", s.describe()));
      if (!s.op_sent || !s.data_sent || s.op_cycle >= hold_start || s.data_cycle >= hold_start)
        fail($sformatf("%s was sent before its address and data arrived", s.describe()));
      if (!payload_matches(s, a, d, m)) begin
        fail($sformatf("SC drain of thread %0d is %h %h %h, expected %s data %h", t, a, d, m,
                       s.describe(), s.op.data));
        return;
      end
      if (s.wrote) begin
        fail($sformatf("%s was sent again after its drain was acked in cycle %0d", s.describe(),
                       s.ack_cycle));
        return;
      end
      if (!drained(t))
        fail($sformatf("%s was sent before the older stores of its thread drained", s.describe()));
      if (sc_miss[t] && (sc_fill[t] == NEVER || sc_fill[t] > cycle))
        fail($sformatf("%s was sent again before the fill of MSHR %0d", s.describe(), sc_mshr[t]));
      if (s.sends != 0) stats.bump("sc_resend");
      sc_miss[t] = 1'b0;
      aref.sc_sent(s, hold_start, cycle);
      s.sends++;
      s.accept_at = cycle;
      if (!s.drain_seen) begin
        s.drain_seen        = 1'b1;
        s.first_drain_cycle = cycle;
      end

      if (drain_misses(a[55:6])) r.status = ST_MISS;
      else if (pct(knobs.pct_dr_retry) || sc_force_retry) r.status = ST_RETRY;
      else r.status = ST_ACK;
      sc_force_retry = 1'b0;
      if (r.status == ST_MISS) begin
        int mm;
        mm = mshr_for(a[55:6], cycle + 2);
        if (mm < 0) r.status = ST_RETRY;
        else begin
          r.mshr     = 4'(mm);
          sc_miss[t] = 1'b1;
          sc_mshr[t] = mm;
          sc_fill[t] = NEVER;
        end
      end
      if (r.status == ST_ACK) begin
        aref.sc_acked(s, cycle);
        write_bytes(s);
        stats.bump("l1_sc_ack");
      end else stats.bump(r.status == ST_MISS ? "l1_sc_miss" : "l1_sc_retry");
      r.store = s;
      dr_pend.push_back(r);
    endfunction

    function void write_bytes(nas_inst s);
      for (int i = 0; i < s.op.bytes(); i++) begin
        bit [55:0] b;
        b            = s.op.addr[55:0] + 56'(i);
        mem[b]       = s.op.data[8*i+:8];
        mem_stamp[b] = next_stamp;
        if (remote.exists(b)) remote.delete(b);
      end
      s.write_stamp = next_stamp;
      s.wrote       = 1'b1;
      s.write_cycle = cycle;
      next_stamp++;
    endfunction

    // =========================================================================
    // Unlocking drains of AMOs
    // =========================================================================
    // The unlocking drain writes the new value, is always acked and releases
    // the line. No write may have reached the AMO's bytes since its locked
    // read.
    function void accept_unlock(int t, bit [55:0] a, bit [63:0] d, bit [7:0] m);
      nas_dr_resp     r;
      nas_atomic_inst s;
      r         = new();
      r.at      = cycle + 2;
      r.thread  = t;
      r.status  = ST_ACK;
      r.refusal = 0;
      stats.bump("l1_drain_accept");
      touch(a[55:6]);
      if (!lock_valid || lock_thread != t) begin
        fail($sformatf("unlocking drain of thread %0d (%h %h %h) with no locked load of that thread",
                       t, a, d, m));
        return;
      end
      s = lock_inst;
      log($sformatf("unlocking drain accepted %s %h %h %h", s.describe(), a, d, m));
      if (!payload_matches(s, a, d, m))
        fail($sformatf("unlocking drain of %s is %h %h %h, expected the new value %h (old %h)",
                       s.describe(), a, d, m, s.op.data, s.old_value));
      for (int k = 0; k < s.op.bytes(); k++)
        if (stamp_of(s.op.addr[55:0] + 56'(k)) != lock_stamp[k]) begin
          fail($sformatf("byte %h of %s was written between its locked load (cycle %0d) and its unlocking drain",
                         s.op.addr[55:0] + 56'(k), s.describe(), lock_at));
          break;
        end
      write_bytes(s);
      s.drain_seen        = 1'b1;
      s.first_drain_cycle = cycle;
      s.unlocked          = 1'b1;
      s.unlock_at         = cycle;
      lock_valid          = 1'b0;
      lock_inst           = null;
      r.store             = s;
      dr_pend.push_back(r);
      stats.bump("amo_unlock");
    endfunction

    function void sample_drain_resp();
      nas_dr_resp r;
      r = drv_dr_resp;
      if (r == null) return;
      if (r.status == ST_ACK) begin
        r.store.acked     = 1'b1;
        r.store.ack_cycle = cycle;
        last_ack          = cycle;
        ack_at[r.thread].push_back(cycle);
        if (ack_at[r.thread].size() > 64) void'(ack_at[r.thread].pop_front());
      end else begin
        last_refusal[r.thread] = cycle;
        if (refused[r.thread] && r.refusal == refusal_id[r.thread] && r.refusal != 0)
          refused_resp[r.thread] = cycle;
      end
    endfunction

    function bit drained(int t);
      return send_ptr[t] == cs[t].size() && !refused[t];
    endfunction

    function bit idle();
      return dr_pend.size() == 0 && ld_pend[0].size() == 0 && ld_pend[1].size() == 0 &&
             !lock_valid && deferred.size() == 0;
    endfunction
  endclass
