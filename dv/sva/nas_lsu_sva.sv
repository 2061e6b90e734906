// =============================================================================
// nas_lsu_sva.sv : oldest-load issue bound and filter exemption check
// =============================================================================

module nas_lsu_sva (
    clk,
    rst_sync_n,
    alloc_lq_wr_d0,
    alloc_lq_idx_d0,
    pred_row_wr_d2,
    pred_row_lq_idx_d2,
    pred_row_d2,
    lq_valid,
    lq_thread,
    lq_issue_ok,
    lq_flush_kill,
    sq_valid,
    sq_completed,
    amo_load_hold,
    amo_sel_block,
    lsm_sel_c0,
    lsm_sel_valid_c0
);

`include "nas_params.vh"

  // The oldest load of a thread is selected at the latest in this ready cycle
  localparam ISSUE_BOUND = 4;
  localparam COUNT_W     = 3;
  localparam SEQ_W       = 64;

  input logic                             clk;
  input logic                             rst_sync_n;
  input logic [DISP_SLOTS-1:0]            alloc_lq_wr_d0;
  input logic [DISP_SLOTS*LQ_IDX_W-1:0]   alloc_lq_idx_d0;
  input logic [DISP_SLOTS-1:0]            pred_row_wr_d2;
  input logic [DISP_SLOTS*LQ_IDX_W-1:0]   pred_row_lq_idx_d2;
  input logic [DISP_SLOTS*SQ_ENTRIES-1:0] pred_row_d2;
  input logic [LQ_ENTRIES-1:0]            lq_valid;
  input logic [LQ_ENTRIES-1:0]            lq_thread;
  input logic [LQ_ENTRIES-1:0]            lq_issue_ok;
  input logic [LQ_ENTRIES-1:0]            lq_flush_kill;
  input logic [SQ_ENTRIES-1:0]            sq_valid;
  input logic [SQ_ENTRIES-1:0]            sq_completed;
  input logic [LQ_ENTRIES-1:0]            amo_load_hold;
  input logic [LD_PIPES-1:0]              amo_sel_block;
  input logic [LD_PIPES*LQ_ENTRIES-1:0]   lsm_sel_c0;
  input logic [LD_PIPES-1:0]              lsm_sel_valid_c0;

  // Loop bound held in a variable, so the simulator keeps the loops rolled
  int loop_entries = LQ_ENTRIES;

  // ===========================================================================
  // Program order of the loads
  // ===========================================================================
  // Each allocation takes the next number, slot 0 before slot 1, so the
  // oldest valid load of a thread holds the smallest number of the thread.
  logic [SEQ_W-1:0] seq_next_q;
  logic [SEQ_W-1:0] seq_q [LQ_ENTRIES];

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      seq_next_q <= '0;
    end else begin
      seq_next_q <= seq_next_q + SEQ_W'(alloc_lq_wr_d0[0]) + SEQ_W'(alloc_lq_wr_d0[1]);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < DISP_SLOTS; s++) begin
      if (alloc_lq_wr_d0[s]) begin
        seq_q[alloc_lq_idx_d0[s*LQ_IDX_W+:LQ_IDX_W]] <=
            seq_next_q + ((s == 1 && alloc_lq_wr_d0[0]) ? SEQ_W'(1) : SEQ_W'(0));
      end
    end
  end

  // ===========================================================================
  // Ready, with a matrix of its own
  // ===========================================================================
  // A row is written from the predictor and loses every column whose store is
  // gone or completed, in the same cycle as a write too. A load is ready when
  // the LQ allows its issue, its row is empty and the atomics unit does not
  // hold it (a FENCE, an AMO, an older LR or SC with aq, an LR before the
  // head). A cycle in which its pipe lends the L1 slot to a locked load does
  // not count either.
  logic [SQ_ENTRIES-1:0] keep;
  logic [SQ_ENTRIES-1:0] row_q [LQ_ENTRIES];
  logic [LQ_ENTRIES-1:0] ready;

  assign keep = sq_valid & ~sq_completed;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      for (int i = 0; i < loop_entries; i++) row_q[i] <= '0;
    end else begin
      for (int i = 0; i < loop_entries; i++) begin
        logic [SQ_ENTRIES-1:0] row;
        row = row_q[i];
        for (int s = 0; s < DISP_SLOTS; s++) begin
          if (pred_row_wr_d2[s] && pred_row_lq_idx_d2[s*LQ_IDX_W+:LQ_IDX_W] == LQ_IDX_W'(i)) begin
            row = pred_row_d2[s*SQ_ENTRIES+:SQ_ENTRIES];
          end
        end
        row_q[i] <= row & keep;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < loop_entries; i++) begin
      ready[i] = lq_issue_ok[i] && ((row_q[i] & keep) == '0) && !amo_load_hold[i] &&
                 !amo_sel_block[i%LD_PIPES];
    end
  end

  // ===========================================================================
  // Oldest load of each thread
  // ===========================================================================
  logic [NAS_THREADS-1:0]     has_oldest;
  logic [LQ_IDX_W-1:0]        oldest_idx [NAS_THREADS];
  logic [SEQ_W-1:0]           oldest_seq [NAS_THREADS];
  logic [NAS_THREADS-1:0]     oldest_ready;
  logic [NAS_THREADS-1:0]     oldest_selected;
  logic [NAS_THREADS-1:0]     oldest_killed;

  always_comb begin
    for (int t = 0; t < NAS_THREADS; t++) begin
      has_oldest[t]      = 1'b0;
      oldest_idx[t]      = '0;
      oldest_seq[t]      = '0;
      oldest_ready[t]    = 1'b0;
      oldest_selected[t] = 1'b0;
      oldest_killed[t]   = 1'b0;
      for (int i = 0; i < loop_entries; i++) begin
        if (lq_valid[i] && int'(lq_thread[i]) == t && (!has_oldest[t] || seq_q[i] < oldest_seq[t])) begin
          has_oldest[t] = 1'b1;
          oldest_idx[t] = LQ_IDX_W'(i);
          oldest_seq[t] = seq_q[i];
        end
      end
      if (has_oldest[t]) begin
        oldest_ready[t]  = ready[oldest_idx[t]];
        oldest_killed[t] = lq_flush_kill[oldest_idx[t]];
        for (int p = 0; p < LD_PIPES; p++) begin
          if (lsm_sel_c0[p*LQ_ENTRIES+int'(oldest_idx[t])]) oldest_selected[t] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Ready cycles of the oldest load since it became the oldest or was last
  // selected
  // ===========================================================================
  logic [NAS_THREADS-1:0] track_valid_q;
  logic [SEQ_W-1:0]       track_seq_q [NAS_THREADS];
  logic [COUNT_W-1:0]     waited_q    [NAS_THREADS];
  logic [COUNT_W-1:0]     waited      [NAS_THREADS];

  always_comb begin
    for (int t = 0; t < NAS_THREADS; t++) begin
      waited[t] = (has_oldest[t] && track_valid_q[t] && track_seq_q[t] == oldest_seq[t]) ?
                  waited_q[t] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      track_valid_q <= '0;
      for (int t = 0; t < NAS_THREADS; t++) begin
        track_seq_q[t] <= '0;
        waited_q[t]    <= '0;
      end
    end else begin
      track_valid_q <= has_oldest;
      for (int t = 0; t < NAS_THREADS; t++) begin
        track_seq_q[t] <= oldest_seq[t];
        if (oldest_selected[t]) begin
          waited_q[t] <= '0;
        end else if (oldest_ready[t] && waited[t] != '1) begin
          waited_q[t] <= waited[t] + 1'b1;
        end else begin
          waited_q[t] <= waited[t];
        end
      end
    end
  end

  // ===========================================================================
  // Figures printed at the end of the run
  // ===========================================================================
  int unsigned selects_at    [NAS_THREADS][ISSUE_BOUND];
  int unsigned kills_waiting [NAS_THREADS];

  initial begin
    for (int t = 0; t < NAS_THREADS; t++) begin
      kills_waiting[t] = 0;
      for (int k = 0; k < ISSUE_BOUND; k++) selects_at[t][k] = 0;
    end
  end

  always @(posedge clk) begin
    if (rst_sync_n) begin
      for (int t = 0; t < NAS_THREADS; t++) begin
        if (oldest_selected[t] && int'(waited[t]) < ISSUE_BOUND) begin
          selects_at[t][int'(waited[t])] <= selects_at[t][int'(waited[t])] + 1;
        end
        if (oldest_killed[t] && oldest_ready[t] && waited[t] != '0) begin
          kills_waiting[t] <= kills_waiting[t] + 1;
        end
      end
    end
  end

  final begin
    for (int t = 0; t < NAS_THREADS; t++) begin
      $display("nas_lsu_sva: thread %0d oldest-load selects after 0, 1, 2, 3 passed ready cycles: %0d %0d %0d %0d, flushed while waiting: %0d",
               t, selects_at[t][0], selects_at[t][1], selects_at[t][2], selects_at[t][3],
               kills_waiting[t]);
    end
  end

  // ===========================================================================
  // Reset
  // ===========================================================================
  // Flops are reset at the first edge when the reset starts low without a
  // falling edge, so that edge is not checked.
  logic past_first_edge_q;

  initial past_first_edge_q = 1'b0;

  always @(posedge clk) past_first_edge_q <= 1'b1;

  a_no_select_in_reset :
  assert property (@(posedge clk) past_first_edge_q && !rst_sync_n |-> lsm_sel_valid_c0 == '0);

  // ===========================================================================
  // Issue bound
  // ===========================================================================
  genvar thread;
  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_thread
      a_issue_bound :
      assert property (@(posedge clk) disable iff (!rst_sync_n)
          oldest_ready[thread] && waited[thread] == COUNT_W'(ISSUE_BOUND - 1) |->
          oldest_selected[thread]);

      a_selected_ready :
      assert property (@(posedge clk) disable iff (!rst_sync_n)
          oldest_selected[thread] |-> oldest_ready[thread]);
    end
  endgenerate

endmodule

bind nas_lsu nas_lsu_sva u_issue_sva (.*);

// =============================================================================
// No SC or AMO inside a filter exemption
// =============================================================================
// A load that forwards in full and is exempt from the filter wait takes the
// forwarding store's value although the filter counts stores of its word.
// That is safe only while no SC or AMO of the thread that writes one of the
// load's bytes, and was searched or performed by the load's select, lies
// between the forwarding store and the load. The filter counts a store from
// the cycle after its searched flag is set, so the flags of the select cycle
// are those behind the count that the load reads in c1. An SC or AMO granted
// its search in the select cycle or later reaches the search port after the
// load has issued and flags the load itself, and one of other bytes does not
// change the load's value, so both are left out. The flags are registered at
// each pipe's filter read and held over a walk, whose second compare uses
// the same count. The pipes' compare state and the SQ's searched flags are
// read through the bind, so this checker shares the file of the top checker,
// hence the lint waiver.
// verilator lint_off DECLFILENAME
module nas_lsu_exempt_sva (
    clk,
    rst_sync_n,
    sq_valid,
    sq_thread,
    sq_tag,
    amo_sq_atomic,
    amo_sq_performed,
    sq_searched,
    sq_word_addr,
    sq_mask,
    filter_read_c1,
    exempt_c2,
    exempt_thread_c2,
    exempt_tail_c2,
    exempt_store_tag_c2,
    exempt_word_c2,
    exempt_mask_c2
);

`include "nas_params.vh"

  input logic                                       clk;
  input logic                                       rst_sync_n;
  input logic [SQ_ENTRIES-1:0]                      sq_valid;
  input logic [SQ_ENTRIES-1:0]                      sq_thread;
  input logic [SQ_ENTRIES*TAG_W-1:0]                sq_tag;
  input logic [SQ_ENTRIES-1:0]                      amo_sq_atomic;
  input logic [SQ_ENTRIES-1:0]                      amo_sq_performed;
  input logic [SQ_ENTRIES-1:0]                      sq_searched;
  input logic [SQ_ENTRIES*WORD_ADDR_W-1:0]          sq_word_addr;
  input logic [SQ_ENTRIES*MASK_W-1:0]               sq_mask;
  input logic [LD_PIPES-1:0]                        filter_read_c1;
  input logic [LD_PIPES-1:0]                        exempt_c2;
  input logic [LD_PIPES*TID_W-1:0]                  exempt_thread_c2;
  input logic [LD_PIPES*TAG_W-1:0]                  exempt_tail_c2;
  input logic [LD_PIPES*TAG_W-1:0]                  exempt_store_tag_c2;
  input logic [LD_PIPES*WORD_ADDR_W-1:0]            exempt_word_c2;
  input logic [LD_PIPES*MASK_W-1:0]                 exempt_mask_c2;

  function automatic logic tag_older(input logic [TAG_W-1:0] tag_a, input logic [TAG_W-1:0] tag_b);
    logic [TAG_W-1:0] diff;
    diff = tag_a - tag_b;
    return diff[TAG_W-1];
  endfunction

  // searched or performed, in the cycle before and at each pipe's select
  logic [SQ_ENTRIES-1:0]          searched_prev_q;
  logic [LD_PIPES*SQ_ENTRIES-1:0] searched_at_select_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      searched_prev_q      <= '0;
      searched_at_select_q <= '0;
    end else begin
      searched_prev_q <= amo_sq_performed | sq_searched;
      for (int p = 0; p < LD_PIPES; p++) begin
        if (filter_read_c1[p]) searched_at_select_q[p*SQ_ENTRIES+:SQ_ENTRIES] <= searched_prev_q;
      end
    end
  end

  logic [LD_PIPES-1:0] atomic_between;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      atomic_between[p] = 1'b0;
      for (int e = 0; e < SQ_ENTRIES; e++) begin
        if (sq_valid[e] && amo_sq_atomic[e] && searched_at_select_q[p*SQ_ENTRIES+e] &&
            sq_word_addr[e*WORD_ADDR_W+:WORD_ADDR_W] == exempt_word_c2[p*WORD_ADDR_W+:WORD_ADDR_W] &&
            (sq_mask[e*MASK_W+:MASK_W] & exempt_mask_c2[p*MASK_W+:MASK_W]) != '0 &&
            sq_thread[e] == exempt_thread_c2[p*TID_W+:TID_W] &&
            tag_older(exempt_store_tag_c2[p*TAG_W+:TAG_W], sq_tag[e*TAG_W+:TAG_W]) &&
            tag_older(sq_tag[e*TAG_W+:TAG_W], exempt_tail_c2[p*TAG_W+:TAG_W])) begin
          atomic_between[p] = 1'b1;
        end
      end
    end
  end

  a_exempt_no_atomic_between :
  assert property (@(posedge clk) disable iff (!rst_sync_n) (exempt_c2 & atomic_between) == '0);

endmodule

// An exemption counts at the compare that decides the load's outcome
bind nas_lsu nas_lsu_exempt_sva u_exempt_sva (
    .clk                (clk),
    .rst_sync_n         (rst_sync_n),
    .sq_valid           (sq_valid),
    .sq_thread          (sq_thread),
    .sq_tag             (sq_tag),
    .amo_sq_atomic      (amo_sq_atomic),
    .amo_sq_performed   (amo_sq_performed),
    .sq_searched        (u_sq.entry_searched),
    .sq_word_addr       (sq_word_addr),
    .sq_mask            (sq_mask),
    .filter_read_c1     (ldp_filt_rd_c1),
    .exempt_c2          ({g_ldpipe[1].u_ldpipe.c2_pass && !g_ldpipe[1].u_ldpipe.c2_walk_go &&
                          g_ldpipe[1].u_ldpipe.c2_filter_exempt,
                          g_ldpipe[0].u_ldpipe.c2_pass && !g_ldpipe[0].u_ldpipe.c2_walk_go &&
                          g_ldpipe[0].u_ldpipe.c2_filter_exempt}),
    .exempt_thread_c2   ({g_ldpipe[1].u_ldpipe.c2_thread_q, g_ldpipe[0].u_ldpipe.c2_thread_q}),
    .exempt_tail_c2     ({g_ldpipe[1].u_ldpipe.c2_store_tail_q,
                          g_ldpipe[0].u_ldpipe.c2_store_tail_q}),
    .exempt_store_tag_c2(sq_fp_tag_c2),
    .exempt_word_c2     ({g_ldpipe[1].u_ldpipe.c2_word_q, g_ldpipe[0].u_ldpipe.c2_word_q}),
    .exempt_mask_c2     ({g_ldpipe[1].u_ldpipe.c2_mask_q, g_ldpipe[0].u_ldpipe.c2_mask_q})
);
