// =============================================================================
// tb_nas_lsm.sv : self-checking unit test of nas_lsm
// =============================================================================

module tb_nas_lsm;

`include "nas_params.vh"
`include "nas_defs.vh"

  // Loop bounds held in variables, so the simulator keeps the loops rolled
  int n_lq = LQ_ENTRIES;
  int n_sq = SQ_ENTRIES;

  localparam CYCLES = 30000;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                              clk;
  logic                              rst_n;
  logic [DISP_SLOTS*TID_W-1:0]       disp_thread;
  logic [DISP_SLOTS-1:0]             alloc_lq_wr_d0;
  logic [DISP_SLOTS*LQ_IDX_W-1:0]    alloc_lq_idx_d0;
  logic [LQ_ENTRIES-1:0]             lq_valid;
  logic [LQ_ENTRIES-1:0]             lq_thread;
  logic [LQ_ENTRIES-1:0]             lq_issue_ok;
  logic [DISP_SLOTS-1:0]             pred_row_wr_d2;
  logic [DISP_SLOTS*LQ_IDX_W-1:0]    pred_row_lq_idx_d2;
  logic [DISP_SLOTS*SQ_ENTRIES-1:0]  pred_row_d2;
  logic [DISP_SLOTS-1:0]             pred_walk_d2;
  logic [SQ_ENTRIES-1:0]             sq_valid;
  logic [SQ_ENTRIES-1:0]             sq_completed;
  logic [LQ_ENTRIES-1:0]             amo_load_hold;
  logic [LD_PIPES-1:0]               amo_sel_block;
  wire  [LD_PIPES*LQ_ENTRIES-1:0]    lsm_sel_c0;
  wire  [LD_PIPES-1:0]               lsm_sel_valid_c0;
  wire  [LD_PIPES*LQ_ENTRIES-1:0]    lsm_grant_c1;
  wire  [LD_PIPES-1:0]               lsm_grant_valid_c1;
  wire  [LQ_ENTRIES*LQ_ENTRIES-1:0]  lsm_older;

  nas_lsm u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .disp_thread       (disp_thread),
      .alloc_lq_wr_d0    (alloc_lq_wr_d0),
      .alloc_lq_idx_d0   (alloc_lq_idx_d0),
      .lq_valid          (lq_valid),
      .lq_thread         (lq_thread),
      .lq_issue_ok       (lq_issue_ok),
      .pred_row_wr_d2    (pred_row_wr_d2),
      .pred_row_lq_idx_d2(pred_row_lq_idx_d2),
      .pred_row_d2       (pred_row_d2),
      .pred_walk_d2      (pred_walk_d2),
      .sq_valid          (sq_valid),
      .sq_completed      (sq_completed),
      .amo_load_hold     (amo_load_hold),
      .amo_sel_block     (amo_sel_block),
      .lsm_sel_c0        (lsm_sel_c0),
      .lsm_sel_valid_c0  (lsm_sel_valid_c0),
      .lsm_grant_c1      (lsm_grant_c1),
      .lsm_grant_valid_c1(lsm_grant_valid_c1),
      .lsm_older         (lsm_older)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Reference state
  // ===========================================================================
  localparam SQ_FREE      = 0;
  localparam SQ_WAITING   = 1;
  localparam SQ_DONE      = 2;

  // Passed-over cycles allowed in a row for the oldest ready load of a
  // thread: a skip, the other thread's walk load and a second skip
  localparam PASS_LIMIT = 3;

  typedef struct {
    int idx;
    int due;
    logic [SQ_ENTRIES-1:0] row;
    bit walk;
  } row_wr_t;

  bit                      valid_m    [LQ_ENTRIES];
  int                      thread_m   [LQ_ENTRIES];
  longint                  seq_m      [LQ_ENTRIES];
  int                      born_m     [LQ_ENTRIES];
  bit                      written_m  [LQ_ENTRIES];
  bit                      addr_m     [LQ_ENTRIES];
  bit                      issued_m   [LQ_ENTRIES];
  logic [SQ_ENTRIES-1:0]   row_m      [LQ_ENTRIES];
  bit                      walk_m     [LQ_ENTRIES];
  bit                      skip_m     [LD_PIPES];
  int                      wait_m     [LQ_ENTRIES];
  int                      sq_state   [SQ_ENTRIES];
  int                      last_m     [LD_PIPES];
  logic [LD_PIPES*LQ_ENTRIES-1:0] sel_prev;
  logic [LD_PIPES-1:0]     sel_valid_prev;
  row_wr_t                 row_wr_q[$];
  longint                  seq_next;

  int cycle;
  int errors;
  int phase;
  bit skip_wait;
  int stat_issued;
  int stat_both_ready;
  int stat_rr_switch;
  int stat_blocked_cycles;
  int stat_max_wait;
  int stat_allocs;
  int stat_deallocs;
  int stat_clear_vs_write;
  int stat_held;
  int stat_blocked_pipe;
  int stat_walk_sel;
  int stat_skips;
  int stat_skip_ready;
  int stat_limit_hits;
  int stat_early_kills;
  int stat_stale_masked;

  // knobs
  int pct_alloc;
  int pct_row_bit;
  int pct_sq_done;
  int pct_dealloc;
  int pct_replay;
  int pct_walk;
  int pct_early_kill;
  int thread_bias;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  task automatic set_phase(input int p);
    phase = p;
    case (p)
      0: begin
        pct_alloc = 60; pct_row_bit = 4; pct_sq_done = 8; pct_dealloc = 6; pct_replay = 30;
        pct_walk = 20; pct_early_kill = 5; thread_bias = 50;
      end
      1: begin
        // heavy rows and slow completion, so loads wait on columns
        pct_alloc = 70; pct_row_bit = 15; pct_sq_done = 2; pct_dealloc = 4; pct_replay = 50;
        pct_walk = 0; pct_early_kill = 0; thread_bias = 50;
      end
      2: begin
        // one thread mostly, many replays
        pct_alloc = 80; pct_row_bit = 2; pct_sq_done = 10; pct_dealloc = 5; pct_replay = 70;
        pct_walk = 50; pct_early_kill = 10; thread_bias = 90;
      end
      default: begin
        pct_alloc = 90; pct_row_bit = 1; pct_sq_done = 20; pct_dealloc = 10; pct_replay = 80;
        pct_walk = 70; pct_early_kill = 5; thread_bias = 50;
      end
    endcase
  endtask

  task automatic model_reset();
    for (int i = 0; i < n_lq; i++) begin
      valid_m[i]   = 1'b0;
      thread_m[i]  = 0;
      seq_m[i]     = 0;
      written_m[i] = 1'b0;
      addr_m[i]    = 1'b0;
      issued_m[i]  = 1'b0;
      row_m[i]     = '0;
      walk_m[i]    = 1'b0;
      wait_m[i]    = 0;
    end
    for (int c = 0; c < n_sq; c++) sq_state[c] = SQ_FREE;
    for (int p = 0; p < LD_PIPES; p++) begin
      last_m[p] = 0;
      skip_m[p] = 1'b0;
    end
    sel_prev       = '0;
    sel_valid_prev = '0;
    row_wr_q.delete();
  endtask

  function automatic logic [SQ_ENTRIES-1:0] keep_now();
    logic [SQ_ENTRIES-1:0] keep;
    for (int c = 0; c < n_sq; c++) keep[c] = (sq_state[c] == SQ_WAITING);
    return keep;
  endfunction

  // ===========================================================================
  // Main loop
  // ===========================================================================
  logic [LD_PIPES*LQ_ENTRIES-1:0] exp_sel;
  logic [LD_PIPES-1:0]            exp_sel_valid;
  int                             exp_pick [LD_PIPES];
  int                             alloc_idx [DISP_SLOTS];
  logic [LQ_ENTRIES-1:0]          passed;

  initial begin
    errors = 0;
    stat_issued = 0; stat_both_ready = 0; stat_rr_switch = 0; stat_blocked_cycles = 0;
    stat_max_wait = 0; stat_allocs = 0; stat_deallocs = 0; stat_clear_vs_write = 0;
    stat_walk_sel = 0; stat_skips = 0; stat_skip_ready = 0; stat_limit_hits = 0;
    stat_early_kills = 0; stat_stale_masked = 0;
    seq_next = 0;
    model_reset();
    set_phase(0);
    disp_thread = '0; alloc_lq_wr_d0 = '0; alloc_lq_idx_d0 = '0;
    lq_valid = '0; lq_thread = '0; lq_issue_ok = '0; amo_load_hold = '0; amo_sel_block = '0;
    stat_held = 0; stat_blocked_pipe = 0;
    pred_row_wr_d2 = '0; pred_row_lq_idx_d2 = '0; pred_row_d2 = '0;
    pred_walk_d2 = '0;
    sq_valid = '0; sq_completed = '0;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n     = 1'b1;
    skip_wait = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      logic [SQ_ENTRIES-1:0] keep;
      logic [LQ_ENTRIES-1:0] ready_exp;

      if (!skip_wait) begin
        @(posedge clk);
        #1;
      end
      skip_wait = 1'b0;

      if (cycle == 6000) set_phase(1);
      if (cycle == 12000) set_phase(2);
      if (cycle == 18000) set_phase(3);
      if (cycle == 24000) set_phase(0);

      // reset in mid-traffic
      if (cycle == 15000) begin
        rst_n = 1'b0;
        model_reset();
        lq_valid = '0; lq_issue_ok = '0; alloc_lq_wr_d0 = '0; pred_row_wr_d2 = '0;
        sq_valid = '0; sq_completed = '0;
        #1;
        if (lsm_sel_valid_c0 != '0 || lsm_grant_valid_c1 != '0) fail("select in reset");
        @(posedge clk);
        #1;
        rst_n     = 1'b1;
        skip_wait = 1'b1;
        continue;
      end

      // -----------------------------------------------------------------------
      // Drive the state of the queues
      // -----------------------------------------------------------------------
      keep = keep_now();
      for (int i = 0; i < n_lq; i++) begin
        lq_valid[i]    = valid_m[i];
        lq_thread[i]   = thread_m[i][0];
        lq_issue_ok[i] = valid_m[i] && written_m[i] && addr_m[i] && !issued_m[i];
      end
      for (int c = 0; c < n_sq; c++) begin
        sq_valid[c]     = (sq_state[c] != SQ_FREE);
        sq_completed[c] = (sq_state[c] == SQ_DONE);
      end

      // loads held by the atomics unit, and a pipe blocked for a locked load
      for (int i = 0; i < n_lq; i++) begin
        amo_load_hold[i] = ($urandom_range(0, 99) < 8);
        if (amo_load_hold[i] && lq_issue_ok[i]) stat_held++;
      end
      amo_sel_block = '0;
      amo_sel_block[0] = ($urandom_range(0, 99) < 5);
      if (amo_sel_block[0]) stat_blocked_pipe++;

      // allocation of free entries, slot 0 older
      alloc_lq_wr_d0 = '0;
      for (int s = 0; s < DISP_SLOTS; s++) begin
        int t;
        alloc_idx[s] = -1;
        t = ($urandom_range(0, 99) < thread_bias) ? 0 : 1;
        disp_thread[s*TID_W+:TID_W] = t;
        if ($urandom_range(0, 99) < pct_alloc) begin
          int start;
          start = $urandom_range(0, LQ_ENTRIES - 1);
          for (int k = 0; k < n_lq; k++) begin
            int i;
            i = (start + k) % LQ_ENTRIES;
            if (!valid_m[i] && !(s == 1 && alloc_idx[0] == i)) begin
              alloc_idx[s] = i;
              break;
            end
          end
          if (alloc_idx[s] >= 0) begin
            alloc_lq_wr_d0[s] = 1'b1;
            alloc_lq_idx_d0[s*LQ_IDX_W+:LQ_IDX_W] = alloc_idx[s];
          end
        end
      end

      // row writes of loads allocated two cycles ago
      pred_row_wr_d2 = '0;
      pred_walk_d2   = '0;
      for (int s = 0; s < DISP_SLOTS; s++) begin
        if (row_wr_q.size() > 0 && row_wr_q[0].due == cycle) begin
          row_wr_t wr;
          wr = row_wr_q.pop_front();
          pred_row_wr_d2[s] = 1'b1;
          pred_row_lq_idx_d2[s*LQ_IDX_W+:LQ_IDX_W] = wr.idx;
          pred_row_d2[s*SQ_ENTRIES+:SQ_ENTRIES]    = wr.row;
          pred_walk_d2[s]                          = wr.walk;
          if ((wr.row & ~keep) != '0) stat_clear_vs_write++;
        end
      end

      #1;

      // -----------------------------------------------------------------------
      // Expected select
      // -----------------------------------------------------------------------
      for (int i = 0; i < n_lq; i++) begin
        ready_exp[i] = lq_issue_ok[i] && ((row_m[i] & keep) == '0) && !amo_load_hold[i];
      end
      exp_sel       = '0;
      exp_sel_valid = '0;
      passed        = '0;
      for (int p = 0; p < LD_PIPES; p++) begin
        int best [NAS_THREADS];
        bit has [NAS_THREADS];
        best[0] = -1;
        best[1] = -1;
        for (int i = p; i < n_lq; i += LD_PIPES) begin
          if (ready_exp[i] && !amo_sel_block[p]) begin
            int t;
            t = thread_m[i];
            if (best[t] < 0 || seq_m[i] < seq_m[best[t]]) best[t] = i;
          end
        end
        has[0] = (best[0] >= 0);
        has[1] = (best[1] >= 0);
        exp_pick[p] = (has[0] && has[1]) ? 1 - last_m[p] : (has[1] ? 1 : 0);
        if (has[0] && has[1]) stat_both_ready++;
        if (skip_m[p]) begin
          // the cycle after a walk load's select is left empty
          stat_skips++;
          if (has[0] || has[1]) stat_skip_ready++;
        end else if (has[0] || has[1]) begin
          exp_sel_valid[p] = 1'b1;
          exp_sel[p*LQ_ENTRIES+best[exp_pick[p]]] = 1'b1;
        end
        // the oldest ready load of each thread that is passed over waits
        for (int t = 0; t < NAS_THREADS; t++) begin
          if (has[t] && (skip_m[p] || exp_pick[p] != t)) begin
            passed[best[t]] = 1'b1;
            stat_blocked_cycles++;
          end
        end
      end

      // runs of consecutive cycles in which an entry is passed over
      for (int i = 0; i < n_lq; i++) begin
        bit selected_now;
        selected_now = 1'b0;
        for (int p = 0; p < LD_PIPES; p++) if (exp_sel[p*LQ_ENTRIES+i]) selected_now = 1'b1;
        if (selected_now && wait_m[i] == PASS_LIMIT) stat_limit_hits++;
        wait_m[i] = passed[i] ? wait_m[i] + 1 : 0;
        if (wait_m[i] > stat_max_wait) stat_max_wait = wait_m[i];
        if (wait_m[i] > PASS_LIMIT) begin
          fail($sformatf("entry %0d passed over %0d times in a row", i, wait_m[i]));
        end
      end

      if (lsm_sel_c0 != exp_sel) begin
        fail($sformatf("select mismatch pipe0 %h/%h pipe1 %h/%h",
                       lsm_sel_c0[0+:LQ_ENTRIES], exp_sel[0+:LQ_ENTRIES],
                       lsm_sel_c0[LQ_ENTRIES+:LQ_ENTRIES], exp_sel[LQ_ENTRIES+:LQ_ENTRIES]));
      end
      if (lsm_sel_valid_c0 != exp_sel_valid) fail("select valid mismatch");
      if (lsm_grant_c1 != sel_prev || lsm_grant_valid_c1 != sel_valid_prev) fail("grant mismatch");

      // Age matrix against allocation order. The row of a load allocated in
      // the previous cycle is written at the end of this one, so it is
      // checked from the next cycle on. Its column must already read zero.
      for (int i = 0; i < n_lq; i++) begin
        if (!valid_m[i] || born_m[i] == cycle - 1) continue;
        for (int j = 0; j < n_lq; j++) begin
          bit exp_older;
          exp_older = valid_m[j] && j != i && thread_m[j] == thread_m[i] && seq_m[j] < seq_m[i];
          if (lsm_older[i*LQ_ENTRIES+j] != exp_older) begin
            fail($sformatf("age bit %0d,%0d is %0d", i, j, lsm_older[i*LQ_ENTRIES+j]));
          end
        end
      end

      // stale column bits of new loads that only the mask hides
      for (int j = 0; j < n_lq; j++) begin
        if (!valid_m[j] || born_m[j] != cycle - 1) continue;
        for (int i = 0; i < n_lq; i++) begin
          if (valid_m[i] && u_dut.age_q[i*LQ_ENTRIES+j]) begin
            stat_stale_masked++;
            break;
          end
        end
      end

      // -----------------------------------------------------------------------
      // Update the model to the end of this cycle
      // -----------------------------------------------------------------------
      for (int p = 0; p < LD_PIPES; p++) begin
        skip_m[p] = 1'b0;
        if (exp_sel_valid[p]) begin
          if (last_m[p] != exp_pick[p]) stat_rr_switch++;
          last_m[p] = exp_pick[p];
          for (int i = p; i < n_lq; i += LD_PIPES) begin
            if (exp_sel[p*LQ_ENTRIES+i] && walk_m[i]) begin
              skip_m[p] = 1'b1;
              stat_walk_sel++;
            end
          end
        end
      end
      sel_prev       = lsm_sel_c0;
      sel_valid_prev = lsm_sel_valid_c0;

      // rows, with this cycle's clears applied after the writes
      for (int s = 0; s < DISP_SLOTS; s++) begin
        if (pred_row_wr_d2[s]) begin
          int i;
          i = pred_row_lq_idx_d2[s*LQ_IDX_W+:LQ_IDX_W];
          row_m[i]     = pred_row_d2[s*SQ_ENTRIES+:SQ_ENTRIES];
          walk_m[i]    = pred_walk_d2[s];
          written_m[i] = valid_m[i];
        end
      end
      for (int i = 0; i < n_lq; i++) row_m[i] &= keep;

      // issue, replay, address arrival and release
      for (int i = 0; i < n_lq; i++) begin
        bit selected;
        selected = 1'b0;
        for (int p = 0; p < LD_PIPES; p++) if (exp_sel[p*LQ_ENTRIES+i]) selected = 1'b1;
        if (selected) begin
          issued_m[i] = 1'b1;
          stat_issued++;
        end else if (valid_m[i]) begin
          if (issued_m[i] && $urandom_range(0, 99) < pct_replay / 4) issued_m[i] = 1'b0;
          if (!addr_m[i] && $urandom_range(0, 99) < 25) addr_m[i] = 1'b1;
          if (written_m[i] && born_m[i] <= cycle - 3 && $urandom_range(0, 99) < pct_dealloc) begin
            valid_m[i] = 1'b0;
            stat_deallocs++;
          end else if (born_m[i] >= cycle - 2 && $urandom_range(0, 99) < pct_early_kill) begin
            // killed in D1 or D2, before or with its row write, and free to
            // be taken again in the next cycle
            valid_m[i] = 1'b0;
            for (int k = row_wr_q.size() - 1; k >= 0; k--) begin
              if (row_wr_q[k].idx == i) row_wr_q.delete(k);
            end
            stat_early_kills++;
            stat_deallocs++;
          end
        end
      end

      // new loads
      for (int s = 0; s < DISP_SLOTS; s++) begin
        if (alloc_lq_wr_d0[s]) begin
          int i;
          row_wr_t wr;
          i = alloc_idx[s];
          valid_m[i]   = 1'b1;
          thread_m[i]  = disp_thread[s*TID_W+:TID_W];
          seq_m[i]     = seq_next++;
          born_m[i]    = cycle;
          written_m[i] = 1'b0;
          addr_m[i]    = ($urandom_range(0, 99) < 50);
          issued_m[i]  = 1'b0;
          wait_m[i]    = 0;
          wr.idx       = i;
          wr.due       = cycle + 2;
          for (int c = 0; c < n_sq; c++) wr.row[c] = ($urandom_range(0, 99) < pct_row_bit);
          wr.walk      = ($urandom_range(0, 99) < pct_walk);
          row_wr_q.push_back(wr);
          stat_allocs++;
        end
      end

      // store entries move between free, waiting and done
      for (int c = 0; c < n_sq; c++) begin
        case (sq_state[c])
          SQ_FREE:    if ($urandom_range(0, 99) < 10) sq_state[c] = SQ_WAITING;
          SQ_WAITING: if ($urandom_range(0, 99) < pct_sq_done) sq_state[c] = SQ_DONE;
                      else if ($urandom_range(0, 99) < 1) sq_state[c] = SQ_FREE;
          default:    if ($urandom_range(0, 99) < 10) sq_state[c] = SQ_FREE;
        endcase
      end
    end

    // -------------------------------------------------------------------------
    // Summary
    // -------------------------------------------------------------------------
    $display("allocs %0d deallocs %0d issued %0d", stat_allocs, stat_deallocs, stat_issued);
    $display("cycles with both threads ready on a pipe %0d, thread switches %0d",
             stat_both_ready, stat_rr_switch);
    $display("oldest-ready passed over %0d times, longest run %0d cycle(s)",
             stat_blocked_cycles, stat_max_wait);
    $display("row writes with cleared columns %0d", stat_clear_vs_write);
    $display("ready loads held %0d, blocked pipe 0 selects %0d", stat_held, stat_blocked_pipe);
    $display("walk selects %0d, skipped cycles %0d (%0d with a ready load), selects after %0d passes %0d",
             stat_walk_sel, stat_skips, stat_skip_ready, PASS_LIMIT, stat_limit_hits);
    $display("loads killed in D1 or D2 %0d, new loads with a stale column bit %0d",
             stat_early_kills, stat_stale_masked);
    if (stat_both_ready == 0 || stat_issued == 0 || stat_clear_vs_write == 0 || stat_held == 0 ||
        stat_blocked_pipe == 0 || stat_skip_ready == 0 || stat_limit_hits == 0 ||
        stat_early_kills == 0 || stat_stale_masked == 0) begin
      fail("stimulus did not reach its targets");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $display("nas_lsm: 1 passed, 0 failed");
    end else begin
      $display("TEST FAILED");
      $display("nas_lsm: 0 passed, 1 failed");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
