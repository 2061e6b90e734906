// =============================================================================
// nas_dc_tb_env.svh : environment, reset, test scripts and end of run
// =============================================================================

class nas_dc_env;
  virtual nas_dc_if vif;
  nas_dc_knobs      knobs;
  nas_dc_stats      stats;
  nas_dc_model      md;
  nas_dc_home       home;
  nas_dc_core       core;

  string            test;
  int               seed;
  bit               finished;
  longint           max_cycles;
  longint           watchdog;
  longint           traffic_cycles;

  // reset
  bit               in_reset;
  int               rel_edges;
  longint           release_at;
  longint           reset_at       [$];
  int               resets;
  int               first_accesses;
  nas_dc_load       first_loads    [$];

  // test flow
  int               phase;
  longint           phase_at;
  line_t            lines          [$];
  int               mshr_max;
  int               mshr_named_max;
  longint           meas_start;
  longint           meas_replays;
  longint           meas_hits;
  longint           meas_loads;
  nas_dc_store      meas_stores    [$];
  real              rates          [3];
  string            pair_turns;

  function new(virtual nas_dc_if v);
    vif   = v;
    knobs = new();
    stats = new();
    md    = new(stats);
    home  = new(v, knobs, stats, md);
    core  = new(v, knobs, stats, md);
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
    cycle             = 0;
    max_cycles        = 400000;
    watchdog          = 4000;
    traffic_cycles    = 20000;
    release_at        = 4;
    vif.rst_n         = 1'b1;
    in_reset          = 1'b0;
    core.first_accept = -1;
    make_pool();
    case (test)
      "smoke", "reset_start", "ld_pair", "drain_rate", "mshr_stream", "no_victim": knobs.quiet();
      "rand_mix": ;
      "rand_busy": begin
        knobs.ld_rate     = '{80, 80};
        knobs.dr_rate     = 70;
        knobs.peer_rate   = 10;
        knobs.a_ready_pct = 40;
        knobs.c_ready_pct = 40;
        knobs.e_ready_pct = 40;
        knobs.amo_rate    = 4;
      end
      "rand_hot": begin
        // four lines of one set, taken back and forth by the peers
        knobs.hot_lines = 4;
        knobs.peer_rate = 15;
        knobs.amo_rate  = 6;
      end
      "rand_amo": begin
        knobs.amo_rate         = 40;
        knobs.unlock_delay_max = 20;
        knobs.peer_rate        = 8;
        knobs.dr_rate          = 20;
      end
      "rand_evict": begin
        // the ten lines of one set, two more than its ways
        knobs.hot_lines = 10;
        knobs.ld_rate   = '{70, 70};
        knobs.dr_rate   = 50;
      end
      "rand_slow": begin
        knobs.a_ready_pct     = 15;
        knobs.c_ready_pct     = 10;
        knobs.e_ready_pct     = 15;
        knobs.b_gap_max       = 20;
        knobs.d_beat_gap_pct  = 60;
        knobs.rack_delay_max  = 30;
        knobs.grant_delay_max = 40;
        knobs.peer_rate       = 10;
      end
      "reset_mid": begin
        traffic_cycles = 12000;
        reset_at       = '{later(3000, 5000), later(7000, 9000)};
      end
      default: begin
        fail($sformatf("unknown test %s", test));
        finished = 1'b1;
      end
    endcase
    if ($value$plusargs("cycles=%d", traffic_cycles)) max_cycles = traffic_cycles * 20;
    core.drive_idle();
    home.drive_idle();
  endfunction

  // Lines that collide: two sets on one pair of banks, more lines than
  // ways, and a few lines of a set on the other banks.
  function void make_pool();
    int    set_a = 2 * draw(0, 30);
    int    sets[3] = '{set_a, set_a + 2, set_a + 1};
    int    counts[3] = '{10, 9, 5};
    line_t l;
    for (int s = 0; s < 3; s++)
    for (int i = 0; i < counts[s]; i++) begin
      l = {44'({$urandom(), $urandom()}) | 44'h1, 6'(sets[s])};
      l[DC_LINE_W-1-:8] = 8'(i);
      lines.push_back(l);
    end
    foreach (lines[i]) begin
      core.pool.push_back(lines[i]);
      home.pool.push_back(lines[i]);
      void'(md.get(lines[i]));
    end
  endfunction

  // =========================================================================
  // Cycle phases
  // =========================================================================
  function bit operating();
    return vif.rst_n === 1'b1 && rel_edges >= 3;
  endfunction

  function void drive();
    cycle++;
    if (vif.rst_n !== 1'b1 && cycle >= release_at) vif.rst_n = 1'b1;
    if (vif.rst_n === 1'b1 && reset_at.size() != 0 && cycle == reset_at[0]) begin
      void'(reset_at.pop_front());
      vif.rst_n  = 1'b0;
      release_at = later(1, 4);
      resets++;
      note("reset asserted in traffic");
    end
    if (!operating()) begin
      core.drive_idle();
      home.drive_idle();
      return;
    end
    core.operating = 1'b1;
    script_drive();
    core.drive();
    home.drive();
  endfunction

  function void check_quiet(string when);
    if (vif.l1ld_resp_valid !== 2'b00 || vif.l1fill_valid !== 1'b0 || vif.l1dr_req_ready !== 1'b0 ||
          vif.l1dr_resp_valid !== 1'b0 || vif.l1inv_valid !== 1'b0 || vif.link_a_valid !== 1'b0 ||
          vif.link_b_ready !== 1'b0 || vif.link_c_valid !== 1'b0 || vif.link_d_ready !== 1'b0 ||
          vif.link_e_valid !== 1'b0)
      fail($sformatf(
           {
             "valid or ready output not low %s: ld_resp %b fill %b dr_ready %b dr_resp %b ",
             "inv %b a %b b_ready %b c %b d_ready %b e %b"
           },
           when,
           vif.l1ld_resp_valid,
           vif.l1fill_valid,
           vif.l1dr_req_ready,
           vif.l1dr_resp_valid,
           vif.l1inv_valid,
           vif.link_a_valid,
           vif.link_b_ready,
           vif.link_c_valid,
           vif.link_d_ready,
           vif.link_e_valid
           ));
  endfunction

  function void enter_reset();
    in_reset = 1'b1;
    core.reset();
    md.reset();
    home.reset();
  endfunction

  function void sample ();
    if (vif.rst_n !== 1'b1) begin
      if (!in_reset) enter_reset();
      check_quiet("in reset");
      end_cycle();
      return;
    end
    if (in_reset) begin
      in_reset  = 1'b0;
      rel_edges = 0;
    end
    rel_edges++;
    if (rel_edges <= 3) begin
      check_quiet($sformatf("before edge %0d after reset", rel_edges));
      end_cycle();
      return;
    end
    core.sample_fill();
    core.sample_drain_accept();
    core.sample_drain_resp();
    core.sample_load_resp();
    core.sample_load_req();
    core.sample_inv();
    home.sample();
    md.prune_writes();
    observe();
    core.step();
    script_sample();
    check_watchdog();
    end_cycle();
  endfunction

  function void observe();
    int busy = 0;
    if ($isunknown({vif.obs_mshr_busy, vif.obs_wq_busy})) begin
      fail("observation net dc_mshr_busy or dc_wq_busy unknown");
      return;
    end
    for (int m = 0; m < DC_MSHRS; m++) busy += vif.obs_mshr_busy[m];
    if (busy > mshr_max) mshr_max = busy;
    if (md.mshrs_named() > mshr_named_max) mshr_named_max = md.mshrs_named();
  endfunction

  function void check_watchdog();
    longint last = core.last_progress > home.last_progress ? core.last_progress : home.last_progress;
    if (core.idle() && home.idle()) begin
      core.last_progress = cycle;
      return;
    end
    if (cycle - last > watchdog)
      fail($sformatf(
           "watchdog: no progress for %0d cycles (loads waiting %0d/%0d, drains %0d/%0d, AMO states %0d/%0d)",
           watchdog,
           core.pend[0].size(),
           core.pend[1].size(),
           core.prog[0].size(),
           core.prog[1].size(),
           core.amo_state[0],
           core.amo_state[1]
           ));
  endfunction

  function void end_cycle();
    if (failed && !keep_going) finished = 1'b1;
    if (cycle >= max_cycles) begin
      fail($sformatf("cycle limit %0d reached", max_cycles));
      finished = 1'b1;
    end
  endfunction

  function bit quiet_now();
    return core.idle() && home.idle();
  endfunction

  function void next_phase();
    phase++;
    phase_at = cycle;
  endfunction

  // =========================================================================
  // Scripts
  // =========================================================================
  function void script_drive();
    if (test == "reset_mid" && rel_edges == 3 && resets > first_accesses) begin
      // first cycle in which the ports work after the reset
      first_accesses++;
      for (int p = 0; p < DC_LD_PORTS; p++)
      first_loads.push_back(core.push_load(p, core.pick_addr()));
      void'(core.push_store(0, core.pick_addr(), rand64(), 8'hff));
      note("access in the first working cycle after reset");
    end
  endfunction

  function void script_sample();
    case (test)
      "smoke", "reset_start": smoke();
      "ld_pair":              ld_pair();
      "drain_rate":           drain_rate();
      "mshr_stream":          mshr_stream();
      "no_victim":            no_victim();
      default:                random_run();
    endcase
  endfunction

  // Random traffic, then a quiet end in which every line is taken back.
  function void random_run();
    case (phase)
      0: begin
        core.gen_on = 1'b1;
        next_phase();
      end
      1:
      if (cycle >= traffic_cycles) begin
        core.gen_on   = 1'b0;
        home.peers_on = 1'b0;
        next_phase();
      end
      2:
      if (quiet_now()) begin
        home.collect_all();
        next_phase();
      end
      3:
      if (quiet_now()) begin
        // the cache holds nothing now, so every one of these loads must miss
        foreach (lines[i]) void'(core.push_load(i % 2, {lines[i], 3'(i), 3'b0}));
        meas_hits = core.ld_hits;
        next_phase();
      end
      4:
      if (quiet_now()) begin
        need("hits after every line was taken back", core.ld_hits - meas_hits,
             longint'(lines.size()));
        random_needs();
        finished = 1'b1;
      end
      default: ;
    endcase
  endfunction

  // Events that every random test must reach, so that a stimulus that
  // stopped working does not pass quietly.
  function void random_needs();
    need("load hits", core.ld_hits, 1000);
    need("drain acks", core.dr_acks, 100);
    need("SC acks", stats.get("sc_ack"), 5);
    need("locked hits", stats.get("amo_locked_hit"), 10);
    need("invalidations", stats.get("invalidations"), 100);
    need("probes toN", stats.get("probe_ton"), 20);
    need("probes toS", stats.get("probe_tos"), 10);
    need("ProbeAcks with data", stats.get("probeack_data"), 10);
    if (knobs.hot_lines == 0 || knobs.hot_lines > DC_WAYS)
      need("Releases with data", stats.get("release_data"), 10);
  endfunction

  function void smoke();
    line_t l = lines[0];
    addr_t a = {l, 6'h08};
    case (phase)
      0: begin
        home.peers_on = 1'b0;
        void'(core.push_load(0, a));
        next_phase();
      end
      1:
      if (quiet_now()) begin
        void'(core.push_store(0, a, 64'h0123_4567_89ab_cdef, 8'h3c));
        next_phase();
      end
      2:
      if (quiet_now()) begin
        void'(core.push_load(1, a));
        next_phase();
      end
      3:
      if (quiet_now()) begin
        home.peer_request(1, l, PERM_U, 1'b0);
        next_phase();
      end
      4:
      if (quiet_now()) begin
        void'(core.push_load(0, a));
        next_phase();
      end
      5:
      if (quiet_now()) begin
        need("hits", core.ld_hits, 3);
        need("drain acks", core.dr_acks, 1);
        need("fills", md.fills_seen, 2);
        need("probes", stats.get("probe_ton"), 1);
        need("invalidations", stats.get("invalidations"), 1);
        $display("FIGURE hit_latency %0d", md.hit_latency_max);
        finished = 1'b1;
      end
      default: ;
    endcase
  endfunction

  function void need(string what, longint got, longint least);
    if (got < least) fail($sformatf("%s: %0d, expected at least %0d", what, got, least));
  endfunction

  // -------------------------------------------------------------------------
  // Two loads a cycle
  // -------------------------------------------------------------------------
  function void ld_pair();
    line_t even = lines[0];
    line_t odd = lines[19];
    case (phase)
      0: begin
        home.peers_on = 1'b0;
        for (int w = 0; w < 8; w += 4) begin
          void'(core.push_load(0, {even, 3'(w), 3'b0}));
          void'(core.push_load(1, {odd, 3'(w), 3'b0}));
        end
        next_phase();
      end
      1:
      if (quiet_now()) begin
        meas_start   = cycle + 1;
        meas_replays = core.ld_replays[0] + core.ld_replays[1];
        meas_hits    = core.ld_hits;
        next_phase();
      end
      2: begin
        if (cycle - meas_start < 300) begin
          // pairs: two halves of one line, two sets on other banks, one row
          case ((cycle - meas_start) % 3)
            0: begin
              void'(core.push_load(0, {even, 3'(draw(0, 3)), 3'b0}));
              void'(core.push_load(1, {even, 3'(draw(4, 7)), 3'b0}));
            end
            1: begin
              void'(core.push_load(0, {odd, 3'(draw(0, 7)), 3'b0}));
              void'(core.push_load(1, {even, 3'(draw(0, 7)), 3'b0}));
            end
            default: begin
              void'(core.push_load(0, {odd, 3'(draw(4, 7)), 3'b0}));
              void'(core.push_load(1, {odd, 3'(draw(4, 7)), 3'b0}));
            end
          endcase
        end else if (quiet_now()) begin
          longint replays = core.ld_replays[0] + core.ld_replays[1] - meas_replays;
          longint hits = core.ld_hits - meas_hits;
          $display("FIGURE hit_latency %0d", md.hit_latency_max);
          $display("FIGURE ld_pair_replays %0d", replays);
          $display("FIGURE ld_pair_loads_per_cycle %0.2f", real'(hits) / 300.0);
          if (md.hit_latency_max != 2) fail("hit latency is not 2 cycles");
          if (replays != 0)
            fail($sformatf("%0d replays of load pairs to different banks or one row", replays));
          if (hits != 600) fail($sformatf("%0d hits of 600 paired loads", hits));
          void'(core.push_load(0, {lines[1], 6'h0}));
          next_phase();
        end
      end
      3:
      if (quiet_now()) begin
        meas_start = cycle + 1;
        pair_turns = "";
        next_phase();
      end
      4: begin
        // one pair every eight cycles to two rows of one bank, so that the
        // replayed load retries alone
        if ((cycle - meas_start) % 8 == 0 && cycle - meas_start < 320) begin
          void'(core.push_load(0, {even, 1'b0, 2'(draw(0, 3)), 3'b0}));
          void'(core.push_load(1, {lines[1], 1'b0, 2'(draw(0, 3)), 3'b0}));
        end
        if ((cycle - meas_start) % 8 == 3 && cycle - meas_start < 323) pair_result();
        if (cycle - meas_start >= 323 && quiet_now()) begin
          $display("FIGURE ld_pair_conflict_turns %s", pair_turns);
          finished = 1'b1;
        end
      end
      default: ;
    endcase
  endfunction

  // Two loads to two rows of one bank: exactly one replays with BANK, and
  // the ports take turns.
  function void pair_result();
    int replayed = -1;
    for (int p = 0; p < DC_LD_PORTS; p++) begin
      if (core.last_at[p] != cycle - 2) begin
        fail($sformatf("no answer on port %0d to the pair of cycle %0d", p, cycle - 2));
        return;
      end
      if (core.last_status[p] == ST_REPLAY) begin
        if (core.last_cause[p] != int'(DC_CAUSE_BANK))
          fail($sformatf(
               "pair of cycle %0d: port %0d replayed with %s",
               cycle - 2,
               p,
               cause_name(
                   core.last_cause[p]
               )
               ));
        if (replayed >= 0) fail($sformatf("pair of cycle %0d: both ports replayed", cycle - 2));
        replayed = p;
      end
    end
    if (replayed < 0) begin
      fail($sformatf("pair of cycle %0d to two rows of one bank: no replay", cycle - 2));
      return;
    end
    pair_turns = {pair_turns, $sformatf("%0d", replayed)};
    if (pair_turns.len() > 1 && pair_turns[pair_turns.len()-1] == pair_turns[pair_turns.len()-2])
      fail($sformatf("pair of cycle %0d: port %0d replayed twice in a row", cycle - 2, replayed));
  endfunction

  // -------------------------------------------------------------------------
  // Drains per cycle
  // -------------------------------------------------------------------------
  function void drain_rate();
    // x and z share a set, so their halves share banks and differ in rows
    line_t x = lines[0];
    line_t z = lines[1];
    line_t y = lines[19];
    int    n = 48;
    case (phase)
      0: begin
        home.peers_on = 1'b0;
        void'(core.push_store(0, {x, 6'h0}, rand64(), 8'hff));
        void'(core.push_store(0, {y, 6'h0}, rand64(), 8'hff));
        void'(core.push_store(0, {z, 6'h0}, rand64(), 8'hff));
        next_phase();
      end
      1, 3, 5:
      if (quiet_now()) begin
        int k = (phase - 1) / 2;
        core.first_accept = -1;
        meas_start        = core.dr_accepts;
        for (int i = 0; i < n; i++) begin
          addr_t a;
          case (k)
            0: a = {x, 1'b0, 2'(i), 3'b0};
            1:
            a = (i % 4 == 0) ? {x, 1'b0, 2'(i), 3'b0} : (i % 4 == 1) ? {y, 1'b0, 2'(i), 3'b0} :
                     (i % 4 == 2) ? {x, 1'b1, 2'(i), 3'b0} : {y, 1'b1, 2'(i), 3'b0};
            default: a = (i % 2 == 0) ? {x, 1'b0, 2'(i), 3'b0} : {z, 1'b0, 2'(i), 3'b0};
          endcase
          void'(core.push_store(0, a, rand64(), core.rand_mask()));
        end
        next_phase();
      end
      2, 4, 6:
      if (quiet_now()) begin
        int k = (phase - 2) / 2;
        string names[3] = '{"drain_rate_one_row", "drain_rate_banks", "drain_rate_alt_rows"};
        longint accepted = core.dr_accepts - meas_start;
        rates[k] = real'(n) / real'(core.last_accept - core.first_accept + 1);
        $display("FIGURE %s %0.2f (%0d acceptances for %0d stores)", names[k], rates[k], accepted,
                 n);
        if (accepted != longint'(n))
          fail($sformatf("%s: %0d acceptances for %0d stores to lines in M", names[k], accepted, n
               ));
        next_phase();
        if (phase == 7) begin
          if (rates[0] < 0.95)
            fail($sformatf("drains to one row: %0.2f a cycle, expected 1", rates[0]));
          if (rates[1] < 0.95)
            fail($sformatf("drains to rows of different banks: %0.2f a cycle, expected 1", rates[1]
                 ));
          if (rates[2] < 0.45)
            fail($sformatf(
                 "drains alternating two rows of one bank: %0.2f a cycle, expected about 0.5",
                 rates[2]
                 ));
          finished = 1'b1;
        end
      end
      default: ;
    endcase
  endfunction

  // -------------------------------------------------------------------------
  // MSHRs under a miss stream
  // -------------------------------------------------------------------------
  function void no_victim();
    case (phase)
      0: begin
        home.peers_on          = 1'b0;
        knobs.unlock_delay_min = 300;
        knobs.unlock_delay_max = 300;
        core.start_amo(0, {lines[0], 6'h0});
        next_phase();
      end
      1:
      if (core.amo_state[0] == A_LOCKED) begin
        // seven misses reserve the other ways of the set, the eighth finds
        // no victim while the first way is locked
        knobs.grant_delay_min = 400;
        knobs.grant_delay_max = 440;
        for (int i = 1; i <= 8; i++) void'(core.push_load(1, {lines[i], 6'h0}));
        next_phase();
      end
      2:
      if (quiet_now()) begin
        need("NO_VICTIM replays", stats.ld_cause[1][DC_CAUSE_NO_VICTIM], 1);
        finished = 1'b1;
      end
      default: ;
    endcase
  endfunction

  function void mshr_stream();
    case (phase)
      0: begin
        home.peers_on         = 1'b0;
        knobs.grant_delay_min = 120;
        knobs.grant_delay_max = 160;
        for (int i = 0; i < 16; i++) begin
          line_t l = {44'({$urandom(), $urandom()}), 6'(i * 4)};
          void'(core.push_load(i % 2, {l, 6'h0}));
        end
        mshr_max       = 0;
        mshr_named_max = 0;
        next_phase();
      end
      1:
      if (quiet_now()) begin
        $display("FIGURE mshr_in_use_max %0d (dc_mshr_busy), %0d (named by misses)", mshr_max,
                 mshr_named_max);
        if (mshr_max != DC_MSHRS || mshr_named_max != DC_MSHRS)
          fail($sformatf(
               "MSHRs in use at once: %0d busy, %0d named, expected %0d",
               mshr_max,
               mshr_named_max,
               DC_MSHRS
               ));
        finished = 1'b1;
      end
      default: ;
    endcase
  endfunction

  // =========================================================================
  // End of run
  // =========================================================================
  function void end_checks();
    if (failed) return;
    for (int m = 0; m < DC_MSHRS; m++)
    if (md.mshr_state[m] != M_FREE)
      fail($sformatf(
           "MSHR %0d %s at the end",
           m,
           md.mshr_state[m] == M_NAMED ? "named by a miss and never filled" : "filled, GrantAck not taken"
           ));
    if (test == "reset_mid") begin
      if (first_accesses != 2) fail($sformatf("%0d accesses after 2 resets", first_accesses));
      foreach (first_loads[i])
      if (!first_loads[i].done)
        fail("a load made in the first working cycle after reset never completed");
    end
  endfunction

  function void finish();
    end_checks();
    stats.print();
    $display("COUNT %s %0d", "load_hits", core.ld_hits);
    $display("COUNT %s %0d", "drain_acks", core.dr_acks);
    $display("COUNT %s %0d", "fills", md.fills_seen);
    $display("COUNT %s %0d", "cycles", cycle);
    $display("COUNT %s %0d", "bank_replays_in_a_row_max", core.bank_streak_max);
    $display("COUNT %s %0d", "load_tries_max", core.ld_tries_max);
    $display("COUNT %s %0d", "drain_tries_max", core.dr_tries_max);
    if (failed) begin
      $display("TEST FAILED: %s", first_error);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  endfunction
endclass
