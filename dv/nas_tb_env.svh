// =============================================================================
// nas_tb_env.svh : test environment, reset, programs and test scripts
// =============================================================================

  typedef class nas_directed;
  typedef class nas_atomics;
  typedef class nas_threads;
  typedef class nas_walk;
  typedef class nas_model_cases;
  typedef class nas_hint;
  typedef class nas_cover_cases;
  typedef class nas_sit;
  typedef class nas_filter;

  class nas_reg_check;
    nas_reg_op op;
    bit [63:0] mask;
    bit [63:0] value;
    string     what;
  endclass

  class nas_env;
    virtual nas_lsu_if vif;
    nas_knobs          knobs;
    nas_stats          stats;
    nas_l1             l1;
    nas_ref            rf;
    nas_rob            rob;
    nas_regs           regs;
    nas_directed       dir;
    nas_atomics        atom;
    nas_threads        thr;

    string             test;
    bit                directed;
    bit                threads_test;
    nas_walk           walk;
    bit                walk_test;
    bit                atomic;
    nas_model_cases    cases;
    nas_hint           hint;
    bit                hint_test;
    bit                cases_test;
    nas_cover_cases    cover_cases;
    bit                cover_cases_test;
    nas_sit            sit;
    bit                sit_test;
    nas_filter         filt;
    bit                filt_test;
    int                seed;
    bit                finished;

    // reset
    bit                in_reset;
    int                rel_edges;
    longint            release_at;
    longint            assert_at[$];
    longint            assert_len[$];

    // observation points since reset
    longint            ev_sq_cmp[PIPES];
    longint            ev_fwd;

    // test flow
    int                phase;
    longint            phase_at;
    longint            stable_since;
    int                end_state;
    longint            end_at;
    int                probe_stage;
    bit                probe_enable;
    longint            max_cycles;
    longint            watchdog;
    nas_reg_check      checks[$];
    nas_reg_op         sweep[$];
    bit [63:0]         exp_control;
    bit [63:0]         exp_interval;
    bit                interval_touched;
    int                first_fwd_pair;

    // replay of a reference trace
    string             trace_name;
    int                trace_loads;

    // program generation
    bit [63:0]         pc_base[THREADS];
    int                block_no[THREADS];
    nas_op             recent_st[THREADS][$];

    function new(virtual nas_lsu_if v);
      vif   = v;
      knobs = new();
      stats = new();
      l1    = new(v, knobs, stats);
      rf    = new(l1, stats);
      rob   = new(v, knobs, stats, l1, rf);
      rf.rob = rob;
      regs  = new(v, knobs, stats);
      dir   = new(this);
      atom  = new(this);
      thr   = new(this);
      walk  = new(this);
      cases = new(this);
      hint  = new(this);
      cover_cases = new(this);
      sit   = new(this);
      filt  = new(this);
    endfunction

    // =========================================================================
    // Start
    // =========================================================================
    function void start();
      if (!$value$plusargs("test=%s", test)) test = "rand_mix";
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      trace      = $test$plusargs("trace");
      keep_going = $test$plusargs("keep_going");
      void'($urandom(seed));
      $display("TEST %s seed %0d", test, seed);
      cycle          = 0;
      max_cycles     = 200000;
      watchdog       = 3000;
      probe_enable   = 1'b0;
      exp_control    = 64'h1;
      exp_interval   = 64'h0;
      first_fwd_pair = -1;
      pc_base[0]     = 64'h0000_0000_8000_0000;
      pc_base[1]     = 64'h0000_0000_8040_0000;
      vif.rst_n      = 1'b1;
      release_at     = 4;
      in_reset       = 1'b0;
      drive_garbage();
      setup();
    endfunction

    // =========================================================================
    // Inputs during reset
    // =========================================================================
    function void drive_garbage();
      vif.disp_valid       = 2'($urandom());
      vif.disp_thread      = 2'($urandom());
      vif.disp_kind        = 6'($urandom());
      vif.disp_size        = 4'($urandom());
      vif.disp_signed      = 2'($urandom());
      vif.disp_pc          = {rand64(), rand64()};
      vif.disp_rob_tag     = 16'($urandom());
      vif.disp_amo_op      = 8'($urandom());
      vif.disp_aq          = 2'($urandom());
      vif.disp_rl          = 2'($urandom());
      vif.disp_fence_pred  = 8'($urandom());
      vif.disp_fence_succ  = 8'($urandom());
      vif.ldop_valid       = 2'($urandom());
      vif.ldop_lq_idx      = 12'($urandom());
      vif.ldop_thread      = 2'($urandom());
      vif.ldop_rob_tag     = 16'($urandom());
      vif.ldop_base        = {rand64(), rand64()};
      vif.ldop_imm         = 24'($urandom());
      vif.stop_valid       = 1'($urandom());
      vif.stop_sq_idx      = 6'($urandom());
      vif.stop_thread      = 1'($urandom());
      vif.stop_rob_tag     = 8'($urandom());
      vif.stop_base        = rand64();
      vif.stop_imm         = 12'($urandom());
      vif.stdata_valid     = 1'($urandom());
      vif.stdata_sq_idx    = 6'($urandom());
      vif.stdata_thread    = 1'($urandom());
      vif.stdata_rob_tag   = 8'($urandom());
      vif.stdata_data      = rand64();
      vif.head_valid       = 2'($urandom());
      vif.head_rob_tag     = 16'($urandom());
      vif.cmt_valid        = 2'($urandom());
      vif.cmt_thread       = 2'($urandom());
      vif.cmt_rob_tag      = 16'($urandom());
      vif.flush_valid      = 1'($urandom());
      vif.flush_thread     = 1'($urandom());
      vif.flush_rob_tag    = 8'($urandom());
      vif.ordf_ready       = 2'($urandom());
      vif.l1ld_resp_valid  = 2'($urandom());
      vif.l1ld_resp_status = 4'($urandom());
      vif.l1ld_resp_data   = {rand64(), rand64()};
      vif.l1ld_resp_mshr   = 8'($urandom());
      vif.l1fill_valid     = 1'($urandom());
      vif.l1fill_mshr      = 4'($urandom());
      vif.l1dr_req_ready   = 1'($urandom());
      vif.l1dr_resp_valid  = 1'($urandom());
      vif.l1dr_resp_status = 2'($urandom());
      vif.l1dr_resp_mshr   = 4'($urandom());
      vif.l1inv_valid      = 1'($urandom());
      vif.l1inv_line       = 50'({$urandom(), $urandom()});
      vif.reg_req_valid    = 1'($urandom());
      vif.reg_req_write    = 1'($urandom());
      vif.reg_req_addr     = 8'($urandom());
      vif.reg_req_wdata    = rand64();
    endfunction

    function void drive_idle();
      vif.disp_valid      = '0;
      vif.ldop_valid      = '0;
      vif.stop_valid      = 1'b0;
      vif.stdata_valid    = 1'b0;
      vif.cmt_valid       = '0;
      vif.flush_valid     = 1'b0;
      vif.ordf_ready      = '0;
      vif.l1ld_resp_valid = '0;
      vif.l1fill_valid    = 1'b0;
      vif.l1dr_req_ready  = 1'b0;
      vif.l1dr_resp_valid = 1'b0;
      vif.l1inv_valid     = 1'b0;
      vif.reg_req_valid   = 1'b0;
      vif.head_valid      = '0;
    endfunction

    function bit operating();
      return vif.rst_n === 1'b1 && rel_edges >= 3;
    endfunction

    // =========================================================================
    // Cycle phases
    // =========================================================================
    function void drive_early();
      cycle++;
      if (vif.rst_n !== 1'b1 && cycle == release_at) begin
        vif.rst_n = 1'b1;
        drive_garbage();
        return;
      end
      if (vif.rst_n !== 1'b1) begin
        drive_garbage();
        return;
      end
      if (!operating()) begin
        drive_idle();
        return;
      end
      rob.first_slot_thread0 = rel_edges == 3;
      script_early();
      l1.drive();
      rob.drive_dispatch();
      rob.drive_operands();
      regs.drive();
      rob.first_slot_thread0 = 1'b0;
    endfunction

    function void drive_late();
      if (!operating()) return;
      rob.drive_rob();
      if (assert_at.size() != 0 && assert_at[0] <= cycle) begin
        void'(assert_at.pop_front());
        release_at = cycle + assert_len.pop_front();
        vif.rst_n  = 1'b0;
        stats.bump("reset_in_traffic");
        note("reset asserted");
      end
    endfunction

    function void check_quiet(string when);
      if (vif.disp_ready !== 2'b00 || vif.disp_resp_valid !== 2'b00 || vif.wb_valid !== 2'b00 ||
          vif.cmpl_valid !== 1'b0 || vif.ordf_valid !== 2'b00 || vif.l1ld_req_valid !== 2'b00 ||
          vif.l1dr_req_valid !== 1'b0 || vif.reg_req_ready !== 1'b0 || vif.reg_resp_valid !== 1'b0)
        fail($sformatf("valid or ready output not low %s: ready %b resp %b wb %b cmpl %b ordf %b ld %b dr %b reg %b/%b",
                       when, vif.disp_ready, vif.disp_resp_valid, vif.wb_valid, vif.cmpl_valid,
                       vif.ordf_valid, vif.l1ld_req_valid, vif.l1dr_req_valid, vif.reg_req_ready,
                       vif.reg_resp_valid));
    endfunction

    function void enter_reset();
      in_reset  = 1'b1;
      rel_edges = 0;
      rob.reset();
      l1.reset_port_state();
      rf.reset();
      regs.reset();
      checks.delete();
      for (int p = 0; p < PIPES; p++) ev_sq_cmp[p] = 0;
      ev_fwd           = 0;
      exp_control      = 64'h1;
      exp_interval     = 64'h0;
      interval_touched = 1'b0;
      for (int t = 0; t < THREADS; t++) recent_st[t].delete();
    endfunction

    function void sample();
      if (vif.rst_n !== 1'b1) begin
        if (!in_reset) enter_reset();
        check_quiet("in reset");
        return;
      end
      if (in_reset) begin
        in_reset = 1'b0;
        after_reset();
      end
      rel_edges++;
      if (rel_edges <= 3) begin
        check_quiet($sformatf("before edge %0d after reset", rel_edges));
        end_cycle();
        return;
      end
      if (rel_edges == 4 && (vif.disp_ready !== 2'b11 || vif.reg_req_ready !== 1'b1))
        fail($sformatf("disp_ready %b and reg_req_ready %b in the third cycle after reset, expected high",
                       vif.disp_ready, vif.reg_req_ready));
      if ($isunknown({vif.disp_ready, vif.disp_resp_valid, vif.wb_valid, vif.cmpl_valid,
                      vif.ordf_valid, vif.l1ld_req_valid, vif.l1dr_req_valid, vif.reg_req_ready,
                      vif.reg_resp_valid, vif.obs_sq_cmp, vif.obs_fwd, vif.obs_sel}))
        fail("a valid or ready output or an observation point is unknown");

      for (int p = 0; p < PIPES; p++) begin
        ev_sq_cmp[p] += vif.obs_sq_cmp[p];
        ev_fwd       += vif.obs_fwd[p];
      end

      l1.sample_loads();
      rob.sample_writeback();
      rf.observe(vif.obs_sel, vif.obs_sq_cmp, vif.obs_fwd);
      rob.sample_completion();
      rob.sample_ordf();
      rob.check_reported_store();
      l1.sample_inval();
      l1.sample_drain();
      l1.sample_drain_resp();
      rob.sample_commit();
      l1.sample_fill();
      rob.sample_flush();
      rob.sample_dispatch();
      regs.sample();
      script_sample();
      progress();
      end_cycle();
    endfunction

    function void end_cycle();
      if (failed && !keep_going) finished = 1'b1;
      if (cycle >= max_cycles) begin
        fail($sformatf("cycle limit %0d reached", max_cycles));
        finished = 1'b1;
      end
    endfunction

    function void progress();
      longint last;
      bit     busy;
      last = rob.last_progress > l1.last_ack ? rob.last_progress : l1.last_ack;
      busy = 1'b0;
      for (int t = 0; t < THREADS; t++)
        if (!rob.thread_done(t) || !l1.drained(t)) busy = 1'b1;
      if (!busy) begin
        rob.last_progress = cycle;
        return;
      end
      if (cycle - last > watchdog)
        fail($sformatf("watchdog: no commit or drain for %0d cycles (thread 0 at %0d/%0d, thread 1 at %0d/%0d)",
                       watchdog, rob.disp_ptr[0], rob.prog[0].size(), rob.disp_ptr[1],
                       rob.prog[1].size()));
    endfunction

    // =========================================================================
    // Register checks
    // =========================================================================
    function void expect_read(bit [7:0] addr, bit [63:0] mask, bit [63:0] value, string what);
      nas_reg_check c;
      c       = new();
      c.op    = regs.read(addr);
      c.mask  = mask;
      c.value = value;
      c.what  = what;
      checks.push_back(c);
    endfunction

    function void run_checks();
      for (int i = checks.size() - 1; i >= 0; i--) begin
        if (!checks[i].op.done) continue;
        if ((checks[i].op.rdata & checks[i].mask) != (checks[i].value & checks[i].mask))
          fail($sformatf("register %h read %h, expected %h under mask %h (%s)", checks[i].op.addr,
                         checks[i].op.rdata, checks[i].value, checks[i].mask, checks[i].what));
        checks.delete(i);
      end
    endfunction

    // =========================================================================
    // Programs
    // =========================================================================
    function bit [63:0] line_base(bit shared, int t, int k);
      if (shared) return 64'h00A5_5A00_0000_1000 + 64'(k) * 64;
      return 64'h0031_4150_0002_0000 + 64'(t) * 64'h1_0000 + 64'(k) * 64;
    endfunction

    function bit [63:0] random_addr(int t, bit [1:0] size);
      bit        shared;
      int        k;
      bit [63:0] a;
      shared = pct(knobs.pct_shared);
      k      = $urandom_range((shared ? knobs.lines_shared : knobs.lines_private) - 1, 0);
      a      = line_base(shared, t, k) + 64'($urandom_range(63, 0));
      return a & ~((64'd1 << size) - 64'd1);
    endfunction

    function bit [63:0] trap_addr(bit [63:0] a, bit [1:0] size);
      if (size != 2'd0 && pct(60)) return a + 64'(draw(1, (1 << size) - 1));
      return a | (64'd1 << draw(56, 63));
    endfunction

    // Address of a load placed against an earlier store: the same bytes,
    // inside them, or around them.
    function bit [63:0] alias_addr(bit [63:0] st_addr, bit [1:0] st_size, output bit [1:0] size);
      int choice;
      choice = $urandom_range(2, 0);
      if (choice == 0) size = st_size;
      else if (choice == 1) size = 2'($urandom_range(st_size, 0));
      else size = 2'($urandom_range(3, st_size));
      if (size <= st_size)
        return st_addr + 64'($urandom_range((1 << st_size) / (1 << size) - 1, 0) << size);
      return st_addr & ~((64'd1 << size) - 64'd1);
    endfunction

    function bit [63:0] unique_data(int t, bit [63:0] addr, bit [1:0] size, bit [63:0] data);
      bit [63:0] mask;
      bit        clash;
      mask = (size == 2'd3) ? '1 : ((64'd1 << (8 << size)) - 64'd1);
      do begin
        clash = 1'b0;
        for (int i = 0; i < recent_st[t].size(); i++)
          if (recent_st[t][i].addr == addr && recent_st[t][i].size == size &&
              ((recent_st[t][i].data ^ data) & mask) == 64'h0)
            clash = 1'b1;
        if (clash) data = data + 64'd1;
      end while (clash);
      return data;
    endfunction

    function nas_op add(int t, bit [2:0] kind, bit [1:0] size, bit sign, bit [63:0] addr,
                        bit [63:0] data, bit [63:0] pc, int gap = 1);
      nas_op op;
      if (kind == KIND_STORE) data = unique_data(t, addr, size, data);
      op = rob.add_op(t, kind, size, sign, addr, data, pc, gap);
      if (kind == KIND_STORE) begin
        recent_st[t].push_back(op);
        if (recent_st[t].size() > 64) void'(recent_st[t].pop_front());
      end
      return op;
    endfunction

    function void gen_program(int t, int n);
      int limit;
      limit = rob.prog[t].size() + n;
      while (rob.prog[t].size() < limit) begin
        int        len;
        int        reps;
        bit [2:0]  kind[16];
        bit [1:0]  size[16];
        bit        sign[16];
        bit [63:0] addr[16];
        bit [63:0] pc[16];
        int        stores[$];
        len  = draw(knobs.body_min, knobs.body_max);
        reps = draw(knobs.repeat_min, knobs.repeat_max);
        block_no[t]++;
        for (int i = 0; i < len; i++) begin
          pc[i]   = (knobs.same_pcs ? pc_base[0] : pc_base[t]) + 64'(block_no[t] % 64) * 64 +
                    64'(i) * 4;
          sign[i] = 1'($urandom());
          size[i] = 2'($urandom());
          if (pct(knobs.pct_other)) kind[i] = 3'(draw(2, 5));
          else if (draw(1, knobs.pct_load + knobs.pct_store) <= knobs.pct_load)
            kind[i] = KIND_LOAD;
          else kind[i] = KIND_STORE;
          if (kind[i] == KIND_LOAD && stores.size() != 0 && pct(knobs.pct_alias)) begin
            int        j;
            bit [1:0]  sz;
            j       = stores[$urandom_range(stores.size() - 1, 0)];
            addr[i] = alias_addr(addr[j], size[j], sz);
            size[i] = sz;
          end else addr[i] = random_addr(t, size[i]);
          if (kind[i] == KIND_STORE) stores.push_back(i);
          if (kind[i] <= KIND_STORE && pct(knobs.pct_trap)) addr[i] = trap_addr(addr[i], size[i]);
        end
        for (int r = 0; r < reps && rob.prog[t].size() < limit; r++)
          for (int i = 0; i < len && rob.prog[t].size() < limit; i++)
            void'(add(t, kind[i], size[i], sign[i], addr[i], rand64(), pc[i],
                      draw(1, knobs.gap_max)));
      end
    endfunction

    // =========================================================================
    // Test setup
    // =========================================================================
    function void random_knobs();
      knobs.permille_flush = 10;
      knobs.pct_trap       = 3;
      knobs.pct_other      = 2;
      knobs.permille_inv   = 8;
      knobs.pct_remote     = 30;
      knobs.pct_inv_drain  = 20;
    endfunction

    function void setup();
      case (test)
        "load_hit", "load_miss": begin
          knobs.poll_sq_cmp   = 1'b0;
          knobs.pct_ld_replay = 0;
          knobs.pct_present   = test == "load_hit" ? 100 : 0;
          knobs.fill_delay_max = 12;
        end
        "fwd_warm", "partial_overlap", "data_before_addr": begin
          knobs.pct_ld_replay = 0;
          knobs.pct_present   = 100;
          knobs.pct_dr_retry  = 0;
          knobs.pct_commit    = 100;
        end
        "traps": begin
          knobs.pct_trap  = 25;
          knobs.pct_other = 10;
        end
        "flush_operands": begin
          knobs.pct_stale = 100;
        end
        "flush_dispatch": begin
          knobs.pct_disp       = 100;
          knobs.permille_flush = 150;
        end
        "queue_full": begin
          knobs.pct_disp         = 100;
          knobs.gap_max          = 1;
          knobs.poll_sq_cmp      = 1'b0;
        end
        "drain_retry": begin
          knobs.pct_load       = 40;
          knobs.pct_store      = 60;
          knobs.pct_present    = 40;
          knobs.pct_dr_retry   = 25;
          knobs.pct_dr_ready   = 60;
          knobs.permille_inv   = 40;
          knobs.pct_inv_drain  = 60;
          knobs.fill_delay_max = 30;
        end
        "reset_traffic": begin
          random_knobs();
        end
        "regs": begin
          knobs.poll_sq_cmp = 1'b0;
        end
        "rand_mix", "random_start": begin
          random_knobs();
          probe_enable = 1'b1;
        end
        "rand_stress": begin
          random_knobs();
          knobs.pct_dr_ready      = 40;
          knobs.pct_ld_replay     = 15;
          knobs.pct_present       = 40;
          knobs.permille_flush    = 30;
          knobs.pct_ordf_ready    = 40;
          knobs.answer_delay_max  = 8;
          knobs.ld_delay_max      = 20;
          knobs.st_addr_delay_max = 25;
          knobs.st_data_delay_max = 25;
          knobs.pct_disp          = 60;
          knobs.pct_commit        = 50;
          knobs.permille_inv      = 20;
          knobs.fill_delay_max    = 40;
          probe_enable            = 1'b1;
        end
        "rand_alias": begin
          random_knobs();
          knobs.pct_alias     = 75;
          knobs.lines_shared  = 2;
          knobs.lines_private = 2;
          knobs.same_pcs      = 1'b1;
          knobs.repeat_min    = 4;
          knobs.repeat_max    = 12;
          knobs.pct_present   = 90;
          probe_enable        = 1'b1;
        end
        "rand_coherence": begin
          random_knobs();
          knobs.pct_shared    = 85;
          knobs.lines_shared  = 3;
          knobs.permille_inv  = 40;
          knobs.pct_remote    = 60;
          knobs.pct_inv_drain = 30;
          probe_enable        = 1'b1;
        end
        default: begin
          if (dir.handles(test)) begin
            directed = 1'b1;
            dir.setup(test);
          end else if (atom.handles(test)) begin
            atomic = 1'b1;
            atom.setup(test);
          end else if (thr.handles(test)) begin
            threads_test = 1'b1;
            thr.setup(test);
          end else if (walk.handles(test)) begin
            walk_test = 1'b1;
            walk.setup(test);
          end else if (cases.handles(test)) begin
            cases_test = 1'b1;
            cases.setup(test);
          end else if (hint.handles(test)) begin
            hint_test = 1'b1;
            hint.setup(test);
          end else if (cover_cases.handles(test)) begin
            cover_cases_test = 1'b1;
            cover_cases.setup(test);
          end else if (sit.handles(test)) begin
            sit_test = 1'b1;
            sit.setup(test);
          end else if (filt.handles(test)) begin
            filt_test = 1'b1;
            filt.setup(test);
          end else if (test.len() > 7 && test.substr(0, 6) == "replay_") begin
            trace_name          = test.substr(7, test.len() - 1);
            knobs.ops[1]        = 0;
            knobs.pct_present   = 100;
            knobs.pct_dr_retry  = 0;
            knobs.permille_inv  = 0;
          end else fail($sformatf("unknown test %s", test));
        end
      endcase
      if (test == "reset_traffic") begin
        assert_at  = '{900, 2100, 3300};
        assert_len = '{3, 1, 5};
      end
    endfunction

    // Programs are built when the block leaves reset.
    function void after_reset();
      phase    = 0;
      phase_at = cycle;
      expect_read(REG_CONTROL, 64'h3, 64'h1, "CONTROL in the first cycle after reset");
      case (test)
        "load_hit", "load_miss":
          void'(add(0, KIND_LOAD, 2'd3, 1'b0, line_base(1'b0, 0, 1) + 64'd8, 0,
                    pc_base[0]));
        "fwd_warm", "partial_overlap", "data_before_addr": build_pairs();
        "traps": begin
          gen_program(0, 300);
          gen_program(1, 300);
          directed_traps(0);
          directed_traps(1);
        end
        "flush_operands": begin
          knobs.ld_delay_max = 4;
          for (int i = 0; i < 50; i++) begin
            bit [2:0] kind;
            bit [1:0] size;
            kind = (i % 5 == 4) ? KIND_STORE : KIND_LOAD;
            size = 2'($urandom());
            void'(add(0, kind, size, 1'($urandom()), random_addr(0, size), rand64(),
                      pc_base[0] + 64'(i) * 4));
          end
          gen_program(1, 120);
          rob.disp_limit[1] = 0;
          rob.withhold[0]   = 1'b1;
        end
        "queue_full": start_episode(0);
        "regs": begin
          for (int a = 8; a < 8'h50; a += 8) expect_read(8'(a), '1, 64'h0, "register after reset");
          for (int a = 'h50; a < 256; a += 8) expect_read(8'(a), '1, 64'h0, "undefined offset");
          void'(regs.write(REG_CONTROL, 64'h0));
          expect_read(REG_CONTROL, 64'h3, 64'h0, "training disabled");
          void'(regs.write(REG_CONTROL, 64'h3));
          expect_read(REG_CONTROL, 64'h3, 64'h1, "clear-now reads 0");
          void'(regs.write(REG_EPOCH_INTERVAL, 64'h1234_5678_9abc_def0));
          expect_read(REG_EPOCH_INTERVAL, 64'hffff_ffff, 64'h9abc_def0, "EPOCH_INTERVAL");
          void'(regs.write(REG_EPOCH_INTERVAL, 64'h0));
          exp_control = 64'h1;
        end
        default: begin
          if (directed) dir.build();
          else if (atomic) atom.build();
          else if (threads_test) thr.build();
          else if (walk_test) walk.build();
          else if (cases_test) cases.build();
          else if (hint_test) hint.build();
          else if (cover_cases_test) cover_cases.build();
          else if (sit_test) sit.build();
          else if (filt_test) filt.build();
          else if (trace_name != "") load_trace(trace_name);
          else for (int t = 0; t < THREADS; t++) gen_program(t, knobs.ops[t]);
          if (test == "rand_alias") begin
            void'(regs.write(REG_EPOCH_INTERVAL, 64'd700));
            exp_interval     = 64'd700;
            interval_touched = 1'b1;
          end
        end
      endcase
    endfunction

    // Thread 0 runs the trace in program order. Its data are kept as they
    // are, because the trace's load values come from them.
    function void load_trace(string name);
      string     path;
      string     line;
      int        fd;
      int        lineno;
      int        last_writer[bit [55:0]];
      int        pc_count[bit [63:0]];
      path = {"dv/tests/cases/", name, ".trace"};
      fd   = $fopen(path, "r");
      if (fd == 0) begin
        fail($sformatf("cannot open the reference trace %s", path));
        return;
      end
      lineno = 0;
      while ($fgets(line, fd) != 0) begin
        string     kind;
        bit [63:0] pc;
        bit [63:0] addr;
        bit [63:0] data;
        int        size;
        int        sign;
        nas_op     op;
        lineno++;
        if (line.len() < 2 || line.substr(0, 0) == "#") continue;
        if ($sscanf(line, "%s %h %d %d %h %h", kind, pc, size, sign, addr, data) != 6 ||
            !(kind == "L" || kind == "S") || size < 0 || size > 3) begin
          fail($sformatf("%s:%0d: unparsed line", path, lineno));
          break;
        end
        if (kind == "S") begin
          op = rob.add_op(0, KIND_STORE, 2'(size), 1'b0, addr, data, pc, draw(1, 2));
          for (int k = 0; k < (1 << size); k++) last_writer[addr[55:0]+56'(k)] = op.index;
        end else begin
          int w;
          op = rob.add_op(0, KIND_LOAD, 2'(size), 1'(sign), addr, 64'h0, pc, draw(1, 2));
          op.has_exp   = 1'b1;
          op.exp_value = data;
          w = -1;
          for (int k = 0; k < (1 << size); k++) begin
            int lw;
            lw = last_writer.exists(addr[55:0]+56'(k)) ? last_writer[addr[55:0]+56'(k)] : -1;
            if (k == 0) w = lw;
            else if (lw != w) w = -1;
          end
          op.writer = w;
          if (pc_count.exists(pc)) pc_count[pc]++;
          else pc_count[pc] = 1;
          op.warm = pc_count[pc] > 2;
          trace_loads++;
        end
      end
      $fclose(fd);
      if (rob.prog[0].size() == 0) fail($sformatf("the reference trace %s holds no op", path));
      note($sformatf("trace %s: %0d ops, %0d loads", path, rob.prog[0].size(), trace_loads));
    endfunction

    function void build_pairs();
      bit [63:0] a;
      a = line_base(1'b0, 0, 2);
      for (int i = 0; i < 24; i++) begin
        nas_op s;
        nas_op l;
        case (test)
          "fwd_warm": begin
            s = add(0, KIND_STORE, 2'd3, 1'b0, a, rand64(), 64'h8000_1000);
            l = add(0, KIND_LOAD, 2'd3, 1'b0, a, 0, 64'h8000_1004, 3);
            s.op_delay   = 12;
            s.data_delay = 4;
            l.op_delay   = 0;
          end
          "partial_overlap": begin
            s = add(0, KIND_STORE, 2'd2, 1'b0, a + ((i % 2 == 1) ? 64'd4 : 64'd0), rand64(), 64'h8000_2000);
            l = add(0, KIND_LOAD, 2'd3, 1'b0, a, 0, 64'h8000_2004, 2);
            s.op_delay   = (i < 12) ? 10 : 0;
            s.data_delay = 2;
            l.op_delay   = (i < 12) ? 0 : 6;
          end
          default: begin
            s = add(0, KIND_STORE, 2'($urandom_range(3, 0)), 1'b0, a, rand64(), 64'h8000_3000);
            l = add(0, KIND_LOAD, s.size, 1'($urandom()), a, 0, 64'h8000_3004);
            s.op_delay   = (i % 3 == 0) ? 15 : (i % 3 == 1) ? 0 : 6;
            s.data_delay = (i % 3 == 0) ? 0 : (i % 3 == 1) ? 15 : 6;
            l.op_delay   = 2;
          end
        endcase
      end
    endfunction

    function void directed_traps(int t);
      bit [63:0] a;
      for (int size = 1; size < 4; size++) begin
        a = line_base(1'b0, t, 3) + 64'd1;
        void'(add(t, KIND_LOAD, 2'(size), 1'b0, a, 0, pc_base[t] + 64'h800));
        void'(add(t, KIND_STORE, 2'(size), 1'b0, a + 64'd2, rand64(), pc_base[t] + 64'h804));
        void'(add(t, KIND_LOAD, 2'(size), 1'b0, line_base(1'b0, t, 3), 0, pc_base[t] + 64'h808));
      end
      for (int b = 56; b < 64; b++) begin
        a = line_base(1'b1, t, 0) | (64'd1 << b);
        void'(add(t, KIND_LOAD, 2'(b % 4), 1'b1, a, 0, pc_base[t] + 64'h810));
        void'(add(t, KIND_STORE, 2'(b % 4), 1'b0, a, rand64(), pc_base[t] + 64'h814));
      end
      // misaligned and out of range
      for (int size = 1; size < 4; size++) begin
        a = (line_base(1'b1, t, 0) + 64'd1) | (64'd1 << (57 + size));
        void'(add(t, KIND_LOAD, 2'(size), 1'b0, a, 0, pc_base[t] + 64'h818));
        void'(add(t, KIND_STORE, 2'(size), 1'b0, a, rand64(), pc_base[t] + 64'h81c));
      end
      for (int k = 2; k < 6; k++) void'(add(t, 3'(k), 2'd3, 1'b0, line_base(1'b0, t, 1), 0,
                                            pc_base[t] + 64'h820));
    endfunction

    // A thread's share of one queue, then two more ops of that kind.
    function void build_share(int t, bit load, int n);
      for (int i = 0; i < n + 2; i++)
        void'(add(t, load ? KIND_LOAD : KIND_STORE, 2'd3, 1'b0, random_addr(t, 2'd3), rand64(),
                  pc_base[t] + 64'(i) * 4));
    endfunction

    // Episodes: thread a takes its whole share of the LQ (then the SQ) and
    // thread b must still reach its guaranteed minimum, in both roles.
    function void start_episode(int ep);
      int a;
      a = ep % 2;
      build_share(a, ep < 2, ep < 2 ? LQ_THREAD_MAX : SQ_THREAD_MAX);
      rob.withhold[a]       = 1'b1;
      rob.disp_limit[a]     = 1 << 30;
      rob.disp_limit[1 - a] = rob.disp_ptr[1 - a];
      phase        = 4 * ep;
      phase_at     = cycle;
      stable_since = cycle;
    endfunction

    // =========================================================================
    // Test scripts
    // =========================================================================
    function void next_phase();
      phase++;
      phase_at     = cycle;
      stable_since = cycle;
    endfunction

    function bit holds(int t, int loads, int stores);
      return rob.count_live(t, KIND_LOAD) == loads && rob.count_live(t, KIND_STORE) == stores;
    endfunction

    function void script_early();
      if (directed) dir.early();
      if (atomic) atom.early();
      if (threads_test) thr.early();
      if (walk_test) walk.early();
      if (cases_test) cases.early();
      if (hint_test) hint.early();
      if (cover_cases_test) cover_cases.early();
      if (sit_test) sit.early();
      if (filt_test) filt.early();
      // A pair is dispatched once the one before it has left the ROB. The
      // pacing stops with the run, so the end-of-run sweep can fill the queues.
      case (test)
        "fwd_warm", "partial_overlap", "data_before_addr":
          rob.disp_limit[0] = (end_state != 0 || rob.rob[0].size() == 0 ||
                               rob.disp_ptr[0] % 2 == 1) ? (1 << 30) : 0;
        default: ;
      endcase
    endfunction

    function void script_sample();
      run_checks();
      if (directed) dir.sample();
      if (atomic) atom.sample();
      if (threads_test) thr.sample();
      if (walk_test) walk.sample();
      if (cases_test) cases.sample();
      if (hint_test) hint.sample();
      if (cover_cases_test) cover_cases.sample();
      if (sit_test) sit.sample();
      if (filt_test) filt.sample();
      case (test)
        "flush_operands": script_flush_operands();
        "queue_full": script_queue_full();
        "regs": script_regs();
        default: ;
      endcase
      if (test == "fwd_warm" && first_fwd_pair < 0 && rf.fwd_n != 0)
        first_fwd_pair = rob.disp_ptr[0] / 2;
      script_end();
    endfunction

    function void script_flush_operands();
      case (phase)
        0: if (rob.rob[0].size() == 50 && rob.acc_prev[0] == null && rob.acc_prev[1] == null &&
               cycle > phase_at + 4) begin
          rob.req_flush_thread = 0;
          rob.req_flush_tag    = rob.rob[0][0].op.tag;
          rob.spread_stale     = 1'b1;
          next_phase();
        end else if (cycle > phase_at + 400) begin
          fail("thread 0 did not dispatch its 50 ops");
          next_phase();
        end
        1: begin
          rob.withhold[0]   = 1'b0;
          rob.disp_limit[1] = 1 << 30;
          phase = 100;
        end
        default: ;
      endcase
    endfunction

    function void script_queue_full();
      int       ep;
      int       a;
      int       b;
      bit       load;
      bit [2:0] kind;
      int       full;
      int       least;
      if (phase >= 100) return;
      ep    = phase / 4;
      a     = ep % 2;
      b     = 1 - a;
      load  = ep < 2;
      kind  = load ? KIND_LOAD : KIND_STORE;
      full  = load ? LQ_THREAD_MAX : SQ_THREAD_MAX;
      least = load ? LQ_MIN : SQ_MIN;
      case (phase % 4)
        0: begin
          if (rob.count_live(a, kind) != full) stable_since = cycle;
          if (cycle - stable_since > 30) begin
            build_share(b, load, least);
            rob.withhold[b]   = 1'b1;
            rob.disp_limit[b] = rob.disp_ptr[b] + 8;
            next_phase();
          end else if (cycle - phase_at > 800) begin
            fail($sformatf("thread %0d holds %0d of its %0d %s entries, not its whole share", a,
                           rob.count_live(a, kind), full, load ? "LQ" : "SQ"));
            phase = 100;
          end
        end
        1: begin
          if (rob.count_live(b, kind) == 8) begin
            rob.disp_limit[a] = rob.disp_ptr[a];
            rob.disp_limit[b] = 1 << 30;
            next_phase();
          end else if (cycle - phase_at > 400) begin
            fail($sformatf("full thread %0d held back thread %0d (%0d %s entries)", a, b,
                           rob.count_live(b, kind), load ? "LQ" : "SQ"));
            phase = 100;
          end
        end
        2: begin
          if (rob.count_live(b, kind) != least) stable_since = cycle;
          if (cycle - stable_since > 30) begin
            stats.bump("minimum_reached");
            rob.release_operands(a);
            rob.release_operands(b);
            rob.disp_limit[a] = 1 << 30;
            next_phase();
          end else if (cycle - phase_at > 800) begin
            fail($sformatf("thread %0d holds %0d %s entries, not its minimum %0d, while thread %0d holds its whole share",
                           b, rob.count_live(b, kind), load ? "LQ" : "SQ", least, a));
            phase = 100;
          end
        end
        3: begin
          if (rob.thread_done(0) && rob.thread_done(1) && l1.drained(0) && l1.drained(1)) begin
            if (ep < 3) start_episode(ep + 1);
            else phase = 100;
          end
        end
        default: ;
      endcase
    endfunction

    function void script_regs();
      case (phase)
        0: if (regs.idle() && checks.size() == 0) begin
          gen_program(0, 150);
          gen_program(1, 150);
          next_phase();
        end
        1: if (rob.thread_done(0) && rob.thread_done(1) && regs.idle()) begin
          void'(regs.write(REG_EPOCH_INTERVAL, 64'd50));
          exp_interval = 64'd50;
          sweep.delete();
          sweep.push_back(regs.read(REG_EPOCH_COUNT));
          next_phase();
        end
        2: if (regs.idle() && cycle - phase_at >= 1000) begin
          sweep.push_back(regs.read(REG_EPOCH_COUNT));
          next_phase();
        end
        3: if (regs.idle()) begin
          longint span;
          longint delta;
          span  = sweep[1].at - sweep[0].at;
          delta = longint'(32'(sweep[1].rdata[31:0] - sweep[0].rdata[31:0]));
          $display("EPOCH  %0d predictor clears in %0d cycles at interval 50", delta, span);
          if (delta < span / 50 - 1 || delta > span / 50 + 1)
            fail($sformatf("EPOCH_COUNT rose by %0d in %0d cycles at interval 50", delta, span));
          void'(regs.write(REG_EPOCH_INTERVAL, 64'd0));
          exp_interval = 64'd0;
          phase = 100;
        end
        default: ;
      endcase
    endfunction

    // =========================================================================
    // End of test
    // =========================================================================
    function bit all_done();
      for (int t = 0; t < THREADS; t++)
        if (!rob.thread_done(t) || !l1.drained(t) || rob.answer_wait[t]) return 1'b0;
      if (!l1.idle() || !regs.idle() || checks.size() != 0) return 1'b0;
      if (assert_at.size() != 0) return 1'b0;
      if (test inside {"flush_operands", "queue_full", "regs"} && phase < 100) return 1'b0;
      if (directed && !dir.finished) return 1'b0;
      if (atomic && !atom.finished) return 1'b0;
      if (threads_test && !thr.finished) return 1'b0;
      if (walk_test && !walk.finished) return 1'b0;
      if (cases_test && !cases.finished) return 1'b0;
      if (hint_test && !hint.finished) return 1'b0;
      if (cover_cases_test && !cover_cases.finished) return 1'b0;
      if (sit_test && !sit.finished) return 1'b0;
      if (filt_test && !filt.finished) return 1'b0;
      return 1'b1;
    endfunction

    function void script_end();
      case (end_state)
        0: if (all_done()) begin
          knobs.poll_sq_cmp = 1'b0;
          end_state = 1;
          end_at    = cycle;
        end
        1: begin
          if (cycle - end_at > 20 && (vif.l1ld_req_valid !== 2'b00 || vif.l1dr_req_valid !== 1'b0 ||
                                      vif.ordf_valid !== 2'b00))
            fail("load, drain or ordering-flush request with no op left");
          if (cycle - end_at > 40) begin
            end_state    = probe_enable ? 2 : 5;
            probe_stage  = 0;
            phase_at     = cycle + 1;
            stable_since = cycle;
          end
        end
        2: probe();
        5: if (thr.sweep()) end_state = 3;
        3: if (regs.idle()) begin
          for (int a = 'h10; a < 'h50; a += 8) void'(regs.write(8'(a), rand64()));
          void'(regs.write(8'h58, rand64()));
          sweep.delete();
          for (int a = 0; a < 8'h50; a += 8) sweep.push_back(regs.read(8'(a)));
          sweep.push_back(regs.read(8'h58));
          sweep.push_back(regs.read(8'hf8));
          end_state = 4;
        end
        4: if (regs.idle()) begin
          evaluate();
          finished = 1'b1;
        end
        default: ;
      endcase
    endfunction

    // Each thread in turn fills its whole share of loads, then of stores,
    // which finds entries lost across the flushes of the run.
    function void probe();
      int t;
      int n;
      bit load;
      if (probe_stage >= 4) begin
        end_state = 5;
        return;
      end
      t    = probe_stage / 2;
      load = probe_stage % 2 == 0;
      n    = load ? LQ_THREAD_MAX : SQ_THREAD_MAX;
      if (cycle == phase_at) begin
        for (int i = 0; i < n + 2; i++) begin
          nas_op op;
          op = add(t, load ? KIND_LOAD : KIND_STORE, 2'd3, 1'b0, random_addr(t, 2'd3), rand64(),
                   pc_base[t] + 64'hc00 + 64'(i) * 4);
          op.probe = 1'b1;
        end
        rob.withhold[t]  = 1'b1;
        knobs.pct_disp   = 100;
        knobs.permille_flush = 0;
        stable_since     = cycle;
        return;
      end
      if (rob.count_live(t, load ? KIND_LOAD : KIND_STORE) != n) stable_since = cycle;
      if (cycle - stable_since > 30 && rob.acc_prev[0] == null && rob.acc_prev[1] == null) begin
        nas_inst first;
        first = null;
        for (int i = 0; i < rob.rob[t].size(); i++)
          if (rob.rob[t][i].op.probe && first == null) first = rob.rob[t][i];
        stats.bump("probe_full_share");
        rob.req_flush_thread         = t;
        rob.req_flush_tag            = first.op.tag;
        rob.truncate_on_flush[t]     = 1'b1;
        rob.withhold[t]              = 1'b0;
        probe_stage++;
        phase_at = cycle + 8;
      end else if (cycle - phase_at > 600) begin
        fail($sformatf("thread %0d holds only %0d of its %0d %s entries after the run (entry lost?)",
                       t, rob.count_live(t, load ? KIND_LOAD : KIND_STORE), n,
                       load ? "LQ" : "SQ"));
        end_state = 3;
      end
    endfunction

    function void evaluate();
      bit [63:0] r[int];
      for (int i = 0; i < 10; i++) r[i*8] = sweep[i].rdata;
      $display("REGS   CONTROL %h EPOCH_INTERVAL %h EPOCH_COUNT %0d", r[0], r[8], r[16]);
      $display("REGS   CNT_FORWARD %0d CNT_ORD_FLUSH %0d CNT_COH_REPLAY %0d CNT_TRAIN %0d CNT_TRAIN_DROP %0d",
               r['h18], r['h20], r['h28], r['h40], r['h48]);
      if (r[0][1:0] != exp_control[1:0])
        fail($sformatf("CONTROL reads %h, expected low bits %b", r[0], exp_control[1:0]));
      if (r[8][31:0] != exp_interval[31:0])
        fail($sformatf("EPOCH_INTERVAL reads %h, expected %h in bits 31 to 0", r[8], exp_interval));
      if (!interval_touched && test != "regs" && r[16][31:0] != 32'h0)
        fail($sformatf("EPOCH_COUNT is %0d with no interval set and no clear", r[16]));
      if (r['h18] != 64'(ev_fwd))
        fail($sformatf("CNT_FORWARD is %0d, ldp_fwd_event was high %0d times", r['h18], ev_fwd));
      if (r['h20] != 64'(rob.ordf_transfers))
        fail($sformatf("CNT_ORD_FLUSH is %0d, %0d transfers were seen", r['h20],
                       rob.ordf_transfers));
      for (int p = 0; p < PIPES; p++)
        if (r['h30+8*p] != 64'(ev_sq_cmp[p]))
          fail($sformatf("CNT_SQ_CMP%0d is %0d, ldp_sq_cmp_event[%0d] was high %0d times", p,
                         r['h30+8*p], p, ev_sq_cmp[p]));
      if (sweep[10].rdata != 64'h0 || sweep[11].rdata != 64'h0)
        fail("an undefined register offset does not read zero");
      for (int p = 0; p < PIPES; p++)
        $display("SQCMP  pipe %0d comparisons %0d (counter %0d), most in one cycle %0d by ldp_sq_cmp_event, %0d by CNT_SQ_CMP%0d over %0d cycle pairs (target at most 1)",
                 p, ev_sq_cmp[p], r['h30+8*p], ev_sq_cmp[p] != 0 ? 1 : 0, regs.poll_max[p], p,
                 regs.poll_samples[p]);
      rob.print_room();
      rf.final_memory();
      requirements();
    endfunction

    // Scenarios a directed test exists for must have happened.
    function void need(string name, longint unsigned at_least);
      if (stats.get(name) < at_least)
        fail($sformatf("test %s did not reach its scenario: %s is %0d, needs %0d", test, name,
                       stats.get(name), at_least));
    endfunction

    function void requirements();
      case (test)
        "load_hit": begin
          if (rf.hit_n != 1) fail($sformatf("%0d hit loads measured, expected 1", rf.hit_n));
        end
        "load_miss": begin
          need("l1_load_miss", 1);
          need("l1_fill", 1);
          need("ref_load_checked", 1);
        end
        "fwd_warm": begin
          need("ordf_transfer", 1);
          if (rf.fwd_n == 0) fail("no load forwarded in 24 repetitions of the store/load pair");
          else $display("FORWARD first forwarded pair %0d of 24, %0d forwarded, %0d ordering flushes",
                        first_fwd_pair, rf.fwd_n, rob.ordf_transfers);
        end
        "partial_overlap": need("ref_load_partial_overlap", 20);
        "data_before_addr": need("cmpl_store_data_before_address", 4);
        "traps": begin
          need("wb_trap", 10);
          need("cmpl_trap_cause6", 3);
          need("cmpl_trap_cause7", 8);
          need("trap_taken", 30);
          need("wb_trap_misaligned_out_of_range", 6);
          need("cmpl_trap_misaligned_out_of_range", 6);
        end
        "flush_operands": begin
          need("operand_stale_sent", 20);
          need("operand_stale_other_thread_entry", 1);
        end
        "flush_dispatch": begin
          need("disp_dropped_by_flush", 10);
          need("disp_other_thread_in_flush", 10);
        end
        "queue_full": need("minimum_reached", 4);
        "drain_retry": begin
          need("l1_drain_miss", 5);
          need("l1_drain_retry", 5);
          need("l1_drain_resend", 5);
          need("l1_drain_inv_same_cycle", 1);
        end
        "reset_traffic": need("reset_in_traffic", 3);
        default: ;
      endcase
      if (trace_name != "") begin
        real   rate;
        string judge;
        if (rf.trace_loads != longint'(trace_loads))
          fail($sformatf("%0d of the %0d loads of the trace were checked", rf.trace_loads,
                         trace_loads));
        rate  = rf.case_n == 0 ? 0.0 : 100.0 * real'(rf.case_fwd) / real'(rf.case_n);
        if (trace_name == "mixed") judge = "no target";
        else judge = "target 97%";
        $display("FORWARD trace %s: %0d warm forwarding cases, %0d forwarded (%0.1f%%), %0d missed (%s)",
                 trace_name, rf.case_n, rf.case_fwd, rate, rf.case_n - rf.case_fwd, judge);
        $display("FORWARD trace %s misses: %0d named by an ordering flush, %0d waited for the drain, %0d read the L1 otherwise",
                 trace_name, rf.case_kind_n[CASE_NAMED], rf.case_kind_n[CASE_DRAIN_WAIT],
                 rf.case_kind_n[CASE_L1_OTHER]);
        $display("FORWARD trace %s left out: %0d warm loads whose store the L1 had accepted before their first request, %0d waited for a drain (%0d for that store's ack), %0d named by an ordering flush",
                 trace_name, rf.left_n, rf.left_waited, rf.left_waited_own, rf.left_named);
        if (trace_name != "mixed") begin
          if (rf.case_n == 0) fail("no warm forwarding case in the trace");
          else if (rate < 97.0)
            fail($sformatf("%0.1f%% of the warm forwarding cases forwarded, below the target of 97%%",
                           rate));
        end
      end
      if (directed) dir.requirements();
      if (atomic) atom.requirements();
      if (threads_test) thr.requirements();
      if (walk_test) walk.requirements();
      if (cases_test) cases.requirements();
      if (hint_test) hint.requirements();
      if (cover_cases_test) cover_cases.requirements();
      if (sit_test) sit.requirements();
      if (filt_test) filt.requirements();
      if (probe_enable) need("probe_full_share", 4);
    endfunction

    function void finish();
      rf.print_latency();
      stats.print();
      if (failed) begin
        $display("TEST FAILED: %s", first_error);
        $fatal(1);
      end
      $display("TEST PASSED");
      $finish;
    endfunction
  endclass
