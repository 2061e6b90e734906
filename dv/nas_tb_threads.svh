// =============================================================================
// nas_tb_threads.svh : queue sharing, fairness and throughput tests
// =============================================================================

  // ===========================================================================
  // Queue sharing and throughput tests, and the entry sweep after every run
  // ===========================================================================
  class nas_threads;
    nas_env            env;
    virtual nas_lsu_if vif;
    nas_knobs          knobs;
    nas_stats          stats;
    nas_l1             l1;
    nas_rob            rob;

    string             test;
    bit                finished;
    int                stage;
    longint            stage_at;
    int                episode;
    int                word_next[THREADS];
    int                pc_next[THREADS];
    int                miss_next[THREADS];

    // pool corner
    localparam int     MIN_EPISODES   = 8;
    localparam int     EQUAL_EPISODES = 4;
    localparam int     ROUNDS         = 9;
    localparam int     EQUAL_ROUNDS   = 6;
    localparam longint EQUAL_QUIET    = 12;
    localparam longint LAPSE_MARGIN   = 8;
    localparam longint PASS_SLACK     = 48;
    localparam int     EXTRA_LOW      = 24;
    localparam int     EXTRA_HIGH     = 16;

    // round kinds
    localparam int     ROUND_CONTEST    = 0;
    localparam int     ROUND_LAPSED     = 1;
    localparam int     ROUND_FLUSH_HIGH = 2;
    localparam int     ROUND_FLUSH_LOW  = 3;
    localparam int     ROUND_COMMIT_MIN = 4;

    int                fill_rate;
    int                low_thread;
    int                high_thread;
    bit                contest_store;
    int                fill_end[THREADS];
    int                round;
    int                round_kind;
    longint            round_due;
    nas_inst           released[$];
    nas_inst           contest_op;
    int                held_before[THREADS];
    bit                contest;
    longint            take_before;
    longint            episode_at;
    longint            fill_cycles[MIN_EPISODES];
    longint            pass_at[2];
    longint            pass_wait[MIN_EPISODES][2];
    int                pass_late;
    int                held_contests;
    int                held_lost;
    string             held_order;
    int                lapsed_contests;
    int                lapsed_min_wins;
    int                lapsed_full_wins;
    string             lapsed_order;

    // pool corner, equal holdings
    int                open_ptr[THREADS];
    longint            open_at;
    longint            equal_fill_cycles[EQUAL_EPISODES];
    int                pairs;
    int                pairs_both;
    string             pair_order;

    // fairness
    localparam longint    ALIAS_WARM      = 1500;
    localparam longint    ALIAS_WINDOW    = 6000;
    localparam longint    ALIAS_MISSES    = 100;
    localparam bit [63:0] ALIAS_BASE      = 64'h8018_0000;
    localparam bit [63:0] ALIAS_MISS_BASE = 64'h9000_0000;
    localparam int        LOOP_ALIAS      = 0;
    localparam int        LOOP_TOTAL      = 1;
    localparam int        LOOP_PAIR       = 2;
    localparam int        STEPS           = 5;

    bit                windowed;
    int                loop_body;
    int                slow_fill_min;
    int                slow_fill_max;
    int                operand_lag_min;
    int                operand_lag_max;
    string             operand_timing;
    int                store_thread;
    int                load_thread;
    longint            window_start;
    longint            window_end;
    longint            loads_done;
    real               alone_rate[THREADS];
    real               shared_rate[THREADS];
    bit                measured[THREADS];
    int                share_min[THREADS];
    int                share_max[THREADS];
    longint            share_sum[THREADS];
    longint            share_cycles[THREADS];
    bit                window_over;
    int                iteration;
    int                alias_line;
    longint            ops_done;
    longint            ops_late;
    longint            alone_ops[THREADS];
    longint            alone_late[THREADS];
    longint            shared_ops[THREADS];
    longint            shared_late[THREADS];
    longint            store_missed;
    longint            store_acked;
    longint            load_refused;

    // load thread's stores and dispatch, per thread alone (0) and beside (1)
    nas_inst           window_stores[$];
    longint            held_sum;
    longint            undrained_sum;
    longint            ready_low;
    longint            room_stall;
    real               step_mean[THREADS][2][STEPS];
    int                step_stores[THREADS][2];
    real               held_mean[THREADS][2];
    real               undrained_mean[THREADS][2];
    longint            ready_low_cycles[THREADS][2];
    longint            room_stall_cycles[THREADS][2];

    // store stream and loop
    longint            cmpl_at[$];
    longint            cmt_at[$];
    real               cmpl_rate[THREADS];
    real               cmt_rate[THREADS];
    real               loop_rate[2];
    int                loop_iterations;

    // end-of-run sweep
    int                sweep_stage;
    longint            sweep_at;
    int                sweep_first[THREADS];

    function new(nas_env e);
      env   = e;
      vif   = e.vif;
      knobs = e.knobs;
      stats = e.stats;
      l1    = e.l1;
      rob   = e.rob;
    endfunction

    function bit handles(string name);
      return name inside {"pool_corner", "fairness_store_miss", "fairness_store_alias",
                          "fairness_store_total", "fairness_store_pair", "store_stream",
                          "ld_st_loop", "fairness_pair_late2", "fairness_pair_late4",
                          "fairness_pair_drawn"};
    endfunction

    // =========================================================================
    // Setup
    // =========================================================================
    function void setup(string name);
      test                 = name;
      knobs.pct_ld_replay  = 0;
      knobs.pct_present    = 100;
      knobs.pct_dr_retry   = 0;
      knobs.pct_dr_ready   = 100;
      knobs.pct_commit     = 100;
      knobs.pct_disp       = 100;
      knobs.permille_inv   = 0;
      knobs.permille_flush = 0;
      knobs.pct_late       = 0;
      windowed             = test inside {"fairness_store_alias", "fairness_store_total",
                                          "fairness_store_pair", "fairness_pair_late2",
                                          "fairness_pair_late4", "fairness_pair_drawn"};
      loop_body            = test == "fairness_store_total" ? LOOP_TOTAL :
                             test == "fairness_store_alias" ? LOOP_ALIAS : LOOP_PAIR;
      slow_fill_min        = windowed ? 40 : 150;
      slow_fill_max        = windowed ? 60 : 200;
      if (test == "fairness_store_miss" || windowed) begin
        knobs.fill_delay_min = slow_fill_min;
        knobs.fill_delay_max = slow_fill_max;
      end
      // every L1 request of the windowed loops hits, also two on one bank
      if (windowed) knobs.pct_bank_replay = 0;
      loop_iterations = 150;

      // cycles from the dispatch response to address and data, loop ops only
      case (test)
        "fairness_pair_late2": begin
          operand_lag_min = 2;
          operand_lag_max = 2;
          operand_timing  = "address and data 2 cycles after the dispatch response";
        end
        "fairness_pair_late4": begin
          operand_lag_min = 4;
          operand_lag_max = 4;
          operand_timing  = "address and data 4 cycles after the dispatch response";
        end
        "fairness_pair_drawn": begin
          operand_lag_min = 1;
          operand_lag_max = 2;
          operand_timing  = "address and data each drawn 1 or 2 cycles after the dispatch response";
        end
        default: begin
          operand_lag_min = 1;
          operand_lag_max = 1;
          operand_timing  = "";
        end
      endcase
    endfunction

    function void build();
      finished  = 1'b0;
      stage     = 0;
      stage_at  = cycle;
      episode   = 0;
      alias_line   = 0;
      store_missed = 0;
      store_acked  = 0;
      load_refused = 0;
      for (int t = 0; t < THREADS; t++) begin
        word_next[t] = 0;
        pc_next[t]   = 0;
        miss_next[t] = 0;
        measured[t]  = 1'b0;
      end
    endfunction

    // =========================================================================
    // Programs
    // =========================================================================
    // Loads read one region and stores write another, so no load of these
    // tests depends on a store unless the test says so.
    function bit [63:0] load_word(int t, int i);
      return 64'h0031_4150_0002_4000 + 64'(t) * 64'h1_0000 + 64'(i % 1024) * 8;
    endfunction

    function bit [63:0] store_word(int t, int i);
      return 64'h0031_4150_0002_8000 + 64'(t) * 64'h1_0000 + 64'(i % 1024) * 8;
    endfunction

    // A line of its own for every store, marked absent in the L1. The
    // windowed tests number their lines across both threads, so that no
    // store meets a line filled for the other thread.
    function bit [63:0] missing_line(int t);
      bit [63:0] a;
      if (windowed) begin
        a = ALIAS_MISS_BASE + 64'(alias_line) * 64;
        alias_line++;
      end else
        a = 64'h0052_0000_0000_0000 + 64'(t) * 64'h1_0000_0000 + 64'(miss_next[t]) * 64;
      miss_next[t]++;
      l1.force_absent(a[55:6]);
      return a;
    endfunction

    function bit [63:0] next_pc(int t);
      pc_next[t]++;
      return env.pc_base[t] + 64'h2_0000 + 64'(pc_next[t] % 4096) * 4;
    endfunction

    function nas_op put(int t, bit [2:0] kind, bit [63:0] addr, bit [63:0] pc,
                        bit [63:0] data = 64'h0, int gap = 1, bit [1:0] size = 2'd3,
                        bit sign = 1'b0);
      nas_op op;
      op = rob.add_op(t, kind, size, sign, addr, data == 64'h0 ? rand64() : data, pc, gap);
      op.op_delay   = 0;
      op.data_delay = 0;
      return op;
    endfunction

    // Loads and stores of one thread in random order
    function void add_mix(int t, int loads, int stores);
      bit [2:0] kinds[$];
      for (int i = 0; i < loads; i++) kinds.push_back(KIND_LOAD);
      for (int i = 0; i < stores; i++) kinds.push_back(KIND_STORE);
      kinds.shuffle();
      foreach (kinds[i]) begin
        word_next[t]++;
        void'(put(t, kinds[i], kinds[i] == KIND_LOAD ? load_word(t, word_next[t])
                                                     : store_word(t, word_next[t]), next_pc(t)));
      end
    endfunction

    // A loop body of eight loads walking an array and two stores to another,
    // at the same PCs in every iteration
    function void add_load_stream(int t, int iterations);
      for (int it = 0; it < iterations; it++)
        for (int i = 0; i < 10; i++) begin
          bit [63:0] pc;
          pc = env.pc_base[t] + 64'h3_0000 + 64'(i) * 4;
          if (i == 3 || i == 7) void'(put(t, KIND_STORE, store_word(t, 2 * it + i / 4), pc));
          else void'(put(t, KIND_LOAD, load_word(t, 8 * it + i), pc));
        end
    endfunction

    // Loops over arrays of 256 doublewords, at the same PCs in every
    // iteration:
    //   alias  ld; ld; lw; sd
    //   total  ld; ld; lw; ld; ld; sd; sd to one word
    //   pair   ld; ld; lw; sd; sd
    function void add_window_loop(int t, int iterations);
      for (int it = 0; it < iterations; it++) begin
        bit [63:0] offset;
        bit [63:0] pc;
        offset = 64'(iteration % 256) * 8;
        pc     = env.pc_base[t] + 64'h5_0000;
        lag(put(t, KIND_LOAD, ALIAS_BASE + offset, pc));
        lag(put(t, KIND_LOAD, ALIAS_BASE + 64'h1000 + offset, pc + 64'd4));
        lag(put(t, KIND_LOAD, ALIAS_BASE + 64'h2000 + offset, pc + 64'd8, 64'h0, 1, 2'd2, 1'b1));
        pc += 64'd12;
        if (loop_body == LOOP_TOTAL) begin
          lag(put(t, KIND_LOAD, ALIAS_BASE + 64'h5000 + offset, pc));
          lag(put(t, KIND_LOAD, ALIAS_BASE + 64'h6000 + offset, pc + 64'd4));
          pc += 64'd8;
        end
        lag(put(t, KIND_STORE, ALIAS_BASE + 64'h3000 + offset, pc));
        case (loop_body)
          LOOP_TOTAL: lag(put(t, KIND_STORE, ALIAS_BASE + 64'h4000, pc + 64'd4));
          LOOP_PAIR:  lag(put(t, KIND_STORE, ALIAS_BASE + 64'h1_0000 + offset, pc + 64'd4));
          default: ;
        endcase
        iteration++;
      end
    endfunction

    // Address, then data, each 1 cycle after the response unless the test
    // sets another lag. A fixed lag draws nothing from the seed.
    function void lag(nas_op op);
      op.op_delay = draw(operand_lag_min, operand_lag_max) - 1;
      if (op.kind == KIND_STORE) op.data_delay = draw(operand_lag_min, operand_lag_max) - 1;
    endfunction

    function void add_store_misses(int t, int stores);
      for (int i = 0; i < stores; i++) void'(put(t, KIND_STORE, missing_line(t), next_pc(t)));
    endfunction

    // The windowed tests lengthen both programs while they measure, so that
    // neither runs dry inside the window.
    function void extend(int t);
      if (rob.prog[t].size() - rob.disp_ptr[t] >= 128) return;
      if (t == load_thread) add_window_loop(t, 64);
      else add_store_misses(t, 64);
    endfunction

    function void truncate(int t);
      while (rob.prog[t].size() > rob.disp_ptr[t]) void'(rob.prog[t].pop_back());
      if (rob.prog[t].size() != 0) rob.last_tag[t] = rob.prog[t][rob.prog[t].size()-1].tag;
    endfunction

    function bit quiet();
      for (int t = 0; t < THREADS; t++)
        if (!rob.thread_done(t) || !l1.drained(t) || rob.answer_wait[t]) return 1'b0;
      return l1.idle();
    endfunction

    function void next_stage();
      stage++;
      stage_at = cycle;
    endfunction

    function void stop(string msg);
      fail(msg);
      stage    = 100;
      finished = 1'b1;
    endfunction

    function bit committed_now(nas_inst x);
      return x != null && x.committed && x.commit_cycle == cycle;
    endfunction

    // Sends the withheld operands of one op.
    function void release_inst(nas_inst x, int delay);
      if (x.op_pending) x.op_due = cycle + 1 + longint'(delay);
      if (x.is_store() && x.data_pending) x.data_due = cycle + 1 + longint'(delay);
      released.push_back(x);
    endfunction

    function bit released_done();
      foreach (released[i]) begin
        nas_inst x;
        x = released[i];
        if (x.flushed) continue;
        if (x.is_load() && !x.committed) return 1'b0;
        if (x.is_store() && !x.acked) return 1'b0;
      end
      return 1'b1;
    endfunction

    // =========================================================================
    // Cycle hooks
    // =========================================================================
    function void early();
      if (test == "pool_corner" && stage == 4 && cycle == round_due) pool_act();
    endfunction

    function void sample();
      if (finished) return;
      case (test)
        "pool_corner":         pool_sample();
        "fairness_store_miss",
        "fairness_store_alias",
        "fairness_store_total",
        "fairness_store_pair",
        "fairness_pair_late2",
        "fairness_pair_late4",
        "fairness_pair_drawn": fairness_sample();
        "store_stream":        stream_sample();
        "ld_st_loop":          loop_sample();
        default: ;
      endcase
    endfunction

    // =========================================================================
    // Pool corner
    // =========================================================================
    // Eight episodes: each thread in turn fills its minimum while the other
    // fills its whole share, one or two ops a cycle per thread, and the last
    // pool entry is then fought over in the LQ or the SQ, with the thread at
    // its minimum contending or idle for longer than the contention lasts.
    // Four more episodes follow in which both threads hold half of the
    // contested queue.
    function void pool_begin();
      if (episode == 0) pool_clear();
      if (episode >= MIN_EPISODES) begin
        pool_equal_begin();
        return;
      end
      fill_rate     = episode < 4 ? 1 : 2;
      low_thread    = episode % 2;
      high_thread   = 1 - low_thread;
      contest_store = (episode / 2) % 2 == 1;
      for (int t = 0; t < THREADS; t++) begin
        rob.withhold[t] = 1'b1;
        rob.disp_max[t] = fill_rate;
      end
      add_mix(high_thread, LQ_THREAD_MAX, SQ_THREAD_MAX);
      add_mix(low_thread, LQ_MIN, SQ_MIN);
      for (int t = 0; t < THREADS; t++) begin
        int extra;
        fill_end[t]       = rob.prog[t].size();
        rob.disp_limit[t] = fill_end[t];
        extra             = t == low_thread ? EXTRA_LOW : EXTRA_HIGH;
        add_mix(t, contest_store ? 0 : extra, contest_store ? extra : 0);
      end
      for (int q = 0; q < 2; q++) pass_at[q] = -1;
      round      = 0;
      episode_at = cycle;
      next_stage();
    endfunction

    function void pool_clear();
      held_contests   = 0;
      held_lost       = 0;
      held_order      = "";
      lapsed_contests = 0;
      lapsed_order    = "";
      pass_late       = 0;
      pairs           = 0;
      pairs_both      = 0;
      pair_order      = "";
      lapsed_min_wins  = 0;
      lapsed_full_wins = 0;
    endfunction

    function int half_of(int q);
      return rob.queue_entries(q) / 2;
    endfunction

    function int held_in(int q, int t);
      return q == 0 ? rob.held_lq[t] : rob.held_sq[t];
    endfunction

    function void pool_sample();
      case (stage)
        0: if (quiet()) pool_begin();
        // Both threads start together. The thread at its minimum takes its
        // last entries near its minimum, and the other may then take no pool
        // entry beyond half of a queue until that contention has lapsed.
        1: begin
          pool_watch_pass();
          if (rob.disp_ptr[0] == fill_end[0] && rob.disp_ptr[1] == fill_end[1] &&
              cycle - rob.last_take > 30)
            pool_check_fill();
          else if (cycle - stage_at > 800)
            stop($sformatf("episode %0d: threads dispatched %0d and %0d of %0d and %0d ops in 800 cycles",
                           episode, rob.disp_ptr[0], rob.disp_ptr[1], fill_end[0], fill_end[1]));
        end
        3: if (cycle - stage_at >= 20) begin
          if (rob.last_take >= stage_at)
            stop($sformatf("an op was accepted while thread %0d held its minimum and thread %0d its maximum",
                           low_thread, high_thread));
          else pool_plan();
        end
        5: if (released_done() && cycle - rob.last_take > 20 && cycle - rob.last_return > 20 &&
               cycle - round_due > 20)
          pool_settle();
        6: if (quiet()) begin
          episode++;
          stage = 0;
          if (episode == MIN_EPISODES + EQUAL_EPISODES) finished = 1'b1;
        end
        10: begin
          if (rob.disp_ptr[0] == fill_end[0] && rob.disp_ptr[1] == fill_end[1] &&
              cycle - rob.last_take > 30)
            pool_equal_check_fill();
          else if (cycle - stage_at > 600)
            stop($sformatf("episode %0d: threads dispatched %0d and %0d of %0d and %0d ops in 600 cycles",
                           episode, rob.disp_ptr[0], rob.disp_ptr[1], fill_end[0], fill_end[1]));
        end
        // quiet from the last free, which follows the last commit by a cycle
        11: begin
          if (!released_done()) stage_at = cycle;
          else if (cycle - stage_at > EQUAL_QUIET && cycle - rob.last_take > EQUAL_QUIET &&
                   cycle - rob.last_return > EQUAL_QUIET)
            pool_equal_open();
        end
        12: if (cycle - open_at > EQUAL_QUIET && cycle - rob.last_take > EQUAL_QUIET &&
                cycle - rob.last_return > EQUAL_QUIET)
          pool_equal_close();
        default: ;
      endcase
    endfunction

    // First take of the full thread while it holds half of a queue or more
    function void pool_watch_pass();
      for (int s = 0; s < SLOTS; s++) begin
        nas_inst x;
        int      q;
        x = rob.acc_prev[s];
        if (x == null || x.op.thread != high_thread || rob.queue_of(x) < 0) continue;
        q = rob.queue_of(x);
        if (pass_at[q] < 0 && held_in(q, high_thread) >= half_of(q)) pass_at[q] = cycle;
      end
    endfunction

    // The full thread passes half of each queue only once the contention
    // of the thread at its minimum has lapsed, and soon after the later one.
    function void pool_check_fill();
      int     want_lq[THREADS];
      int     want_sq[THREADS];
      longint lapse[2];
      longint last_lapse;
      longint last_pass;
      want_lq[low_thread]  = LQ_MIN;
      want_sq[low_thread]  = SQ_MIN;
      want_lq[high_thread] = LQ_THREAD_MAX;
      want_sq[high_thread] = SQ_THREAD_MAX;
      for (int t = 0; t < THREADS; t++)
        if (rob.held_lq[t] != want_lq[t] || rob.held_sq[t] != want_sq[t]) begin
          stop($sformatf("episode %0d (%0d ops a cycle): thread %0d holds %0d LQ and %0d SQ entries, thread %0d holds %0d and %0d; expected %0d and %0d (minimum) with %0d and %0d (maximum)",
                         episode, fill_rate, low_thread, rob.held_lq[low_thread],
                         rob.held_sq[low_thread], high_thread, rob.held_lq[high_thread],
                         rob.held_sq[high_thread], LQ_MIN, SQ_MIN, LQ_THREAD_MAX,
                         SQ_THREAD_MAX));
          return;
        end
      last_lapse = 0;
      last_pass  = 0;
      for (int q = 0; q < 2; q++) begin
        lapse[q] = rob.counted_take[q][low_thread] + nas_rob::CONTEND_CYCLES;
        pass_wait[episode][q] = pass_at[q] - rob.counted_take[q][low_thread];
        if (lapse[q] > last_lapse) last_lapse = lapse[q];
        if (pass_at[q] > last_pass) last_pass = pass_at[q];
        if (pass_at[q] <= lapse[q])
          fail($sformatf("episode %0d: thread %0d took a %s entry beyond half in cycle %0d, %0d cycles after thread %0d's last take near its minimum in cycle %0d",
                         episode, high_thread, q == 0 ? "LQ" : "SQ", pass_at[q],
                         pass_wait[episode][q], low_thread, rob.counted_take[q][low_thread]));
      end
      if (last_pass > last_lapse + PASS_SLACK) pass_late++;
      fill_cycles[episode] = rob.last_take - episode_at;
      stats.bump("pool_corner_filled");
      for (int t = 0; t < THREADS; t++) rob.disp_limit[t] = 1 << 30;
      stage    = 3;
      stage_at = cycle;
    endfunction

    // Rounds: a contest frees one pool entry of the contested queue by
    // commits of the full thread, after the contention of the thread at its
    // minimum has lapsed or while it may still last. The other rounds flush
    // one to three of the youngest ops of a thread, or commit the oldest op
    // of the thread at its minimum with the contest's commits.
    function int round_plan(int r);
      case (r)
        0, 5:    return ROUND_LAPSED;
        2:       return ROUND_FLUSH_HIGH;
        4:       return ROUND_COMMIT_MIN;
        7:       return ROUND_FLUSH_LOW;
        default: return ROUND_CONTEST;
      endcase
    endfunction

    function void pool_plan();
      int q;
      q          = contest_store ? 1 : 0;
      round_kind = round_plan(round);
      round_due  = cycle + 1 + longint'(draw(0, 3));
      if (round_kind == ROUND_LAPSED &&
          round_due <= rob.counted_take[q][low_thread] + nas_rob::CONTEND_CYCLES + LAPSE_MARGIN)
        round_due = rob.counted_take[q][low_thread] + nas_rob::CONTEND_CYCLES + LAPSE_MARGIN +
                    longint'(draw(0, 3));
      released.delete();
      stage = 4;
    endfunction

    function void pool_act();
      bit [2:0] want;
      int       q;
      want       = contest_store ? KIND_STORE : KIND_LOAD;
      q          = contest_store ? 1 : 0;
      contest_op = null;
      for (int t = 0; t < THREADS; t++) held_before[t] = held_in(q, t);
      contest     = 1'b0;
      take_before = rob.counted_take[q][low_thread];
      case (round_kind)
        ROUND_FLUSH_HIGH, ROUND_FLUSH_LOW: begin
          int t;
          int k;
          t = round_kind == ROUND_FLUSH_HIGH ? high_thread : low_thread;
          k = 1 + (episode + round) % 3;
          if (rob.rob[t].size() >= k) begin
            rob.req_flush_thread = t;
            rob.req_flush_tag    = rob.rob[t][rob.rob[t].size()-k].op.tag;
            stats.bump("pool_corner_flush");
          end
        end
        default: begin
          if (round_kind == ROUND_COMMIT_MIN && rob.rob[low_thread].size() != 0) begin
            release_inst(rob.rob[low_thread][0], 0);
            stats.bump("pool_corner_commit_minimum");
          end
          // up to and including the oldest op of the contested queue
          for (int i = 0; i < rob.rob[high_thread].size(); i++) begin
            release_inst(rob.rob[high_thread][i], 0);
            if (rob.rob[high_thread][i].op.kind == want) begin
              contest_op = rob.rob[high_thread][i];
              break;
            end
          end
          contest = round_kind != ROUND_COMMIT_MIN && contest_op != null &&
                    next_kind(low_thread) == want && next_kind(high_thread) == want &&
                    held_before[low_thread] >= rob.queue_least(q) &&
                    held_before[high_thread] >= half_of(q) &&
                    held_before[low_thread] + held_before[high_thread] ==
                    rob.queue_entries(q);
        end
      endcase
      stage = 5;
    endfunction

    // Once nothing moves, no thread may wait for an entry of a queue that
    // the rule offers it, whichever turn and reading the room check allows.
    function bit pool_none_waits();
      for (int t = 0; t < THREADS; t++) begin
        nas_op op;
        int    q;
        int    offered;
        if (vif.disp_ready[t] !== 1'b1) begin
          stop($sformatf("episode %0d round %0d: disp_ready[%0d] is low %0d cycles after the last flush, commit or acceptance",
                         episode, round, t, episode < MIN_EPISODES ? 20 : EQUAL_QUIET));
          return 1'b0;
        end
        if (rob.disp_ptr[t] >= rob.prog[t].size()) continue;
        op = rob.prog[t][rob.disp_ptr[t]];
        if (!rob.window_ok(t, op)) continue;
        q       = op.kind == KIND_LOAD ? 0 : 1;
        offered = rob.expect_room[q][t];
        if (offered > 0) begin
          stop($sformatf("episode %0d round %0d: thread %0d waits with its next %s while %0d entries are offered to it (thread 0 holds %0d, thread 1 holds %0d, room %0d)",
                         episode, round, t, kind_name(op.kind), offered, held_in(q, 0),
                         held_in(q, 1), q == 0 ? rob.room_lq[t] : rob.room_sq[t]));
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    // One pool entry was freed with both threads waiting for it. The thread
    // at its minimum must win when it contended in the cycle the entry came
    // free. Otherwise the odd entry goes by turn.
    function void pool_settle();
      int     after[THREADS];
      int     winner;
      longint free_at;
      bit     contending;
      for (int t = 0; t < THREADS; t++) after[t] = held_in(contest_store ? 1 : 0, t);
      if (!pool_none_waits()) return;
      if (contest) begin
        winner = -1;
        if (after[low_thread] == held_before[low_thread] + 1 &&
            after[high_thread] == held_before[high_thread] - 1)
          winner = low_thread;
        else if (after[low_thread] == held_before[low_thread] &&
                 after[high_thread] == held_before[high_thread])
          winner = high_thread;
        if (winner < 0) begin
          stop($sformatf("episode %0d round %0d: one pool entry was freed and thread %0d went from %0d to %0d entries, thread %0d from %0d to %0d",
                         episode, round, low_thread, held_before[low_thread], after[low_thread],
                         high_thread, held_before[high_thread], after[high_thread]));
          return;
        end
        free_at    = (contest_store ? contest_op.ack_cycle : contest_op.commit_cycle) + 2;
        contending = take_before >= free_at - nas_rob::CONTEND_CYCLES;
        if (contending) begin
          held_contests++;
          held_order = {held_order, winner == low_thread ? "m" : "F"};
          if (winner != low_thread) held_lost++;
          stats.bump("pool_corner_contest_contending");
        end else begin
          lapsed_contests++;
          if (winner == low_thread) lapsed_min_wins++;
          else lapsed_full_wins++;
          lapsed_order = {lapsed_order, winner == low_thread ? "m" : "f"};
          stats.bump("pool_corner_contest_lapsed");
        end
      end
      round++;
      if (round < ROUNDS) pool_plan();
      else pool_end();
    endfunction

    function void pool_end();
      for (int t = 0; t < THREADS; t++) begin
        truncate(t);
        rob.release_operands(t);
        rob.disp_max[t] = SLOTS;
      end
      if (held_order != "" && held_order[held_order.len()-1] != " ")
        held_order = {held_order, " "};
      if (lapsed_order != "" && lapsed_order[lapsed_order.len()-1] != " ")
        lapsed_order = {lapsed_order, " "};
      stage = 6;
    endfunction

    // =========================================================================
    // Pool corner, equal holdings
    // =========================================================================
    // Both threads fill half of the contested queue together, one or two ops
    // a cycle. In each round dispatch is held while both free their oldest
    // entry, so two pool entries then stand before both threads at once.
    function void pool_equal_begin();
      int half;
      fill_rate     = episode - MIN_EPISODES < 2 ? 1 : 2;
      contest_store = episode % 2 == 1;
      half          = half_of(contest_store ? 1 : 0);
      for (int t = 0; t < THREADS; t++) begin
        rob.withhold[t] = 1'b1;
        rob.disp_max[t] = fill_rate;
        add_mix(t, contest_store ? 0 : half, contest_store ? half : 0);
        fill_end[t] = rob.prog[t].size();
        add_mix(t, contest_store ? 0 : EQUAL_ROUNDS + 4, contest_store ? EQUAL_ROUNDS + 4 : 0);
        rob.disp_limit[t] = fill_end[t];
      end
      if (pair_order != "") pair_order = {pair_order, " "};
      round      = 0;
      episode_at = cycle;
      stage      = 10;
      stage_at   = cycle;
    endfunction

    function void pool_equal_check_fill();
      int half;
      half = half_of(contest_store ? 1 : 0);
      for (int t = 0; t < THREADS; t++)
        if (held_in(contest_store ? 1 : 0, t) != half) begin
          stop($sformatf("episode %0d (%0d ops a cycle): threads hold %0d and %0d %s entries, expected %0d each",
                         episode, fill_rate, held_in(contest_store ? 1 : 0, 0),
                         held_in(contest_store ? 1 : 0, 1),
                         contest_store ? "SQ" : "LQ", half));
          return;
        end
      equal_fill_cycles[episode - MIN_EPISODES] = rob.last_take - episode_at;
      stats.bump("pool_corner_equal_filled");
      pool_equal_free();
    endfunction

    // The frees land zero to three cycles apart, in either order.
    function void pool_equal_free();
      released.delete();
      for (int t = 0; t < THREADS; t++) begin
        rob.disp_limit[t] = rob.disp_ptr[t];
        if (rob.rob[t].size() != 0) release_inst(rob.rob[t][0], draw(0, 3));
      end
      stage    = 11;
      stage_at = cycle;
    endfunction

    // Two free pool entries with both threads one below half: each is
    // offered one.
    function void pool_equal_open();
      int q;
      bit [2:0] want;
      q     = contest_store ? 1 : 0;
      want  = contest_store ? KIND_STORE : KIND_LOAD;
      for (int t = 0; t < THREADS; t++) begin
        held_before[t] = held_in(q, t);
        open_ptr[t]    = rob.disp_ptr[t];
      end
      contest = held_before[0] == half_of(q) - 1 && held_before[1] == half_of(q) - 1 &&
                next_kind(0) == want && next_kind(1) == want;
      for (int t = 0; t < THREADS; t++) rob.disp_limit[t] = 1 << 30;
      open_at = cycle;
      stage   = 12;
    endfunction

    function void pool_equal_close();
      if (!pool_none_waits()) return;
      if (contest) begin
        longint first_at[THREADS];
        bit     both;
        for (int t = 0; t < THREADS; t++)
          first_at[t] = rob.disp_ptr[t] > open_ptr[t] ? rob.prog[t][open_ptr[t]].last_inst.acc_cycle
                                                      : NEVER;
        both = first_at[0] == first_at[1] && first_at[0] != NEVER &&
               held_in(contest_store ? 1 : 0, 0) == held_before[0] + 1 &&
               held_in(contest_store ? 1 : 0, 1) == held_before[1] + 1;
        pairs++;
        if (both) pairs_both++;
        pair_order = {pair_order, both ? "b" : first_at[0] < first_at[1] ? "0" : "1"};
        stats.bump("pool_corner_equal_round");
      end
      round++;
      if (round < EQUAL_ROUNDS) pool_equal_free();
      else pool_end();
    endfunction

    function bit [2:0] next_kind(int t);
      if (rob.disp_ptr[t] >= rob.prog[t].size()) return KIND_FENCE;
      return rob.prog[t][rob.disp_ptr[t]].kind;
    endfunction

    // =========================================================================
    // Fairness
    // =========================================================================
    // For each pair of roles the load thread first runs alone, then again
    // while the store thread holds its whole SQ share with stores whose
    // lines miss and fill slowly. fairness_store_miss runs a load stream to
    // its end, the windowed tests run their loop over a fixed window after
    // a warm-up.
    function void fairness_sample();
      int a;
      int b;
      a = store_thread;
      b = load_thread;
      if (windowed) watch_drains();
      case (stage)
        0: if (quiet()) begin
          store_thread = episode;
          load_thread  = 1 - episode;
          start_loads(load_thread);
          next_stage();
        end
        1: begin
          measure_loads(b);
          if (quiet()) begin
            alone_rate[b] = load_rate();
            alone_ops[b]  = ops_done;
            alone_late[b] = ops_late;
            if (windowed) close_run(b, 0);
            add_store_misses(a, windowed ? 64 : 90);
            next_stage();
          end
        end
        2: begin
          if (windowed) extend(a);
          if (rob.held_sq[a] >= SQ_THREAD_MAX) begin
            start_loads(b);
            share_min[a]    = SQ_ENTRIES;
            share_max[a]    = 0;
            share_sum[a]    = 0;
            share_cycles[a] = 0;
            stats.bump("fairness_share_full");
            next_stage();
          end else if (cycle - stage_at > 800)
            stop($sformatf("thread %0d holds %0d SQ entries after 800 cycles of stores to missing lines, not its share of %0d",
                           a, rob.held_sq[a], SQ_THREAD_MAX));
        end
        3: begin
          measure_loads(b);
          if (windowed && !window_over) extend(a);
          if (in_window()) begin
            share_cycles[a]++;
            share_sum[a] += longint'(rob.held_sq[a]);
            if (rob.held_sq[a] < share_min[a]) share_min[a] = rob.held_sq[a];
            if (rob.held_sq[a] > share_max[a]) share_max[a] = rob.held_sq[a];
          end
          if ((!windowed || window_over) && rob.thread_done(b) && l1.drained(b)) begin
            shared_rate[b] = load_rate();
            shared_ops[b]  = ops_done;
            shared_late[b] = ops_late;
            measured[b]    = 1'b1;
            truncate(a);
            knobs.fill_delay_min = 0;
            knobs.fill_delay_max = 4;
            next_stage();
          end
        end
        4: if (quiet()) begin
          if (windowed) close_run(b, 1);
          knobs.fill_delay_min = slow_fill_min;
          knobs.fill_delay_max = slow_fill_max;
          episode++;
          stage = 0;
          if (episode == THREADS) finished = 1'b1;
        end
        default: ;
      endcase
    endfunction

    function void start_loads(int t);
      if (windowed) begin
        iteration = 0;
        add_window_loop(t, 64);
      end else add_load_stream(t, 150);
      window_start = cycle;
      window_over  = 1'b0;
      loads_done    = 0;
      ops_done      = 0;
      ops_late      = 0;
      held_sum      = 0;
      undrained_sum = 0;
      ready_low     = 0;
      room_stall    = 0;
      window_stores.delete();
    endfunction

    // The load stream counts from its start to its last load commit, a loop
    // over its window, after which its program is cut.
    function bit in_window();
      if (!windowed) return 1'b1;
      return cycle >= window_start + ALIAS_WARM &&
             cycle < window_start + ALIAS_WARM + ALIAS_WINDOW;
    endfunction

    function void measure_loads(int t);
      if (windowed && window_over) return;
      if (windowed && cycle >= window_start + ALIAS_WARM + ALIAS_WINDOW) begin
        window_over = 1'b1;
        truncate(t);
        return;
      end
      if (in_window()) begin
        count_loads(t);
        if (windowed) watch_dispatch(t);
      end
      if (windowed) extend(t);
    endfunction

    function real load_rate();
      if (windowed) return real'(loads_done) / real'(ALIAS_WINDOW);
      return real'(loads_done) / real'(window_end - window_start);
    endfunction

    function void count_loads(int t);
      for (int s = 0; s < SLOTS; s++) begin
        nas_inst x;
        x = rob.drv_cmt[s];
        if (!committed_now(x) || x.op.thread != t) continue;
        if (windowed) count_operands(x);
        if (windowed && x.is_store()) window_stores.push_back(x);
        if (!x.is_load()) continue;
        loads_done++;
        window_end = cycle;
      end
    endfunction

    // An operand is late when a port taken by another op held it past the
    // cycle set for it.
    function void count_operands(nas_inst x);
      longint op_due;
      longint data_due;
      op_due   = x.resp_cycle + 1 + longint'(x.op.op_delay);
      data_due = x.resp_cycle + 1 + longint'(x.op.data_delay);
      ops_done++;
      if (x.op_cycle > op_due || (x.is_store() && x.data_cycle > data_due)) ops_late++;
    endfunction

    // Drain answers by role: misses and acks of the store thread, refusals
    // of the load thread
    function void watch_drains();
      nas_dr_resp r;
      r = l1.drv_dr_resp;
      if (r == null || stage == 0) return;
      if (r.thread == load_thread) begin
        if (r.status != ST_ACK) load_refused++;
      end else if (r.status == ST_MISS) store_missed++;
      else if (r.status == ST_ACK) store_acked++;
    endfunction

    // Undrained stores of the load thread and the cycles in which it offered
    // nothing, with ready low or with a store next and SQ room 0
    function void watch_dispatch(int t);
      int offered;
      held_sum      += longint'(rob.held_sq[t]);
      undrained_sum += longint'(l1.cs[t].size()) - longint'(l1.send_ptr[t]);
      if (vif.disp_ready[t] !== 1'b1) begin
        ready_low++;
        return;
      end
      offered = 0;
      for (int s = 0; s < SLOTS; s++)
        if (rob.drv_op[s] != null && rob.drv_op[s].thread == t) offered++;
      if (offered == 0 && rob.disp_ptr[t] < rob.prog[t].size() &&
          rob.prog[t][rob.disp_ptr[t]].kind == KIND_STORE &&
          rob.room_code(vif.disp_sq_room, t) == 0)
        room_stall++;
    endfunction

    // Mean cycles of the stores committed in the window, from dispatch
    // response to completion, completion to commit, commit to the accepted
    // drain, that to its ack, and dispatch to ack
    function void close_run(int t, int run);
      real sum[STEPS];
      foreach (sum[k]) sum[k] = 0.0;
      foreach (window_stores[i]) begin
        nas_inst x;
        x = window_stores[i];
        if (!x.cmpl_done || !x.drain_seen || !x.acked) begin
          fail($sformatf("%s, committed in the window, has completion %b, drain %b and ack %b once the thread is quiet",
                         x.describe(), x.cmpl_done, x.drain_seen, x.acked));
          break;
        end
        sum[0] += real'(x.cmpl_cycle - x.resp_cycle);
        sum[1] += real'(x.commit_cycle - x.cmpl_cycle);
        sum[2] += real'(x.first_drain_cycle - x.commit_cycle);
        sum[3] += real'(x.ack_cycle - x.first_drain_cycle);
        sum[4] += real'(x.ack_cycle - x.acc_cycle);
      end
      step_stores[t][run] = window_stores.size();
      foreach (sum[k])
        step_mean[t][run][k] = sum[k] / real'(window_stores.size() > 0 ? window_stores.size() : 1);
      held_mean[t][run]         = real'(held_sum) / real'(ALIAS_WINDOW);
      undrained_mean[t][run]    = real'(undrained_sum) / real'(ALIAS_WINDOW);
      ready_low_cycles[t][run]  = ready_low;
      room_stall_cycles[t][run] = room_stall;
      window_stores.delete();
    endfunction

    // =========================================================================
    // Store stream
    // =========================================================================
    // One thread sends only stores, whose address and data come in program
    // order one a cycle from the cycle after dispatch.
    function void stream_sample();
      int t;
      t = episode;
      case (stage)
        0: if (quiet()) begin
          rob.operands_in_order = 1'b1;
          for (int i = 0; i < 600; i++) void'(put(t, KIND_STORE, store_word(t, i), next_pc(t)));
          cmpl_at.delete();
          cmt_at.delete();
          next_stage();
        end
        1: begin
          if (vif.cmpl_valid === 1'b1 && vif.cmpl_thread === 1'(t) && vif.cmpl_trap === 1'b0)
            cmpl_at.push_back(cycle);
          for (int s = 0; s < SLOTS; s++)
            if (committed_now(rob.drv_cmt[s]) && rob.drv_cmt[s].is_store())
              cmt_at.push_back(cycle);
          if (quiet()) begin
            if (cmpl_at.size() != 600 || cmt_at.size() != 600) begin
              stop($sformatf("store stream of thread %0d: %0d completions and %0d commits seen for 600 stores",
                             t, cmpl_at.size(), cmt_at.size()));
              return;
            end
            cmpl_rate[t] = 500.0 / real'(cmpl_at[550] - cmpl_at[50]);
            cmt_rate[t]  = 500.0 / real'(cmt_at[550] - cmt_at[50]);
            rob.operands_in_order = 1'b0;
            episode++;
            stage = 0;
            if (episode == THREADS) finished = 1'b1;
          end
        end
        default: ;
      endcase
    endfunction

    // =========================================================================
    // Load-store loop
    // =========================================================================
    // ld; sd; addi; addi; bne on one word: the load reads what the store of
    // the previous iteration wrote, the store data follows the load's
    // writeback by a cycle, and three ALU ops sit between iterations.
    function void add_loop(int t, int iterations);
      bit [63:0] a;
      bit [63:0] pc;
      bit [63:0] value;
      a     = store_word(t, 900);
      pc    = env.pc_base[t] + 64'h4_0000;
      value = 64'h1000 * 64'(t + 1);
      for (int i = 0; i < iterations; i++) begin
        nas_op ld;
        nas_op sd;
        ld = put(t, KIND_LOAD, a, pc, 64'h0, i == 0 ? 1 : 4);
        sd = put(t, KIND_STORE, a, pc + 64'd4, value + 64'(i) + 64'd1, 1);
        rob.data_from[t][sd.index] = ld.index;
      end
    endfunction

    function void loop_sample();
      case (stage)
        0: if (quiet()) begin
          add_loop(0, loop_iterations);
          if (episode == 1) add_loop(1, loop_iterations);
          cmt_at.delete();
          next_stage();
        end
        1: begin
          for (int s = 0; s < SLOTS; s++)
            if (committed_now(rob.drv_cmt[s])) cmt_at.push_back(cycle);
          if (quiet()) begin
            int first;
            first = 40 * (episode + 1);
            if (cmt_at.size() != 2 * loop_iterations * (episode + 1)) begin
              stop($sformatf("load-store loop on %0d threads: %0d commits seen, expected %0d",
                             episode + 1, cmt_at.size(), 2 * loop_iterations * (episode + 1)));
              return;
            end
            loop_rate[episode] = real'(cmt_at.size() - 1 - first) /
                                 real'(cmt_at[cmt_at.size()-1] - cmt_at[first]);
            episode++;
            stage = 0;
            if (episode == 2) finished = 1'b1;
          end
        end
        default: ;
      endcase
    endfunction

    // =========================================================================
    // Figures and scenario checks
    // =========================================================================
    function void requirements();
      case (test)
        "pool_corner": begin
          string waits;
          waits = "";
          for (int e = 0; e < MIN_EPISODES; e++)
            waits = {waits, $sformatf(" %0d/%0d", pass_wait[e][0], pass_wait[e][1])};
          $display("POOL   thread at its minimum (16 LQ, 12 SQ) with the other at its maximum (48 LQ, 36 SQ) reached in %0d of 8 episodes, fill cycles %0d %0d %0d %0d (one op a cycle) %0d %0d %0d %0d (two)",
                   stats.get("pool_corner_filled"), fill_cycles[0], fill_cycles[1],
                   fill_cycles[2], fill_cycles[3], fill_cycles[4], fill_cycles[5],
                   fill_cycles[6], fill_cycles[7]);
          $display("POOL   cycles from the last take near its minimum of the thread at its minimum to the first take beyond half of the other, LQ/SQ per episode:%s (target more than 128, the later within %0d of its lapse, late in %0d episodes)",
                   waits, PASS_SLACK, pass_late);
          $display("POOL   last pool entry contests with the thread at its minimum contending %0d, lost by it %0d times (target none), in order %s",
                   held_contests, held_lost, held_order);
          $display("POOL   last pool entry contests after its contention lapsed %0d, won by the thread at its minimum %0d times and by the other %0d times (target both), in order %s",
                   lapsed_contests, lapsed_min_wins, lapsed_full_wins, lapsed_order);
          $display("POOL   both threads at half of the LQ (32) and of the SQ (24) reached in %0d of 4 episodes, fill cycles %0d %0d (one op a cycle) %0d %0d (two)",
                   stats.get("pool_corner_equal_filled"), equal_fill_cycles[0],
                   equal_fill_cycles[1], equal_fill_cycles[2], equal_fill_cycles[3]);
          $display("POOL   rounds with two free pool entries and both threads one below half %0d, both taking one in the same cycle %0d times (target all), in order %s",
                   pairs, pairs_both, pair_order);
          $display("POOL   room checked with 1 to 3 pool entries free and both threads ready in %0d LQ and %0d SQ cycles, odd splits %0d and %0d, cap deciding %0d and %0d",
                   stats.get("room_lq_short_pool"), stats.get("room_sq_short_pool"),
                   stats.get("room_lq_split_odd"), stats.get("room_sq_split_odd"),
                   stats.get("room_lq_cap_decides"), stats.get("room_sq_cap_decides"));
          if (stats.get("room_lq_split_odd") == 0 || stats.get("room_sq_split_odd") == 0)
            fail("no odd split of a short pool was checked in the LQ and in the SQ");
          if (stats.get("room_lq_cap_decides") == 0 || stats.get("room_sq_cap_decides") == 0)
            fail("no cycle in which the contention cap decides room was checked in the LQ and in the SQ");
          if (stats.get("pool_corner_filled") != 8)
            fail($sformatf("%0d of 8 episodes reached the minimum and maximum",
                           stats.get("pool_corner_filled")));
          if (pass_late != 0)
            fail($sformatf("in %0d episodes the full thread passed half of a queue more than %0d cycles after the contention lapsed",
                           pass_late, PASS_SLACK));
          if (stats.get("pool_corner_equal_filled") != 4)
            fail($sformatf("%0d of 4 episodes reached equal holdings",
                           stats.get("pool_corner_equal_filled")));
          if (held_contests < 8)
            fail($sformatf("only %0d contests with the thread at its minimum contending were decided",
                           held_contests));
          else if (held_lost != 0)
            fail($sformatf("the thread at its minimum lost %0d of %0d contests in which it contended",
                           held_lost, held_contests));
          if (lapsed_contests < 8)
            fail($sformatf("only %0d contests after the contention lapsed were decided",
                           lapsed_contests));
          else if (lapsed_min_wins == 0 || lapsed_full_wins == 0)
            fail($sformatf("the %s won all %0d contests after the contention lapsed",
                           lapsed_min_wins == 0 ? "full thread" : "thread at its minimum",
                           lapsed_contests));
          if (pairs < 12)
            fail($sformatf("only %0d rounds with equal holdings were decided", pairs));
          else if (pairs_both != pairs)
            fail($sformatf("both threads took a pool entry in the same cycle in %0d of %0d rounds with equal holdings, in order %s",
                           pairs_both, pairs, pair_order));
        end
        "fairness_store_miss": begin
          if (stats.get("fairness_share_full") != 64'(THREADS) || stats.get("l1_drain_miss") < 40)
            fail($sformatf("store thread reached its SQ share %0d times with %0d drain misses, expected %0d times and 40 misses",
                           stats.get("fairness_share_full"), stats.get("l1_drain_miss"), THREADS));
          for (int b = 0; b < THREADS; b++) begin
            real ratio;
            if (!measured[b]) begin
              fail($sformatf("committed-load rate of thread %0d not measured", b));
              continue;
            end
            ratio = 100.0 * shared_rate[b] / alone_rate[b];
            $display("FAIRNESS thread %0d committed loads per cycle alone %0.3f, while thread %0d fills its SQ share with missing stores %0.3f, ratio %0.1f%% (target at least 85%%; thread %0d held %0d to 36 SQ entries, mean %0.1f)",
                     b, alone_rate[b], 1 - b, shared_rate[b], ratio, 1 - b, share_min[1-b],
                     real'(share_sum[1-b]) / real'(share_cycles[1-b]));
            if (ratio < 85.0)
              fail($sformatf("thread %0d keeps %0.1f%% of its committed-load rate, below 85%%", b,
                             ratio));
          end
        end
        "fairness_store_alias",
        "fairness_store_total",
        "fairness_store_pair",
        "fairness_pair_late2",
        "fairness_pair_late4",
        "fairness_pair_drawn": fairness_figures();
        "store_stream": begin
          for (int t = 0; t < THREADS; t++) begin
            $display("STORES thread %0d store stream, stores 50 to 550 of 600: completed %0.3f per cycle, committed %0.3f per cycle (target at least 0.9)",
                     t, cmpl_rate[t], cmt_rate[t]);
            if (cmpl_rate[t] < 0.9 || cmt_rate[t] < 0.9)
              fail($sformatf("store stream of thread %0d completes %0.3f and commits %0.3f stores per cycle, below 0.9",
                             t, cmpl_rate[t], cmt_rate[t]));
          end
        end
        "ld_st_loop":
          $display("LOOP   ld; sd; addi; addi; bne, %0d iterations a thread, committed memory ops per cycle after iteration 20: one thread %0.3f, two threads %0.3f",
                   loop_iterations, loop_rate[0], loop_rate[1]);
        default: ;
      endcase
    endfunction

    function void fairness_figures();
      string line;
      string body;
      string step_names;
      string late_from;
      line = loop_body == LOOP_TOTAL ? "FAIRTOTAL" :
             loop_body == LOOP_PAIR  ? "FAIRPAIR"  : "FAIRALIAS";
      body = loop_body == LOOP_TOTAL ? "ld; ld; lw; ld; ld; sd; sd" :
             loop_body == LOOP_PAIR  ? "ld; ld; lw; sd; sd" : "ld; ld; lw; sd";
      late_from = "the cycle after the dispatch response";
      if (operand_timing != "") begin
        body      = {body, ", ", operand_timing};
        late_from = "the cycle set for it";
      end
      step_names = "dispatch response to completion, completion to commit, commit to drain accepted, accepted to ack, dispatch to ack";
      if (stats.get("fairness_share_full") != 64'(THREADS))
        fail($sformatf("store thread reached its SQ share %0d times, expected %0d",
                       stats.get("fairness_share_full"), THREADS));
      if (store_missed < ALIAS_MISSES || store_acked != store_missed)
        fail($sformatf("store thread's drains answered with %0d misses and %0d acks, expected one miss and one ack after the fill for each store, at least %0d",
                       store_missed, store_acked, ALIAS_MISSES));
      if (load_refused != 0)
        fail($sformatf("%0d drains of the load thread were refused, expected every one acked",
                       load_refused));
      if (stats.get("l1_load_miss") != 0 || stats.get("l1_load_replay") != 0)
        fail($sformatf("L1 load requests answered with %0d misses and %0d replays, expected every one to hit",
                       stats.get("l1_load_miss"), stats.get("l1_load_replay")));
      for (int b = 0; b < THREADS; b++) begin
        real ratio;
        real mean;
        if (!measured[b]) begin
          fail($sformatf("committed-load rate of thread %0d not measured", b));
          continue;
        end
        ratio = 100.0 * shared_rate[b] / alone_rate[b];
        mean  = real'(share_sum[1-b]) / real'(share_cycles[1-b]);
        $display("%s thread %0d %s, committed loads per cycle over %0d cycles after %0d of warm-up: alone %0.3f, while thread %0d fills its SQ share with missing stores %0.3f, share of solo %0.1f%% (target at least 85%%); thread %0d held %0d to %0d SQ entries, mean %0.1f",
                 line, b, body, ALIAS_WINDOW, ALIAS_WARM, alone_rate[b], 1 - b, shared_rate[b],
                 ratio, 1 - b, share_min[1-b], share_max[1-b], mean);
        $display("%s thread %0d committed ops with an operand later than %s: alone %0d of %0d, beside thread %0d %0d of %0d",
                 line, b, late_from, alone_late[b], alone_ops[b], 1 - b, shared_late[b],
                 shared_ops[b]);
        for (int run = 0; run < 2; run++) begin
          if (step_stores[b][run] == 0)
            fail($sformatf("thread %0d committed no store in its window %s", b,
                           run == 0 ? "alone" : "beside the store thread"));
          $display("%s thread %0d stores %s, %0d committed in the window, mean cycles of %s: %0.1f %0.1f %0.1f %0.1f %0.1f; undrained stores mean %0.1f, of them committed %0.1f; disp_ready low %0d cycles; no op offered with a store next and SQ room 0 in %0d cycles",
                   line, b, run == 0 ? "alone" : $sformatf("beside thread %0d", 1 - b),
                   step_stores[b][run], step_names, step_mean[b][run][0], step_mean[b][run][1],
                   step_mean[b][run][2], step_mean[b][run][3], step_mean[b][run][4],
                   held_mean[b][run], undrained_mean[b][run], ready_low_cycles[b][run],
                   room_stall_cycles[b][run]);
        end
        if (ratio < 85.0)
          fail($sformatf("thread %0d keeps %0.1f%% of its committed-load rate (%0.3f beside thread %0d's stores to missing lines, %0.3f alone, thread %0d holding %0.1f SQ entries on average), below 85%%",
                         b, ratio, shared_rate[b], 1 - b, alone_rate[b], 1 - b, mean));
      end
    endfunction

    // =========================================================================
    // Entry sweep at the end of every run
    // =========================================================================
    // Once the run has committed and drained, both threads must be offered
    // room 2 in both queues, and together take every LQ and SQ entry, each
    // index once. The sweep is then flushed and the room must come back.
    function bit room_full(string when);
      for (int t = 0; t < THREADS; t++)
        if (vif.disp_ready[t] !== 1'b1 || vif.disp_lq_room[2*t+:2] !== 2'd2 ||
            vif.disp_sq_room[2*t+:2] !== 2'd2) begin
          fail($sformatf("%s thread %0d has ready %b, LQ room %0d and SQ room %0d, expected ready with room 2",
                         when, t, vif.disp_ready[t], vif.disp_lq_room[2*t+:2],
                         vif.disp_sq_room[2*t+:2]));
          return 1'b0;
        end
      return 1'b1;
    endfunction

    function bit sweep();
      case (sweep_stage)
        0: begin
          sweep_at    = cycle;
          sweep_stage = 1;
        end
        // the probe of the random tests may have flushed a cycle ago
        1: if (cycle - sweep_at >= 12) begin
          if (!room_full("after the run,")) return 1'b1;
          for (int t = 0; t < THREADS; t++) begin
            sweep_first[t] = rob.prog[t].size();
            for (int i = 0; i < 8; i++) begin
              for (int k = 0; k < 4; k++)
                void'(put(t, KIND_LOAD, load_word(t, 32 * i + k), env.pc_base[t] + 64'hd00));
              for (int k = 0; k < 3; k++)
                void'(put(t, KIND_STORE, store_word(t, 24 * i + k), env.pc_base[t] + 64'hd04));
            end
            rob.withhold[t]   = 1'b1;
            rob.disp_limit[t] = 1 << 30;
            rob.disp_max[t]   = SLOTS;
          end
          knobs.pct_disp       = 100;
          knobs.permille_flush = 0;
          sweep_at    = cycle;
          sweep_stage = 2;
        end
        2: begin
          bit lq_seen[LQ_ENTRIES];
          bit sq_seen[SQ_ENTRIES];
          int lq_n;
          int sq_n;
          bit all;
          lq_n = 0;
          sq_n = 0;
          all  = 1'b1;
          for (int t = 0; t < THREADS; t++) begin
            if (rob.disp_ptr[t] < rob.prog[t].size()) all = 1'b0;
            for (int i = 0; i < rob.rob[t].size(); i++) begin
              nas_inst x;
              x = rob.rob[t][i];
              if (x.op.index < sweep_first[t]) continue;
              if (!x.has_idx) all = 1'b0;
              else if (x.is_load() && !lq_seen[x.idx]) begin
                lq_seen[x.idx] = 1'b1;
                lq_n++;
              end else if (x.is_store() && !sq_seen[x.idx]) begin
                sq_seen[x.idx] = 1'b1;
                sq_n++;
              end
            end
          end
          if (all && lq_n == LQ_ENTRIES && sq_n == SQ_ENTRIES) begin
            stats.bump("sweep_all_entries");
            rob.req_flush_thread     = 0;
            rob.req_flush_tag        = rob.prog[0][sweep_first[0]].tag;
            rob.truncate_on_flush[0] = 1'b1;
            sweep_stage = 3;
          end else if (cycle - sweep_at > 400) begin
            fail($sformatf("after the run the two threads took %0d of %0d LQ and %0d of %0d SQ entries (entry lost?)",
                           lq_n, LQ_ENTRIES, sq_n, SQ_ENTRIES));
            return 1'b1;
          end
        end
        3: begin
          rob.req_flush_thread     = 1;
          rob.req_flush_tag        = rob.prog[1][sweep_first[1]].tag;
          rob.truncate_on_flush[1] = 1'b1;
          for (int t = 0; t < THREADS; t++) rob.withhold[t] = 1'b0;
          sweep_at    = cycle;
          sweep_stage = 4;
        end
        4: if (cycle - sweep_at >= 12) begin
          void'(room_full("after the sweep was flushed,"));
          sweep_stage = 5;
          return 1'b1;
        end
        default: return 1'b1;
      endcase
      return 1'b0;
    endfunction
  endclass
