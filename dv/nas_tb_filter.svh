// =============================================================================
// nas_tb_filter.svh : directed tests of loads that meet a filter count
// =============================================================================

  // ===========================================================================
  // Filter count of another word, dropped stores, atomics before a load
  // ===========================================================================
  // The tests run episodes with the flow of the second-store tests. Training
  // is off, so no load has a predicted store and every load reads the L1.
  // The episode's stores are reported before the load's operand is sent and
  // the drain port is held, so that the load's filter bucket has a count at
  // its select.
  class nas_filter extends nas_sit;

    localparam int PART_OTHER     = 30;
    localparam int PART_DROPPED   = 31;
    localparam int PART_ATOMIC    = 32;

    // filter_other_word variants
    localparam int OTHER_WORD     = 0;
    localparam int OTHER_HALF     = 1;
    localparam int OTHER_CONTROL  = 2;
    localparam int OTHER_DRAINED  = 3;
    localparam int OTHER_KINDS    = 4;
    localparam int OTHER_ROUNDS   = 4;

    // filter_dropped_store variants
    localparam int DROP_OLDEST    = 0;
    localparam int DROP_LEFT_OUT  = 1;
    localparam int DROP_KINDS     = 2;
    localparam int DROP_ROUNDS    = 4;

    // filter_atomic_between kinds
    localparam int ATOMIC_PORT    = 0;
    localparam int ATOMIC_BEHIND  = 1;
    localparam int ATOMIC_FAIL    = 2;
    localparam int ATOMIC_AMO     = 3;
    localparam int ATOMIC_KINDS   = 4;
    localparam int ATOMIC_OFFSETS = 4;

    // ways of a table bucket
    localparam int TABLE_WAYS     = 4;

    // script timing, in cycles
    localparam int FILTER_HOLD    = 30;
    localparam int ATOMIC_HOLD    = 6;
    localparam int SEARCH_SETTLE  = 12;
    localparam int RESOLVE_SETTLE = 6;
    localparam int STUCK_LIMIT    = 100;

    function new(nas_env e);
      super.new(e);
    endfunction

    function bit handles(string name);
      return name inside {"filter_other_word", "filter_dropped_store", "filter_atomic_between"};
    endfunction

    // =========================================================================
    // Addresses
    // =========================================================================
    function bit [63:0] filter_line(int t, int n);
      return env.line_base(1'b0, t, 400 + n % 64);
    endfunction

    // Another word of the same filter bucket with another partial tag. Each
    // pair flips one filter-slice bit in two slices, one of the two inside
    // word-address bits 10 to 5.
    function bit [63:0] filter_word(bit [63:0] w, int k);
      case (k % 4)
        0:       return w ^ (64'd1 << 8) ^ (64'd1 << 15);
        1:       return w ^ (64'd1 << 10) ^ (64'd1 << 17);
        2:       return w ^ (64'd1 << 11) ^ (64'd1 << 18);
        default: return w ^ (64'd1 << 12) ^ (64'd1 << 19);
      endcase
    endfunction

    // A word of the same table bucket in another filter bucket with another
    // partial tag: filter bits 0 and 5, or 1 and 6, flip together.
    function bit [63:0] table_word(bit [63:0] w, int k);
      case (k)
        0:       return w ^ (64'd1 << 3) ^ (64'd1 << 8);
        1:       return w ^ (64'd1 << 4) ^ (64'd1 << 9);
        2:       return w ^ (64'd1 << 3) ^ (64'd1 << 4) ^ (64'd1 << 8) ^ (64'd1 << 9);
        3:       return w ^ (64'd1 << 10) ^ (64'd1 << 15);
        default: return w ^ (64'd1 << 11) ^ (64'd1 << 23);
      endcase
    endfunction

    // Checked against the bucket and partial-tag definitions when the
    // episodes are built, so that a wrong choice fails rather than passes
    // idly
    function void check_word(bit [63:0] w, bit [63:0] s, bit same_filter, bit same_table,
                             string what);
      bit ok;
      ok = word_address(s) != word_address(w) && partial_tag(s) != partial_tag(w) &&
           (filter_bucket(s) == filter_bucket(w)) == same_filter &&
           (table_bucket(s) == table_bucket(w)) == same_table;
      if (!ok)
        fail($sformatf("%s word %h does not meet its bucket and partial tag relation to %h (filter %h and %h, table %h and %h, tag %h and %h)",
                       what, s, w, filter_bucket(s), filter_bucket(w), table_bucket(s),
                       table_bucket(w), partial_tag(s), partial_tag(w)));
    endfunction

    function void check_distinct(nas_episode e);
      bit [52:0] words[$];
      foreach (e.op[name]) begin
        if (e.op[name].kind != KIND_STORE) continue;
        if (word_address(e.op[name].addr) inside {words})
          fail($sformatf("episode %0d: two stores of one word where the test needs distinct words",
                         e.index));
        words.push_back(word_address(e.op[name].addr));
      end
    endfunction

    // Value that the load takes from one store that writes all its bytes
    function bit [63:0] value_from(nas_op s, nas_op l);
      bit [63:0] raw;
      raw = 64'h0;
      for (int k = 0; k < l.bytes(); k++) raw[8*k+:8] = s.store_byte(l.addr[55:0] + 56'(k));
      return extend_value(raw, l.size, l.sign);
    endfunction

    function string other_name(int v);
      return pick(v, "other word", "other half", "control", "after the drop drained");
    endfunction

    function string drop_name(int v);
      return pick(v, "dropped", "left out");
    endfunction

    function string atomic_kind_name(int v);
      return pick(v, "sc on the port", "sc behind a store", "sc failing", "amo");
    endfunction

    // =========================================================================
    // Filter count of another word or other bytes
    // =========================================================================
    // S writes a word of the load's filter bucket with another partial tag,
    // or the other half of the load's word, or, in the control, the load's
    // bytes. The fourth variant first drops D from the table by four younger
    // stores E1 to E4 of the bucket, E1 at a word of the load's filter
    // bucket, lets D alone drain, and loads D's word.
    function void other_episode(int t, int v, int round);
      nas_episode e;
      bit [63:0]  w;
      bit [63:0]  s;
      bit [63:0]  half;
      bit [63:0]  other;
      e     = open_episode(v);
      w     = filter_line(t, v * OTHER_ROUNDS + round);
      half  = round % 2 == 0 ? 64'd0 : 64'd4;
      other = round / 2 % 2 == 0 ? 64'd0 : 64'd4;
      e.at["part"]  = longint'(PART_OTHER);
      e.at["round"] = longint'(round);
      case (v)
        OTHER_WORD: begin
          s = filter_word(w, round);
          check_word(w, s, 1'b1, 1'b1, "filter_other_word S");
          void'(put(e, "S", t, KIND_STORE, 2'd3, s, 0, 0));
          void'(put(e, "L", t, KIND_LOAD, round % 2 == 0 ? 2'd3 : 2'd2, w, WITHHELD, 0));
        end
        OTHER_HALF: begin
          void'(put(e, "S", t, KIND_STORE, 2'd2, w + half, 0, 0));
          void'(put(e, "L", t, KIND_LOAD, 2'd2, w + (64'd4 - half), WITHHELD, 0));
        end
        OTHER_CONTROL: begin
          void'(put(e, "S", t, KIND_STORE, 2'd3, w, 0, 0));
          void'(put(e, "L", t, KIND_LOAD, round % 2 == 0 ? 2'd3 : 2'd2,
                    round % 2 == 0 ? w : w + other, WITHHELD, 0));
        end
        default: begin
          s = filter_word(w, round);
          check_word(w, s, 1'b1, 1'b1, "filter_other_word E1");
          void'(put(e, "D", t, KIND_STORE, 2'd3, w, WITHHELD, 0));
          void'(put(e, "E1", t, KIND_STORE, 2'd3, s, WITHHELD, 0));
          for (int k = 0; k < TABLE_WAYS - 1; k++) begin
            check_word(w, table_word(w, k), 1'b0, 1'b1, "filter_other_word E");
            void'(put(e, $sformatf("E%0d", k + 2), t, KIND_STORE, 2'd3, table_word(w, k), WITHHELD,
                      0));
          end
          void'(put(e, "L", t, KIND_LOAD, 2'd3, w, WITHHELD, 0));
        end
      endcase
      close_episode(e);
      check_distinct(e);
    endfunction

    // Store addresses in program order, one a cycle, so that the oldest is
    // the one dropped from its table bucket
    function void release_in_order(string names[$], longint from);
      foreach (names[k]) release_addr(ep.op[names[k]], from + longint'(k));
    endfunction

    function void watch_other();
      int t;
      t = load_thread();
      case (ep.stage)
        0: begin
          if (!responded(t)) return;
          if (ep.variant == OTHER_DRAINED) begin
            release_in_order('{"D", "E1", "E2", "E3", "E4"}, cycle + 1);
            ep.stage = 10;
          end else ep.stage = 1;
        end
        1: if (stores_reported(t)) begin
          release_addr(ep.op["L"], cycle + 2);
          ep.at["loads_sent"] = cycle + 2;
          ep.stage = 2;
        end
        2: if (loads_written_back(t) || cycle >= ep.get("loads_sent") + longint'(FILTER_HOLD)) begin
          l1.dr_hold        = 1'b0;
          ep.at["hold_off"] = cycle;
          ep.stage          = 3;
        end

        // D alone drains: the port closes again in the cycle after its
        // acceptance, and the load follows D's ack.
        10: if (stores_reported(t)) begin
          l1.dr_hold = 1'b0;
          ep.stage   = 11;
        end
        11: if (ep.seen("D.drain")) begin
          l1.dr_hold = 1'b1;
          ep.stage   = 12;
        end
        12: if (ep.seen("D.ack")) begin
          release_addr(ep.op["L"], cycle + 2);
          ep.at["loads_sent"] = cycle + 2;
          ep.stage = 2;
        end
        default: ;
      endcase
    endfunction

    // The episode's stores were reported before the load's select and none
    // was accepted on the drain port by its L1 request, except D in the
    // fourth variant, which was acked before the select.
    function bit other_reached(string tag, longint req);
      foreach (ep.op[name]) begin
        nas_op o;
        o = ep.op[name];
        if (o.kind != KIND_STORE) continue;
        if (!ep.seen({name, ".cmpl"}) || ep.get({name, ".cmpl"}) >= req - 1) begin
          fail($sformatf("%s: store %s was not reported before the load's select (L1 request in cycle %0d)",
                         tag, o.last_inst.describe(), req));
          return 1'b0;
        end
        if (name == "D") begin
          if (!ep.seen("D.ack") || ep.get("D.ack") >= req - 1) begin
            fail($sformatf("%s: the dropped store %s was not acked before the load's select",
                           tag, o.last_inst.describe()));
            return 1'b0;
          end
        end else if (ep.seen({name, ".drain"}) && ep.get({name, ".drain"}) <= req) begin
          fail($sformatf("%s: store %s was accepted on the drain port in cycle %0d, by the load's L1 request in cycle %0d",
                         tag, o.last_inst.describe(), ep.get({name, ".drain"}), req));
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    function void measure_other();
      nas_op   o;
      nas_inst x;
      nas_inst s;
      longint  req;
      string   tag;
      o   = ep.op["L"];
      x   = o.last_inst;
      tag = $sformatf("episode %0d (%s, round %0d) load %s", ep.index, other_name(ep.variant),
                      ep.get("round"), x.describe());
      if (!ep.seen("L.req") || !x.wb_done || x.wb_trap || !ep.seen("L.sel")) begin
        fail($sformatf("%s has no measured execution", tag));
        return;
      end
      req = ep.get("L.req");
      if (!other_reached(tag, req)) return;
      if (o.named != 0) begin
        fail($sformatf("%s was named by an ordering flush", tag));
        return;
      end

      // The control waits for S to drain and reads S's bytes from the L1.
      if (ep.variant == OTHER_CONTROL) begin
        s = ep.op["S"].last_inst;
        if (!s.acked || x.wb_cycle <= s.ack_cycle || x.wb_req == null || x.wb_req.at <= s.ack_cycle) begin
          fail($sformatf("%s wrote back in cycle %0d without waiting for %s to drain (first L1 request in cycle %0d)",
                         tag, x.wb_cycle, s.describe(), req));
          return;
        end
        if (x.wb_data != value_from(s.op, o)) begin
          fail($sformatf("%s committed %h, expected %h from %s", tag, x.wb_data,
                         value_from(s.op, o), s.describe()));
          return;
        end
        count("scenario_filter_other_control_waited");
        count($sformatf("scenario_filter_other_%0d_checked", ep.variant));
        return;
      end

      // One execution: one L1 request, a hit, written back three cycles later
      if (ep.seen("L.req2") || ep.get("L.sel") != req - 1 || x.wb_cycle != req + 3 ||
          x.forwarded || x.wb_req == null || x.wb_req.at != req || x.wb_req.status != ST_HIT) begin
        fail($sformatf("%s did not write back the L1 hit of its first select: L1 requests in cycles %0d and %0d, select of the execution in cycle %0d, writeback in cycle %0d (drain port opened in cycle %0d)",
                       tag, req, ep.get("L.req2") == NEVER ? -1 : ep.get("L.req2"),
                       ep.get("L.sel"), x.wb_cycle, ep.get("hold_off") == NEVER ? -1 : ep.get("hold_off")));
        return;
      end
      if (x.wb_cycle - ep.get("L.sel") != 4)
        fail($sformatf("%s wrote back %0d cycles after its select (specified 4)", tag,
                       x.wb_cycle - ep.get("L.sel")));
      count($sformatf("scenario_filter_other_%0d_no_wait", ep.variant));
      count($sformatf("scenario_filter_other_%0d_checked", ep.variant));
    endfunction

    // =========================================================================
    // Store dropped from, or left out of, the table
    // =========================================================================
    // D writes the load's word and four younger stores E1 to E4 of its table
    // bucket, in other filter buckets and with other partial tags, push it
    // out. In the left-out variant X writes the load's word and resolves
    // only after five younger stores E0 to E4 of the bucket, so E0 is
    // dropped first. No held store has the load's partial tag, so only the
    // dropped or left-out store keeps the load from reading the L1.
    function void dropped_episode(int t, int v, int round);
      nas_episode e;
      bit [63:0]  w;
      bit [1:0]   size;
      bit [63:0]  a;
      string      first;
      int         low;
      e     = open_episode(v);
      w     = filter_line(t, 32 + v * DROP_ROUNDS + round);
      size  = round % 2 == 0 ? 2'd3 : 2'd2;
      a     = size == 2'd3 || round / 2 % 2 == 0 ? w : w + 64'd4;
      first = v == DROP_OLDEST ? "D" : "X";
      low   = v == DROP_OLDEST ? 1 : 0;
      e.at["part"]  = longint'(PART_DROPPED);
      e.at["round"] = longint'(round);
      void'(put(e, first, t, KIND_STORE, size, a, WITHHELD, 0));
      for (int k = low; k <= TABLE_WAYS; k++) begin
        check_word(w, table_word(w, k - low), 1'b0, 1'b1, "filter_dropped_store E");
        void'(put(e, $sformatf("E%0d", k), t, KIND_STORE, 2'd3, table_word(w, k - low), WITHHELD,
                  0));
      end
      void'(put(e, "L", t, KIND_LOAD, size, a, WITHHELD, 0));
      close_episode(e);
      check_distinct(e);
    endfunction

    function string dropped_store();
      return ep.variant == DROP_OLDEST ? "D" : "X";
    endfunction

    function void watch_dropped();
      int t;
      t = load_thread();
      case (ep.stage)
        0: if (responded(t)) begin
          if (ep.variant == DROP_OLDEST) release_in_order('{"D", "E1", "E2", "E3", "E4"}, cycle + 1);
          else release_in_order('{"E0", "E1", "E2", "E3", "E4"}, cycle + 1);
          ep.stage = 1;
        end
        1: if (ep.variant == DROP_OLDEST) ep.stage = 2;
        else if (ep.seen("E4.addr") && cycle >= ep.get("E4.addr") + longint'(RESOLVE_SETTLE)) begin
          release_addr(ep.op["X"], cycle + 1);
          ep.stage = 2;
        end
        2: if (stores_reported(t)) begin
          release_addr(ep.op["L"], cycle + 2);
          ep.at["loads_sent"] = cycle + 2;
          ep.stage = 3;
        end
        3: if (loads_written_back(t) || cycle >= ep.get("loads_sent") + longint'(FILTER_HOLD)) begin
          l1.dr_hold        = 1'b0;
          ep.at["hold_off"] = cycle;
          ep.stage          = 4;
        end
        default: ;
      endcase
    endfunction

    // Every op of the thread has had its dispatch response, so that a
    // released operand keeps the cycle it is given
    function bit responded(int t);
      foreach (ep.op[name]) begin
        nas_inst x;
        x = ep.op[name].last_inst;
        if (ep.op[name].thread != t) continue;
        if (x == null || x.flushed || !x.op_pending && !x.op_sent) return 1'b0;
      end
      return 1'b1;
    endfunction

    // The load must wait for the dropped store and commit its bytes. Every
    // store was reported before the load's select and none was accepted on
    // the drain port by its L1 request. The E stores took their addresses in
    // program order, D before them and X at least RESOLVE_SETTLE cycles
    // after the last.
    function void measure_dropped();
      nas_op   o;
      nas_inst x;
      nas_inst d;
      string   name;
      longint  req;
      string   tag;
      name = dropped_store();
      o    = ep.op["L"];
      x    = o.last_inst;
      d    = ep.op[name].last_inst;
      tag  = $sformatf("episode %0d (%s, round %0d) load %s", ep.index, drop_name(ep.variant),
                       ep.get("round"), x.describe());
      if (!ep.seen("L.req") || !x.wb_done || x.wb_trap) begin
        fail($sformatf("%s has no measured execution", tag));
        return;
      end
      req = ep.get("L.req");
      foreach (ep.op[n]) begin
        if (ep.op[n].kind != KIND_STORE) continue;
        if (!ep.seen({n, ".cmpl"}) || ep.get({n, ".cmpl"}) >= req - 1) begin
          fail($sformatf("%s: store %s was not reported before the load's select (L1 request in cycle %0d)",
                         tag, ep.op[n].last_inst.describe(), req));
          return;
        end
        if (ep.seen({n, ".drain"}) && ep.get({n, ".drain"}) <= req) begin
          fail($sformatf("%s: store %s was accepted on the drain port in cycle %0d, by the load's L1 request in cycle %0d",
                         tag, ep.op[n].last_inst.describe(), ep.get({n, ".drain"}), req));
          return;
        end
      end
      for (int k = 1; k <= TABLE_WAYS; k++) begin
        string older;
        string younger;
        older   = k == 1 && ep.variant == DROP_OLDEST ? "D" : $sformatf("E%0d", k - 1);
        younger = $sformatf("E%0d", k);
        if (ep.get({older, ".addr"}) >= ep.get({younger, ".addr"})) begin
          fail($sformatf("%s: the address of %s came in cycle %0d, not before that of %s in cycle %0d",
                         tag, older, ep.get({older, ".addr"}), younger, ep.get({younger, ".addr"})));
          return;
        end
        if (ep.variant == DROP_LEFT_OUT &&
            ep.get("X.addr") < ep.get({younger, ".addr"}) + longint'(RESOLVE_SETTLE)) begin
          fail($sformatf("%s: X's address came in cycle %0d, less than %0d cycles after that of %s",
                         tag, ep.get("X.addr"), RESOLVE_SETTLE, younger));
          return;
        end
      end
      if (o.named != 0) begin
        fail($sformatf("%s was named by an ordering flush", tag));
        return;
      end
      if (!d.acked || x.wb_cycle <= d.ack_cycle || x.wb_req == null || x.wb_req.at <= d.ack_cycle) begin
        fail($sformatf("%s wrote back %h in cycle %0d from an L1 request in cycle %0d, before %s %s drained (ack in cycle %0d)",
                       tag, x.wb_data, x.wb_cycle, x.wb_req == null ? -1 : x.wb_req.at,
                       drop_name(ep.variant), d.describe(), d.acked ? d.ack_cycle : -1));
        return;
      end
      if (x.wb_data != value_from(d.op, o)) begin
        fail($sformatf("%s committed %h, expected %h from %s", tag, x.wb_data, value_from(d.op, o),
                       d.describe()));
        return;
      end
      count($sformatf("scenario_filter_drop_%0d_waited", ep.variant));
      count($sformatf("scenario_filter_drop_%0d_checked", ep.variant));
    endfunction

    // =========================================================================
    // SC or AMO between the filter count and the load
    // =========================================================================
    // LR; SC; L to one word, with the SC held on the drain port while L is
    // selected (port), or waiting behind an undrained store F of another
    // table bucket (behind). In the failing kind the line is invalidated
    // while the SC waits on the port, so the SC fails. The AMO kind holds the
    // AMO's unlocking drain on the port while L's operand is sent.
    function void atomic_episode(int t, int kind, int offset);
      nas_episode e;
      bit [63:0]  w;
      nas_op      op;
      e = open_episode(kind);
      w = filter_line(t, 48 + kind * ATOMIC_OFFSETS + offset);
      e.at["part"]   = longint'(PART_ATOMIC);
      e.at["offset"] = longint'(offset);
      e.at["thread"] = longint'(t);
      if (kind == ATOMIC_AMO) begin
        op = put(e, "AMO", t, KIND_AMO, 2'd3, w, 0, 0);
        void'(quiet_atomic(op, 4'd1));
      end else begin
        op = put(e, "LR", t, KIND_LR, 2'd3, w, 0, 0);
        void'(quiet_atomic(op, 4'd0));
        if (kind == ATOMIC_BEHIND) begin
          if (table_bucket(w + 64'd32) == table_bucket(w) || filter_bucket(w + 64'd32) == filter_bucket(w))
            fail($sformatf("filter_atomic_between F word %h shares a bucket with %h", w + 64'd32, w));
          void'(put(e, "F", t, KIND_STORE, 2'd3, w + 64'd32, 0, 0));
        end
        op = put(e, "SC", t, KIND_SC, 2'd3, w, 0, 0);
        void'(quiet_atomic(op, 4'd0));
      end
      void'(put(e, "L", t, KIND_LOAD, 2'd3, w, WITHHELD, 0));
      close_episode(e);
    endfunction

    function string atomic_op_name();
      return ep.variant == ATOMIC_AMO ? "AMO" : "SC";
    endfunction

    // The SC or the unlocking drain of the AMO offered on the drain port
    function bit atomic_offered(int t);
      bit [1:0] kind;
      kind = ep.variant == ATOMIC_AMO ? 2'd2 : 2'd1;
      return vif.l1dr_req_valid === 1'b1 && int'(vif.l1dr_req_thread) == t &&
             vif.l1dr_req_kind === kind;
    endfunction

    function void watch_atomic();
      int     t;
      longint plan;
      t = int'(ep.get("thread"));
      if (atomic_offered(t)) ep.mark({atomic_op_name(), ".offer"}, cycle);
      case (ep.stage)
        0: begin
          if (!responded(t)) return;
          if (ep.variant == ATOMIC_BEHIND) begin
            if (!ep.seen("F.cmpl") || !ep.seen("SC.addr") || !ep.seen("SC.data")) return;
            plan = cycle + longint'(SEARCH_SETTLE) + ep.get("offset");
          end else begin
            if (!ep.seen({atomic_op_name(), ".offer"})) return;
            plan = cycle + 1 + ep.get("offset");
            if (ep.variant == ATOMIC_FAIL) begin
              l1.plan_inval(cycle + 1, line_of(ep.op["SC"].addr), INV_NO_WRITE);
              ep.at["inval"] = cycle + 1;
            end
          end
          release_addr(ep.op["L"], plan);
          ep.at["loads_sent"] = plan;
          ep.stage = 1;
        end
        1: begin
          bit open;
          if (ep.variant == ATOMIC_AMO)
            open = cycle >= ep.get("loads_sent") + longint'(ATOMIC_HOLD);
          else
            open = ep.seen("L.req") && cycle >= ep.get("L.req") + longint'(ATOMIC_HOLD);
          if (open || cycle >= ep.get("loads_sent") + longint'(STUCK_LIMIT)) begin
            l1.dr_hold        = 1'b0;
            ep.at["hold_off"] = cycle;
            ep.stage          = 2;
          end
        end
        default: ;
      endcase
    endfunction

    function void measure_atomic();
      nas_atomic_inst a;
      nas_op          o;
      nas_inst        x;
      longint         req;
      longint         sel;
      longint         written;
      string          tag;
      o   = ep.op["L"];
      x   = o.last_inst;
      a   = rob.ai_of(ep.op[atomic_op_name()].last_inst);
      tag = $sformatf("episode %0d (%s, offset %0d) load %s", ep.index,
                      atomic_kind_name(ep.variant), ep.get("offset"), x.describe());
      if (a == null || !a.committed || !x.committed || !ep.seen("L.req")) begin
        fail($sformatf("%s: the %s or the load did not commit, or the load made no L1 request",
                       tag, atomic_op_name()));
        return;
      end
      req     = ep.get("L.req");
      sel     = req - 1;
      written = ep.variant == ATOMIC_AMO ? a.unlock_at :
                a.drain_seen ? a.first_drain_cycle : NEVER;

      // case reached
      if (ep.variant == ATOMIC_AMO) begin
        if (!ep.seen("AMO.offer") || ep.get("L.addr") <= ep.get("AMO.offer") ||
            ep.get("L.addr") >= a.unlock_at) begin
          fail($sformatf("%s: the load's operand in cycle %0d was not sent while the AMO's unlocking drain waited on the port (offered in cycle %0d, accepted in cycle %0d)",
                         tag, ep.get("L.addr"), ep.get("AMO.offer"), a.unlock_at));
          return;
        end
      end else begin
        if (a.drain_seen && a.first_drain_cycle <= req) begin
          fail($sformatf("%s: the SC was accepted on the drain port in cycle %0d, by the load's first L1 request in cycle %0d",
                         tag, a.first_drain_cycle, req));
          return;
        end
        if (ep.variant == ATOMIC_BEHIND) begin
          if (!ep.seen("F.cmpl") || ep.get("F.cmpl") >= sel ||
              ep.get("SC.addr") + longint'(SEARCH_SETTLE) > sel ||
              ep.get("SC.data") + longint'(SEARCH_SETTLE) > sel) begin
            fail($sformatf("%s: F reported in cycle %0d, the SC's address in cycle %0d and data in cycle %0d, not %0d cycles before the load's select in cycle %0d",
                           tag, ep.get("F.cmpl"), ep.get("SC.addr"), ep.get("SC.data"),
                           SEARCH_SETTLE, sel));
            return;
          end
        end else if (ep.variant inside {ATOMIC_PORT, ATOMIC_FAIL} &&
                     (!ep.seen("SC.offer") || ep.get("SC.offer") >= sel)) begin
          fail($sformatf("%s: the SC was not on the drain port before the load's select in cycle %0d (offered in cycle %0d)",
                         tag, sel, ep.get("SC.offer")));
          return;
        end
        if (ep.variant == ATOMIC_FAIL &&
            (ep.get("inval") <= ep.get("SC.offer") || a.drain_seen && ep.get("inval") > a.first_drain_cycle)) begin
          fail($sformatf("%s: the invalidation in cycle %0d did not fall between the SC's offer in cycle %0d and its acceptance",
                         tag, ep.get("inval"), ep.get("SC.offer")));
          return;
        end
      end

      // outcome
      if (ep.variant == ATOMIC_FAIL) begin
        if (a.sc_ok || a.cmpl_value != 64'd1) begin
          fail($sformatf("%s: %s did not fail after the invalidation cleared its reservation", tag,
                         a.describe()));
          return;
        end
        if (x.wb_data == value_from(a.op, o)) begin
          fail($sformatf("%s committed %h, the value of the failed %s", tag, x.wb_data,
                         a.describe()));
          return;
        end
      end else begin
        if (ep.variant != ATOMIC_AMO && !a.sc_ok) begin
          fail($sformatf("%s: %s failed although its reservation was held", tag, a.describe()));
          return;
        end
        if (x.wb_req == null || x.wb_req.at <= written || x.forwarded) begin
          fail($sformatf("%s wrote back %h in cycle %0d from an L1 request in cycle %0d, before the %s wrote the L1 in cycle %0d",
                         tag, x.wb_data, x.wb_cycle, x.wb_req == null ? -1 : x.wb_req.at,
                         atomic_op_name(), written));
          return;
        end
        if (x.wb_data != value_from(a.op, o)) begin
          fail($sformatf("%s committed %h, expected %h from %s", tag, x.wb_data,
                         value_from(a.op, o), a.describe()));
          return;
        end
      end
      if (ep.variant != ATOMIC_AMO && ep.get("L.sel") > sel) count("scenario_filter_atomic_load_waited");
      count($sformatf("scenario_filter_atomic_%0d_checked", ep.variant));
    endfunction

    // =========================================================================
    // Episode flow
    // =========================================================================
    function void build();
      eps.delete();
      cur       = -1;
      ep        = null;
      started   = 1'b0;
      finished  = 1'b0;
      line_next = 0;
      pc_next   = 64'h0000_0000_8060_0000;
      case (test)
        "filter_other_word":
          for (int round = 0; round < OTHER_ROUNDS; round++)
            for (int t = 0; t < THREADS; t++)
              for (int v = 0; v < OTHER_KINDS; v++) other_episode(t, v, round);
        "filter_dropped_store":
          for (int round = 0; round < DROP_ROUNDS; round++)
            for (int t = 0; t < THREADS; t++)
              for (int v = 0; v < DROP_KINDS; v++) dropped_episode(t, v, round);
        "filter_atomic_between":
          for (int offset = 0; offset < ATOMIC_OFFSETS; offset++)
            for (int t = 0; t < THREADS; t++)
              for (int kind = 0; kind < ATOMIC_KINDS; kind++) atomic_episode(t, kind, offset);
        default: fail($sformatf("no script for %s", test));
      endcase
      for (int t = 0; t < THREADS; t++) rob.disp_limit[t] = 0;

      // No load may have a predicted store, and no wait may leave a hint.
      void'(regs.write(REG_CONTROL, 64'h0));
      env.exp_control = 64'h0;
    endfunction

    function void open_filter();
      for (int u = 0; u < THREADS; u++) begin
        rob.disp_limit[u] = ep.last[u];
        rob.disp_max[u]   = SLOTS;
      end
      ep.at["open"] = cycle;
      l1.dr_hold    = 1'b1;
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
        open_filter();
      end
      watch_ops();
      watch_requests();
      watch_writebacks();
      case (part())
        PART_OTHER:   watch_other();
        PART_DROPPED: watch_dropped();
        PART_ATOMIC:  watch_atomic();
        default: ;
      endcase
      if (!episode_done()) return;
      measure();
      next_episode();
    endfunction

    function void measure();
      case (part())
        PART_OTHER:   measure_other();
        PART_DROPPED: measure_dropped();
        PART_ATOMIC:  measure_atomic();
        default: ;
      endcase
    endfunction

    function void requirements();
      if (!finished) fail($sformatf("%0d of %0d episodes ran", cur < 0 ? 0 : cur, eps.size()));
      case (test)
        "filter_other_word": begin
          $display("FILTER %s: %0d episodes, loads without a wait: other word %0d, other half %0d, after the drop drained %0d; control loads that waited %0d",
                   test, eps.size(), stats.get("scenario_filter_other_0_no_wait"),
                   stats.get("scenario_filter_other_1_no_wait"),
                   stats.get("scenario_filter_other_3_no_wait"),
                   stats.get("scenario_filter_other_control_waited"));
          for (int v = 0; v < OTHER_KINDS; v++)
            env.need($sformatf("scenario_filter_other_%0d_checked", v),
                     longint'(THREADS * OTHER_ROUNDS));
        end
        "filter_dropped_store": begin
          $display("FILTER %s: %0d episodes, loads that waited for a dropped store %0d, for a left-out store %0d",
                   test, eps.size(), stats.get("scenario_filter_drop_0_waited"),
                   stats.get("scenario_filter_drop_1_waited"));
          for (int v = 0; v < DROP_KINDS; v++)
            env.need($sformatf("scenario_filter_drop_%0d_checked", v),
                     longint'(THREADS * DROP_ROUNDS));
        end
        "filter_atomic_between": begin
          $display("FILTER %s: %0d episodes, checked: sc on the port %0d, sc behind a store %0d, sc failing %0d, amo %0d; loads that waited %0d",
                   test, eps.size(), stats.get("scenario_filter_atomic_0_checked"),
                   stats.get("scenario_filter_atomic_1_checked"),
                   stats.get("scenario_filter_atomic_2_checked"),
                   stats.get("scenario_filter_atomic_3_checked"),
                   stats.get("scenario_filter_atomic_load_waited"));
          for (int kind = 0; kind < ATOMIC_KINDS; kind++)
            env.need($sformatf("scenario_filter_atomic_%0d_checked", kind),
                     longint'(THREADS * ATOMIC_OFFSETS));
        end
        default: ;
      endcase
    endfunction
  endclass
