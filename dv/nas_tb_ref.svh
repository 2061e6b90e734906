// =============================================================================
// nas_tb_ref.svh : transaction-level reference model of load values
// =============================================================================

  class nas_ref;
    nas_l1     l1;
    nas_stats  stats;

    // youngest committed store of each byte, per thread
    nas_inst   last_store[THREADS][bit [55:0]];

    // last committed read of each byte, per thread
    int        corr_stamp[THREADS][bit [55:0]];
    int        corr_source[THREADS][bit [55:0]];

    // load-to-use from select to writeback
    longint    hit_n;
    longint    hit_sum;
    longint    hit_min;
    longint    hit_max;
    longint    fwd_n;
    longint    fwd_sum;
    longint    fwd_min;
    longint    fwd_max;

    // forwarding cases of a replayed trace
    longint    case_n;
    longint    case_fwd;
    longint    trace_loads;

    function new(nas_l1 l, nas_stats s);
      l1      = l;
      stats   = s;
      hit_min = NEVER;
      fwd_min = NEVER;
    endfunction

    function void reset();
      for (int t = 0; t < THREADS; t++) begin
        last_store[t].delete();
        corr_stamp[t].delete();
        corr_source[t].delete();
      end
    endfunction

    function void store_commit(nas_inst s);
      for (int k = 0; k < s.op.bytes(); k++)
        last_store[s.op.thread][s.op.addr[55:0]+56'(k)] = s;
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
      for (int k = 0; k < ld.op.bytes(); k++) begin
        bit [55:0] b;
        nas_inst   s;
        int        stamp;
        int        source;
        b = ld.op.addr[55:0] + 56'(k);
        s = last_store[t].exists(b) ? last_store[t][b] : null;
        source = (s == null) ? 0 : s.serial;
        if (s != null && !(s.acked && s.ack_cycle < r.at)) begin
          raw[8*k+:8] = s.op.store_byte(b);
          stamp       = s.wrote ? s.write_stamp : -1;
          any_store   = 1'b1;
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
          raw[8*k+:8] = r.data[8*b[2:0]+:8];
          stamp       = r.stamp[b[2:0]];
          why         = {why, $sformatf(" [%0d]L1", k)};
        end

        // same-address order of one thread's loads
        if (stamp >= 0 && corr_stamp[t].exists(b) && corr_source[t][b] == source &&
            corr_stamp[t][b] >= 0 && stamp < corr_stamp[t][b])
          fail($sformatf("load %s reads byte %h older than an older load of its thread did (write %0d after %0d)",
                         ld.describe(), b, stamp, corr_stamp[t][b]));
        corr_stamp[t][b]  = stamp;
        corr_source[t][b] = source;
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
        fail($sformatf("load %s wrote back %h, expected %h (sources:%s, L1 request cycle %0d)",
                       ld.describe(), ld.wb_data, expected, why, r.at));
        return;
      end
      stats.bump("ref_load_checked");

      // latency classes: a load with all bytes from one store that had not
      // reached the L1 at its request must have forwarded
      if (ld.op.has_exp) begin
        trace_loads++;
        if (ld.wb_data != ld.op.exp_value)
          fail($sformatf("load %s wrote back %h, the reference trace gives %h", ld.describe(),
                         ld.wb_data, ld.op.exp_value));
      end

      if (all_store && one_store && !(single.drain_seen && single.first_drain_cycle < r.at)) begin
        longint lat;
        ld.forwarded = 1'b1;
        lat = ld.wb_cycle - (r.at - 1);
        stats.bump("ref_load_forwarded");
        fwd_n++;
        fwd_sum += lat;
        if (lat < fwd_min) fwd_min = lat;
        if (lat > fwd_max) fwd_max = lat;
      end else if (!any_store && r.status == ST_HIT) begin
        longint lat;
        lat = ld.wb_cycle - (r.at - 1);
        hit_n++;
        hit_sum += lat;
        if (lat < hit_min) hit_min = lat;
        if (lat > hit_max) hit_max = lat;
      end
      count_case(ld);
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

    // A warm load whose bytes all come from one store is a forwarding case
    // when its committed value came from that store while it was still
    // undrained, or when an ordering flush named it while that store was
    // still undrained at its first dispatch. A load that read the L1 after
    // the store had drained is no case. The case counts as forwarded only
    // when no ordering flush ever named the load.
    function void count_case(nas_inst ld);
      if (!ld.op.warm || ld.op.writer < 0) return;
      if (!ld.forwarded && !(ld.op.named != 0 && ld.op.fwd_case)) return;
      case_n++;
      if (ld.forwarded && ld.op.named == 0) case_fwd++;
      else if (case_n - case_fwd <= 20)
        $display("MISS   load %s named by an ordering flush", ld.describe());
    endfunction

    function void print_latency();
      if (hit_n != 0)
        $display("LATENCY hit       loads %0d  min %0d  max %0d  mean %0.2f cycles (target 4)",
                 hit_n, hit_min, hit_max, real'(hit_sum) / real'(hit_n));
      else $display("LATENCY hit       loads 0 (none measured)");
      if (fwd_n != 0)
        $display("LATENCY forwarded loads %0d  min %0d  max %0d  mean %0.2f cycles (target at most 6)",
                 fwd_n, fwd_min, fwd_max, real'(fwd_sum) / real'(fwd_n));
      else $display("LATENCY forwarded loads 0 (none measured)");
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
