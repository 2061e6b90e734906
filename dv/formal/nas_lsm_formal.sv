// =============================================================================
// nas_lsm_formal.sv : proof harness of the load scheduling matrix
// =============================================================================

module nas_lsm_formal (
    clk,
    rst_n,
    disp_thread,
    alloc_lq_wr_d0,
    alloc_lq_idx_d0,
    lq_free,
    lq_issue_ok,
    pred_row_wr_d2,
    pred_row_lq_idx_d2,
    pred_row_d2,
    pred_walk_d2,
    sq_valid,
    sq_completed,
    amo_load_hold,
    amo_sel_block
);

`include "nas_params.vh"

  localparam SELECT_BOUND = 4;
  localparam WAIT_W       = 3;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire                             clk;
  input wire                             rst_n;
  input wire [DISP_SLOTS*TID_W-1:0]      disp_thread;
  input wire [DISP_SLOTS-1:0]            alloc_lq_wr_d0;
  input wire [DISP_SLOTS*LQ_IDX_W-1:0]   alloc_lq_idx_d0;
  input wire [LQ_ENTRIES-1:0]            lq_free;
  input wire [LQ_ENTRIES-1:0]            lq_issue_ok;
  input wire [DISP_SLOTS-1:0]            pred_row_wr_d2;
  input wire [DISP_SLOTS*LQ_IDX_W-1:0]   pred_row_lq_idx_d2;
  input wire [DISP_SLOTS*SQ_ENTRIES-1:0] pred_row_d2;
  input wire [DISP_SLOTS-1:0]            pred_walk_d2;
  input wire [SQ_ENTRIES-1:0]            sq_valid;
  input wire [SQ_ENTRIES-1:0]            sq_completed;
  input wire [LQ_ENTRIES-1:0]            amo_load_hold;
  input wire [LD_PIPES-1:0]              amo_sel_block;

  // ===========================================================================
  // Design
  // ===========================================================================
  reg  [LQ_ENTRIES-1:0]             valid_q;
  reg  [LQ_ENTRIES-1:0]             thread_q;
  wire [LD_PIPES*LQ_ENTRIES-1:0]    lsm_sel_c0;
  wire [LD_PIPES-1:0]               lsm_sel_valid_c0;
  wire [LD_PIPES*LQ_ENTRIES-1:0]    lsm_grant_c1;
  wire [LD_PIPES-1:0]               lsm_grant_valid_c1;
  wire [LQ_ENTRIES*LQ_ENTRIES-1:0]  lsm_older;

  nas_lsm u_lsm (
      .clk               (clk),
      .rst_n             (rst_n),
      .disp_thread       (disp_thread),
      .alloc_lq_wr_d0    (alloc_lq_wr_d0),
      .alloc_lq_idx_d0   (alloc_lq_idx_d0),
      .lq_valid          (valid_q),
      .lq_thread         (thread_q),
      .lq_issue_ok       (lq_issue_ok),
      .pred_row_wr_d2    (pred_row_wr_d2),
      .pred_row_lq_idx_d2(pred_row_lq_idx_d2),
      .pred_row_d2       (pred_row_d2),
      .pred_walk_d2      (pred_walk_d2),
      .amo_load_hold     (amo_load_hold),
      .amo_sel_block     (amo_sel_block),
      .sq_valid          (sq_valid),
      .sq_completed      (sq_completed),
      .lsm_sel_c0        (lsm_sel_c0),
      .lsm_sel_valid_c0  (lsm_sel_valid_c0),
      .lsm_grant_c1      (lsm_grant_c1),
      .lsm_grant_valid_c1(lsm_grant_valid_c1),
      .lsm_older         (lsm_older)
  );

  // ===========================================================================
  // Load queue model
  // ===========================================================================
  // An entry is valid from the cycle after its allocation to the cycle after
  // its free, as in the load queue.
  reg started_q = 1'b0;

  wire [LQ_IDX_W-1:0]   alloc_idx0 = alloc_lq_idx_d0[0+:LQ_IDX_W];
  wire [LQ_IDX_W-1:0]   alloc_idx1 = alloc_lq_idx_d0[LQ_IDX_W+:LQ_IDX_W];
  wire [LQ_ENTRIES-1:0] alloc_bits0 = alloc_lq_wr_d0[0] ? (LQ_ENTRIES'(1) << alloc_idx0) : '0;
  wire [LQ_ENTRIES-1:0] alloc_bits1 = alloc_lq_wr_d0[1] ? (LQ_ENTRIES'(1) << alloc_idx1) : '0;
  wire [TID_W-1:0]      thread0    = disp_thread[0+:TID_W];
  wire [TID_W-1:0]      thread1    = disp_thread[TID_W+:TID_W];

  always @(posedge clk) started_q <= 1'b1;

  // loads allocated in the previous cycle (D1), not yet issue-ok in the LQ
  reg [LQ_ENTRIES-1:0] alloc_prev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) alloc_prev_q <= '0;
    else alloc_prev_q <= alloc_bits0 | alloc_bits1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      thread_q <= '0;
    end else begin
      valid_q <= (valid_q & ~lq_free) | alloc_bits0 | alloc_bits1;
      for (int e = 0; e < LQ_ENTRIES; e++) begin
        if (alloc_bits0[e]) thread_q[e] <= thread0;
        if (alloc_bits1[e]) thread_q[e] <= thread1;
      end
    end
  end

  // ===========================================================================
  // Input assumptions
  // ===========================================================================
  // Entries are allocated only when free, two slots never share one, a free
  // names a valid entry, and only a valid load is ready for issue.
  always @(*) begin
    if (!started_q) assume (!rst_n);
    assume ((lq_free & ~valid_q) == '0);
    assume ((alloc_bits0 & valid_q) == '0);
    assume ((alloc_bits1 & valid_q) == '0);
    assume ((alloc_bits0 & alloc_bits1) == '0);
    assume ((lq_issue_ok & ~valid_q) == '0);
    assume ((lq_issue_ok & alloc_prev_q) == '0);
  end

  // ===========================================================================
  // Reference rows, walk flags and readiness
  // ===========================================================================
  // A load waits on every predicted store that is valid and not completed,
  // and a load held by the atomics unit is not ready. Slot 0 wins when both
  // slots write one row, as in the design.
  wire [SQ_ENTRIES-1:0]           keep = sq_valid & ~sq_completed;
  reg  [LQ_ENTRIES*SQ_ENTRIES-1:0] wait_rows_q;
  reg  [LQ_ENTRIES-1:0]           walk_flags_q;
  reg  [LQ_ENTRIES-1:0]           ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_rows_q  <= '0;
      walk_flags_q <= '0;
    end else begin
      for (int e = 0; e < LQ_ENTRIES; e++) begin
        wait_rows_q[e*SQ_ENTRIES+:SQ_ENTRIES] <= wait_rows_q[e*SQ_ENTRIES+:SQ_ENTRIES] & keep;
        for (int s = DISP_SLOTS - 1; s >= 0; s--) begin
          if (pred_row_wr_d2[s] && pred_row_lq_idx_d2[s*LQ_IDX_W+:LQ_IDX_W] == LQ_IDX_W'(e)) begin
            wait_rows_q[e*SQ_ENTRIES+:SQ_ENTRIES] <= pred_row_d2[s*SQ_ENTRIES+:SQ_ENTRIES] & keep;
            walk_flags_q[e] <= pred_walk_d2[s];
          end
        end
      end
    end
  end

  always @(*) begin
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      ready[e] = lq_issue_ok[e] && (wait_rows_q[e*SQ_ENTRIES+:SQ_ENTRIES] & keep) == '0 &&
                 !amo_load_hold[e];
    end
  end

  // ===========================================================================
  // Oldest ready load per entry, thread presence per pipe
  // ===========================================================================
  // The order is taken among ready loads, while a pipe blocked by the atomics
  // unit has no load to offer in that cycle.
  reg [LQ_ENTRIES-1:0]             oldest;
  reg [LD_PIPES*NAS_THREADS-1:0]   has_ready;
  reg [LD_PIPES*NAS_THREADS-1:0]   served;
  reg [LQ_ENTRIES-1:0]             selected;

  always @(*) begin
    oldest    = '0;
    has_ready = '0;
    served    = '0;
    selected  = '0;
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      oldest[i] = ready[i];
      for (int j = i % LD_PIPES; j < LQ_ENTRIES; j += LD_PIPES) begin
        if (ready[j] && lsm_older[i*LQ_ENTRIES+j]) oldest[i] = 1'b0;
      end
      if (ready[i] && !amo_sel_block[i%LD_PIPES]) has_ready[(i%LD_PIPES)*NAS_THREADS+thread_q[i]] = 1'b1;
    end
    for (int p = 0; p < LD_PIPES; p++) begin
      for (int i = 0; i < LQ_ENTRIES; i++) begin
        if (lsm_sel_c0[p*LQ_ENTRIES+i]) begin
          served[p*NAS_THREADS+thread_q[i]] = 1'b1;
          selected[i] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // History
  // ===========================================================================
  // Select, walk select and thread served per pipe in the previous cycle,
  // the age rows and validity of the previous cycle, the row each new entry
  // must get, and the cycles each entry has waited as the oldest ready load.
  // A cycle in which the atomics unit blocks the entry's pipe is not counted
  // and does not end the wait.
  reg [LD_PIPES-1:0]              walk_sel_q;
  reg [LD_PIPES-1:0]              last_served_q;
  reg [LD_PIPES*LQ_ENTRIES-1:0]   sel_prev_q;
  reg [LD_PIPES-1:0]              sel_valid_prev_q;
  reg [LQ_ENTRIES*LQ_ENTRIES-1:0] older_prev_q;
  reg [LQ_ENTRIES-1:0]            valid_prev_q;
  reg [LQ_ENTRIES-1:0]            new_q;
  reg [LQ_ENTRIES-1:0]            new_bits0_q;
  reg [LQ_ENTRIES-1:0]            new_prev_q;
  reg [TID_W-1:0]                 new_thread0_q;
  reg [TID_W-1:0]                 new_thread1_q;
  reg [LQ_ENTRIES*LQ_ENTRIES-1:0] new_row_q;
  reg [LQ_ENTRIES*WAIT_W-1:0]     waited_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_sel_q       <= '0;
      last_served_q    <= '0;
      sel_prev_q       <= '0;
      sel_valid_prev_q <= '0;
      older_prev_q     <= '0;
      valid_prev_q     <= '0;
      new_q            <= '0;
      new_bits0_q      <= '0;
      new_prev_q       <= '0;
      new_thread0_q    <= '0;
      new_thread1_q    <= '0;
      new_row_q        <= '0;
      waited_q         <= '0;
    end else begin
      for (int p = 0; p < LD_PIPES; p++) begin
        walk_sel_q[p] <= |(lsm_sel_c0[p*LQ_ENTRIES+:LQ_ENTRIES] & walk_flags_q);
        if (served[p*NAS_THREADS+1]) last_served_q[p] <= 1'b1;
        else if (served[p*NAS_THREADS+0]) last_served_q[p] <= 1'b0;
      end
      sel_prev_q       <= lsm_sel_c0;
      sel_valid_prev_q <= lsm_sel_valid_c0;
      older_prev_q     <= lsm_older;
      valid_prev_q     <= valid_q;
      new_q            <= alloc_bits0 | alloc_bits1;
      new_bits0_q      <= alloc_bits0;
      new_prev_q       <= new_q;
      new_thread0_q    <= thread0;
      new_thread1_q    <= thread1;
      // A new row is built in the cycle after allocation (D1) from the loads
      // valid then, less the new group, and is read from the cycle after.
      for (int e = 0; e < LQ_ENTRIES; e++) begin
        if (new_q[e]) begin
          new_row_q[e*LQ_ENTRIES+:LQ_ENTRIES] <= valid_q & ~new_q & (thread_q ^ {LQ_ENTRIES{~thread_q[e]}}) |
              ((new_bits0_q[e] || new_thread0_q != new_thread1_q) ? '0 : new_bits0_q);
        end
        if (oldest[e] && !selected[e]) begin
          if (waited_q[e*WAIT_W+:WAIT_W] != '1 && !amo_sel_block[e%LD_PIPES]) begin
            waited_q[e*WAIT_W+:WAIT_W] <= waited_q[e*WAIT_W+:WAIT_W] + 1'b1;
          end
        end else begin
          waited_q[e*WAIT_W+:WAIT_W] <= '0;
        end
      end
    end
  end

  // ===========================================================================
  // Age matrix
  // ===========================================================================
  // Valid loads of one thread form a strict total order, loads of two threads
  // are unrelated, a new load is younger than every valid load of its thread
  // (slot 1 younger than slot 0), and the order of two loads never changes
  // while both stay valid.
  for (genvar i = 0; i < LQ_ENTRIES; i++) begin : g_row
    wire [LQ_ENTRIES-1:0] row = lsm_older[i*LQ_ENTRIES+:LQ_ENTRIES];

    always @(*) begin
      if (rst_n) begin
        a_older_valid : assert ((row & ~valid_q) == '0);
        a_older_irreflexive : assert (!row[i]);
        if (new_prev_q[i]) begin
          a_age_alloc_row : assert (row == (new_row_q[i*LQ_ENTRIES+:LQ_ENTRIES] & valid_q));
        end
        a_age_new_column : assert ((row & new_q) == '0);
      end
    end

    for (genvar j = 0; j < LQ_ENTRIES; j++) begin : g_column
      wire both_valid = valid_q[i] && valid_q[j];

      always @(*) begin
        if (rst_n) begin
          if (i != j && both_valid && thread_q[i] == thread_q[j] && !new_q[i] && !new_q[j]) begin
            a_age_total : assert (row[j] != lsm_older[j*LQ_ENTRIES+i]);
          end
          if (both_valid && thread_q[i] != thread_q[j] && !new_q[i]) begin
            a_age_threads : assert (!row[j]);
          end
          if (both_valid && valid_prev_q[i] && valid_prev_q[j] && !new_prev_q[i] && !new_prev_q[j]) begin
            a_age_stable : assert (row[j] == older_prev_q[i*LQ_ENTRIES+j]);
          end
          if (row[j] && !new_q[i]) begin
            a_age_transitive : assert ((lsm_older[j*LQ_ENTRIES+:LQ_ENTRIES] & ~row) == '0);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Select
  // ===========================================================================
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_pipe
    wire [LQ_ENTRIES-1:0]  sel = lsm_sel_c0[p*LQ_ENTRIES+:LQ_ENTRIES];
    wire [NAS_THREADS-1:0] has = has_ready[p*NAS_THREADS+:NAS_THREADS];

    always @(*) begin
      if (rst_n) begin
        a_sel_onehot : assert ((sel & (sel - 1'b1)) == '0);
        a_sel_valid : assert (lsm_sel_valid_c0[p] == |sel);
        a_walk_skip : assert (!(walk_sel_q[p] && lsm_sel_valid_c0[p]));
        a_sel_block : assert (!(amo_sel_block[p] && lsm_sel_valid_c0[p]));
        a_grant : assert (lsm_grant_c1[p*LQ_ENTRIES+:LQ_ENTRIES] == sel_prev_q[p*LQ_ENTRIES+:LQ_ENTRIES] &&
                          lsm_grant_valid_c1[p] == sel_valid_prev_q[p]);
        a_work_conserving : assert (!(|has && !walk_sel_q[p] && !lsm_sel_valid_c0[p]));
        if (&has) begin
          a_round_robin : assert (!served[p*NAS_THREADS+last_served_q[p]]);
        end
      end
    end

    for (genvar i = 0; i < LQ_ENTRIES; i++) begin : g_entry
      always @(*) begin
        if (rst_n && sel[i]) begin
          a_sel_parity : assert (i % LD_PIPES == p);
          a_sel_ready : assert (ready[i]);
          a_sel_oldest : assert (oldest[i]);
        end
      end
    end
  end

  // ===========================================================================
  // Issue bound
  // ===========================================================================
  for (genvar e = 0; e < LQ_ENTRIES; e++) begin : g_bound
    always @(*) begin
      if (rst_n) begin
        a_entry_bound : assert (!(oldest[e] && !selected[e] && !amo_sel_block[e%LD_PIPES] &&
                                  waited_q[e*WAIT_W+:WAIT_W] >= WAIT_W'(SELECT_BOUND - 1)));
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  // Run in cover mode, to show that the assumptions leave the cases of the
  // proof reachable: a select in the last cycle of the bound, also after a
  // blocked cycle within the wait, a skip while a load is ready, both threads
  // ready on one pipe, a held load older than a ready one, and a full queue.
  reg [LQ_ENTRIES-1:0] block_seen_q;
  reg [LQ_ENTRIES-1:0] bound_reached;
  reg [LQ_ENTRIES-1:0] held_older;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_seen_q <= '0;
    end else begin
      for (int e = 0; e < LQ_ENTRIES; e++) begin
        if (!oldest[e] || selected[e]) block_seen_q[e] <= 1'b0;
        else if (amo_sel_block[e%LD_PIPES]) block_seen_q[e] <= 1'b1;
      end
    end
  end

  always @(*) begin
    held_older = '0;
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      bound_reached[e] = selected[e] && waited_q[e*WAIT_W+:WAIT_W] == WAIT_W'(SELECT_BOUND - 1);
      for (int j = 0; j < LQ_ENTRIES; j++) begin
        if (selected[e] && lsm_older[e*LQ_ENTRIES+j] && lq_issue_ok[j] && amo_load_hold[j]) begin
          held_older[e] = 1'b1;
        end
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      c_bound_reached : cover (|bound_reached);
      c_bound_after_block : cover (|(bound_reached & block_seen_q));
      c_held_older : cover (|held_older);
      c_skip_with_ready : cover (walk_sel_q[0] && |has_ready[0+:NAS_THREADS]);
      c_both_threads : cover (&has_ready[NAS_THREADS+:NAS_THREADS]);
      c_queue_full : cover (&valid_q);
    end
  end

endmodule
