// =============================================================================
// nas_tb_ref.svh : transaction-level reference model of load values
// =============================================================================

  typedef class nas_rob;

  // Second-store comparisons of each pipe, driven from ldp_walk_event by tb
  logic [1:0] obs_walk_event;

  // Second stores chosen by address, driven from ldp_hint_event by tb
  logic [1:0] obs_hint_event;

  // Outcomes of a forwarding case of a replayed trace
  localparam int CASE_FORWARDED  = 0;
  localparam int CASE_NAMED      = 1;
  localparam int CASE_DRAIN_WAIT = 2;
  localparam int CASE_L1_OTHER   = 3;
  localparam int CASE_KINDS      = 4;

  // ===========================================================================
  // Latency figures of one class of loads
  // ===========================================================================
  class nas_latency;
    string  name;
    string  target;
    longint n;
    longint sum;
    longint min;
    longint max;

    function new(string nm, string tg);
      name   = nm;
      target = tg;
      min    = NEVER;
    endfunction

    function void add(longint lat);
      n++;
      sum += lat;
      if (lat < min) min = lat;
      if (lat > max) max = lat;
    endfunction

    function void print();
      if (n == 0) $display("LATENCY %s loads 0 (none measured, target %s)", name, target);
      else
        $display("LATENCY %s loads %0d  min %0d  max %0d  mean %0.2f cycles (target %s)",
                 name, n, min, max, real'(sum) / real'(n), target);
    endfunction
  endclass

  class nas_ref;
    nas_l1     l1;
    nas_stats  stats;
    nas_rob    rob;

    // youngest committed store of each byte, per thread
    nas_inst   last_store[THREADS][bit [55:0]];

    // Latest write of each byte in coherence order that the thread has read
    // or committed: a store of its own that has not reached the L1 yet, or
    // else the stamp of an L1 write.
    nas_inst   seen_store[THREADS][bit [55:0]];
    int        seen_stamp[THREADS][bit [55:0]];

    // load-to-use from the first select of the execution to writeback
    nas_latency lat_hit;
    nas_latency lat_direct;
    nas_latency lat_second;
    longint     hit_n;
    longint     fwd_n;

    // pipe events by cycle
    bit        sel_at[PIPES][longint];
    bit        walk_at[PIPES][longint];
    bit        hint_at[PIPES][longint];
    bit        fwd_at[PIPES][longint];
    longint    walk_n[PIPES];
    longint    hint_n[PIPES];

    // per dispatch serial, set at writeback
    longint    exec_sel[int];
    bit        exec_second[int];
    bit        exec_hint[int];
    longint    exec_wait_from[int];

    // first L1 request of each dispatch of a load, by serial
    longint    first_req[int];

    // forwarding cases of a replayed trace
    longint    case_n;
    longint    case_fwd;
    longint    case_kind_n[CASE_KINDS];
    longint    trace_loads;

    // warm loads left out because the L1 already held their store
    longint    left_n;
    longint    left_waited;
    longint    left_waited_own;
    longint    left_named;
    longint    left_shown;

    function new(nas_l1 l, nas_stats s);
      l1         = l;
      stats      = s;
      lat_hit    = new("hit           ", "4");
      lat_direct = new("direct forward", "4");
      lat_second = new("second forward", "5, at most 6");
    endfunction

    function void reset();
      for (int t = 0; t < THREADS; t++) begin
        last_store[t].delete();
        seen_store[t].delete();
        seen_stamp[t].delete();
      end
      exec_sel.delete();
      exec_second.delete();
      exec_hint.delete();
      exec_wait_from.delete();
      first_req.delete();
    endfunction

    // =========================================================================
    // Coherence order
    // =========================================================================
    // A store of the thread that has not reached the L1 follows every write
    // that has, and the stores of one thread reach it in program order.
    function bit read_older(nas_inst ns, int nstamp, nas_inst hs, int hstamp);
      if (ns != null && ns.wrote) begin
        nstamp = ns.write_stamp;
        ns     = null;
      end
      if (hs != null && hs.wrote) begin
        hstamp = hs.write_stamp;
        hs     = null;
      end
      if (ns == null && hs == null) return nstamp < hstamp;
      if (ns == null) return 1'b1;
      if (hs == null) return 1'b0;
      return ns.serial < hs.serial;
    endfunction

    function string write_name(nas_inst s, int stamp);
      if (s != null && !s.wrote) return $sformatf("store#%0d (not yet in the L1)", s.serial);
      if (s != null) stamp = s.write_stamp;
      return $sformatf("L1 write %0d by %s", stamp, writer_of(stamp));
    endfunction

    // Writer of an L1 write: a drain of either thread, or another core.
    function string writer_of(int stamp);
      if (stamp == 0) return "no one (initial value)";
      for (int t = 0; t < THREADS; t++)
        for (int i = l1.send_ptr[t] - 1; i >= 0; i--) begin
          nas_inst s;
          s = l1.cs[t][i];
          if (s.wrote && s.write_stamp == stamp) return $sformatf("thread %0d", t);
          if (s.wrote && s.write_stamp < stamp) break;
        end
      return "another core";
    endfunction

    function void store_commit(nas_inst s);
      for (int k = 0; k < s.op.bytes(); k++) begin
        bit [55:0] b;
        b = s.op.addr[55:0] + 56'(k);
        last_store[s.op.thread][b] = s;
        seen_store[s.op.thread][b] = s;
        seen_stamp[s.op.thread][b] = 0;
      end
    endfunction

    // =========================================================================
    // Bytes of the other thread
    // =========================================================================
    // A wrong byte that one of the other thread's stores holds, while that
    // store had not been written to the L1 at the load's request, is data
    // moved between the threads.
    function nas_inst foreign_store(nas_inst ld, bit [55:0] b, bit [7:0] v, longint at);
      int u;
      u = 1 - ld.op.thread;
      for (int e = 0; e < SQ_ENTRIES; e++)
        for (int i = 0; i < rob.sq_hist[e].size(); i++) begin
          nas_inst s;
          s = rob.sq_hist[e][i];
          if (s.op.thread != u || !s.data_sent || s.data_cycle >= ld.wb_cycle) continue;
          if (s.wrote && s.write_cycle < at) continue;
          if (s.op.covers(b) && s.op.store_byte(b) == v) return s;
        end
      return null;
    endfunction

    function void check_foreign(nas_inst ld, bit [63:0] raw_seen, nas_l1_req r);
      nas_inst first;
      bit      all_one;
      first   = null;
      all_one = 1'b1;
      for (int k = 0; k < ld.op.bytes(); k++) begin
        bit [55:0] b;
        nas_inst   s;
        b = ld.op.addr[55:0] + 56'(k);
        s = foreign_store(ld, b, raw_seen[8*k+:8], r.at);
        if (s == null) begin
          all_one = 1'b0;
          continue;
        end
        if (first == null) first = s;
        else if (first != s) all_one = 1'b0;
        fail($sformatf("load %s returned byte %h of thread %0d's %s, which was not written to the L1 before the load's request (data moved between threads)",
                       ld.describe(), b, s.op.thread, s.describe()));
      end
      if (first != null && all_one)
        fail($sformatf("load %s forwarded from %s of the other thread", ld.describe(),
                       first.describe()));
    endfunction

    // =========================================================================
    // Load value at commit
    // =========================================================================
    function void load_commit(nas_inst ld);
      int        t;
      nas_l1_req r;
      bit [63:0] raw;
      bit [63:0] expected;
      bit        all_store;
      bit        any_store;
      nas_inst   single;
      bit        one_store;
      string     why;
      nas_inst   read_store[8];
      int        read_stamp[8];
      bit        l1_at_ack;
      t = ld.op.thread;
      r = ld.wb_req;
      if (r == null) begin
        fail($sformatf("load %s committed with no L1 request matched to its writeback",
                       ld.describe()));
        return;
      end

      raw       = 64'h0;
      all_store = 1'b1;
      any_store = 1'b0;
      one_store = 1'b1;
      single    = null;
      why       = "";
      l1_at_ack = 1'b0;
      for (int k = 0; k < ld.op.bytes(); k++) begin
        bit [55:0] b;
        nas_inst   s;
        bit        keep;
        string     from;
        from = "L1";
        b    = ld.op.addr[55:0] + 56'(k);
        s    = last_store[t].exists(b) ? last_store[t][b] : null;
        keep = s != null && !(s.acked && s.ack_cycle < r.at);

        // Store acked in the request cycle: the byte written back picks the
        // source. A byte that both give counts as the store's, because the
        // L1 then holds the store's own drain and the load may have forwarded
        // it, which the latency classes below must see as a forward.
        if (keep && s.acked && s.ack_cycle == r.at && r.status == ST_HIT &&
            ld.wb_data[8*k+:8] != s.op.store_byte(b)) begin
          keep      = 1'b0;
          l1_at_ack = 1'b1;
          from      = $sformatf("L1 at the ack of store#%0d", s.serial);
        end

        if (keep) begin
          raw[8*k+:8]   = s.op.store_byte(b);
          read_store[k] = s;
          read_stamp[k] = 0;
          any_store     = 1'b1;
          if (single == null) single = s;
          else if (single != s) one_store = 1'b0;
          why = {why, $sformatf(" [%0d]store#%0d", k, s.serial)};
        end else begin
          all_store = 1'b0;
          if (r.status != ST_HIT) begin
            fail($sformatf("load %s takes byte %0d from the L1 but its last L1 request (cycle %0d) was not a hit",
                           ld.describe(), k, r.at));
            return;
          end
          raw[8*k+:8]   = r.data[8*b[2:0]+:8];
          read_store[k] = null;
          read_stamp[k] = r.stamp[b[2:0]];
          why = {why, $sformatf(" [%0d]%s", k, from)};
        end
      end

      for (int k = 0; k < ld.op.bytes(); k++) begin
        bit [55:0] b;
        b = ld.op.addr[55:0] + 56'(k);
        if (last_store[t].exists(b) && last_store[t][b].op.bytes() < ld.op.bytes()) begin
          stats.bump("ref_load_partial_overlap");
          break;
        end
      end

      expected = extend_value(raw, ld.op.size, ld.op.sign);
      if (ld.wb_data != expected) begin
        check_foreign(ld, ld.wb_data, r);
        fail($sformatf("load %s wrote back %h, expected %h (sources:%s, L1 request cycle %0d)",
                       ld.describe(), ld.wb_data, expected, why, r.at));
        return;
      end
      stats.bump("ref_load_checked");
      if (l1_at_ack) stats.bump("ref_load_l1_byte_at_store_ack");

      // same-address order of the thread, byte by byte
      for (int k = 0; k < ld.op.bytes(); k++) begin
        bit [55:0] b;
        b = ld.op.addr[55:0] + 56'(k);
        if (seen_stamp[t].exists(b) &&
            read_older(read_store[k], read_stamp[k], seen_store[t][b], seen_stamp[t][b])) begin
          fail($sformatf("load %s reads byte %h from %s, older in coherence order than %s, which its thread already read or wrote",
                         ld.describe(), b, write_name(read_store[k], read_stamp[k]),
                         write_name(seen_store[t][b], seen_stamp[t][b])));
          break;
        end
        seen_store[t][b] = read_store[k];
        seen_stamp[t][b] = read_stamp[k];
      end
      stats.bump("ref_coherence_checked");

      if (ld.op.has_exp) begin
        trace_loads++;
        if (ld.wb_data != ld.op.exp_value)
          fail($sformatf("load %s wrote back %h, the reference trace gives %h", ld.describe(),
                         ld.wb_data, ld.op.exp_value));
      end

      if (ld.op.first_sel < 0) begin
        fail($sformatf("load %s committed with no L1 request seen after its operand",
                       ld.describe()));
        return;
      end

      // latency classes: a load with all bytes from one store that the L1
      // did not hold at the load's first request must have forwarded
      if (all_store && one_store && !in_l1_at_request(single, ld)) begin
        ld.forwarded = 1'b1;
        stats.bump("ref_load_forwarded");
        classify(ld, 1'b1);
      end else if (!any_store && r.status == ST_HIT) classify(ld, 1'b0);
      count_case(ld);
      exec_sel.delete(ld.serial);
      exec_second.delete(ld.serial);
      exec_hint.delete(ld.serial);
      exec_wait_from.delete(ld.serial);
      first_req.delete(ld.serial);
    endfunction

    // A store is in the L1 for a load when its drain was accepted with an ack
    // before the load's first L1 request over all its dispatches. A refused
    // drain wrote nothing. The latency classes and the forwarding cases both
    // take this test.
    function bit in_l1_at_request(nas_inst s, nas_inst ld);
      return s.wrote && s.write_cycle < ld.op.first_sel + 1;
    endfunction

    function void classify(nas_inst ld, bit forward);
      longint lat;
      if (!exec_sel.exists(ld.serial)) begin
        fail($sformatf("load %s committed with no measured execution", ld.describe()));
        return;
      end
      lat = ld.wb_cycle - exec_sel[ld.serial];
      if (forward) fwd_n++;
      else hit_n++;
      if (!forward) begin
        lat_hit.add(lat);
        if (lat != 4)
          fail($sformatf("load %s hit and wrote back %0d cycles after the first select of its execution (specified 4)",
                         ld.describe(), lat));
      end else if (exec_second[ld.serial]) begin
        lat_second.add(lat);
        stats.bump("ref_load_forwarded_second");
        if (lat != 4 && lat != 5)
          fail($sformatf("load %s forwarded from its second predicted store %0d cycles after the first select of its execution (specified 5)",
                         ld.describe(), lat));
      end else begin
        lat_direct.add(lat);
        if (lat != 4)
          fail($sformatf("load %s forwarded with no second-store comparison %0d cycles after the first select of its execution (specified 4)",
                         ld.describe(), lat));
      end
    endfunction

    // =========================================================================
    // Executions, measured at writeback
    // =========================================================================
    // Called once a cycle after the writebacks are taken and before commits.
    function void observe(bit [1:0] sel, bit [1:0] cmp, bit [1:0] fwd);
      for (int p = 0; p < PIPES; p++) begin
        if (obs_walk_event[p] !== 1'b0 && obs_walk_event[p] !== 1'b1) begin
          fail($sformatf("ldp_walk_event[%0d] is unknown", p));
          continue;
        end
        if (sel[p]) sel_at[p][cycle] = 1'b1;
        if (fwd[p]) fwd_at[p][cycle] = 1'b1;
        if (obs_walk_event[p]) begin
          walk_at[p][cycle] = 1'b1;
          walk_n[p]++;
          if (!cmp[p])
            fail($sformatf("pipe %0d compares a second predicted store with ldp_sq_cmp_event low", p));
        end
        if (obs_hint_event[p] !== 1'b0 && obs_hint_event[p] !== 1'b1) begin
          fail($sformatf("ldp_hint_event[%0d] is unknown", p));
          continue;
        end
        if (obs_hint_event[p]) begin
          hint_at[p][cycle] = 1'b1;
          hint_n[p]++;
          if (!obs_walk_event[p])
            fail($sformatf("pipe %0d compares a second store chosen by address with ldp_walk_event low", p));
        end
      end
      note_requests();
      for (int t = 0; t < THREADS; t++)
        for (int i = 0; i < rob.rob[t].size(); i++) begin
          nas_inst x;
          x = rob.rob[t][i];
          if ((x.is_load() || x.op.kind == KIND_LR) && x.wb_done && x.wb_cycle == cycle &&
              !x.wb_trap && x.wb_req != null)
            measure_execution(x);
        end
    endfunction

    // A drain ack of the thread between two requests of a load: the load
    // waited for a store, SC or AMO to drain and executes again.
    function bit ack_between(int t, longint from, longint to);
      for (int i = l1.ack_at[t].size() - 1; i >= 0; i--) begin
        if (l1.ack_at[t][i] < from) return 1'b0;
        if (l1.ack_at[t][i] < to) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Another load of the thread to the same word, live or flushed, that
    // was executing at the request and may own it
    function bit request_shared(nas_inst x, nas_l1_req q);
      for (int e = 0; e < LQ_ENTRIES; e++)
        for (int i = 0; i < rob.lq_hist[e].size(); i++) begin
          nas_inst y;
          y = rob.lq_hist[e][i];
          if (y == x || y.op.thread != x.op.thread || !y.op_sent || y.op_cycle >= q.at) continue;
          if (y.op.addr[55:3] != x.op.addr[55:3]) continue;
          if (y.wb_done && y.wb_cycle <= q.at) continue;
          if (y.flushed && y.flush_cycle < q.at - 1) continue;
          return 1'b1;
        end
      return 1'b0;
    endfunction

    // Earlier requests of the load belong to the same execution when each
    // was a hit with no writeback and no drain of the thread before the next
    // one, so an execution that selects the load again to reach its value is
    // timed from its first select. An earlier hit of the dispatch, from its
    // first request on, followed by such a drain ack is a wait for the drain,
    // noted by the cycle of that hit.
    function void measure_execution(nas_inst x);
      nas_l1_req cur;
      int        p;
      longint    s;
      longint    lat;
      bit        second;
      bit        hint;
      string     chain;
      cur   = x.wb_req;
      chain = $sformatf("%0d", cur.at);
      forever begin
        nas_l1_req prev;
        prev = null;
        for (int q = 0; q < PIPES; q++)
          for (int i = 0; i < l1.ld_hist[q].size(); i++) begin
            nas_l1_req h;
            h = l1.ld_hist[q][i];
            if (h.matched || h.at >= cur.at || h.at <= x.op_cycle) continue;
            if (int'(h.thread) != x.op.thread || h.word != {x.op.addr[55:3], 3'b000}) continue;
            if (prev == null || h.at > prev.at) prev = h;
          end
        if (prev == null || prev.status != ST_HIT) break;
        if (ack_between(x.op.thread, prev.at, cur.at)) begin
          if (first_req.exists(x.serial) && prev.at >= first_req[x.serial])
            exec_wait_from[x.serial] = prev.at;
          break;
        end
        if (request_shared(x, prev)) begin
          stats.bump("ref_execution_start_shared");
          break;
        end
        prev.matched = 1'b1;
        stats.bump("ref_execution_reselect");
        cur   = prev;
        chain = $sformatf("%0d %s", cur.at, chain);
      end

      p      = cur.pipe;
      s      = cur.at - 1;
      lat    = x.wb_cycle - s;
      second = 1'b0;
      hint   = 1'b0;
      if (!sel_at[p].exists(s + 1))
        for (longint c = s + 2; c < x.wb_cycle; c++) begin
          if (walk_at[p].exists(c)) second = 1'b1;
          if (hint_at[p].exists(c)) hint = 1'b1;
        end
      exec_sel[x.serial]    = s;
      exec_second[x.serial] = second;
      exec_hint[x.serial]   = hint;

      // A load whose own request was taken for an older one of its word
      // gets the select of this execution
      if (!first_req.exists(x.serial)) begin
        first_req[x.serial] = cur.at;
        stats.bump("ref_first_request_at_writeback");
      end
      if (x.op.first_sel < 0) first_select(x, s, 1'b1);
      if (lat != 4 && !(lat == 5 && second))
        fail($sformatf("%s wrote back %0d cycles after the first select of its execution on pipe %0d (specified 4, or 5 after a second-store comparison; L1 requests in cycles %s, all hits)",
                       x.describe(), lat, p, chain));
    endfunction

    // =========================================================================
    // Memory at the end of a test
    // =========================================================================
    function void final_memory();
      longint unsigned n;
      n = 0;
      for (int t = 0; t < THREADS; t++) begin
        nas_inst bytes[bit [55:0]];
        bytes = last_store[t];
        foreach (bytes[b]) begin
          if (last_store[1-t].exists(b) || l1.remote.exists(b)) continue;
          n++;
          if (l1.read_byte(b) != bytes[b].op.store_byte(b))
            fail($sformatf("memory byte %h is %h after all drains, last store of thread %0d wrote %h",
                           b, l1.read_byte(b), t, bytes[b].op.store_byte(b)));
        end
      end
      stats.bump("ref_final_bytes", n);
    endfunction

    // =========================================================================
    // Forwarding cases of a replayed trace
    // =========================================================================
    // The ports do not name the load that a request serves. A request of a
    // thread and word is taken as the first request of the oldest load of
    // that thread and word that has its operand and no first request in its
    // dispatch yet, and as a repeat when there is none. The first of these
    // over all dispatches of a load is its first request. A warm load whose
    // bytes the trace gives to one store of its thread is a case when the L1
    // did not hold that store at that request (in_l1_at_request).
    function void note_requests();
      for (int p = 0; p < PIPES; p++) begin
        nas_l1_req r;
        nas_inst   x;
        int        t;
        int        n;
        int        eligible;
        n = l1.ld_hist[p].size();
        if (n == 0) continue;
        r = l1.ld_hist[p][n-1];
        if (r.at != cycle) continue;
        t        = int'(r.thread);
        x        = null;
        eligible = 0;
        for (int i = 0; i < rob.rob[t].size(); i++) begin
          nas_inst y;
          y = rob.rob[t][i];
          if (!y.is_load() || !y.op_sent || y.op_cycle >= cycle || y.wb_done) continue;
          if ({y.op.addr[55:3], 3'b000} != r.word) continue;
          eligible++;
          if (x == null && !first_req.exists(y.serial)) x = y;
        end
        if (x == null) continue;
        first_req[x.serial] = cycle;
        if (x.op.first_sel < 0) first_select(x, cycle - 1, eligible > 1);
      end
    endfunction

    function void first_select(nas_inst x, longint s, bit shared);
      x.op.first_sel    = s;
      x.op.first_shared = shared;
    endfunction

    function bit fwd_between(int p, longint from, longint to);
      for (longint c = from; c <= to; c++) if (fwd_at[p].exists(c)) return 1'b1;
      return 1'b0;
    endfunction

    // A case counts as forwarded when the committed value came from its
    // store by a forward (ldp_fwd_event on the pipe of the execution and a
    // forward latency class) and no ordering flush named the load. A miss
    // is named by an ordering flush, or waited for the drain (this dispatch
    // made a request before the store's ack and took its value after it), or
    // read the L1 otherwise.
    function void count_case(nas_inst ld);
      nas_inst w;
      int      kind;
      string   why;
      if (!ld.op.warm || ld.op.writer < 0 || !ld.op.has_exp) return;
      w = rob.prog[ld.op.thread][ld.op.writer].last_inst;
      if (in_l1_at_request(w, ld)) begin
        count_left_out(ld, w);
        return;
      end
      if (ld.op.named != 0) kind = CASE_NAMED;
      else if (ld.forwarded && exec_sel.exists(ld.serial) &&
               fwd_between(ld.wb_pipe, exec_sel[ld.serial] + 1, ld.wb_cycle))
        kind = CASE_FORWARDED;
      else if (w.acked && ld.wb_req.at > w.ack_cycle && first_req.exists(ld.serial) &&
               first_req[ld.serial] <= w.ack_cycle)
        kind = CASE_DRAIN_WAIT;
      else kind = CASE_L1_OTHER;
      if (kind == CASE_L1_OTHER && ld.forwarded) stats.bump("ref_case_forward_without_event");
      if (ld.op.first_shared && kind == CASE_FORWARDED) stats.bump("ref_case_shared_select_forwarded");
      else if (ld.op.first_shared) stats.bump("ref_case_shared_select_missed");
      if (kind != CASE_FORWARDED && w.wrote && first_req.exists(ld.serial) &&
          w.write_cycle < first_req[ld.serial])
        stats.bump("ref_case_missed_dispatch_after_accept");
      case_n++;
      case_kind_n[kind]++;
      if (kind == CASE_FORWARDED) begin
        case_fwd++;
        return;
      end
      if (case_n - case_fwd > 20) return;
      why = case_kind_name(kind);
      $display("MISS   load %s %s (first select in cycle %0d, store %s accepted in cycle %0d, acknowledged in cycle %0d)",
               ld.describe(), why, ld.op.first_sel, w.describe(), w.wrote ? w.write_cycle : -1,
               w.acked ? w.ack_cycle : -1);
    endfunction

    // A warm load whose store the L1 held at its first request is no case.
    // Those that still waited for a drain of the thread before the execution
    // that wrote back, or were named by an ordering flush, are counted apart
    // so that a needless wait is not lost among them. A load can be in both
    // counts.
    function void count_left_out(nas_inst ld, nas_inst w);
      bit    waited;
      bit    own;
      string why;
      waited = exec_wait_from.exists(ld.serial);
      own    = waited && w.acked && w.ack_cycle >= exec_wait_from[ld.serial] &&
               w.ack_cycle <= exec_sel[ld.serial];
      left_n++;
      if (waited) left_waited++;
      if (own) left_waited_own++;
      if (ld.op.named != 0) left_named++;
      if (!(waited || ld.op.named != 0) || left_shown >= 20) return;
      left_shown++;
      if (ld.op.named != 0) why = "named by an ordering flush";
      else if (own) why = "waited for its store's ack";
      else why = "waited for a drain";
      $display("LEFT   load %s %s (first select in cycle %0d, store %s accepted in cycle %0d, acknowledged in cycle %0d)",
               ld.describe(), why, ld.op.first_sel, w.describe(), w.write_cycle,
               w.acked ? w.ack_cycle : -1);
    endfunction

    function string case_kind_name(int kind);
      case (kind)
        CASE_FORWARDED:  return "forwarded";
        CASE_NAMED:      return "named by an ordering flush";
        CASE_DRAIN_WAIT: return "waited for the drain";
        default:         return "read the L1 otherwise";
      endcase
    endfunction

    function void print_latency();
      lat_hit.print();
      lat_direct.print();
      lat_second.print();
      $display("WALK    second-store comparisons pipe 0 %0d, pipe 1 %0d (ldp_walk_event)",
               walk_n[0], walk_n[1]);
      $display("HINT    second stores chosen by address pipe 0 %0d, pipe 1 %0d (ldp_hint_event)",
               hint_n[0], hint_n[1]);
    endfunction
  endclass

  // ===========================================================================
  // Reference of reservations and AMO results
  // ===========================================================================
  // The reservation of each thread is followed from port traffic alone. An
  // LR's L1 request sets it on the 8-byte granule, and it is cleared by an
  // invalidation of the line, by an accepted drain of the other thread to
  // the granule and by the thread's own SC finishing. A clear beats a set in
  // the same cycle.
  class nas_atomic_ref;
    nas_stats  stats;

    bit        resv_set[THREADS];
    bit [55:0] resv_word[THREADS];
    longint    resv_at[THREADS];
    longint    resv_clear[THREADS];
    string     resv_why[THREADS];

    function new(nas_stats s);
      stats = s;
      reset();
    endfunction

    function void reset();
      for (int t = 0; t < THREADS; t++) begin
        resv_set[t]   = 1'b0;
        resv_clear[t] = NEVER;
      end
    endfunction

    function void lr_request(int t, bit [55:0] word, longint c);
      resv_set[t]   = 1'b1;
      resv_word[t]  = word;
      resv_at[t]    = c;
      resv_clear[t] = NEVER;
    endfunction

    function void clear(int t, longint c, string why);
      if (!resv_set[t] || resv_clear[t] != NEVER) return;
      resv_clear[t] = c;
      resv_why[t]   = why;
    endfunction

    function void line_invalidated(bit [49:0] line, longint c);
      for (int t = 0; t < THREADS; t++)
        if (resv_word[t][55:6] == line) clear(t, c, "an invalidation of its line");
    endfunction

    function void drain_accepted(int t, bit [55:0] word, longint c);
      if (resv_word[1-t] == word) clear(1 - t, c, $sformatf("a drain of thread %0d", t));
    endfunction

    function void sc_finished(int t, longint c);
      clear(t, c, "an SC of the thread");
    endfunction

    // An SC is offered only in a cycle that begins with its reservation
    // valid on its granule. Invalidations while it waits on the port are
    // answered with a miss by the L1.
    function void sc_sent(nas_inst s, longint offered, longint c);
      int        t;
      bit [55:0] word;
      t    = s.op.thread;
      word = {s.op.addr[55:3], 3'b000};
      if (!resv_set[t])
        fail($sformatf("%s sent in cycle %0d with no LR request of its thread before it",
                       s.describe(), offered));
      else if (resv_word[t] != word)
        fail($sformatf("%s sent in cycle %0d while the reservation holds %h", s.describe(),
                       offered, resv_word[t]));
      else if (resv_at[t] >= offered)
        fail($sformatf("%s sent in cycle %0d, no later than the LR request of cycle %0d",
                       s.describe(), offered, resv_at[t]));
      else if (resv_clear[t] < offered)
        fail($sformatf("%s sent in cycle %0d, but its reservation (LR request in cycle %0d) was cleared in cycle %0d by %s",
                       s.describe(), offered, resv_at[t], resv_clear[t], resv_why[t]));
      else stats.bump("ref_sc_reservation_checked");
    endfunction

    // An SC that succeeds had no clear between its LR's request and its
    // own acceptance.
    function void sc_acked(nas_inst s, longint c);
      int t;
      t = s.op.thread;
      if (!resv_set[t] || resv_clear[t] <= c)
        fail($sformatf("%s acked in cycle %0d although its reservation was cleared in cycle %0d",
                       s.describe(), c, resv_clear[t]));
    endfunction

    // =========================================================================
    // AMO results
    // =========================================================================
    function bit [63:0] amo_result(bit [3:0] code, bit [1:0] size, bit [63:0] old,
                                   bit [63:0] operand);
      bit [63:0] a;
      bit [63:0] b;
      bit [63:0] r;
      bit        word;
      word = size == 2'd2;
      a    = word ? {{32{old[31]}}, old[31:0]} : old;
      b    = word ? {{32{operand[31]}}, operand[31:0]} : operand;
      case (code)
        4'd0: r = b;
        4'd1: r = a + b;
        4'd2: r = a & b;
        4'd3: r = a | b;
        4'd4: r = a ^ b;
        4'd5: r = ($signed(a) < $signed(b)) ? a : b;
        4'd6: r = ($signed(a) > $signed(b)) ? a : b;
        // unsigned compares of a word use its 32 bits only
        4'd7: r = word ? ((a[31:0] < b[31:0]) ? a : b) : ((a < b) ? a : b);
        4'd8: r = word ? ((a[31:0] > b[31:0]) ? a : b) : ((a > b) ? a : b);
        default: begin
          fail($sformatf("AMO operation %0d is not defined", code));
          r = old;
        end
      endcase
      return word ? {32'h0, r[31:0]} : r;
    endfunction

    function bit [63:0] amo_report(bit [1:0] size, bit [63:0] old);
      return size == 2'd2 ? {{32{old[31]}}, old[31:0]} : old;
    endfunction
  endclass
