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
