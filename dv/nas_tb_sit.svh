// =============================================================================
// nas_tb_sit.svh : directed tests of the four-way table, exemption and hint
// =============================================================================

  // Pre-commit search port, driven from sq_psearch_* by tb
  logic        obs_psearch_valid;
  logic        obs_psearch_thread;
  logic [52:0] obs_psearch_word;
  logic [7:0]  obs_psearch_mask;

  // ===========================================================================
  // Frame word, store between the forwarding store and the load, wait hint
  // ===========================================================================
  // frame_word_four_stores, exempt_sc_between, exempt_sc_search_select and
  // fp1_forward_evicted run episodes with the flow of the second-store tests.
  // hint_fairness first teaches its load with episodes and then runs two free
  // streams, one per thread.
  class nas_sit extends nas_hint;

    localparam int PART_FRAME       = 20;
    localparam int PART_SC_BETWEEN  = 21;
    localparam int PART_EVICT       = 22;
    localparam int PART_SEARCH_SEL  = 23;

    // frame word: a word, a half and two bytes
    localparam int FIELDS           = 4;
    localparam int FRAME_ORDERS     = 4;
    localparam int FRAME_UNTAUGHT   = FRAME_ORDERS;
    localparam int FRAME_ROUNDS     = 10;
    localparam int FRAME_WARM       = 2;
    localparam int UNTAUGHT_ROUNDS  = 12;
    localparam int UNTAUGHT_WARM    = 4;
    localparam int FRAME_HOLD       = 40;

    // store between the forwarding store and the load
    localparam int BETWEEN_HELD     = 0;
    localparam int BETWEEN_LOST     = 1;
    localparam int BETWEEN_AMO      = 2;
    localparam int BETWEEN_KINDS    = 3;
    localparam int BETWEEN_FIRST    = -10;
    localparam int BETWEEN_LAST     = 12;
    localparam int BETWEEN_LEAD     = 12;
    localparam int BETWEEN_NEED_LO  = -6;
    localparam int BETWEEN_NEED_HI  = 4;

    // SC searched in the select cycle of a walking load
    localparam int SELECT_FIRST     = -6;
    localparam int SELECT_LAST      = 6;
    localparam int SELECT_LEAD      = 8;
    localparam int SELECT_HOLD      = 40;
    localparam int SELECT_ROUNDS    = 2;

    // wait hint beside a load stream of the other thread
    localparam int STREAM_LOADS     = 3000;
    localparam int STREAM_BODY      = 8;
    localparam int FAIR_NEED        = 25;
    localparam int FAIR_DRAIN_AFTER = 4;

    // FP1 store pushed out of the table
    localparam int EVICT_WAYS       = 4;
    localparam int EVICT_ROUNDS     = 8;

    // Store order of each frame variant, oldest first. Every field takes
    // every age, so that each way position forwards.
    int        frame_order[FRAME_ORDERS + 1][FIELDS];

    // hint_fairness: pass p has thread p as the waiting thread A and the
    // other as the streaming thread B
    bit        episodes_over;
    int        pass;
    int        fair_stage;
    int        inst_stage;
    bit        inst_stop;
    longint    window_start;
    longint    window_end;
    longint    loads_done;
    longint    ready_low;
    real       solo_rate[THREADS];
    real       shared_rate[THREADS];
    longint    solo_ready_low[THREADS];
    longint    shared_ready_low[THREADS];
    bit        measured[THREADS];
    int        stream_next[THREADS];
    nas_op     inst_store[$];
    nas_op     inst_load;
    longint    inst_request;
    longint    inst_drain_open;
    int        instances[THREADS];
    int        waited[THREADS];

    // exempt_sc_search_select: value of L's first writeback
    bit [63:0] select_first_data;

    function new(nas_env e);
      super.new(e);
      frame_order = '{'{0, 1, 2, 3}, '{1, 2, 3, 0}, '{2, 3, 0, 1}, '{3, 0, 1, 2}, '{0, 1, 2, 3}};
    endfunction

    function bit handles(string name);
      return name inside {"frame_word_four_stores", "exempt_sc_between", "exempt_sc_search_select",
                          "hint_fairness", "fp1_forward_evicted"};
    endfunction

    // =========================================================================
    // Program helpers
    // =========================================================================
    function bit [63:0] sit_pc(int t, int group, int k);
      return 64'h0000_0000_8050_0000 + 64'(t) * 64'h0001_0000 + 64'(group) * 64'h100 +
             64'(k) * 64'h4;
    endfunction

    // Field k of the frame word: offset and size
    function int field_offset(int k);
      case (k)
        0:       return 0;
        1:       return 4;
        2:       return 6;
        default: return 7;
      endcase
    endfunction

    function bit [1:0] field_size(int k);
      case (k)
        0:       return 2'd2;
        1:       return 2'd1;
        default: return 2'd0;
      endcase
    endfunction

    function string field_name(int k);
      return pick(k, "W", "H", "B6", "B7");
    endfunction

    function bit [63:0] frame_word(int t, int v);
      return env.line_base(1'b0, t, 120 + v);
    endfunction

    // =========================================================================
    // Frame word written by four stores
    // =========================================================================
    // The stores write a word, a half and two bytes of one 8-byte word in
    // the variant's order, and the loads read the fields back in the same
    // order, so the load at position k reads the store at distance 3 - k.
    function void frame_round(int t, int v, int round, bit checked);
      nas_episode e;
      bit [63:0]  w;
      e = open_episode(v, checked);
      w = frame_word(t, v);
      e.at["part"]  = longint'(PART_FRAME);
      e.at["round"] = longint'(round);
      for (int j = 0; j < FIELDS; j++) begin
        int k;
        k = frame_order[v][j];
        void'(put(e, {"S", field_name(k)}, t, KIND_STORE, field_size(k),
                  w + 64'(field_offset(k)), 0, 0));
      end
      for (int j = 0; j < FIELDS; j++) begin
        int k;
        k = frame_order[v][j];
        void'(put(e, {"L", field_name(k)}, t, KIND_LOAD, field_size(k), w + 64'(field_offset(k)),
                  WITHHELD, 0, sit_pc(t, v, j)));
      end
      close_episode(e);
    endfunction

    function void build_frame();
      for (int t = 0; t < THREADS; t++) begin
        for (int v = 0; v < FRAME_ORDERS; v++) begin
          for (int r = 0; r < 2; r++)
            for (int j = 0; j < FIELDS; j++) teach(t, sit_pc(t, v, j), FIELDS - 1 - j);
          for (int round = 0; round < FRAME_ROUNDS; round++)
            frame_round(t, v, round, round >= FRAME_WARM);
        end
        for (int round = 0; round < UNTAUGHT_ROUNDS; round++)
          frame_round(t, FRAME_UNTAUGHT, round, round >= UNTAUGHT_WARM);
      end
    endfunction

    // The loads' operands follow the stores' reports, together or two
    // cycles apart, and the drain port opens once they have written back.
    function void watch_frame();
      int t;
      int gap;
      t   = load_thread();
      gap = int'(ep.get("round")) % 2 == 1 ? 2 : 0;
      case (ep.stage)
        0: if (loads_accepted(t) && stores_reported(t)) begin
          for (int j = 0; j < FIELDS; j++) begin
            int k;
            int at;
            k  = frame_order[ep.variant][j];
            at = 2 + j * gap;
            release_addr(ep.op[{"L", field_name(k)}], cycle + longint'(at));
          end
          ep.at["loads_sent"] = cycle + 2;
          ep.stage = 1;
        end
        1: if (loads_written_back(t) || cycle >= ep.get("loads_sent") + longint'(FRAME_HOLD)) begin
          if (!loads_written_back(t)) ep.at["hold_by_limit"] = cycle;
          l1.dr_hold        = 1'b0;
          ep.at["hold_off"] = cycle;
          ep.stage          = 2;
        end
        default: ;
      endcase
    endfunction

    // A warm load forwards its field from its own store at its first select,
    // before any drain of the episode, in a forward latency class and with
    // no ordering flush.
    function bit check_frame_load(string name);
      nas_op   o;
      nas_inst x;
      longint  s;
      longint  w;
      int      p;
      int      walk_n;
      string   tag;
      o   = ep.op[name];
      x   = o.last_inst;
      tag = $sformatf("episode %0d (frame order %0d, round %0d) load %s", ep.index, ep.variant,
                      ep.get("round"), x.describe());
      if (o.named != 0) begin
        fail($sformatf("%s was named by an ordering flush", tag));
        return 1'b0;
      end
      if (!x.wb_done || x.wb_trap || !ep.seen({name, ".sel"})) begin
        fail($sformatf("%s has no measured execution", tag));
        return 1'b0;
      end
      if (ep.seen("hold_off") && x.wb_cycle > ep.get("hold_off")) begin
        fail($sformatf("%s wrote nothing back while its store was undrained and waited for the drain (drain port opened in cycle %0d, %0d cycles after its operand, writeback in cycle %0d)",
                       tag, ep.get("hold_off"), ep.get("hold_off") - x.op_cycle, x.wb_cycle));
        return 1'b0;
      end
      if (!x.forwarded) begin
        fail($sformatf("%s did not take its value from its undrained store", tag));
        return 1'b0;
      end
      s      = ep.get({name, ".sel"});
      w      = ep.get({name, ".wbx"});
      p      = int'(ep.get({name, ".pipe"}));
      walk_n = walks(p, s + 2, w - 1);
      if (forwards(p, s + 1, w) == 0)
        fail($sformatf("%s: no ldp_fwd_event on pipe %0d between its select in cycle %0d and its writeback",
                       tag, p, s));
      if (!(w - s == 4 && walk_n == 0) && !(w - s == 5 && walk_n == 1)) begin
        fail($sformatf("%s forwarded %0d cycles after its select with %0d second-store comparisons (specified 4, or 5 after one)",
                       tag, w - s, walk_n));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function void measure_frame();
      string variant;
      variant = ep.variant == FRAME_UNTAUGHT ? "untaught" : "taught";
      if (ep.seen("hold_by_limit")) count("scenario_frame_drain_opened_by_limit");
      for (int j = 0; j < FIELDS; j++) begin
        int    k;
        string name;
        k    = frame_order[ep.variant][j];
        name = {"L", field_name(k)};
        if (check_frame_load(name)) begin
          count($sformatf("scenario_frame_forward_%s_way%0d", variant, FIELDS - 1 - j));
          count($sformatf("scenario_frame_forward_field_%s", field_name(k)));
        end
      end
      count({"scenario_frame_checked_", variant});
    endfunction

    // =========================================================================
    // Store, SC or AMO, load of one word
    // =========================================================================
    // LR; F: sd; SC: sc.d; L: ld, all to one word, with L taught to predict
    // F. The thread's commits are held until a planned cycle, so that F
    // stays undrained and the SC cannot execute, and L's operand is sent
    // from ten cycles before to twelve after that cycle, so that L is
    // selected in each cycle around the SC's execution. The other thread
    // stores to the same granule after the LR's request, which clears the
    // reservation, or to the next granule, which does not. The AMO kind runs
    // F; AMO (add); L.
    function bit [63:0] between_pc(int t);
      return sit_pc(t, 8, 0);
    endfunction

    function bit [63:0] between_word(int t, int kind);
      return env.line_base(1'b0, t, 130 + kind);
    endfunction

    function void between_episode(int t, int kind, int offset);
      nas_episode   e;
      bit [63:0]    x;
      nas_op        op;
      e = open_episode(kind);
      x = between_word(t, kind);
      e.at["part"]   = longint'(PART_SC_BETWEEN);
      e.at["offset"] = longint'(offset);
      e.at["thread"] = longint'(t);
      if (kind != BETWEEN_AMO) begin
        op = put(e, "LR", t, KIND_LR, 2'd3, x, 0, 0);
        void'(quiet_atomic(op, 4'd0));
      end
      void'(put(e, "F", t, KIND_STORE, 2'd3, x, 0, 0));
      if (kind != BETWEEN_AMO) begin
        op = put(e, "SC", t, KIND_SC, 2'd3, x, 0, 0);
        void'(quiet_atomic(op, 4'd0));
      end else begin
        op = put(e, "AMO", t, KIND_AMO, 2'd3, x, 0, 0);
        void'(quiet_atomic(op, 4'd1));
      end
      void'(put(e, "L", t, KIND_LOAD, 2'd3, x, WITHHELD, 0, between_pc(t)));
      void'(put(e, "O", 1 - t, KIND_STORE, 2'd3, kind == BETWEEN_LOST ? x : x + 64'd8, 0, 0));
      close_episode(e);
    endfunction

    function void build_between();
      nas_episode e;
      for (int t = 0; t < THREADS; t++)
        for (int r = 0; r < 2; r++) teach(t, between_pc(t), 1);

      // Training is switched off once L knows F, so that the SC's searches
      // cannot teach L to wait for the SC instead
      e = open_episode(-1, 1'b0);
      e.at["part"]         = longint'(PART_TEACH);
      e.at["training_off"] = 1;
      close_episode(e);
      for (int t = 0; t < THREADS; t++)
        for (int kind = 0; kind < BETWEEN_KINDS; kind++)
          for (int offset = BETWEEN_FIRST; offset <= BETWEEN_LAST; offset++)
            between_episode(t, kind, offset);
    endfunction

    function string atomic_name();
      return ep.variant == BETWEEN_AMO ? "AMO" : "SC";
    endfunction

    // L's first L1 request after its operand. The AMO's locked load goes to
    // the same word and is left out.
    function void watch_between_request(int t);
      nas_inst x;
      x = ep.op["L"].last_inst;
      if (ep.seen("L.first") || x == null || x.flushed || !x.op_sent || x.op_cycle >= cycle) return;
      for (int p = 0; p < PIPES; p++) begin
        int n;
        n = l1.ld_hist[p].size();
        if (n == 0 || l1.ld_hist[p][n-1].at != cycle || vif.l1ld_req_lock[p] === 1'b1) continue;
        if (int'(l1.ld_hist[p][n-1].thread) != t ||
            l1.ld_hist[p][n-1].word != {x.op.addr[55:3], 3'b000})
          continue;
        ep.at["L.first"] = cycle;
        return;
      end
    endfunction

    // The other thread's store is dispatched after the LR's request. Once
    // it has drained, F has been reported and the SC or AMO has its
    // operands, the commit of the thread is planned BETWEEN_LEAD cycles
    // ahead and L's operand is placed around it.
    function void watch_between();
      int t;
      int u;
      t = int'(ep.get("thread"));
      u = 1 - t;
      watch_between_request(t);
      case (ep.stage)
        0: if (ep.variant == BETWEEN_AMO || ep.seen("LR.wb")) begin
          rob.disp_limit[u] = ep.last[u];
          ep.stage = 1;
        end
        1: if (ep.seen("O.ack") && ep.seen("F.cmpl") && ep.seen({atomic_name(), ".addr"}) &&
               ep.seen({atomic_name(), ".data"}) && loads_accepted(t)) begin
          ep.at["commit_plan"] = cycle + longint'(BETWEEN_LEAD);
          release_addr(ep.op["L"], ep.get("commit_plan") + ep.get("offset"));
          ep.stage = 2;
        end
        2: if (cycle >= ep.get("commit_plan")) begin
          rob.hold_commit[t] = 1'b0;
          ep.stage = 3;
        end
        default: ;
      endcase
    endfunction

    // The cycle in which the SC or AMO executed: the SC's first acceptance
    // on the drain port, its report when it failed without being sent, and
    // the acceptance of the AMO's unlocking drain
    function longint atomic_exec();
      nas_atomic_inst a;
      a = rob.ai_of(ep.op[atomic_name()].last_inst);
      if (a == null) return NEVER;
      if (ep.variant == BETWEEN_AMO) return a.unlocked ? a.unlock_at : NEVER;
      if (a.sends != 0) return a.first_drain_cycle;
      return a.cmpl_done ? a.cmpl_cycle : NEVER;
    endfunction

    function void measure_between();
      nas_atomic_inst a;
      nas_inst        f;
      nas_inst        x;
      bit [63:0]      expected;
      string          what;
      string          kind;
      longint         exec;
      longint         sel;
      int             fwd_n;
      kind = pick(ep.variant, "held", "lost", "amo");
      a    = rob.ai_of(ep.op[atomic_name()].last_inst);
      f    = ep.op["F"].last_inst;
      x    = ep.op["L"].last_inst;
      what = $sformatf("episode %0d (%s, L's operand %0d cycles from the commit)", ep.index, kind,
                       ep.get("offset"));
      if (a == null || !a.committed || !x.committed || !f.committed) begin
        fail($sformatf("%s: the %s, F or L did not commit", what, atomic_name()));
        return;
      end

      // value the memory order gives L
      if (ep.variant == BETWEEN_AMO) expected = a.op.data;
      else if (a.sc_ok) expected = a.op.data;
      else expected = f.op.data;
      if (ep.variant == BETWEEN_HELD && !a.sc_ok)
        fail($sformatf("%s: %s failed although its reservation was held", what, a.describe()));
      if (ep.variant == BETWEEN_LOST && a.sc_ok)
        fail($sformatf("%s: %s succeeded although the other thread's store to its granule drained after the LR",
                       what, a.describe()));
      if (x.wb_data != expected) begin
        stats.bump({"between_", kind, "_wrong_value"});
        fail($sformatf("%s: L %s committed %h, expected %h from %s", what, x.describe(), x.wb_data,
                       expected, a.sc_ok || ep.variant == BETWEEN_AMO ? a.describe() : f.describe()));
      end

      // L's first select against the SC's or AMO's execution
      exec = atomic_exec();
      if (!ep.seen("L.first") || exec == NEVER) begin
        fail($sformatf("%s: L's first L1 request or the %s's execution was not seen", what,
                       atomic_name()));
        return;
      end
      sel   = ep.get("L.first") - 1;
      fwd_n = 0;
      for (int p = 0; p < PIPES; p++) fwd_n += forwards(p, ep.get("L.acc"), exec);
      count($sformatf("scenario_between_%s_select_%s", kind, offset_name(sel - exec)));
      if (x.wb_data != expected)
        stats.bump($sformatf("between_%s_wrong_value_select_%s", kind, offset_name(sel - exec)));
      if (fwd_n != 0) count({"scenario_between_", kind, "_forward_before_exec"});
      if (f.write_cycle > sel) count({"scenario_between_", kind, "_select_before_f_write"});
      if (ep.op["L"].named != 0) count({"scenario_between_", kind, "_load_named"});
      count({"scenario_between_", kind, "_checked"});
    endfunction

    // =========================================================================
    // SC searched in the select cycle of a walking load
    // =========================================================================
    // LR; S: sh; P: sd; SC: sc.d; L: lh. S and L cover the same halfword of
    // word W, the SC writes all of W, and P writes a word of other filter and
    // table buckets. L is taught distances 1 and 2, so P is its first and S
    // its second predicted store, and S is also its table candidate. The
    // thread's commits are held, so S stays undrained and the SC cannot
    // execute. Once S and P are reported, the SC's data and L's operand are
    // sent a planned number of cycles apart. L's FP compare finds P
    // completed at another word, so L walks and compares S in its second
    // slot. When the SC's pre-commit search is granted in L's select cycle,
    // its search reaches the port two cycles later, L's filter read counts S
    // alone, L forwards from S by the count of one, and the SC's search must
    // name L before it commits.
    function bit [63:0] select_pc(int t);
      return sit_pc(t, 11, 0);
    endfunction

    function bit [63:0] select_word(int t);
      return env.line_base(1'b0, t, 140);
    endfunction

    function bit [63:0] select_other_word(int t);
      return env.line_base(1'b0, t, 141) + 64'd8;
    endfunction

    // Checked against the bucket definitions, so that a wrong choice fails
    // rather than passes idly
    function void check_select_words(int t);
      bit [63:0] w;
      bit [63:0] y;
      w = select_word(t);
      y = select_other_word(t);
      if (filter_bucket(y) == filter_bucket(w) || table_bucket(y) == table_bucket(w))
        fail($sformatf("word %h of exempt_sc_search_select shares a bucket with %h", y, w));
    endfunction

    // A thread takes LQ entries of alternating parity, and the pipe serves
    // one parity. A load of another line in the first episode of odd rounds
    // shifts that alternation, so L is selected on the other pipe. It comes
    // after the LR, which executes at the head while the commits are held.
    function void select_episode(int t, int round, int offset);
      nas_episode   e;
      bit [63:0]    w;
      nas_op        s;
      nas_op        op;
      nas_atomic_op sc;
      e = open_episode(offset);
      w = select_word(t);
      e.at["part"]   = longint'(PART_SEARCH_SEL);
      e.at["offset"] = longint'(offset);
      e.at["thread"] = longint'(t);
      op = put(e, "LR", t, KIND_LR, 2'd3, w, 0, 0);
      void'(quiet_atomic(op, 4'd0));
      if (round % 2 == 1 && offset == SELECT_FIRST)
        void'(put(e, "X", t, KIND_LOAD, 2'd3, env.line_base(1'b0, t, 142), 0, 0));
      s = put(e, "S", t, KIND_STORE, 2'd1, w + 64'd2, 0, 0);
      void'(put(e, "P", t, KIND_STORE, 2'd3, select_other_word(t), 0, 0));
      op = put(e, "SC", t, KIND_SC, 2'd3, w, 0, WITHHELD);
      sc = quiet_atomic(op, 4'd0);

      // The SC's halfword differs from S's, so that the two values tell apart
      if (sc.data[31:16] == s.data[15:0]) begin
        sc.data[31:16] = ~sc.data[31:16];
        sc.operand     = sc.data;
      end
      void'(put(e, "L", t, KIND_LOAD, 2'd1, w + 64'd2, WITHHELD, 0, select_pc(t)));
      close_episode(e);
    endfunction

    function void build_select();
      nas_episode e;
      for (int t = 0; t < THREADS; t++) begin
        check_select_words(t);
        for (int r = 0; r < 2; r++) begin
          teach(t, select_pc(t), 2);
          teach(t, select_pc(t), 1);
        end
      end

      // Training is switched off, so that the SC's search cannot teach L to
      // predict the SC
      e = open_episode(-1, 1'b0);
      e.at["part"]         = longint'(PART_TEACH);
      e.at["training_off"] = 1;
      close_episode(e);
      for (int round = 0; round < SELECT_ROUNDS; round++)
        for (int t = 0; t < THREADS; t++)
          for (int offset = SELECT_FIRST; offset <= SELECT_LAST; offset++)
            select_episode(t, round, offset);
    endfunction

    // The SC's search on the port and L's first writeback are noted. Once
    // S and P are reported and the SC has its address, the SC's data is
    // planned SELECT_LEAD cycles ahead and L's operand offset from it. The
    // commits resume SELECT_HOLD cycles after the SC's data.
    function void watch_select();
      int        t;
      bit [63:0] w;
      nas_inst   x;
      t = int'(ep.get("thread"));
      w = select_word(t);
      x = ep.op["L"].last_inst;
      if (obs_psearch_valid === 1'b1 && int'(obs_psearch_thread) == t &&
          obs_psearch_word == w[55:3] && obs_psearch_mask == 8'hff)
        ep.mark("SC.search", cycle);
      if (x != null && x.wb_done && x.wb_cycle == cycle && !x.wb_trap && !ep.seen("L.wb1")) begin
        ep.at["L.wb1"]    = cycle;
        ep.at["L.pipe1"]  = longint'(x.wb_pipe);
        select_first_data = x.wb_data;
      end
      case (ep.stage)
        0: if (ep.seen("LR.wb") && ep.seen("S.cmpl") && ep.seen("P.cmpl") && ep.seen("SC.addr") &&
               loads_accepted(t)) begin
          ep.at["data_plan"] = cycle + longint'(SELECT_LEAD);
          release_data(ep.op["SC"], ep.get("data_plan"));
          release_addr(ep.op["L"], ep.get("data_plan") + ep.get("offset"));
          ep.stage = 1;
        end
        1: if (cycle >= ep.get("data_plan") + longint'(SELECT_HOLD)) begin
          rob.hold_commit[t] = 1'b0;
          ep.stage = 2;
        end
        default: ;
      endcase
    endfunction

    // Every L commits the SC's halfword. Where the SC's search was on the
    // port two cycles after L's first select, L must have walked, written
    // back S's halfword five cycles after that select and been named by an
    // ordering-flush request.
    function void measure_select();
      nas_atomic_inst a;
      nas_op          o;
      nas_inst        x;
      bit [63:0]      expected;
      bit [63:0]      forwarded;
      longint         sel;
      longint         search;
      int             t;
      int             p;
      string          what;
      t    = int'(ep.get("thread"));
      o    = ep.op["L"];
      x    = o.last_inst;
      a    = rob.ai_of(ep.op["SC"].last_inst);
      what = $sformatf("episode %0d (thread %0d, L's operand %0d cycles from the SC's data)",
                       ep.index, t, ep.get("offset"));
      if (a == null || !a.committed || x == null || !x.committed) begin
        fail($sformatf("%s: the SC or L did not commit", what));
        return;
      end
      if (!a.sc_ok) fail($sformatf("%s: %s failed although its reservation was held", what,
                                   a.describe()));
      expected = extend_value({48'h0, ep.op["SC"].data[31:16]}, 2'd1, o.sign);
      if (x.wb_data != expected) begin
        fail($sformatf("%s: L %s committed %h, expected %h from %s", what, x.describe(), x.wb_data,
                       expected, a.describe()));
        return;
      end
      if (!ep.seen("SC.search") || !ep.seen("L.req") || !ep.seen("L.wb1")) begin
        fail($sformatf("%s: the SC's pre-commit search, L's first L1 request or its first writeback was not seen",
                       what));
        return;
      end

      // The SC's grant against L's first select
      sel    = ep.get("L.req") - 1;
      search = ep.get("SC.search");
      count($sformatf("scenario_select_grant_%s", offset_name(search - 2 - sel)));
      if (search == sel + 2) begin
        p         = int'(ep.get("L.pipe1"));
        forwarded = extend_value({48'h0, ep.op["S"].data[15:0]}, 2'd1, o.sign);
        if (!rf.walk_at[p].exists(sel + 3) || ep.get("L.wb1") != sel + 5 ||
            select_first_data != forwarded) begin
          fail($sformatf("%s: L %s, selected in cycle %0d with the SC's search two cycles later, did not forward S's value %h in its second slot (first writeback %h in cycle %0d on pipe %0d, %0d second-store comparisons in cycle %0d)",
                         what, x.describe(), sel, forwarded, select_first_data, ep.get("L.wb1"),
                         p, walks(p, sel + 3, sel + 3), sel + 3));
          return;
        end
        if (o.named == 0) begin
          fail($sformatf("%s: L %s forwarded S's value past the SC and was named by no ordering-flush request",
                         what, x.describe()));
          return;
        end
        count($sformatf("scenario_select_search_in_select_t%0d", t));
        count($sformatf("scenario_select_search_in_select_pipe%0d", p));
      end
      count("scenario_select_checked");
    endfunction

    // =========================================================================
    // Wait hint beside a load stream of the other thread
    // =========================================================================
    // Thread A's load Y waits for the filter in every instance behind two
    // stores X and X2 of other words of its thread that share Y's filter
    // bucket, table bucket and partial tag. Y is taught the distances of
    // the two stores F0 and F1 just before it, which write words of other
    // partial tags, so F0 is its first and F1 its second predicted store.
    // X is then compared in Y's second slot, and X2, older than X, is the
    // store that Y's wait names: neither of Y's predicted stores, so every
    // instance leaves a hint. Thread B streams loads of its own words.
    function bit [52:0] word_address(bit [63:0] a);
      return a[55:3];
    endfunction

    function bit [6:0] filter_bucket(bit [63:0] a);
      bit [52:0] w;
      bit [62:0] padded;
      bit [6:0]  f;
      w      = word_address(a);
      padded = {10'h0, w};
      f      = 7'h0;
      for (int i = 0; i < 9; i++) f ^= padded[7*i+:7];
      return f;
    endfunction

    function bit [4:0] table_bucket(bit [63:0] a);
      bit [6:0] f;
      f = filter_bucket(a);
      return f[4:0] ^ {3'b000, f[6:5]};
    endfunction

    function bit [15:0] partial_tag(bit [63:0] a);
      bit [52:0] w;
      w = word_address(a);
      return w[20:5] ^ w[36:21] ^ w[52:37];
    endfunction

    function bit [63:0] fair_pc(int t);
      return sit_pc(t, 9, 0);
    endfunction

    function bit [63:0] fair_load_word(int t);
      return env.line_base(1'b0, t, 200);
    endfunction

    // X flips word-address bits 5, 12, 21 and 28, X2 bits 6, 13, 22 and 29:
    // each filter slice bit and each tag bit twice, so the filter bucket and
    // the partial tag stay Y's
    function bit [63:0] fair_store_word(int t, int k);
      bit [63:0] y;
      y = fair_load_word(t);
      case (k)
        0:       return y ^ (64'd1 << 8) ^ (64'd1 << 15) ^ (64'd1 << 24) ^ (64'd1 << 31);
        1:       return y ^ (64'd1 << 9) ^ (64'd1 << 16) ^ (64'd1 << 25) ^ (64'd1 << 32);
        2:       return y + 64'h200;
        default: return y + 64'h100;
      endcase
    endfunction

    // The address choice is checked against the bucket and partial-tag
    // definitions, so that a wrong choice fails rather than passes idly.
    function void check_fair_words(int t);
      bit [63:0] y;
      y = fair_load_word(t);
      for (int k = 0; k < 4; k++) begin
        bit [63:0] s;
        bit        same;
        s    = fair_store_word(t, k);
        same = filter_bucket(s) == filter_bucket(y) && table_bucket(s) == table_bucket(y) &&
               partial_tag(s) == partial_tag(y) && s[55:3] != y[55:3];
        if ((k < 2) != same || (k >= 2 && partial_tag(s) == partial_tag(y)))
          fail($sformatf("store word %h of hint_fairness (k %0d) does not meet its bucket and partial tag relation to %h",
                         s, k, y));
      end
    endfunction

    function void build_fairness();
      for (int t = 0; t < THREADS; t++) begin
        check_fair_words(t);
        for (int r = 0; r < 2; r++) begin
          teach(t, fair_pc(t), 1);
          teach(t, fair_pc(t), 0);
        end
      end
    endfunction

    function nas_op fair_put(int t, bit [2:0] kind, bit [63:0] addr, bit [63:0] pc, int delay);
      nas_op op;
      op = env.add(t, kind, 2'd3, 1'b0, addr, rand64(), pc, 1);
      op.op_delay   = delay;
      op.data_delay = 0;
      return op;
    endfunction

    function void add_stream(int t, int n);
      for (int i = 0; i < n; i++) begin
        stream_next[t]++;
        void'(fair_put(t, KIND_LOAD, env.line_base(1'b0, t, 300 + (stream_next[t] / 8) % 128) +
                                     64'(stream_next[t] % 8) * 8,
                       env.pc_base[t] + 64'h5_0000 + 64'(i % STREAM_BODY) * 4, 0));
      end
    endfunction

    // One instance of A's loop: X2, X, F1, F0, Y
    function void add_instance(int a);
      inst_store.delete();
      for (int k = 0; k < 4; k++)
        inst_store.push_back(fair_put(a, KIND_STORE, fair_store_word(a, k),
                                      env.pc_base[a] + 64'h6_0000 + 64'(k) * 4, 0));
      inst_load  = fair_put(a, KIND_LOAD, fair_load_word(a), fair_pc(a), WITHHELD);
      inst_stage = 1;
      l1.dr_hold = 1'b1;
    endfunction

    // Y's operand follows the reports of the instance's stores. The drain
    // port opens FAIR_DRAIN_AFTER cycles after Y's first L1 request, later
    // than a writeback without a wait would come.
    function void run_instance(int a);
      nas_inst y;
      y = inst_load.last_inst;
      case (inst_stage)
        1: begin
          if (y == null || y.flushed) return;
          foreach (inst_store[k])
            if (inst_store[k].last_inst == null || !inst_store[k].last_inst.cmpl_done) return;
          release_addr(inst_load, cycle + 1);
          inst_stage = 2;
        end
        2: if (y.op_sent && y.op_cycle < cycle) begin
          for (int p = 0; p < PIPES; p++) begin
            int n;
            n = l1.ld_hist[p].size();
            if (n == 0 || l1.ld_hist[p][n-1].at != cycle) continue;
            if (int'(l1.ld_hist[p][n-1].thread) != a ||
                l1.ld_hist[p][n-1].word != {y.op.addr[55:3], 3'b000})
              continue;
            inst_request    = cycle;
            inst_drain_open = cycle + longint'(FAIR_DRAIN_AFTER);
            inst_stage      = 3;
          end
        end
        3: if (cycle >= inst_drain_open) begin
          l1.dr_hold = 1'b0;
          inst_stage = 4;
        end
        4: if (y.committed) begin
          instances[a]++;
          if (y.wb_cycle > inst_drain_open) begin
            waited[a]++;
            stats.bump("scenario_fair_load_waited");
          end
          inst_stage = 0;
        end
        default: ;
      endcase
    endfunction

    function void count_stream(int b);
      for (int s = 0; s < SLOTS; s++)
        if (rob.drv_cmt[s] != null && rob.drv_cmt[s].committed &&
            rob.drv_cmt[s].commit_cycle == cycle && rob.drv_cmt[s].op.thread == b &&
            rob.drv_cmt[s].is_load()) begin
          loads_done++;
          window_end = cycle;
        end
      if (vif.disp_ready[b] !== 1'b1) ready_low++;
    endfunction

    function bit quiet();
      for (int t = 0; t < THREADS; t++)
        if (!rob.thread_done(t) || !l1.drained(t) || rob.answer_wait[t]) return 1'b0;
      return l1.idle();
    endfunction

    // Each pass runs B's stream alone, then again beside A's loop, which
    // goes on until B's stream has committed.
    function void fair_sample();
      int a;
      int b;
      a = pass;
      b = 1 - pass;
      case (fair_stage)
        0: if (quiet()) begin
          add_stream(b, STREAM_LOADS);
          window_start = cycle;
          loads_done   = 0;
          ready_low    = 0;
          fair_stage   = 1;
        end
        1: begin
          count_stream(b);
          if (rob.thread_done(b)) begin
            solo_rate[b]      = real'(loads_done) / real'(window_end - window_start);
            solo_ready_low[b] = ready_low;
            fair_stage        = 2;
          end
        end
        2: if (quiet()) begin
          add_stream(b, STREAM_LOADS);
          add_instance(a);
          inst_stop    = 1'b0;
          window_start = cycle;
          loads_done   = 0;
          ready_low    = 0;
          fair_stage   = 3;
        end
        3: begin
          count_stream(b);
          if (!inst_stop && rob.thread_done(b)) begin
            shared_rate[b]      = real'(loads_done) / real'(window_end - window_start);
            shared_ready_low[b] = ready_low;
            measured[b]         = 1'b1;
            inst_stop           = 1'b1;
          end
          run_instance(a);
          if (inst_stage == 0) begin
            if (!inst_stop) add_instance(a);
            else fair_stage = 4;
          end
        end
        4: if (quiet()) begin
          pass++;
          fair_stage = 0;
          if (pass == THREADS) finished = 1'b1;
        end
        default: ;
      endcase
    endfunction

    // =========================================================================
    // Forward from the FP1 store after four younger ways
    // =========================================================================
    // S1 writes L's word W, E1 to E4 write other words of W's table bucket
    // with other partial tags and filter buckets, and SX writes a word of
    // another table bucket. L is taught distances 0 and 5, so SX is its FP
    // and S1 its FP1. The four younger ways push S1 out of its bucket, no way
    // qualifies, and L compares S1 in its second slot without a hint.
    function bit [63:0] evict_pc(int t);
      return sit_pc(t, 10, 0);
    endfunction

    function bit [63:0] evict_word(int t, int round);
      return env.line_base(1'b0, t, 240 + round);
    endfunction

    // Each E word flips filter bits 0 and 5, 1 and 6, or all four, through
    // word-address bits 0, 1, 5, 6, 7 and 12. That moves the filter bucket
    // and keeps the table bucket, and each flip set holds a partial-tag bit
    // (5 to 7). SX flips filter bit 0 alone, which moves the table bucket.
    function bit [63:0] evict_store_word(bit [63:0] w, int k);
      case (k)
        0:       return w ^ (64'd1 << 3) ^ (64'd1 << 8);
        1:       return w ^ (64'd1 << 4) ^ (64'd1 << 9);
        2:       return w ^ (64'd1 << 3) ^ (64'd1 << 4) ^ (64'd1 << 8) ^ (64'd1 << 9);
        3:       return w ^ (64'd1 << 10) ^ (64'd1 << 15);
        default: return w ^ (64'd1 << 3);
      endcase
    endfunction

    // Checked against the bucket and partial-tag definitions before the run,
    // so that a wrong choice fails rather than passes idly
    function void check_evict_words(bit [63:0] w);
      bit [52:0] seen_words[$];
      seen_words.push_back(word_address(w));
      for (int k = 0; k <= EVICT_WAYS; k++) begin
        bit [63:0] s;
        bit        way;
        bit        ok;
        s   = evict_store_word(w, k);
        way = k < EVICT_WAYS;
        ok  = filter_bucket(s) != filter_bucket(w) && (table_bucket(s) == table_bucket(w)) == way &&
              (partial_tag(s) != partial_tag(w) || !way) && !(word_address(s) inside {seen_words});
        if (!ok)
          fail($sformatf("store word %h of fp1_forward_evicted (k %0d) does not meet its bucket and partial tag relation to %h",
                         s, k, w));
        seen_words.push_back(word_address(s));
      end
    endfunction

    // Loads of another line before L move it between LQ entries, and so
    // between the pipes.
    function void evict_episode(int t, int round);
      nas_episode e;
      bit [63:0]  w;
      e = open_episode(round % 4);
      w = evict_word(t, round);
      e.at["part"]  = longint'(PART_EVICT);
      e.at["round"] = longint'(round);
      check_evict_words(w);
      for (int k = 0; k < round % 4; k++)
        void'(put(e, $sformatf("X%0d", k), t, KIND_LOAD, 2'd3,
                  env.line_base(1'b0, t, 236) + 64'(8 * k), 0, 0));
      void'(put(e, "S1", t, KIND_STORE, 2'd3, w, 0, 0));
      for (int k = 0; k < EVICT_WAYS; k++)
        void'(put(e, $sformatf("E%0d", k + 1), t, KIND_STORE, 2'd3, evict_store_word(w, k), 0, 0));
      void'(put(e, "SX", t, KIND_STORE, 2'd3, evict_store_word(w, EVICT_WAYS), 0, 0));
      void'(put(e, "L", t, KIND_LOAD, 2'd3, w, WITHHELD, 0, evict_pc(t)));
      close_episode(e);
    endfunction

    function void build_evict();
      for (int t = 0; t < THREADS; t++)
        for (int r = 0; r < 2; r++) begin
          teach(t, evict_pc(t), 0);
          teach(t, evict_pc(t), EVICT_WAYS + 1);
        end
      for (int round = 0; round < EVICT_ROUNDS; round++)
        for (int t = 0; t < THREADS; t++) evict_episode(t, round);
    endfunction

    // L takes S1's value five cycles after its first select, with one
    // second-store comparison, no comparison by address and no ordering
    // flush.
    function void measure_evict();
      nas_op   o;
      nas_inst x;
      longint  s;
      longint  w;
      int      p;
      int      walk_n;
      int      hint_n;
      string   tag;
      o   = ep.op["L"];
      x   = o.last_inst;
      tag = $sformatf("episode %0d (FP1 store out of the table, round %0d) load %s", ep.index,
                      ep.get("round"), x.describe());
      count("scenario_evict_checked");
      if (o.named != 0) begin
        fail($sformatf("%s was named by an ordering flush", tag));
        return;
      end
      if (!x.wb_done || x.wb_trap || !ep.seen("L.sel") || !ep.seen("L.req")) begin
        fail($sformatf("%s has no measured execution", tag));
        return;
      end
      foreach (ep.op[name])
        if (ep.op[name].kind == KIND_STORE && ep.get({name, ".cmpl"}) >= ep.get("L.req")) begin
          fail($sformatf("%s: store %s was not reported before the load's L1 request", tag,
                         ep.op[name].last_inst.describe()));
          return;
        end
      s      = ep.get("L.sel");
      w      = ep.get("L.wbx");
      p      = int'(ep.get("L.pipe"));
      walk_n = walks(p, s + 2, w - 1);
      hint_n = hints(p, s + 2, w - 1);
      if (s != ep.get("L.req") - 1) begin
        fail($sformatf("%s did not write back from its first select (L1 request in cycle %0d) and executed again from a select in cycle %0d",
                       tag, ep.get("L.req"), s));
        return;
      end
      if (!x.forwarded || x.wb_data != ep.op["S1"].data) begin
        fail($sformatf("%s wrote back %h (forwarded %0d), expected S1's value %h", tag, x.wb_data,
                       x.forwarded, ep.op["S1"].data));
        return;
      end
      if (forwards(p, s + 1, w) == 0)
        fail($sformatf("%s: no ldp_fwd_event on pipe %0d between its select in cycle %0d and its writeback",
                       tag, p, s));
      if (rf.sel_at[p].exists(s + 1))
        fail($sformatf("%s: pipe %0d selected a load in the cycle after its select", tag, p));
      if (w - s != 5 || walk_n != 1 || hint_n != 0) begin
        fail($sformatf("%s forwarded %0d cycles after its select with %0d second-store comparisons and %0d by address (specified 5 after one, none by address)",
                       tag, w - s, walk_n, hint_n));
        return;
      end
      count($sformatf("scenario_evict_forward_thread_%0d", o.thread));
      count($sformatf("scenario_evict_forward_pipe_%0d", p));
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
      pc_next   = 64'h0000_0000_8058_0000;
      case (test)
        "frame_word_four_stores":  build_frame();
        "exempt_sc_between":       build_between();
        "exempt_sc_search_select": build_select();
        "hint_fairness":           build_fairness();
        "fp1_forward_evicted":     build_evict();
        default: fail($sformatf("no script for %s", test));
      endcase
      for (int t = 0; t < THREADS; t++) rob.disp_limit[t] = 0;
      episodes_over = 1'b0;
      pass          = 0;
      fair_stage    = 0;
      inst_stage    = 0;
      for (int t = 0; t < THREADS; t++) begin
        measured[t]    = 1'b0;
        instances[t]   = 0;
        waited[t]      = 0;
        stream_next[t] = 0;
      end
    endfunction

    // After its episodes, hint_fairness goes on with the two streams.
    function void next_episode();
      super.next_episode();
      if (finished && test == "hint_fairness" && !episodes_over) begin
        episodes_over = 1'b1;
        finished      = 1'b0;
      end
      if (ep == null) return;
      if (ep.seen("training_off")) begin
        pre_op          = regs.write(REG_CONTROL, 64'h0);
        env.exp_control = 64'h0;
      end
    endfunction

    function void open_sit();
      int t;
      t = load_thread();
      for (int u = 0; u < THREADS; u++) begin
        rob.disp_limit[u] = ep.last[u];
        rob.disp_max[u]   = SLOTS;
      end
      ep.at["open"] = cycle;
      case (part())
        PART_FRAME: l1.dr_hold = 1'b1;
        PART_EVICT: l1.dr_hold = 1'b1;
        PART_SC_BETWEEN: begin
          rob.hold_commit[t]     = 1'b1;
          rob.disp_limit[1 - t]  = ep.first[1 - t];
        end
        PART_SEARCH_SEL: rob.hold_commit[t] = 1'b1;
        default: ;
      endcase
    endfunction

    function void sample();
      if (finished) return;
      if (episodes_over) begin
        fair_sample();
        return;
      end
      if (!started) begin
        if (!regs.idle() || env.checks.size() != 0) return;
        started = 1'b1;
        next_episode();
        return;
      end
      if (ep == null) return;
      if (!ep.seen("open")) begin
        if (pre_op != null && !pre_op.done) return;
        open_sit();
      end
      watch_ops();
      watch_requests();
      watch_writebacks();
      case (part())
        PART_FRAME:      watch_frame();
        PART_SC_BETWEEN: watch_between();
        PART_SEARCH_SEL: watch_select();
        PART_EVICT:      watch_loads_after_stores();
        default: ;
      endcase
      if (!episode_done()) return;
      measure();
      next_episode();
    endfunction

    function void measure();
      case (part())
        PART_FRAME:      if (ep.test_case) measure_frame();
        PART_SC_BETWEEN: measure_between();
        PART_SEARCH_SEL: measure_select();
        PART_EVICT:      if (ep.test_case) measure_evict();
        default: ;
      endcase
    endfunction

    function void requirements();
      int taught_n;
      int untaught_n;
      int offsets_n;
      int select_n;
      taught_n   = THREADS * FRAME_ORDERS * (FRAME_ROUNDS - FRAME_WARM);
      untaught_n = THREADS * (UNTAUGHT_ROUNDS - UNTAUGHT_WARM);
      offsets_n  = THREADS * (BETWEEN_LAST - BETWEEN_FIRST + 1);
      select_n   = SELECT_ROUNDS * THREADS * (SELECT_LAST - SELECT_FIRST + 1);
      if (!finished) fail($sformatf("%0d of %0d episodes ran", cur < 0 ? 0 : cur, eps.size()));
      case (test)
        "frame_word_four_stores": begin
          $display("FRAME  %s: %0d episodes, %0d taught and %0d untaught rounds checked, %0d drain ports opened by the limit",
                   test, eps.size(), stats.get("scenario_frame_checked_taught"),
                   stats.get("scenario_frame_checked_untaught"),
                   stats.get("scenario_frame_drain_opened_by_limit"));
          env.need("scenario_frame_checked_taught", longint'(taught_n));
          env.need("scenario_frame_checked_untaught", longint'(untaught_n));
          for (int way = 0; way < FIELDS; way++) begin
            env.need($sformatf("scenario_frame_forward_taught_way%0d", way), longint'(taught_n));
            env.need($sformatf("scenario_frame_forward_untaught_way%0d", way),
                     longint'(untaught_n));
          end
        end
        "exempt_sc_between": begin
          $display("BETWEEN %s: %0d episodes, loads selected before F reached the L1: held %0d, lost %0d; loads forwarded from F before the atomic executed: held %0d, lost %0d, amo %0d",
                   test, eps.size(), stats.get("scenario_between_held_select_before_f_write"),
                   stats.get("scenario_between_lost_select_before_f_write"),
                   stats.get("scenario_between_held_forward_before_exec"),
                   stats.get("scenario_between_lost_forward_before_exec"),
                   stats.get("scenario_between_amo_forward_before_exec"));
          for (int kind = 0; kind < BETWEEN_KINDS; kind++)
            env.need({"scenario_between_", pick(kind, "held", "lost", "amo"), "_checked"},
                     longint'(offsets_n));

          // A load younger than an AMO is not selected before its unlocking
          // drain, so only the SC kinds are swept around the execution
          for (int kind = 0; kind < BETWEEN_AMO; kind++) begin
            string name;
            name = pick(kind, "held", "lost");
            env.need({"scenario_between_", name, "_select_before_f_write"}, 4);
            for (longint d = longint'(BETWEEN_NEED_LO); d <= longint'(BETWEEN_NEED_HI); d++)
              env.need($sformatf("scenario_between_%s_select_%s", name, offset_name(d)), 1);
          end
        end
        "exempt_sc_search_select": begin
          $display("SEARCHSEL %s: %0d episodes, %0d checked, SC granted in L's select cycle: thread 0 %0d, thread 1 %0d, pipe 0 %0d, pipe 1 %0d",
                   test, eps.size(), stats.get("scenario_select_checked"),
                   stats.get("scenario_select_search_in_select_t0"),
                   stats.get("scenario_select_search_in_select_t1"),
                   stats.get("scenario_select_search_in_select_pipe0"),
                   stats.get("scenario_select_search_in_select_pipe1"));
          env.need("scenario_select_checked", longint'(select_n));
          for (int t = 0; t < THREADS; t++)
            env.need($sformatf("scenario_select_search_in_select_t%0d", t), 1);
          for (int p = 0; p < PIPES; p++)
            env.need($sformatf("scenario_select_search_in_select_pipe%0d", p), 1);
        end
        "fp1_forward_evicted": begin
          $display("EVICT  %s: %0d episodes, %0d of %0d loads forwarded from the FP1 store out of the table (thread 0 %0d, thread 1 %0d, pipe 0 %0d, pipe 1 %0d)",
                   test, eps.size(),
                   stats.get("scenario_evict_forward_thread_0") + stats.get("scenario_evict_forward_thread_1"),
                   stats.get("scenario_evict_checked"), stats.get("scenario_evict_forward_thread_0"),
                   stats.get("scenario_evict_forward_thread_1"), stats.get("scenario_evict_forward_pipe_0"),
                   stats.get("scenario_evict_forward_pipe_1"));
          env.need("scenario_evict_checked", longint'(THREADS * EVICT_ROUNDS));
          for (int t = 0; t < THREADS; t++)
            env.need($sformatf("scenario_evict_forward_thread_%0d", t), longint'(EVICT_ROUNDS));
          for (int p = 0; p < PIPES; p++) env.need($sformatf("scenario_evict_forward_pipe_%0d", p), 1);
        end
        "hint_fairness": begin
          for (int b = 0; b < THREADS; b++) begin
            real ratio;
            if (!measured[b]) begin
              fail($sformatf("committed-load rate of thread %0d not measured", b));
              continue;
            end
            ratio = 100.0 * shared_rate[b] / solo_rate[b];
            $display("HINTFAIR thread %0d committed loads per cycle alone %0.3f, beside thread %0d's waiting load %0.3f, ratio %0.1f%% (target at least 85%%); disp_ready low %0d and %0d cycles; thread %0d ran %0d instances, %0d waited for the filter",
                     b, solo_rate[b], 1 - b, shared_rate[b], ratio, solo_ready_low[b],
                     shared_ready_low[b], 1 - b, instances[1-b], waited[1-b]);
            if (ratio < 85.0)
              fail($sformatf("thread %0d keeps %0.1f%% of its committed-load rate beside the other thread's waiting load, below 85%%",
                             b, ratio));
            if (instances[1-b] < FAIR_NEED || waited[1-b] * 10 < instances[1-b] * 9)
              fail($sformatf("thread %0d's load waited for the filter in %0d of %0d instances, needs %0d instances and 90%%",
                             1 - b, waited[1-b], instances[1-b], FAIR_NEED));
          end
        end
        default: ;
      endcase
    endfunction
  endclass
