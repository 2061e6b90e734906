// =============================================================================
// nas_sq_sva.sv : bound checker for nas_sq
// =============================================================================

module nas_sq_sva (
    clk,
    rst_n,
    alloc_sq_wr_d0,
    alloc_sq_idx_d0,
    alloc_sq_commit,
    alloc_sq_commit_idx,
    alloc_flush_f1,
    alloc_flush_thread_f1,
    alloc_flush_rob_tag_f1,
    stop_valid,
    stop_sq_idx,
    stop_thread,
    stop_rob_tag,
    stdata_valid,
    stdata_sq_idx,
    stdata_thread,
    stdata_rob_tag,
    ldp_filt_rd_c1,
    ldp_filt_thread_c1,
    ldp_filt_addr_c1,
    ldp_fp_c2,
    amo_dr_ready,
    amo_dr_resp_valid,
    amo_dr_resp_status,
    amo_sq_cmpl_ready,
    amo_sq_atomic,
    sq_valid,
    sq_thread,
    sq_tag,
    sq_completed,
    sq_rob_tag,
    sq_flush_kill,
    sq_filt_cnt_c2,
    sq_search_ptr,
    sq_rsearch_valid,
    sq_rsearch_thread,
    sq_rsearch_tag,
    sq_psearch_valid,
    sq_psearch_thread,
    sq_psearch_tag,
    sq_dr_valid,
    sq_dr_thread,
    sq_dr_kind,
    sq_dr_addr,
    sq_dr_data,
    sq_dr_mask,
    sq_free,
    sq_free_thread,
    sq_free_idx,
    sq_cmpl_valid,
    sq_cmpl_thread,
    sq_cmpl_rob_tag,
    sq_cmpl_trap,
    sq_cmpl_cause,
    entry_trap,
    entry_resolved,
    entry_searched,
    entry_done,
    entry_reported,
    entry_committed,
    search_set,
    commit_thread,
    filt_inc_valid,
    filt_inc_thread,
    filt_inc_bucket,
    filt_flush_dec,
    free_bucket,
    a1_valid_q,
    a1_pass,
    a1_base_q,
    a1_imm_q,
    a2_addr_q,
    a2_fault_q,
    a2_match,
    a2_idx_q,
    s2_valid_q
);

`include "nas_params.vh"
`include "nas_defs.vh"

  localparam FLUSH_DEC_W = 3;
  localparam CNT_MAX     = (1 << FILTER_CNT_W) - 1;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input logic                                  clk;
  input logic                                  rst_n;
  input logic [DISP_SLOTS-1:0]                 alloc_sq_wr_d0;
  input logic [DISP_SLOTS*SQ_IDX_W-1:0]        alloc_sq_idx_d0;
  input logic                                  alloc_sq_commit;
  input logic [SQ_IDX_W-1:0]                   alloc_sq_commit_idx;
  input logic                                  alloc_flush_f1;
  input logic [TID_W-1:0]                      alloc_flush_thread_f1;
  input logic [ROB_TAG_W-1:0]                  alloc_flush_rob_tag_f1;
  input logic                                  stop_valid;
  input logic [SQ_IDX_W-1:0]                   stop_sq_idx;
  input logic [TID_W-1:0]                      stop_thread;
  input logic [ROB_TAG_W-1:0]                  stop_rob_tag;
  input logic                                  stdata_valid;
  input logic [SQ_IDX_W-1:0]                   stdata_sq_idx;
  input logic [TID_W-1:0]                      stdata_thread;
  input logic [ROB_TAG_W-1:0]                  stdata_rob_tag;
  input logic [LD_PIPES-1:0]                   ldp_filt_rd_c1;
  input logic [LD_PIPES*TID_W-1:0]             ldp_filt_thread_c1;
  input logic [LD_PIPES*WORD_ADDR_W-1:0]       ldp_filt_addr_c1;
  input logic [LD_PIPES*SQ_ENTRIES-1:0]        ldp_fp_c2;
  input logic                                  amo_dr_ready;
  input logic                                  amo_dr_resp_valid;
  input logic [L1_STATUS_W-1:0]                amo_dr_resp_status;
  input logic                                  amo_sq_cmpl_ready;
  input logic [SQ_ENTRIES-1:0]                 amo_sq_atomic;
  input logic [SQ_ENTRIES-1:0]                 sq_valid;
  input logic [SQ_ENTRIES*TID_W-1:0]           sq_thread;
  input logic [SQ_ENTRIES*TAG_W-1:0]           sq_tag;
  input logic [SQ_ENTRIES-1:0]                 sq_completed;
  input logic [SQ_ENTRIES*ROB_TAG_W-1:0]       sq_rob_tag;
  input logic [SQ_ENTRIES-1:0]                 sq_flush_kill;
  input logic [LD_PIPES*FILTER_CNT_W-1:0]      sq_filt_cnt_c2;
  input logic [NAS_THREADS*TAG_W-1:0]          sq_search_ptr;
  input logic                                  sq_rsearch_valid;
  input logic [TID_W-1:0]                      sq_rsearch_thread;
  input logic [TAG_W-1:0]                      sq_rsearch_tag;
  input logic                                  sq_psearch_valid;
  input logic [TID_W-1:0]                      sq_psearch_thread;
  input logic [TAG_W-1:0]                      sq_psearch_tag;
  input logic                                  sq_dr_valid;
  input logic [TID_W-1:0]                      sq_dr_thread;
  input logic [DRAIN_KIND_W-1:0]               sq_dr_kind;
  input logic [PA_W-1:0]                       sq_dr_addr;
  input logic [DATA_W-1:0]                     sq_dr_data;
  input logic [MASK_W-1:0]                     sq_dr_mask;
  input logic                                  sq_free;
  input logic [TID_W-1:0]                      sq_free_thread;
  input logic [SQ_IDX_W-1:0]                   sq_free_idx;
  input logic                                  sq_cmpl_valid;
  input logic [TID_W-1:0]                      sq_cmpl_thread;
  input logic [ROB_TAG_W-1:0]                  sq_cmpl_rob_tag;
  input logic                                  sq_cmpl_trap;
  input logic [CAUSE_W-1:0]                    sq_cmpl_cause;
  input logic [SQ_ENTRIES-1:0]                 entry_trap;
  input logic [SQ_ENTRIES-1:0]                 entry_resolved;
  input logic [SQ_ENTRIES-1:0]                 entry_searched;
  input logic [SQ_ENTRIES-1:0]                 entry_done;
  input logic [SQ_ENTRIES-1:0]                 entry_reported;
  input logic [SQ_ENTRIES-1:0]                 entry_committed;
  input logic [SQ_ENTRIES-1:0]                 search_set;
  input logic [TID_W-1:0]                      commit_thread;
  input logic                                  filt_inc_valid;
  input logic [TID_W-1:0]                      filt_inc_thread;
  input logic [FILTER_IDX_W-1:0]               filt_inc_bucket;
  input logic [FILTER_BUCKETS*FLUSH_DEC_W-1:0] filt_flush_dec;
  input logic [FILTER_IDX_W-1:0]               free_bucket;
  input logic                                  a1_valid_q;
  input logic                                  a1_pass;
  input logic [VA_W-1:0]                       a1_base_q;
  input logic [IMM_W-1:0]                      a1_imm_q;
  input logic [PA_W-1:0]                       a2_addr_q;
  input logic                                  a2_fault_q;
  input logic                                  a2_match;
  input logic [SQ_IDX_W-1:0]                   a2_idx_q;
  input logic                                  s2_valid_q;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Whole vectors are sampled and then indexed. Verilator gives a wrong value
  // for a sampled expression that holds a function argument.
  function automatic logic [TAG_W-1:0] tag_of(input logic [SQ_IDX_W-1:0] idx);
    logic [SQ_ENTRIES*TAG_W-1:0] tags;
    tags = $sampled(sq_tag);
    return tags[int'(idx)*TAG_W+:TAG_W];
  endfunction

  function automatic logic [TID_W-1:0] thread_of(input logic [SQ_IDX_W-1:0] idx);
    logic [SQ_ENTRIES*TID_W-1:0] threads;
    threads = $sampled(sq_thread);
    return threads[int'(idx)*TID_W+:TID_W];
  endfunction

  function automatic logic [ROB_TAG_W-1:0] rob_of(input logic [SQ_IDX_W-1:0] idx);
    logic [SQ_ENTRIES*ROB_TAG_W-1:0] rob_tags;
    rob_tags = $sampled(sq_rob_tag);
    return rob_tags[int'(idx)*ROB_TAG_W+:ROB_TAG_W];
  endfunction

  function automatic logic younger_or_equal(input logic [ROB_TAG_W-1:0] a,
                                            input logic [ROB_TAG_W-1:0] b);
    logic [ROB_TAG_W-1:0] diff;
    diff = a - b;
    return ~diff[ROB_TAG_W-1];
  endfunction

  // ===========================================================================
  // Reference state kept by the checker
  // ===========================================================================
  // Commit count and next expected ack per thread, and a copy of the filter.
  logic [TAG_W-1:0]        commit_ref   [NAS_THREADS];
  logic [TAG_W-1:0]        ack_ref      [NAS_THREADS];
  int                      filter_ref   [NAS_THREADS][FILTER_BUCKETS];
  int                      filter_next  [NAS_THREADS][FILTER_BUCKETS];
  logic [FILTER_CNT_W-1:0] filt_read_ref[LD_PIPES];
  logic                    filt_read_vld[LD_PIPES];
  logic                    filter_bad_low;
  logic                    filter_bad_high;

  always_comb begin
    filter_bad_low  = 1'b0;
    filter_bad_high = 1'b0;
    for (int t = 0; t < NAS_THREADS; t++) begin
      for (int b = 0; b < FILTER_BUCKETS; b++) begin
        filter_next[t][b] = filter_ref[t][b];
        if (filt_inc_valid && filt_inc_thread == TID_W'(t) && filt_inc_bucket == FILTER_IDX_W'(b)) begin
          filter_next[t][b]++;
        end
        if (sq_free && sq_free_thread == TID_W'(t) && free_bucket == FILTER_IDX_W'(b)) begin
          filter_next[t][b]--;
        end
        if (alloc_flush_f1 && alloc_flush_thread_f1 == TID_W'(t)) begin
          filter_next[t][b] -= int'(filt_flush_dec[b*FLUSH_DEC_W+:FLUSH_DEC_W]);
        end
        if (filter_next[t][b] < 0) filter_bad_low = 1'b1;
        if (filter_next[t][b] > CNT_MAX) filter_bad_high = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NAS_THREADS; t++) begin
        commit_ref[t] <= '0;
        ack_ref[t]    <= '0;
        for (int b = 0; b < FILTER_BUCKETS; b++) filter_ref[t][b] <= 0;
      end
      for (int p = 0; p < LD_PIPES; p++) begin
        filt_read_ref[p] <= '0;
        filt_read_vld[p] <= 1'b0;
      end
    end else begin
      if (alloc_sq_commit) commit_ref[commit_thread] <= commit_ref[commit_thread] + 1'b1;
      if (sq_free) ack_ref[sq_free_thread] <= ack_ref[sq_free_thread] + 1'b1;
      for (int t = 0; t < NAS_THREADS; t++) begin
        for (int b = 0; b < FILTER_BUCKETS; b++) filter_ref[t][b] <= filter_next[t][b];
      end
      for (int p = 0; p < LD_PIPES; p++) begin
        filt_read_vld[p] <= ldp_filt_rd_c1[p];
        filt_read_ref[p] <= FILTER_CNT_W'(filter_ref[ldp_filt_thread_c1[p*TID_W+:TID_W]]
                                                    [bucket_of(ldp_filt_addr_c1[p*WORD_ADDR_W+:WORD_ADDR_W])]);
      end
    end
  end

  function automatic logic [FILTER_IDX_W-1:0] bucket_of(input logic [WORD_ADDR_W-1:0] addr);
    logic [FILTER_IDX_W-1:0] folded;
    folded = '0;
    for (int i = 0; i < WORD_ADDR_W; i++) folded[i%FILTER_IDX_W] ^= addr[i];
    return folded;
  endfunction

  // entries named by ports
  logic cmpl_entry_done;
  logic cmpl_entry_trap;
  logic psearch_entry_ok;
  logic rsearch_entry_ok;
  logic cmpl_killed;

  always_comb begin
    cmpl_entry_done  = 1'b0;
    cmpl_entry_trap  = 1'b0;
    psearch_entry_ok = 1'b0;
    rsearch_entry_ok = 1'b0;
    for (int e = 0; e < SQ_ENTRIES; e++) begin
      if (sq_valid[e] && !sq_flush_kill[e] && thread_of(SQ_IDX_W'(e)) == sq_cmpl_thread &&
          rob_of(SQ_IDX_W'(e)) == sq_cmpl_rob_tag) begin
        cmpl_entry_done = cmpl_entry_done | (entry_done[e] & entry_searched[e]);
        cmpl_entry_trap = cmpl_entry_trap | entry_trap[e];
      end
      if (sq_valid[e] && !sq_flush_kill[e] && thread_of(SQ_IDX_W'(e)) == sq_psearch_thread &&
          tag_of(SQ_IDX_W'(e)) == sq_psearch_tag && entry_searched[e] && !entry_done[e] && entry_resolved[e]) begin
        psearch_entry_ok = 1'b1;
      end
      if (sq_valid[e] && !sq_flush_kill[e] && thread_of(SQ_IDX_W'(e)) == sq_rsearch_thread &&
          tag_of(SQ_IDX_W'(e)) == sq_rsearch_tag && !entry_trap[e]) begin
        rsearch_entry_ok = 1'b1;
      end
    end
    cmpl_killed = alloc_flush_f1 && alloc_flush_thread_f1 == sq_cmpl_thread &&
        younger_or_equal(sq_cmpl_rob_tag, alloc_flush_rob_tag_f1);
  end

  // ===========================================================================
  // Entry life
  // ===========================================================================
  genvar e;
  generate
    for (e = 0; e < SQ_ENTRIES; e++) begin : g_entry
      // an entry leaves only by its drain ack or by a flush
      a_leave_by_ack_or_flush : assert property (@(posedge clk) disable iff (!rst_n)
          sq_valid[e] && !(sq_free && sq_free_idx == e) && !sq_flush_kill[e] |=> sq_valid[e]);

      a_completed_stays : assert property (@(posedge clk) disable iff (!rst_n)
          sq_completed[e] && !(sq_free && sq_free_idx == e) && !sq_flush_kill[e] |=>
          sq_completed[e]);

      a_kill_uncommitted : assert property (@(posedge clk) disable iff (!rst_n)
          sq_flush_kill[e] |-> sq_valid[e] && !entry_committed[e]);

      a_done_after_search : assert property (@(posedge clk) disable iff (!rst_n)
          sq_valid[e] && entry_done[e] |-> entry_searched[e] && entry_resolved[e]);

      a_report_after_done : assert property (@(posedge clk) disable iff (!rst_n)
          sq_valid[e] && entry_reported[e] |-> (entry_done[e] && !amo_sq_atomic[e]) || entry_trap[e]);

      // an SC or AMO is reported by the atomics unit
      a_commit_after_report : assert property (@(posedge clk) disable iff (!rst_n)
          sq_valid[e] && entry_committed[e] |->
          (entry_reported[e] || (amo_sq_atomic[e] && entry_done[e])) && !entry_trap[e]);
    end
  endgenerate

  genvar s;
  generate
    for (s = 0; s < DISP_SLOTS; s++) begin : g_slot
      a_alloc_free_entry : assert property (@(posedge clk) disable iff (!rst_n)
          alloc_sq_wr_d0[s] |-> !sq_valid[alloc_sq_idx_d0[s*SQ_IDX_W+:SQ_IDX_W]]);
    end
  endgenerate

  a_alloc_distinct : assert property (@(posedge clk) disable iff (!rst_n)
      &alloc_sq_wr_d0 |-> alloc_sq_idx_d0[0+:SQ_IDX_W] != alloc_sq_idx_d0[SQ_IDX_W+:SQ_IDX_W]);

  a_addr_before_search : assert property (@(posedge clk) disable iff (!rst_n)
      a2_match |-> !entry_searched[a2_idx_q]);

  // ===========================================================================
  // Store-address pipe and data port
  // ===========================================================================
  // A transfer is taken only when its entry holds its op on arrival and the
  // registered flush does not remove the op in that cycle.
  logic stop_entry_ok;
  logic stdata_entry_ok;

  always_comb begin
    stop_entry_ok = 1'b0;
    stdata_entry_ok = 1'b0;
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      if (stop_sq_idx == SQ_IDX_W'(entry) && sq_valid[entry] && !sq_flush_kill[entry] &&
          sq_thread[entry*TID_W+:TID_W] == stop_thread &&
          sq_rob_tag[entry*ROB_TAG_W+:ROB_TAG_W] == stop_rob_tag) begin
        stop_entry_ok = 1'b1;
      end
      if (stdata_sq_idx == SQ_IDX_W'(entry) && sq_valid[entry] && !sq_flush_kill[entry] &&
          sq_thread[entry*TID_W+:TID_W] == stdata_thread &&
          sq_rob_tag[entry*ROB_TAG_W+:ROB_TAG_W] == stdata_rob_tag) begin
        stdata_entry_ok = 1'b1;
      end
    end
  end

  a_stop_taken : assert property (@(posedge clk) disable iff (!rst_n)
      stop_valid && stop_entry_ok |=> a1_valid_q);

  a_stop_dropped : assert property (@(posedge clk) disable iff (!rst_n)
      a1_valid_q |-> $past(stop_valid && stop_entry_ok));

  a_stdata_taken : assert property (@(posedge clk) disable iff (!rst_n)
      stdata_valid && stdata_entry_ok |=> s2_valid_q);

  a_stdata_dropped : assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q |-> $past(stdata_valid && stdata_entry_ok));

  // the carry-select add against a plain 64-bit sum
  logic [VA_W-1:0] a1_sum;
  assign a1_sum = a1_base_q + {{(VA_W - IMM_W) {a1_imm_q[IMM_W-1]}}, a1_imm_q};

  a_ag_sum : assert property (@(posedge clk) disable iff (!rst_n)
      a1_pass |=> a2_addr_q == $past(a1_sum[PA_W-1:0]) &&
      a2_fault_q == $past(|a1_sum[VA_W-1:PA_W]));

  a_addr_from_a1 : assert property (@(posedge clk) disable iff (!rst_n)
      a2_match |-> $past(a1_pass));

  a_addr_not_killed : assert property (@(posedge clk) disable iff (!rst_n)
      a2_match |-> !sq_flush_kill[a2_idx_q]);

  a_rsearch_after_write : assert property (@(posedge clk) disable iff (!rst_n)
      sq_rsearch_valid |-> $past(a2_match));

  // ===========================================================================
  // Search order
  // ===========================================================================
  a_search_onehot : assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(search_set));

  generate
    for (e = 0; e < SQ_ENTRIES; e++) begin : g_search
      a_search_in_order : assert property (@(posedge clk) disable iff (!rst_n)
          search_set[e] |-> sq_valid[e] && entry_resolved[e] && !entry_trap[e] &&
          !entry_searched[e] && !sq_flush_kill[e] &&
          tag_of(SQ_IDX_W'(e)) == sq_search_ptr[thread_of(SQ_IDX_W'(e))*TAG_W+:TAG_W]);
    end
  endgenerate

  generate
    for (genvar t = 0; t < NAS_THREADS; t++) begin : g_ahead
      a_search_ahead : assert property (@(posedge clk) disable iff (!rst_n)
          TAG_W'(sq_search_ptr[t*TAG_W+:TAG_W] - commit_ref[t]) <= SEARCH_AHEAD);
    end
  endgenerate

  a_psearch_entry : assert property (@(posedge clk) disable iff (!rst_n)
      sq_psearch_valid |-> psearch_entry_ok);

  a_rsearch_entry : assert property (@(posedge clk) disable iff (!rst_n)
      sq_rsearch_valid |-> rsearch_entry_ok);

  // ===========================================================================
  // Commit
  // ===========================================================================
  a_commit_oldest : assert property (@(posedge clk) disable iff (!rst_n)
      alloc_sq_commit |-> sq_valid[alloc_sq_commit_idx] && !entry_committed[alloc_sq_commit_idx] &&
      (entry_reported[alloc_sq_commit_idx] ||
       (amo_sq_atomic[alloc_sq_commit_idx] && entry_done[alloc_sq_commit_idx])) &&
      !entry_trap[alloc_sq_commit_idx] &&
      tag_of(alloc_sq_commit_idx) == commit_ref[commit_thread]);

  // ===========================================================================
  // Completion port
  // ===========================================================================
  a_cmpl_after_done : assert property (@(posedge clk) disable iff (!rst_n)
      sq_cmpl_valid && !sq_cmpl_trap |-> cmpl_entry_done);

  a_cmpl_trap_entry : assert property (@(posedge clk) disable iff (!rst_n)
      sq_cmpl_valid && sq_cmpl_trap |-> cmpl_entry_trap &&
      (sq_cmpl_cause == CAUSE_ST_MISALIGN || sq_cmpl_cause == CAUSE_ST_FAULT));

  a_cmpl_stable : assert property (@(posedge clk) disable iff (!rst_n)
      sq_cmpl_valid && !amo_sq_cmpl_ready ##1 !cmpl_killed |->
      sq_cmpl_valid && $stable(sq_cmpl_thread) && $stable(sq_cmpl_rob_tag) &&
      $stable(sq_cmpl_trap) && $stable(sq_cmpl_cause));

  a_cmpl_not_killed : assert property (@(posedge clk) disable iff (!rst_n)
      sq_cmpl_valid |-> !cmpl_killed);

  // ===========================================================================
  // Drain port
  // ===========================================================================
  a_drain_stable : assert property (@(posedge clk) disable iff (!rst_n)
      sq_dr_valid && !amo_dr_ready |=>
      sq_dr_valid && $stable(sq_dr_thread) && $stable(sq_dr_addr) && $stable(sq_dr_data) &&
      $stable(sq_dr_mask) && $stable(sq_dr_kind));

  a_drain_kind : assert property (@(posedge clk) disable iff (!rst_n)
      sq_dr_valid |-> sq_dr_kind == DRAIN_STORE && sq_dr_addr[WORD_OFS_W-1:0] == '0);

  a_drain_resp_timing : assert property (@(posedge clk) disable iff (!rst_n)
      amo_dr_resp_valid |-> $past(sq_dr_valid && amo_dr_ready, 2));

  a_drain_resp_present : assert property (@(posedge clk) disable iff (!rst_n)
      sq_dr_valid && amo_dr_ready |-> ##2 amo_dr_resp_valid);

  a_drain_resp_status : assert property (@(posedge clk) disable iff (!rst_n)
      amo_dr_resp_valid |-> amo_dr_resp_status != 2'd3);

  // frees are in program order per thread, of committed stores only
  a_free_entry : assert property (@(posedge clk) disable iff (!rst_n)
      sq_free |-> sq_valid[sq_free_idx] && entry_committed[sq_free_idx] &&
      entry_searched[sq_free_idx] && thread_of(sq_free_idx) == sq_free_thread &&
      !sq_flush_kill[sq_free_idx]);

  a_free_in_order : assert property (@(posedge clk) disable iff (!rst_n)
      sq_free |-> tag_of(sq_free_idx) == ack_ref[sq_free_thread]);

  // ===========================================================================
  // Filter
  // ===========================================================================
  a_filter_no_underflow : assert property (@(posedge clk) disable iff (!rst_n)
      !filter_bad_low);

  a_filter_no_overflow : assert property (@(posedge clk) disable iff (!rst_n)
      !filter_bad_high);

  generate
    for (genvar p = 0; p < LD_PIPES; p++) begin : g_pipe
      a_fp_onehot : assert property (@(posedge clk) disable iff (!rst_n)
          $onehot0(ldp_fp_c2[p*SQ_ENTRIES+:SQ_ENTRIES]));

      a_filter_read : assert property (@(posedge clk) disable iff (!rst_n)
          filt_read_vld[p] |-> sq_filt_cnt_c2[p*FILTER_CNT_W+:FILTER_CNT_W] == filt_read_ref[p]);
    end
  endgenerate

endmodule

bind nas_sq nas_sq_sva u_sva (.*);
