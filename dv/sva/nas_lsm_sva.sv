// =============================================================================
// nas_lsm_sva.sv : bound checker for nas_lsm
// =============================================================================

module nas_lsm_sva (
    clk,
    rst_n,
    alloc_lq_wr_d0,
    alloc_lq_idx_d0,
    lq_valid,
    lq_thread,
    lq_issue_ok,
    pred_row_wr_d2,
    pred_row_lq_idx_d2,
    pred_walk_d2,
    sq_valid,
    sq_completed,
    amo_load_hold,
    amo_sel_block,
    lsm_sel_c0,
    lsm_sel_valid_c0,
    lsm_grant_c1,
    lsm_grant_valid_c1,
    lsm_older,
    matrix_q,
    last_thread_q
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // Cycles within which the oldest ready load of a thread is selected while
  // it stays ready and oldest on its pipe: a skip, the other thread's walk
  // load, a second skip, then this load. A cycle in which the atomics unit
  // blocks the pipe is not counted.
  localparam SELECT_BOUND = 4;
  localparam WAIT_W       = 3;

  input wire                             clk;
  input wire                             rst_n;
  input wire [DISP_SLOTS-1:0]            alloc_lq_wr_d0;
  input wire [DISP_SLOTS*LQ_IDX_W-1:0]   alloc_lq_idx_d0;
  input wire [LQ_ENTRIES-1:0]            lq_valid;
  input wire [LQ_ENTRIES-1:0]            lq_thread;
  input wire [LQ_ENTRIES-1:0]            lq_issue_ok;
  input wire [DISP_SLOTS-1:0]            pred_row_wr_d2;
  input wire [DISP_SLOTS*LQ_IDX_W-1:0]   pred_row_lq_idx_d2;
  input wire [DISP_SLOTS-1:0]            pred_walk_d2;
  input wire [SQ_ENTRIES-1:0]            sq_valid;
  input wire [SQ_ENTRIES-1:0]            sq_completed;
  input wire [LQ_ENTRIES-1:0]            amo_load_hold;
  input wire [LD_PIPES-1:0]              amo_sel_block;
  input wire [LD_PIPES*LQ_ENTRIES-1:0]   lsm_sel_c0;
  input wire [LD_PIPES-1:0]              lsm_sel_valid_c0;
  input wire [LD_PIPES*LQ_ENTRIES-1:0]   lsm_grant_c1;
  input wire [LD_PIPES-1:0]              lsm_grant_valid_c1;
  input wire [LQ_ENTRIES*LQ_ENTRIES-1:0] lsm_older;
  input wire [LQ_ENTRIES*SQ_ENTRIES-1:0] matrix_q;
  input wire [LD_PIPES-1:0]              last_thread_q;

  // Loop bound held in a variable, so the simulator keeps the loops rolled
  int loop_entries = LQ_ENTRIES;

  // ===========================================================================
  // Independent views
  // ===========================================================================
  logic [SQ_ENTRIES-1:0]          keep;
  logic [SQ_ENTRIES-1:0]          keep_prev;
  logic [LQ_ENTRIES-1:0]          ready_view;
  logic [LQ_ENTRIES-1:0]          oldest_view;
  logic [LD_PIPES*NAS_THREADS-1:0] has_view;
  logic [LD_PIPES*NAS_THREADS-1:0] served_view;
  logic [LQ_ENTRIES-1:0]          new_view;
  logic                           age_error;
  logic                           older_invalid_error;
  logic                           new_column_error;
  logic                           column_error;

  assign keep = sq_valid & ~sq_completed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) keep_prev <= '0;
    else keep_prev <= keep;
  end

  // Entries allocated in the previous cycle. Their rows are written at the
  // end of this cycle, so they are left out of the order check until then,
  // and no row may show them as older.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_view <= '0;
    end else begin
      new_view <= '0;
      for (int s = 0; s < DISP_SLOTS; s++) begin
        if (alloc_lq_wr_d0[s]) new_view[alloc_lq_idx_d0[s*LQ_IDX_W+:LQ_IDX_W]] <= 1'b1;
      end
    end
  end

  always_comb begin
    ready_view   = '0;
    oldest_view  = '0;
    has_view     = '0;
    served_view  = '0;
    age_error    = 1'b0;
    older_invalid_error = 1'b0;
    new_column_error = 1'b0;
    column_error = 1'b0;

    for (int i = 0; i < loop_entries; i++) begin
      // a load held by the atomics unit is not ready
      ready_view[i] = lq_issue_ok[i] && (matrix_q[i*SQ_ENTRIES+:SQ_ENTRIES] & keep) == '0 &&
                      !amo_load_hold[i];
      if ((matrix_q[i*SQ_ENTRIES+:SQ_ENTRIES] & ~keep_prev) != '0) column_error = 1'b1;
    end

    for (int i = 0; i < loop_entries; i++) begin
      if (ready_view[i]) begin
        oldest_view[i] = 1'b1;
        for (int j = i % LD_PIPES; j < loop_entries; j += LD_PIPES) begin
          if (ready_view[j] && lsm_older[i*LQ_ENTRIES+j]) oldest_view[i] = 1'b0;
        end
        // a pipe blocked by the atomics unit offers no load
        if (!amo_sel_block[i % LD_PIPES]) has_view[(i % LD_PIPES)*NAS_THREADS+int'(lq_thread[i])] = 1'b1;
      end
    end

    for (int p = 0; p < LD_PIPES; p++) begin
      for (int i = 0; i < loop_entries; i++) begin
        if (lsm_sel_c0[p*LQ_ENTRIES+i]) served_view[p*NAS_THREADS+int'(lq_thread[i])] = 1'b1;
      end
    end

    // valid loads of one thread are totally ordered, of two threads unrelated
    for (int i = 0; i < loop_entries; i++) begin
      if (lsm_older[i*LQ_ENTRIES+i]) age_error = 1'b1;
      if ((lsm_older[i*LQ_ENTRIES+:LQ_ENTRIES] & ~lq_valid) != '0) older_invalid_error = 1'b1;
      if ((lsm_older[i*LQ_ENTRIES+:LQ_ENTRIES] & new_view) != '0) new_column_error = 1'b1;
      for (int j = i + 1; j < loop_entries; j++) begin
        if (lq_valid[i] && lq_valid[j] && !new_view[i] && !new_view[j]) begin
          if (lq_thread[i] == lq_thread[j]) begin
            if (lsm_older[i*LQ_ENTRIES+j] == lsm_older[j*LQ_ENTRIES+i]) age_error = 1'b1;
          end else begin
            if (lsm_older[i*LQ_ENTRIES+j] || lsm_older[j*LQ_ENTRIES+i]) age_error = 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Walk flags and skips
  // ===========================================================================
  // The flag of each entry as last written with its row, and per pipe
  // whether the previous cycle selected a flagged load.
  logic [LQ_ENTRIES-1:0] walk_view;
  logic [LD_PIPES-1:0]   walk_sel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_view  <= '0;
      walk_sel_q <= '0;
    end else begin
      for (int p = 0; p < LD_PIPES; p++) begin
        walk_sel_q[p] <= |(lsm_sel_c0[p*LQ_ENTRIES+:LQ_ENTRIES] & walk_view);
      end
      for (int s = DISP_SLOTS - 1; s >= 0; s--) begin
        if (pred_row_wr_d2[s]) walk_view[pred_row_lq_idx_d2[s*LQ_IDX_W+:LQ_IDX_W]] <= pred_walk_d2[s];
      end
    end
  end

  // ===========================================================================
  // Wait of the oldest ready load
  // ===========================================================================
  // Cycles an entry has been the oldest ready load of its thread without a
  // select, not counting the cycles in which its pipe is blocked
  logic [LQ_ENTRIES*WAIT_W-1:0] waited_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited_q <= '0;
    end else begin
      for (int e = 0; e < loop_entries; e++) begin
        if (!oldest_view[e] || lsm_sel_c0[(e % LD_PIPES)*LQ_ENTRIES+e]) begin
          waited_q[e*WAIT_W+:WAIT_W] <= '0;
        end else if (!amo_sel_block[e % LD_PIPES] && waited_q[e*WAIT_W+:WAIT_W] != '1) begin
          waited_q[e*WAIT_W+:WAIT_W] <= waited_q[e*WAIT_W+:WAIT_W] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Matrices
  // ===========================================================================
  a_column_cleared: assert property (@(posedge clk) disable iff (!rst_n) !column_error);
  a_age_order: assert property (@(posedge clk) disable iff (!rst_n) !age_error);
  a_older_valid: assert property (@(posedge clk) disable iff (!rst_n) !older_invalid_error);
  a_new_column: assert property (@(posedge clk) disable iff (!rst_n) !new_column_error);

  // the select reads age_q unmasked, so a new entry must not be ready before
  // its age row and column are written
  a_new_not_ready: assert property (@(posedge clk) disable iff (!rst_n)
      (lq_issue_ok & new_view) == '0);

  // ===========================================================================
  // Select, grant and the issue bound
  // ===========================================================================
  genvar pipe;
  genvar thread;
  genvar entry;
  generate
    for (pipe = 0; pipe < LD_PIPES; pipe++) begin : g_pipe
      a_sel_onehot: assert property (@(posedge clk) disable iff (!rst_n)
          $onehot0(lsm_sel_c0[pipe*LQ_ENTRIES+:LQ_ENTRIES]));
      a_sel_valid: assert property (@(posedge clk) disable iff (!rst_n)
          lsm_sel_valid_c0[pipe] == |lsm_sel_c0[pipe*LQ_ENTRIES+:LQ_ENTRIES]);
      a_sel_oldest: assert property (@(posedge clk) disable iff (!rst_n)
          (lsm_sel_c0[pipe*LQ_ENTRIES+:LQ_ENTRIES] & ~oldest_view) == '0);
      a_work_conserving: assert property (@(posedge clk) disable iff (!rst_n)
          |has_view[pipe*NAS_THREADS+:NAS_THREADS] && !walk_sel_q[pipe] |-> lsm_sel_valid_c0[pipe]);
      a_walk_skip: assert property (@(posedge clk) disable iff (!rst_n)
          walk_sel_q[pipe] |-> !lsm_sel_valid_c0[pipe]);
      a_sel_block: assert property (@(posedge clk) disable iff (!rst_n)
          amo_sel_block[pipe] |-> !lsm_sel_valid_c0[pipe]);
      a_grant: assert property (@(posedge clk) disable iff (!rst_n)
          lsm_grant_c1[pipe*LQ_ENTRIES+:LQ_ENTRIES] == $past(lsm_sel_c0[pipe*LQ_ENTRIES+:LQ_ENTRIES]) &&
          lsm_grant_valid_c1[pipe] == $past(lsm_sel_valid_c0[pipe]));

      for (thread = 0; thread < NAS_THREADS; thread++) begin : g_thread
        // the thread served last yields when both have a ready load
        a_round_robin: assert property (@(posedge clk) disable iff (!rst_n)
            &has_view[pipe*NAS_THREADS+:NAS_THREADS] && last_thread_q[pipe] == thread |->
            !served_view[pipe*NAS_THREADS+thread]);
        a_thread_bound: assert property (@(posedge clk) disable iff (!rst_n)
            (has_view[pipe*NAS_THREADS+thread] && !served_view[pipe*NAS_THREADS+thread])
            [* SELECT_BOUND - 1] ##1 has_view[pipe*NAS_THREADS+thread] |->
            served_view[pipe*NAS_THREADS+thread]);
      end
    end

    for (entry = 0; entry < LQ_ENTRIES; entry++) begin : g_entry
      localparam PIPE = entry % LD_PIPES;

      // an entry that stays the oldest ready load of its thread is selected
      // within SELECT_BOUND cycles of its pipe that are not blocked
      a_entry_bound: assert property (@(posedge clk) disable iff (!rst_n)
          oldest_view[entry] && !amo_sel_block[PIPE] &&
          waited_q[entry*WAIT_W+:WAIT_W] >= WAIT_W'(SELECT_BOUND - 1) |->
          lsm_sel_c0[PIPE*LQ_ENTRIES+entry]);
      a_sel_parity: assert property (@(posedge clk) disable iff (!rst_n)
          !lsm_sel_c0[(LD_PIPES-1-PIPE)*LQ_ENTRIES+entry]);
    end
  endgenerate

endmodule

bind nas_lsm nas_lsm_sva u_sva (.*);

// =============================================================================
// Age order across allocation and frees
// =============================================================================
// A second checker, bound beside the first, because it needs the allocation
// ports. It shares this file so that every list that reads the checker of
// nas_lsm also reads this one, hence the lint waiver.
// verilator lint_off DECLFILENAME
module nas_lsm_age_sva (
    clk,
    rst_n,
    disp_thread,
    alloc_lq_wr_d0,
    alloc_lq_idx_d0,
    lq_valid,
    lq_thread,
    lsm_older
);

`include "nas_params.vh"

  input wire                             clk;
  input wire                             rst_n;
  input wire [DISP_SLOTS*TID_W-1:0]      disp_thread;
  input wire [DISP_SLOTS-1:0]            alloc_lq_wr_d0;
  input wire [DISP_SLOTS*LQ_IDX_W-1:0]   alloc_lq_idx_d0;
  input wire [LQ_ENTRIES-1:0]            lq_valid;
  input wire [LQ_ENTRIES-1:0]            lq_thread;
  input wire [LQ_ENTRIES*LQ_ENTRIES-1:0] lsm_older;

  // Loop bound held in a variable, so the simulator keeps the loops rolled
  int loop_entries = LQ_ENTRIES;

  // ===========================================================================
  // Rows due after an allocation, and the previous cycle
  // ===========================================================================
  // A new load is younger than every valid load of its thread, and slot 1 is
  // younger than slot 0 of the same thread. The row is written in the cycle
  // after allocation (new_q) from the loads valid then, less the new group,
  // and is read from the next cycle (new_prev_q).
  logic [LQ_ENTRIES-1:0]            new_q;
  logic [LQ_ENTRIES-1:0]            new_prev_q;
  logic [LQ_ENTRIES-1:0]            new_slot0_q;
  logic                             new_same_q;
  logic [LQ_ENTRIES*LQ_ENTRIES-1:0] new_row_q;
  logic [LQ_ENTRIES-1:0]            valid_prev_q;
  logic [LQ_ENTRIES*LQ_ENTRIES-1:0] older_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_q        <= '0;
      new_prev_q   <= '0;
      new_slot0_q  <= '0;
      new_same_q   <= 1'b0;
      new_row_q    <= '0;
      valid_prev_q <= '0;
      older_prev_q <= '0;
    end else begin
      new_q        <= '0;
      new_slot0_q  <= '0;
      new_prev_q   <= new_q;
      new_same_q   <= alloc_lq_wr_d0[0] && disp_thread[0+:TID_W] == disp_thread[TID_W+:TID_W];
      valid_prev_q <= lq_valid;
      older_prev_q <= lsm_older;
      for (int s = 0; s < DISP_SLOTS; s++) begin
        if (alloc_lq_wr_d0[s]) begin
          new_q[int'(alloc_lq_idx_d0[s*LQ_IDX_W+:LQ_IDX_W])] <= 1'b1;
          if (s == 0) new_slot0_q[int'(alloc_lq_idx_d0[0+:LQ_IDX_W])] <= 1'b1;
        end
      end
      for (int e = 0; e < loop_entries; e++) begin
        if (new_q[e]) begin
          automatic logic [LQ_ENTRIES-1:0] row = '0;
          for (int j = 0; j < loop_entries; j++) begin
            row[j] = lq_valid[j] && !new_q[j] && lq_thread[j] == lq_thread[e];
          end
          if (!new_slot0_q[e] && new_same_q) row = row | new_slot0_q;
          new_row_q[e*LQ_ENTRIES+:LQ_ENTRIES] <= row;
        end
      end
    end
  end

  // ===========================================================================
  // Order checks
  // ===========================================================================
  logic transitive_error;
  logic alloc_row_error;
  logic stable_error;

  always_comb begin
    transitive_error = 1'b0;
    alloc_row_error  = 1'b0;
    stable_error     = 1'b0;
    for (int i = 0; i < loop_entries; i++) begin
      // every load older than an older load is older too
      for (int j = 0; j < loop_entries; j++) begin
        if (lsm_older[i*LQ_ENTRIES+j] && !new_q[i] &&
            (lsm_older[j*LQ_ENTRIES+:LQ_ENTRIES] & ~lsm_older[i*LQ_ENTRIES+:LQ_ENTRIES]) != '0) begin
          transitive_error = 1'b1;
        end
      end
      if (new_prev_q[i] &&
          lsm_older[i*LQ_ENTRIES+:LQ_ENTRIES] != (new_row_q[i*LQ_ENTRIES+:LQ_ENTRIES] & lq_valid)) begin
        alloc_row_error = 1'b1;
      end
      // two loads keep their order while both stay valid
      if (valid_prev_q[i] && lq_valid[i] && !new_prev_q[i] &&
          ((lsm_older[i*LQ_ENTRIES+:LQ_ENTRIES] ^ older_prev_q[i*LQ_ENTRIES+:LQ_ENTRIES]) &
           valid_prev_q & lq_valid & ~new_prev_q) != '0) begin
        stable_error = 1'b1;
      end
    end
  end

  a_age_transitive: assert property (@(posedge clk) disable iff (!rst_n) !transitive_error);
  a_age_alloc_row: assert property (@(posedge clk) disable iff (!rst_n) !alloc_row_error);
  a_age_stable: assert property (@(posedge clk) disable iff (!rst_n) !stable_error);

endmodule
// verilator lint_on DECLFILENAME

bind nas_lsm nas_lsm_age_sva u_age_sva (.*);
