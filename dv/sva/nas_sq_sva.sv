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
    stop_base,
    stop_imm,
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
    amo_dr_resp_mshr,
    l1fill_valid,
    l1fill_mshr,
    amo_sq_cmpl_ready,
    amo_sq_atomic,
    amo_sq_performed,
    amo_sq_release,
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
    entry_size,
    entry_bucket,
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
    filt_dec_valid,
    filt_dec_thread,
    filt_dec_count,
    free_bucket,
    addr_wr_a2,
    addr_wr_idx_a2,
    addr_word_a2,
    addr_mask_a2,
    addr_trap_a2,
    addr_cause_a2,
    data_wr_s2,
    data_wr_idx_s2,
    drain_skip
);

`include "nas_params.vh"
`include "nas_defs.vh"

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
  input logic [VA_W-1:0]                       stop_base;
  input logic [IMM_W-1:0]                      stop_imm;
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
  input logic [MSHR_W-1:0]                     amo_dr_resp_mshr;
  input logic                                  l1fill_valid;
  input logic [MSHR_W-1:0]                     l1fill_mshr;
  input logic                                  amo_sq_cmpl_ready;
  input logic [SQ_ENTRIES-1:0]                 amo_sq_atomic;
  input logic [SQ_ENTRIES-1:0]                 amo_sq_performed;
  input logic [SQ_ENTRIES-1:0]                 amo_sq_release;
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
  input logic [SQ_ENTRIES*SIZE_W-1:0]          entry_size;
  input logic [SQ_ENTRIES*FILTER_IDX_W-1:0]    entry_bucket;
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
  input logic                                  filt_dec_valid;
  input logic [TID_W-1:0]                      filt_dec_thread;
  input logic [FILTER_BUCKETS*FILTER_DEC_W-1:0] filt_dec_count;
  input logic [FILTER_IDX_W-1:0]               free_bucket;
  input logic                                  addr_wr_a2;
  input logic [SQ_IDX_W-1:0]                   addr_wr_idx_a2;
  input logic [WORD_ADDR_W-1:0]                addr_word_a2;
  input logic [MASK_W-1:0]                     addr_mask_a2;
  input logic                                  addr_trap_a2;
  input logic [CAUSE_W-1:0]                    addr_cause_a2;
  input logic                                  data_wr_s2;
  input logic [SQ_IDX_W-1:0]                   data_wr_idx_s2;
  input logic                                  drain_skip;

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

  function automatic logic [SIZE_W-1:0] size_of(input logic [SQ_IDX_W-1:0] idx);
    logic [SQ_ENTRIES*SIZE_W-1:0] sizes;
    sizes = $sampled(entry_size);
    return sizes[int'(idx)*SIZE_W+:SIZE_W];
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
        // an SC or AMO leaves the filter at its release, not at its free
        if (sq_free && !amo_sq_atomic[sq_free_idx] && sq_free_thread == TID_W'(t) &&
            free_bucket == FILTER_IDX_W'(b)) begin
          filter_next[t][b]--;
        end
        for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
          if (amo_sq_release[entry] && sq_thread[entry*TID_W+:TID_W] == TID_W'(t) &&
              entry_bucket[entry*FILTER_IDX_W+:FILTER_IDX_W] == FILTER_IDX_W'(b)) begin
            filter_next[t][b]--;
          end
        end
        if (filt_dec_valid && filt_dec_thread == TID_W'(t)) begin
          filter_next[t][b] -= int'(filt_dec_count[b*FILTER_DEC_W+:FILTER_DEC_W]);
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
      addr_wr_a2 |-> !entry_searched[addr_wr_idx_a2]);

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

  // The checker follows each taken transfer to the cycle of its entry write
  // and expects the write exactly when the entry still holds the op and the
  // flush has not removed it in between.
  function automatic logic flush_removes(input logic [TID_W-1:0]     thread,
                                         input logic [ROB_TAG_W-1:0] rob_tag);
    return alloc_flush_f1 && alloc_flush_thread_f1 == thread &&
        younger_or_equal(rob_tag, alloc_flush_rob_tag_f1);
  endfunction

  function automatic logic entry_holds(input logic [SQ_IDX_W-1:0]  idx,
                                       input logic [TID_W-1:0]     thread,
                                       input logic [ROB_TAG_W-1:0] rob_tag);
    logic [SQ_ENTRIES-1:0] valids;
    valids = $sampled(sq_valid);
    return valids[idx] && thread_of(idx) == thread && rob_of(idx) == rob_tag;
  endfunction

  logic                 stop1_valid;
  logic [SQ_IDX_W-1:0]  stop1_idx;
  logic [TID_W-1:0]     stop1_thread;
  logic [ROB_TAG_W-1:0] stop1_rob;
  logic [VA_W-1:0]      stop1_sum;
  logic                 stop2_valid;
  logic [SQ_IDX_W-1:0]  stop2_idx;
  logic [TID_W-1:0]     stop2_thread;
  logic [ROB_TAG_W-1:0] stop2_rob;
  logic [VA_W-1:0]      stop2_sum;
  logic                 data1_valid;
  logic [SQ_IDX_W-1:0]  data1_idx;
  logic [TID_W-1:0]     data1_thread;
  logic [ROB_TAG_W-1:0] data1_rob;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop1_valid <= 1'b0;
      stop2_valid <= 1'b0;
      data1_valid <= 1'b0;
    end else begin
      stop1_valid <= stop_valid && stop_entry_ok;
      stop2_valid <= stop1_valid && !flush_removes(stop1_thread, stop1_rob);
      data1_valid <= stdata_valid && stdata_entry_ok;
    end
  end

  always_ff @(posedge clk) begin
    stop1_idx    <= stop_sq_idx;
    stop1_thread <= stop_thread;
    stop1_rob    <= stop_rob_tag;
    stop1_sum    <= stop_base + {{(VA_W - IMM_W) {stop_imm[IMM_W-1]}}, stop_imm};
    stop2_idx    <= stop1_idx;
    stop2_thread <= stop1_thread;
    stop2_rob    <= stop1_rob;
    stop2_sum    <= stop1_sum;
    data1_idx    <= stdata_sq_idx;
    data1_thread <= stdata_thread;
    data1_rob    <= stdata_rob_tag;
  end

  logic                 addr_expected;
  logic                 data_expected;
  logic                 stop2_fault;
  logic                 stop2_misaligned;
  logic [MASK_W-1:0]    stop2_mask;

  always_comb begin
    addr_expected = stop2_valid && entry_holds(stop2_idx, stop2_thread, stop2_rob) &&
        !flush_removes(stop2_thread, stop2_rob);
    data_expected = data1_valid && entry_holds(data1_idx, data1_thread, data1_rob) &&
        !flush_removes(data1_thread, data1_rob);
    stop2_fault   = |stop2_sum[VA_W-1:PA_W];
    case (size_of(stop2_idx))
      SIZE_BYTE: begin
        stop2_misaligned = 1'b0;
        stop2_mask       = MASK_W'(8'h01) << stop2_sum[WORD_OFS_W-1:0];
      end
      SIZE_HALF: begin
        stop2_misaligned = stop2_sum[0];
        stop2_mask       = MASK_W'(8'h03) << stop2_sum[WORD_OFS_W-1:0];
      end
      SIZE_WORD: begin
        stop2_misaligned = |stop2_sum[1:0];
        stop2_mask       = MASK_W'(8'h0f) << stop2_sum[WORD_OFS_W-1:0];
      end
      default: begin
        stop2_misaligned = |stop2_sum[WORD_OFS_W-1:0];
        stop2_mask       = MASK_W'(8'hff);
      end
    endcase
  end

  a_addr_write : assert property (@(posedge clk) disable iff (!rst_n)
      addr_wr_a2 == addr_expected);

  a_addr_fields : assert property (@(posedge clk) disable iff (!rst_n)
      addr_wr_a2 |-> addr_wr_idx_a2 == stop2_idx &&
      addr_word_a2 == stop2_sum[PA_W-1:WORD_OFS_W] &&
      addr_trap_a2 == (stop2_misaligned || stop2_fault) &&
      addr_cause_a2 == (stop2_misaligned ? CAUSE_ST_MISALIGN :
                        stop2_fault ? CAUSE_ST_FAULT : CAUSE_W'(0)) &&
      addr_mask_a2 == (addr_trap_a2 ? MASK_W'(0) : stop2_mask));

  a_addr_not_killed : assert property (@(posedge clk) disable iff (!rst_n)
      addr_wr_a2 |-> !sq_flush_kill[addr_wr_idx_a2]);

  a_data_write : assert property (@(posedge clk) disable iff (!rst_n)
      data_wr_s2 == data_expected);

  a_data_index : assert property (@(posedge clk) disable iff (!rst_n)
      data_wr_s2 |-> data_wr_idx_s2 == data1_idx);

  a_rsearch_after_write : assert property (@(posedge clk) disable iff (!rst_n)
      sq_rsearch_valid |-> $past(addr_wr_a2 && !addr_trap_a2));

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
  // The checker keeps each thread's drain order as the L1 sees it: a
  // generation that a refusal of a live drain advances, the send and ack
  // points, and whether the thread waits for the fill of a miss. A performed
  // SC or AMO has its turn on the port as a skip, which makes no request and
  // moves the send point like an accepted drain. The skip names its thread on
  // sq_dr_thread.
  logic                 flight1_valid;
  logic [TID_W-1:0]     flight1_thread;
  int                   flight1_gen;
  logic                 flight2_valid;
  logic [TID_W-1:0]     flight2_thread;
  int                   flight2_gen;
  int                   gen_ref      [NAS_THREADS];
  logic [TAG_W-1:0]     send_ref     [NAS_THREADS];
  logic                 wait_ref     [NAS_THREADS];
  logic [MSHR_W-1:0]    wait_mshr_ref[NAS_THREADS];
  logic                 live_refuse;
  logic [NAS_THREADS-1:0] next_store;
  logic [NAS_THREADS-1:0] next_skip;
  logic [NAS_THREADS-1:0] sendable;

  always_comb begin
    live_refuse = amo_dr_resp_valid && flight2_valid &&
        flight2_gen == gen_ref[flight2_thread] && amo_dr_resp_status != DR_RESP_ACK;
    for (int t = 0; t < NAS_THREADS; t++) begin
      next_store[t] = 1'b0;
      next_skip[t]  = 1'b0;
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        if (sq_valid[entry] && entry_committed[entry] &&
            thread_of(SQ_IDX_W'(entry)) == TID_W'(t) &&
            tag_of(SQ_IDX_W'(entry)) == send_ref[t]) begin
          if (!amo_sq_atomic[entry]) next_store[t] = 1'b1;
          if (amo_sq_atomic[entry] && amo_sq_performed[entry]) next_skip[t] = 1'b1;
        end
      end
      sendable[t] = (next_store[t] || next_skip[t]) && !wait_ref[t] &&
          !(live_refuse && flight2_thread == TID_W'(t));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight1_valid <= 1'b0;
      flight2_valid <= 1'b0;
      for (int t = 0; t < NAS_THREADS; t++) begin
        gen_ref[t]       <= 0;
        send_ref[t]      <= '0;
        wait_ref[t]      <= 1'b0;
        wait_mshr_ref[t] <= '0;
      end
    end else begin
      flight1_valid  <= sq_dr_valid && amo_dr_ready;
      flight1_thread <= sq_dr_thread;
      flight1_gen    <= gen_ref[sq_dr_thread];
      flight2_valid  <= flight1_valid;
      flight2_thread <= flight1_thread;
      flight2_gen    <= flight1_gen;
      for (int t = 0; t < NAS_THREADS; t++) begin
        if (live_refuse && flight2_thread == TID_W'(t)) begin
          gen_ref[t]  <= gen_ref[t] + 1;
          send_ref[t] <= ack_ref[t];
        end else if (((sq_dr_valid && amo_dr_ready) || drain_skip) &&
                     sq_dr_thread == TID_W'(t)) begin
          send_ref[t] <= send_ref[t] + 1'b1;
        end
        if (live_refuse && flight2_thread == TID_W'(t) && amo_dr_resp_status == DR_RESP_MISS) begin
          wait_ref[t]      <= !(l1fill_valid && l1fill_mshr == amo_dr_resp_mshr);
          wait_mshr_ref[t] <= amo_dr_resp_mshr;
        end else if (wait_ref[t] && l1fill_valid && l1fill_mshr == wait_mshr_ref[t]) begin
          wait_ref[t] <= 1'b0;
        end
      end
    end
  end

  // held until accepted, unless a refusal rewinds the offer's thread
  a_drain_stable : assert property (@(posedge clk) disable iff (!rst_n)
      sq_dr_valid && !amo_dr_ready && !(live_refuse && flight2_thread == sq_dr_thread) |=>
      sq_dr_valid && $stable(sq_dr_thread) && $stable(sq_dr_addr) && $stable(sq_dr_data) &&
      $stable(sq_dr_mask) && $stable(sq_dr_kind));

  // an offer made before the rewind of its thread is withdrawn
  a_drain_withdrawn : assert property (@(posedge clk) disable iff (!rst_n)
      sq_dr_valid && !amo_dr_ready && live_refuse && flight2_thread == sq_dr_thread |=>
      !sq_dr_valid);

  // a thread waiting for its fill makes no request and takes no skip
  a_drain_not_waiting : assert property (@(posedge clk) disable iff (!rst_n)
      sq_dr_valid || drain_skip |-> !wait_ref[sq_dr_thread]);

  // a free port is offered the next store of a thread that can send, or
  // passes the turn of its performed SC or AMO
  a_drain_port_used : assert property (@(posedge clk) disable iff (!rst_n)
      !sq_dr_valid && !drain_skip && |sendable |=> sq_dr_valid || drain_skip);

  // the offer names the next store of its thread, never an SC or AMO
  a_drain_in_order : assert property (@(posedge clk) disable iff (!rst_n)
      sq_dr_valid && !$past(sq_dr_valid && !amo_dr_ready) |-> next_store[sq_dr_thread]);

  // a skip is the turn of the next entry of its thread, a performed SC or AMO
  a_drain_skip_in_order : assert property (@(posedge clk) disable iff (!rst_n)
      drain_skip |-> !sq_dr_valid && next_skip[sq_dr_thread]);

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

  // The checker marks each counted store by entry, from its p1 stage to its
  // drain ack, its release (an SC or AMO) or its flush, and works out what a
  // flush must take out of each bucket one cycle later.
  logic [SQ_ENTRIES-1:0] search_p1;
  logic [SQ_ENTRIES-1:0] counted_ref;
  int                    dec_next    [FILTER_BUCKETS];
  int                    dec_ref     [FILTER_BUCKETS];
  logic                  dec_ref_valid;
  logic [TID_W-1:0]      dec_ref_thread;
  logic                  dec_match;
  int                    dec_total;

  always_comb begin
    for (int b = 0; b < FILTER_BUCKETS; b++) dec_next[b] = 0;
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      if (sq_flush_kill[entry] && counted_ref[entry]) begin
        dec_next[int'(entry_bucket[entry*FILTER_IDX_W+:FILTER_IDX_W])]++;
      end
    end
    dec_match = 1'b1;
    dec_total = 0;
    for (int b = 0; b < FILTER_BUCKETS; b++) begin
      if (int'(filt_dec_count[b*FILTER_DEC_W+:FILTER_DEC_W]) != dec_ref[b]) dec_match = 1'b0;
      dec_total += int'(filt_dec_count[b*FILTER_DEC_W+:FILTER_DEC_W]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_p1      <= '0;
      counted_ref    <= '0;
      dec_ref_valid  <= 1'b0;
      dec_ref_thread <= '0;
      for (int b = 0; b < FILTER_BUCKETS; b++) dec_ref[b] <= 0;
    end else begin
      search_p1 <= search_set;
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        if (sq_flush_kill[entry] || (sq_free && sq_free_idx == SQ_IDX_W'(entry)) ||
            amo_sq_release[entry]) begin
          counted_ref[entry] <= 1'b0;
        end else if (filt_inc_valid && search_p1[entry]) begin
          counted_ref[entry] <= 1'b1;
        end
      end
      dec_ref_valid  <= alloc_flush_f1;
      dec_ref_thread <= alloc_flush_thread_f1;
      for (int b = 0; b < FILTER_BUCKETS; b++) dec_ref[b] <= dec_next[b];
    end
  end

  a_filter_inc_entry : assert property (@(posedge clk) disable iff (!rst_n)
      filt_inc_valid |-> $onehot(search_p1));

  // an SC or AMO is released once, while counted, and is gone from the
  // filter by its free
  a_filter_release_entry : assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(amo_sq_release) &&
      ((amo_sq_release & ~(sq_valid & amo_sq_atomic & counted_ref)) == '0));

  a_filter_release_before_free : assert property (@(posedge clk) disable iff (!rst_n)
      sq_free && amo_sq_atomic[sq_free_idx] |-> !counted_ref[sq_free_idx]);

  a_filter_dec_cycle : assert property (@(posedge clk) disable iff (!rst_n)
      filt_dec_valid == dec_ref_valid);

  a_filter_dec_count : assert property (@(posedge clk) disable iff (!rst_n)
      filt_dec_valid |-> filt_dec_thread == dec_ref_thread && dec_match &&
      dec_total <= SEARCH_AHEAD);

  // the window slots of the thread are not refilled before its decrement
  a_filter_dec_no_refill : assert property (@(posedge clk) disable iff (!rst_n)
      filt_dec_valid |-> !(filt_inc_valid && filt_inc_thread == filt_dec_thread));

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

// =============================================================================
// Filter counters
// =============================================================================
// Bound into the filter itself to see its counters. The removal and size
// checks are the input assumptions of the filter's proof in make formal, and
// the other checks are the properties proved there. The checkers share this
// file so that every list that reads the checker of nas_sq also reads them,
// hence the lint waiver.
// verilator lint_off DECLFILENAME
module nas_sq_filter_sva (
    clk,
    rst_n,
    filt_inc_valid,
    filt_inc_thread,
    filt_inc_bucket,
    filt_ack_valid,
    filt_ack_thread,
    filt_ack_bucket,
    filt_rel_valid,
    filt_rel_thread,
    filt_rel_bucket,
    filt_dec_valid,
    filt_dec_thread,
    filt_dec_count,
    ldp_filt_rd_c1,
    ldp_filt_thread_c1,
    ldp_filt_addr_c1,
    sq_filt_cnt_c2,
    count_all
);

`include "nas_params.vh"
  localparam COUNTERS    = NAS_THREADS * FILTER_BUCKETS;

  input logic                                  clk;
  input logic                                  rst_n;
  input logic                                  filt_inc_valid;
  input logic [TID_W-1:0]                      filt_inc_thread;
  input logic [FILTER_IDX_W-1:0]               filt_inc_bucket;
  input logic                                  filt_ack_valid;
  input logic [TID_W-1:0]                      filt_ack_thread;
  input logic [FILTER_IDX_W-1:0]               filt_ack_bucket;
  input logic                                  filt_rel_valid;
  input logic [TID_W-1:0]                      filt_rel_thread;
  input logic [FILTER_IDX_W-1:0]               filt_rel_bucket;
  input logic                                  filt_dec_valid;
  input logic [TID_W-1:0]                      filt_dec_thread;
  input logic [FILTER_BUCKETS*FILTER_DEC_W-1:0] filt_dec_count;
  input logic [LD_PIPES-1:0]                   ldp_filt_rd_c1;
  input logic [LD_PIPES*TID_W-1:0]             ldp_filt_thread_c1;
  input logic [LD_PIPES*WORD_ADDR_W-1:0]       ldp_filt_addr_c1;
  input logic [LD_PIPES*FILTER_CNT_W-1:0]      sq_filt_cnt_c2;
  input logic [COUNTERS*FILTER_CNT_W-1:0]      count_all;

  // ===========================================================================
  // Counted stores per thread and bucket
  // ===========================================================================
  int   stored     [COUNTERS];
  int   stored_next[COUNTERS];
  logic removed_error;
  logic size_error;
  logic exact_error;
  logic [LD_PIPES-1:0] read_q;
  logic [LD_PIPES-1:0] counted_q;

  always_comb begin
    removed_error = 1'b0;
    size_error    = 1'b0;
    exact_error   = 1'b0;
    for (int c = 0; c < COUNTERS; c++) begin
      automatic logic [TID_W-1:0]        t       = TID_W'(c / FILTER_BUCKETS);
      automatic logic [FILTER_IDX_W-1:0] b       = FILTER_IDX_W'(c % FILTER_BUCKETS);
      automatic int                      removed = 0;
      if (filt_ack_valid && filt_ack_thread == t && filt_ack_bucket == b) begin
        removed++;
      end
      if (filt_rel_valid && filt_rel_thread == t && filt_rel_bucket == b) begin
        removed++;
      end
      if (filt_dec_valid && filt_dec_thread == t) begin
        removed += int'(filt_dec_count[int'(b)*FILTER_DEC_W+:FILTER_DEC_W]);
      end
      stored_next[c] = stored[c] - removed;
      if (filt_inc_valid && filt_inc_thread == t && filt_inc_bucket == b) begin
        stored_next[c]++;
      end
      if (removed > stored[c]) removed_error = 1'b1;
      if (stored_next[c] > SQ_ENTRIES) size_error = 1'b1;
      if (int'(count_all[c*FILTER_CNT_W+:FILTER_CNT_W]) != stored[c]) exact_error = 1'b1;
    end
  end

  function automatic logic [FILTER_IDX_W-1:0] bucket_of(input logic [WORD_ADDR_W-1:0] addr);
    logic [FILTER_IDX_W-1:0] folded;
    folded = '0;
    for (int i = 0; i < WORD_ADDR_W; i++) folded[i%FILTER_IDX_W] ^= addr[i];
    return folded;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < COUNTERS; c++) stored[c] <= 0;
      read_q    <= '0;
      counted_q <= '0;
    end else begin
      for (int c = 0; c < COUNTERS; c++) stored[c] <= stored_next[c];
      for (int p = 0; p < LD_PIPES; p++) begin
        read_q[p]    <= ldp_filt_rd_c1[p];
        counted_q[p] <= stored[int'(ldp_filt_thread_c1[p*TID_W+:TID_W]) * FILTER_BUCKETS +
                               int'(bucket_of(ldp_filt_addr_c1[p*WORD_ADDR_W+:WORD_ADDR_W]))] > 0;
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  a_filter_removed_counted: assert property (@(posedge clk) disable iff (!rst_n) !removed_error);
  a_filter_size: assert property (@(posedge clk) disable iff (!rst_n) !size_error);
  a_filter_count_exact: assert property (@(posedge clk) disable iff (!rst_n) !exact_error);

  genvar pipe;
  generate
    for (pipe = 0; pipe < LD_PIPES; pipe++) begin : g_pipe
      a_filter_hit: assert property (@(posedge clk) disable iff (!rst_n)
          read_q[pipe] && counted_q[pipe] |-> sq_filt_cnt_c2[pipe*FILTER_CNT_W+:FILTER_CNT_W] != '0);
    end
  endgenerate

endmodule

// =============================================================================
// Searched stores against the filter
// =============================================================================
// Every valid store whose search left p1 is counted once in the bucket of its
// thread, and nothing else is.
module nas_sq_searched_sva (
    clk,
    rst_n,
    entry_valid,
    entry_thread,
    entry_bucket,
    entry_searched,
    filt_inc_valid,
    filt_inc_thread,
    filt_inc_bucket,
    free_store,
    sq_free_thread,
    free_bucket,
    filt_dec_valid,
    filt_dec_thread,
    filt_dec_count,
    alloc_flush_f1,
    alloc_flush_thread_f1,
    amo_sq_release,
    release_valid,
    release_thread,
    release_bucket
);

`include "nas_params.vh"
  localparam COUNTERS    = NAS_THREADS * FILTER_BUCKETS;

  input logic                                  clk;
  input logic                                  rst_n;
  input logic [SQ_ENTRIES-1:0]                 entry_valid;
  input logic [SQ_ENTRIES*TID_W-1:0]           entry_thread;
  input logic [SQ_ENTRIES*FILTER_IDX_W-1:0]    entry_bucket;
  input logic [SQ_ENTRIES-1:0]                 entry_searched;
  input logic                                  filt_inc_valid;
  input logic [TID_W-1:0]                      filt_inc_thread;
  input logic [FILTER_IDX_W-1:0]               filt_inc_bucket;
  input logic                                  free_store;
  input logic [TID_W-1:0]                      sq_free_thread;
  input logic [FILTER_IDX_W-1:0]               free_bucket;
  input logic                                  filt_dec_valid;
  input logic [TID_W-1:0]                      filt_dec_thread;
  input logic [FILTER_BUCKETS*FILTER_DEC_W-1:0] filt_dec_count;
  input logic                                  alloc_flush_f1;
  input logic [TID_W-1:0]                      alloc_flush_thread_f1;
  input logic [SQ_ENTRIES-1:0]                 amo_sq_release;
  input logic                                  release_valid;
  input logic [TID_W-1:0]                      release_thread;
  input logic [FILTER_IDX_W-1:0]               release_bucket;

  // an SC or AMO leaves the filter at its release and stays in the queue
  logic [SQ_ENTRIES-1:0]       released_q;

  // Loop bound held in a variable, so the simulator keeps the loops rolled
  int loop_entries = SQ_ENTRIES;

  int                    counted[COUNTERS];
  logic [SQ_ENTRIES-1:0] searched_prev_q;
  logic                  searched_error;

  // The counts of a flushed thread's searched stores come out of the filter
  // up to two cycles after its entries are killed, so the match is not
  // asserted for that thread in those cycles.
  logic [2:0]            flush_lag_q[NAS_THREADS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < COUNTERS; c++) counted[c] <= 0;
      for (int t = 0; t < NAS_THREADS; t++) flush_lag_q[t] <= '0;
      searched_prev_q <= '0;
      released_q      <= '0;
    end else begin
      searched_prev_q <= entry_searched;
      released_q      <= (released_q | amo_sq_release) & entry_valid;
      for (int t = 0; t < NAS_THREADS; t++) begin
        flush_lag_q[t] <= {flush_lag_q[t][1:0], alloc_flush_f1 && alloc_flush_thread_f1 == TID_W'(t)};
      end
      for (int c = 0; c < COUNTERS; c++) begin
        automatic logic [TID_W-1:0]        t    = TID_W'(c / FILTER_BUCKETS);
        automatic logic [FILTER_IDX_W-1:0] b    = FILTER_IDX_W'(c % FILTER_BUCKETS);
        automatic int                      next = counted[c];
        if (filt_inc_valid && filt_inc_thread == t && filt_inc_bucket == b) next++;
        if (free_store && sq_free_thread == t && free_bucket == b) next--;
        if (release_valid && release_thread == t && release_bucket == b) next--;
        if (filt_dec_valid && filt_dec_thread == t) begin
          next -= int'(filt_dec_count[int'(b)*FILTER_DEC_W+:FILTER_DEC_W]);
        end
        counted[c] <= next;
      end
    end
  end

  always_comb begin
    automatic int held[COUNTERS];
    for (int c = 0; c < COUNTERS; c++) held[c] = 0;
    for (int e = 0; e < loop_entries; e++) begin
      if (entry_valid[e] && entry_searched[e] && searched_prev_q[e] && !released_q[e]) begin
        held[int'(entry_thread[e*TID_W+:TID_W]) * FILTER_BUCKETS +
             int'(entry_bucket[e*FILTER_IDX_W+:FILTER_IDX_W])]++;
      end
    end
    searched_error = 1'b0;
    for (int c = 0; c < COUNTERS; c++) begin
      if (held[c] != counted[c] && flush_lag_q[c / FILTER_BUCKETS] == '0) searched_error = 1'b1;
    end
  end

  a_filter_searched: assert property (@(posedge clk) disable iff (!rst_n) !searched_error);

endmodule
// verilator lint_on DECLFILENAME

bind nas_sq_filter nas_sq_filter_sva u_filter_sva (.*);
bind nas_sq nas_sq_searched_sva u_searched_sva (.*);

// =============================================================================
// Store index table
// =============================================================================
// Bound into nas_sq, which holds both the entries and the table. A load that
// forwards from a way of its bucket skips the filter wait on the strength of
// the invariant below.
module nas_sq_sit_sva (
    clk,
    rst_n,
    alloc_sq_wr_d0,
    alloc_sq_idx_d0,
    entry_valid,
    entry_thread,
    entry_tag,
    entry_bucket,
    entry_addr,
    entry_mask,
    entry_trap,
    amo_sq_atomic,
    sq_flush_kill,
    addr_wr_a2,
    addr_wr_idx_a2,
    addr_trap_a2,
    sit_way_valid,
    sit_way_idx,
    sit_way_tag,
    sit_way_mask,
    sit_way_ptag,
    sit_upd_valid,
    sit_upd_idx,
    sit_floor_valid,
    sit_floor_tag,
    sit_word_valid,
    sit_word_bucket,
    sit_word_ptag,
    sit_word_tag
);

`include "nas_params.vh"
  localparam SETS  = NAS_THREADS * SIT_BUCKETS;
  localparam SLOTS = SETS * SIT_WAYS;

  input logic                                  clk;
  input logic                                  rst_n;
  input logic [DISP_SLOTS-1:0]                 alloc_sq_wr_d0;
  input logic [DISP_SLOTS*SQ_IDX_W-1:0]        alloc_sq_idx_d0;
  input logic [SQ_ENTRIES-1:0]                 entry_valid;
  input logic [SQ_ENTRIES*TID_W-1:0]           entry_thread;
  input logic [SQ_ENTRIES*TAG_W-1:0]           entry_tag;
  input logic [SQ_ENTRIES*FILTER_IDX_W-1:0]    entry_bucket;
  input logic [SQ_ENTRIES*WORD_ADDR_W-1:0]     entry_addr;
  input logic [SQ_ENTRIES*MASK_W-1:0]          entry_mask;
  input logic [SQ_ENTRIES-1:0]                 entry_trap;
  input logic [SQ_ENTRIES-1:0]                 amo_sq_atomic;
  input logic [SQ_ENTRIES-1:0]                 sq_flush_kill;
  input logic                                  addr_wr_a2;
  input logic [SQ_IDX_W-1:0]                   addr_wr_idx_a2;
  input logic                                  addr_trap_a2;
  input logic [SLOTS-1:0]                      sit_way_valid;
  input logic [SLOTS*SQ_IDX_W-1:0]             sit_way_idx;
  input logic [SLOTS*TAG_W-1:0]                sit_way_tag;
  input logic [SLOTS*MASK_W-1:0]               sit_way_mask;
  input logic [SLOTS*SIT_PTAG_W-1:0]           sit_way_ptag;
  input logic                                  sit_upd_valid;
  input logic [SQ_IDX_W-1:0]                   sit_upd_idx;
  input logic [SETS-1:0]                       sit_floor_valid;
  input logic [SETS*TAG_W-1:0]                 sit_floor_tag;
  input logic [NAS_THREADS-1:0]                sit_word_valid;
  input logic [NAS_THREADS*SIT_IDX_W-1:0]      sit_word_bucket;
  input logic [NAS_THREADS*SIT_PTAG_W-1:0]     sit_word_ptag;
  input logic [NAS_THREADS*TAG_W-1:0]          sit_word_tag;

  function automatic logic tag_older(input logic [TAG_W-1:0] tag_a, input logic [TAG_W-1:0] tag_b);
    logic [TAG_W-1:0] diff;
    diff = tag_a - tag_b;
    return diff[TAG_W-1];
  endfunction

  // table set of a store: its thread and the fold of its filter bucket
  function automatic int set_of(input logic [TID_W-1:0] thread, input logic [FILTER_IDX_W-1:0] bucket);
    logic [SIT_IDX_W-1:0] folded;
    folded = '0;
    for (int bit_pos = 0; bit_pos < FILTER_IDX_W; bit_pos++) begin
      folded[bit_pos%SIT_IDX_W] ^= bucket[bit_pos];
    end
    return int'(thread) * SIT_BUCKETS + int'(folded);
  endfunction

  // partial tag: the word address from bit 5 up, folded in three slices
  function automatic logic [15:0] ptag_of(input logic [52:5] word);
    return word[20:5] ^ word[36:21] ^ word[52:37];
  endfunction

  // ===========================================================================
  // Entries with an address
  // ===========================================================================
  // An entry holds an address from its address write without a trap until it
  // is given again. A way may still name a store that a flush removed in the
  // cycle before, until the rolled-back tail clears it.
  logic [SQ_ENTRIES-1:0]       has_addr;
  logic [SQ_ENTRIES-1:0]       killed_p1;
  logic [SQ_ENTRIES*TAG_W-1:0] killed_tag_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      has_addr      <= '0;
      killed_p1     <= '0;
      killed_tag_p1 <= '0;
    end else begin
      for (int e = 0; e < SQ_ENTRIES; e++) begin
        logic given;
        given = 1'b0;
        for (int slot = 0; slot < DISP_SLOTS; slot++) begin
          if (alloc_sq_wr_d0[slot] && alloc_sq_idx_d0[slot*SQ_IDX_W+:SQ_IDX_W] == SQ_IDX_W'(e)) given = 1'b1;
        end
        if (given) begin
          has_addr[e] <= 1'b0;
        end else if (addr_wr_a2 && addr_wr_idx_a2 == SQ_IDX_W'(e) && !addr_trap_a2) begin
          has_addr[e] <= 1'b1;
        end
      end
      killed_p1     <= sq_flush_kill;
      killed_tag_p1 <= entry_tag;
    end
  end

  // The table registers the address write of a plain store and writes the
  // bucket one cycle later, so a store is out of the table and its floors
  // for exactly the cycle in which its update is registered.
  logic plain_write;

  assign plain_write = addr_wr_a2 && !addr_trap_a2 &&
                       !((int'(addr_wr_idx_a2) < SQ_ENTRIES) && amo_sq_atomic[addr_wr_idx_a2]);

  a_update_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   plain_write |=> sit_upd_valid && (sit_upd_idx == $past(addr_wr_idx_a2)));

  a_update_only_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) sit_upd_valid |-> $past(plain_write));

  // ===========================================================================
  // Every store of a bucket outside its ways is older than each way
  // ===========================================================================
  // A store whose update is still registered is not in the table yet. A
  // store outside the ways is not younger than its bucket's floor, or than
  // its thread's word floor when that holds its bucket and partial tag.
  for (genvar e = 0; e < SQ_ENTRIES; e++) begin : g_entry
    logic [TAG_W-1:0] tag;
    int               set;
    int               base;
    int               thread;
    logic             counted;
    logic             in_way;
    logic             below;
    logic             bucket_cover;
    logic             word_cover;

    always_comb begin
      tag     = entry_tag[e*TAG_W+:TAG_W];
      thread  = int'(entry_thread[e*TID_W+:TID_W]);
      set     = set_of(entry_thread[e*TID_W+:TID_W], entry_bucket[e*FILTER_IDX_W+:FILTER_IDX_W]);
      base    = set * SIT_WAYS;
      counted = entry_valid[e] && has_addr[e] && !entry_trap[e] && !amo_sq_atomic[e] &&
                !(sit_upd_valid && (sit_upd_idx == SQ_IDX_W'(e)));
      in_way  = 1'b0;
      below   = 1'b1;
      for (int w = 0; w < SIT_WAYS; w++) begin
        if (sit_way_valid[base+w]) begin
          if ((sit_way_idx[(base+w)*SQ_IDX_W+:SQ_IDX_W] == SQ_IDX_W'(e)) &&
              (sit_way_tag[(base+w)*TAG_W+:TAG_W] == tag)) begin
            in_way = 1'b1;
          end else if (!tag_older(tag, sit_way_tag[(base+w)*TAG_W+:TAG_W])) begin
            below = 1'b0;
          end
        end
      end
      bucket_cover = sit_floor_valid[set] && !tag_older(sit_floor_tag[set*TAG_W+:TAG_W], tag);
      word_cover   = sit_word_valid[thread] &&
                     (int'(sit_word_bucket[thread*SIT_IDX_W+:SIT_IDX_W]) == set % SIT_BUCKETS) &&
                     (sit_word_ptag[thread*SIT_PTAG_W+:SIT_PTAG_W] == ptag_of(entry_addr[e*WORD_ADDR_W+SIT_PTAG_LSB+:48])) &&
                     !tag_older(sit_word_tag[thread*TAG_W+:TAG_W], tag);
    end

    a_outside_older :
    assert property (@(posedge clk) disable iff (!rst_n) counted && !in_way |-> below);

    a_outside_floor :
    assert property (@(posedge clk) disable iff (!rst_n) counted && !in_way |-> bucket_cover || word_cover);
  end

  // ===========================================================================
  // Ways of each bucket
  // ===========================================================================
  // The lower of two valid ways holds the younger store, and no two valid
  // ways name one entry. The valid ways need not be packed.
  for (genvar set = 0; set < SETS; set++) begin : g_set
    for (genvar i = 0; i < SIT_WAYS; i++) begin : g_lower
      for (genvar j = i + 1; j < SIT_WAYS; j++) begin : g_upper
        localparam int SLOT_I = set * SIT_WAYS + i;
        localparam int SLOT_J = set * SIT_WAYS + j;

        a_way_order :
        assert property (@(posedge clk) disable iff (!rst_n)
                         sit_way_valid[SLOT_I] && sit_way_valid[SLOT_J] |->
                         tag_older(sit_way_tag[SLOT_J*TAG_W+:TAG_W], sit_way_tag[SLOT_I*TAG_W+:TAG_W]));

        a_way_unique :
        assert property (@(posedge clk) disable iff (!rst_n)
                         sit_way_valid[SLOT_I] && sit_way_valid[SLOT_J] |->
                         sit_way_idx[SLOT_I*SQ_IDX_W+:SQ_IDX_W] != sit_way_idx[SLOT_J*SQ_IDX_W+:SQ_IDX_W]);
      end
    end
  end

  // ===========================================================================
  // Each valid way names its own store
  // ===========================================================================
  // The named entry is a live plain store of the way's thread and bucket with
  // an address, and holds the way's tag, byte mask and partial word tag.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    localparam int SET = slot / SIT_WAYS;

    logic [SQ_IDX_W-1:0] idx;
    logic [TAG_W-1:0]    tag;
    logic                flushed;
    logic                named;

    always_comb begin
      idx     = sit_way_idx[slot*SQ_IDX_W+:SQ_IDX_W];
      tag     = sit_way_tag[slot*TAG_W+:TAG_W];
      flushed = (int'(idx) < SQ_ENTRIES) && killed_p1[idx] &&
                (killed_tag_p1[int'(idx)*TAG_W+:TAG_W] == tag);
      named   = (int'(idx) < SQ_ENTRIES) && entry_valid[idx] && has_addr[idx] &&
                !entry_trap[idx] && !amo_sq_atomic[idx] &&
                (entry_tag[int'(idx)*TAG_W+:TAG_W] == tag) &&
                (set_of(entry_thread[int'(idx)*TID_W+:TID_W],
                        entry_bucket[int'(idx)*FILTER_IDX_W+:FILTER_IDX_W]) == SET) &&
                (entry_mask[int'(idx)*MASK_W+:MASK_W] == sit_way_mask[slot*MASK_W+:MASK_W]) &&
                (ptag_of(entry_addr[int'(idx)*WORD_ADDR_W+SIT_PTAG_LSB+:48]) ==
                 sit_way_ptag[slot*SIT_PTAG_W+:SIT_PTAG_W]);
    end

    a_way_names_store :
    assert property (@(posedge clk) disable iff (!rst_n) sit_way_valid[slot] |-> named || flushed);
  end

endmodule

bind nas_sq nas_sq_sit_sva u_sit_sva (.*);
