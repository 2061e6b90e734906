// =============================================================================
// nas_sq.v : store queue entries, store-address pipe and read ports
// =============================================================================

module nas_sq (
    clk,
    rst_n,
    disp_thread,
    disp_kind,
    disp_size,
    disp_rob_tag,
    alloc_sq_wr_d0,
    alloc_sq_idx_d0,
    alloc_store_tag_d0,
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
    stdata_data,
    ldp_filt_rd_c1,
    ldp_filt_thread_c1,
    ldp_filt_addr_c1,
    ldp_fp_c2,
    lq_psearch_done,
    lq_psearch_done_thread,
    lq_psearch_done_tag,
    amo_dr_ready,
    amo_dr_resp_valid,
    amo_dr_resp_status,
    amo_dr_resp_mshr,
    l1fill_valid,
    l1fill_mshr,
    amo_sq_cmpl_ready,
    amo_sq_atomic,
    amo_sq_performed,
    sq_valid,
    sq_thread,
    sq_tag,
    sq_completed,
    sq_rob_tag,
    sq_flush_kill,
    sq_committed,
    sq_done,
    sq_word_addr,
    sq_data,
    sq_mask,
    sq_fp_valid_c2,
    sq_fp_thread_c2,
    sq_fp_tag_c2,
    sq_fp_addr_c2,
    sq_fp_mask_c2,
    sq_fp_data_c2,
    sq_fp_completed_c2,
    sq_fp_searched_c2,
    sq_filt_cnt_c2,
    sq_search_ptr,
    sq_rsearch_valid,
    sq_rsearch_thread,
    sq_rsearch_tag,
    sq_rsearch_addr,
    sq_rsearch_mask,
    sq_psearch_valid,
    sq_psearch_thread,
    sq_psearch_tag,
    sq_psearch_addr,
    sq_psearch_mask,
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
    sq_cmpl_cause
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ---------------------------------------------------------------------------
  // Local sizes
  // ---------------------------------------------------------------------------
  localparam FLUSH_DEC_W = 3;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                                clk;
  input  wire                                rst_n;

  // dispatch payload and allocation
  input  wire [DISP_SLOTS*TID_W-1:0]         disp_thread;
  input  wire [DISP_SLOTS*KIND_W-1:0]        disp_kind;
  input  wire [DISP_SLOTS*SIZE_W-1:0]        disp_size;
  input  wire [DISP_SLOTS*ROB_TAG_W-1:0]     disp_rob_tag;
  input  wire [DISP_SLOTS-1:0]               alloc_sq_wr_d0;
  input  wire [DISP_SLOTS*SQ_IDX_W-1:0]      alloc_sq_idx_d0;
  input  wire [DISP_SLOTS*TAG_W-1:0]         alloc_store_tag_d0;

  // commit and flush
  input  wire                                alloc_sq_commit;
  input  wire [SQ_IDX_W-1:0]                 alloc_sq_commit_idx;
  input  wire                                alloc_flush_f1;
  input  wire [TID_W-1:0]                    alloc_flush_thread_f1;
  input  wire [ROB_TAG_W-1:0]                alloc_flush_rob_tag_f1;

  // store operands
  input  wire                                stop_valid;
  input  wire [SQ_IDX_W-1:0]                 stop_sq_idx;
  input  wire [TID_W-1:0]                    stop_thread;
  input  wire [ROB_TAG_W-1:0]                stop_rob_tag;
  input  wire [VA_W-1:0]                     stop_base;
  input  wire [IMM_W-1:0]                    stop_imm;

  // store data
  input  wire                                stdata_valid;
  input  wire [SQ_IDX_W-1:0]                 stdata_sq_idx;
  input  wire [TID_W-1:0]                    stdata_thread;
  input  wire [ROB_TAG_W-1:0]                stdata_rob_tag;
  input  wire [DATA_W-1:0]                   stdata_data;

  // load pipe reads
  input  wire [LD_PIPES-1:0]                 ldp_filt_rd_c1;
  input  wire [LD_PIPES*TID_W-1:0]           ldp_filt_thread_c1;
  input  wire [LD_PIPES*WORD_ADDR_W-1:0]     ldp_filt_addr_c1;
  input  wire [LD_PIPES*SQ_ENTRIES-1:0]      ldp_fp_c2;

  // search reports
  input  wire                                lq_psearch_done;
  input  wire [TID_W-1:0]                    lq_psearch_done_thread;
  input  wire [TAG_W-1:0]                    lq_psearch_done_tag;

  // drain and completion ports
  input  wire                                amo_dr_ready;
  input  wire                                amo_dr_resp_valid;
  input  wire [L1_STATUS_W-1:0]              amo_dr_resp_status;
  input  wire [MSHR_W-1:0]                   amo_dr_resp_mshr;
  input  wire                                l1fill_valid;
  input  wire [MSHR_W-1:0]                   l1fill_mshr;
  input  wire                                amo_sq_cmpl_ready;

  // SC and AMO entries, and those the atomics unit has performed
  input  wire [SQ_ENTRIES-1:0]               amo_sq_atomic;
  input  wire [SQ_ENTRIES-1:0]               amo_sq_performed;

  // per-entry state
  output wire [SQ_ENTRIES-1:0]               sq_valid;
  output wire [SQ_ENTRIES*TID_W-1:0]         sq_thread;
  output wire [SQ_ENTRIES*TAG_W-1:0]         sq_tag;
  output wire [SQ_ENTRIES-1:0]               sq_completed;
  output wire [SQ_ENTRIES*ROB_TAG_W-1:0]     sq_rob_tag;
  output wire [SQ_ENTRIES-1:0]               sq_flush_kill;
  output wire [SQ_ENTRIES-1:0]               sq_committed;
  output wire [SQ_ENTRIES-1:0]               sq_done;
  output wire [SQ_ENTRIES*WORD_ADDR_W-1:0]   sq_word_addr;
  output wire [SQ_ENTRIES*DATA_W-1:0]        sq_data;
  output wire [SQ_ENTRIES*MASK_W-1:0]        sq_mask;

  // forwarding reads
  output wire [LD_PIPES-1:0]                 sq_fp_valid_c2;
  output wire [LD_PIPES*TID_W-1:0]           sq_fp_thread_c2;
  output wire [LD_PIPES*TAG_W-1:0]           sq_fp_tag_c2;
  output wire [LD_PIPES*WORD_ADDR_W-1:0]     sq_fp_addr_c2;
  output wire [LD_PIPES*MASK_W-1:0]          sq_fp_mask_c2;
  output wire [LD_PIPES*DATA_W-1:0]          sq_fp_data_c2;
  output wire [LD_PIPES-1:0]                 sq_fp_completed_c2;
  output wire [LD_PIPES-1:0]                 sq_fp_searched_c2;
  output wire [LD_PIPES*FILTER_CNT_W-1:0]    sq_filt_cnt_c2;

  // searches
  output wire [NAS_THREADS*TAG_W-1:0]        sq_search_ptr;
  output wire                                sq_rsearch_valid;
  output wire [TID_W-1:0]                    sq_rsearch_thread;
  output wire [TAG_W-1:0]                    sq_rsearch_tag;
  output wire [WORD_ADDR_W-1:0]              sq_rsearch_addr;
  output wire [MASK_W-1:0]                   sq_rsearch_mask;
  output wire                                sq_psearch_valid;
  output wire [TID_W-1:0]                    sq_psearch_thread;
  output wire [TAG_W-1:0]                    sq_psearch_tag;
  output wire [WORD_ADDR_W-1:0]              sq_psearch_addr;
  output wire [MASK_W-1:0]                   sq_psearch_mask;

  // drain
  output wire                                sq_dr_valid;
  output wire [TID_W-1:0]                    sq_dr_thread;
  output wire [DRAIN_KIND_W-1:0]             sq_dr_kind;
  output wire [PA_W-1:0]                     sq_dr_addr;
  output wire [DATA_W-1:0]                   sq_dr_data;
  output wire [MASK_W-1:0]                   sq_dr_mask;
  output wire                                sq_free;
  output wire [TID_W-1:0]                    sq_free_thread;
  output wire [SQ_IDX_W-1:0]                 sq_free_idx;

  // completion
  output wire                                sq_cmpl_valid;
  output wire [TID_W-1:0]                    sq_cmpl_thread;
  output wire [ROB_TAG_W-1:0]                sq_cmpl_rob_tag;
  output wire                                sq_cmpl_trap;
  output wire [CAUSE_W-1:0]                  sq_cmpl_cause;

  // Only stores take SQ entries in this release, so the op kind is not kept.
  wire                                       unused_kind = ^disp_kind;

  // ===========================================================================
  // Entry state vectors
  // ===========================================================================
  wire [SQ_ENTRIES-1:0]              entry_valid;
  wire [SQ_ENTRIES*TID_W-1:0]        entry_thread;
  wire [SQ_ENTRIES*ROB_TAG_W-1:0]    entry_rob_tag;
  wire [SQ_ENTRIES*TAG_W-1:0]        entry_tag;
  wire [SQ_ENTRIES*SIZE_W-1:0]       entry_size;
  wire [SQ_ENTRIES*WORD_ADDR_W-1:0]  entry_addr;
  wire [SQ_ENTRIES*FILTER_IDX_W-1:0] entry_bucket;
  wire [SQ_ENTRIES*MASK_W-1:0]       entry_mask;
  wire [SQ_ENTRIES*DATA_W-1:0]       entry_data;
  wire [SQ_ENTRIES-1:0]              entry_trap;
  wire [SQ_ENTRIES*CAUSE_W-1:0]      entry_cause;
  wire [SQ_ENTRIES-1:0]              entry_searched;
  wire [SQ_ENTRIES-1:0]              entry_done;
  wire [SQ_ENTRIES-1:0]              entry_reported;
  wire [SQ_ENTRIES-1:0]              entry_committed;
  wire [SQ_ENTRIES-1:0]              entry_resolved;

  // flag updates from the sub-units
  wire [SQ_ENTRIES-1:0]              search_set;
  wire [SQ_ENTRIES-1:0]              done_set;
  wire [SQ_ENTRIES-1:0]              report_set;

  // ===========================================================================
  // Flush kill
  // ===========================================================================
  // op of the flushed thread at or after the registered flush tag
  function automatic flush_hit;
    input [TID_W-1:0]     thread;
    input [ROB_TAG_W-1:0] rob_tag;
    reg   [ROB_TAG_W-1:0] diff;
    begin
      diff      = rob_tag - alloc_flush_rob_tag_f1;
      flush_hit = alloc_flush_f1 && (thread == alloc_flush_thread_f1) && !diff[ROB_TAG_W-1];
    end
  endfunction

  genvar e;
  generate
    for (e = 0; e < SQ_ENTRIES; e = e + 1) begin : g_kill
      assign sq_flush_kill[e] = entry_valid[e] & ~entry_committed[e] &
          flush_hit(entry_thread[e*TID_W+:TID_W], entry_rob_tag[e*ROB_TAG_W+:ROB_TAG_W]);
    end
  endgenerate

  // ===========================================================================
  // Store-address pipe
  // ===========================================================================
  // a0 checks the operands against their entry and registers them, a1 adds
  // base and immediate and checks the range, a2 checks alignment, writes the
  // entry and registers the resolution search, which goes out in a3.

  // An operand is checked against its entry on arrival, and again in a2. A
  // late operand of a flushed store may arrive just before its entry is given
  // to a new store with the same ROB tag, which the a2 check alone would take.
  wire [SQ_ENTRIES-1:0]    a0_dec;
  reg                      a0_entry_valid;
  reg  [TID_W-1:0]         a0_entry_thread;
  reg  [ROB_TAG_W-1:0]     a0_entry_rob_tag;

  always @(*) begin : p_a0_read
    integer i;
    a0_entry_valid   = 1'b0;
    a0_entry_thread  = {TID_W{1'b0}};
    a0_entry_rob_tag = {ROB_TAG_W{1'b0}};
    for (i = 0; i < SQ_ENTRIES; i = i + 1) begin
      a0_entry_valid   = a0_entry_valid | (a0_dec[i] & entry_valid[i]);
      a0_entry_thread  = a0_entry_thread | ({TID_W{a0_dec[i]}} & entry_thread[i*TID_W+:TID_W]);
      a0_entry_rob_tag = a0_entry_rob_tag |
          ({ROB_TAG_W{a0_dec[i]}} & entry_rob_tag[i*ROB_TAG_W+:ROB_TAG_W]);
    end
  end

  wire                     a0_killed = flush_hit(stop_thread, stop_rob_tag);
  wire                     a0_take = stop_valid & a0_entry_valid &
      (a0_entry_thread == stop_thread) & (a0_entry_rob_tag == stop_rob_tag) & ~a0_killed;

  // a1 operand register
  reg                      a1_valid_q;
  reg  [SQ_IDX_W-1:0]      a1_idx_q;
  reg  [TID_W-1:0]         a1_thread_q;
  reg  [ROB_TAG_W-1:0]     a1_rob_tag_q;
  reg  [VA_W-1:0]          a1_base_q;
  reg  [IMM_W-1:0]         a1_imm_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid_q   <= 1'b0;
      a1_idx_q     <= {SQ_IDX_W{1'b0}};
      a1_thread_q  <= {TID_W{1'b0}};
      a1_rob_tag_q <= {ROB_TAG_W{1'b0}};
    end else begin
      a1_valid_q <= a0_take;
      if (a0_take) begin
        a1_idx_q     <= stop_sq_idx;
        a1_thread_q  <= stop_thread;
        a1_rob_tag_q <= stop_rob_tag;
      end
    end
  end

  always @(posedge clk) begin
    if (a0_take) begin
      a1_base_q <= stop_base;
      a1_imm_q  <= stop_imm;
    end
  end

  // a1 address add
  wire                     a1_killed = flush_hit(a1_thread_q, a1_rob_tag_q);
  wire                     a1_pass = a1_valid_q & ~a1_killed;
  wire [PA_W-1:0]          a1_addr;
  wire                     a1_fault;

  nas_ag_add u_ag_add (
      .base (a1_base_q),
      .imm  (a1_imm_q),
      .addr (a1_addr),
      .fault(a1_fault)
  );

  // a2 register
  reg                      a2_valid_q;
  reg  [SQ_IDX_W-1:0]      a2_idx_q;
  reg  [TID_W-1:0]         a2_thread_q;
  reg  [ROB_TAG_W-1:0]     a2_rob_tag_q;
  reg  [PA_W-1:0]          a2_addr_q;
  reg                      a2_fault_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a2_valid_q   <= 1'b0;
      a2_idx_q     <= {SQ_IDX_W{1'b0}};
      a2_thread_q  <= {TID_W{1'b0}};
      a2_rob_tag_q <= {ROB_TAG_W{1'b0}};
    end else begin
      a2_valid_q <= a1_pass;
      if (a1_pass) begin
        a2_idx_q     <= a1_idx_q;
        a2_thread_q  <= a1_thread_q;
        a2_rob_tag_q <= a1_rob_tag_q;
      end
    end
  end

  always @(posedge clk) begin
    if (a1_pass) begin
      a2_addr_q  <= a1_addr;
      a2_fault_q <= a1_fault;
    end
  end

  // a2 entry read
  wire [SQ_ENTRIES-1:0]    a2_dec;
  reg                      a2_entry_valid;
  reg  [TID_W-1:0]         a2_entry_thread;
  reg  [ROB_TAG_W-1:0]     a2_entry_rob_tag;
  reg  [TAG_W-1:0]         a2_entry_tag;
  reg  [SIZE_W-1:0]        a2_entry_size;

  always @(*) begin : p_a2_read
    integer i;
    a2_entry_valid   = 1'b0;
    a2_entry_thread  = {TID_W{1'b0}};
    a2_entry_rob_tag = {ROB_TAG_W{1'b0}};
    a2_entry_tag     = {TAG_W{1'b0}};
    a2_entry_size    = {SIZE_W{1'b0}};
    for (i = 0; i < SQ_ENTRIES; i = i + 1) begin
      a2_entry_valid   = a2_entry_valid | (a2_dec[i] & entry_valid[i]);
      a2_entry_thread  = a2_entry_thread | ({TID_W{a2_dec[i]}} & entry_thread[i*TID_W+:TID_W]);
      a2_entry_rob_tag = a2_entry_rob_tag |
          ({ROB_TAG_W{a2_dec[i]}} & entry_rob_tag[i*ROB_TAG_W+:ROB_TAG_W]);
      a2_entry_tag     = a2_entry_tag | ({TAG_W{a2_dec[i]}} & entry_tag[i*TAG_W+:TAG_W]);
      a2_entry_size    = a2_entry_size | ({SIZE_W{a2_dec[i]}} & entry_size[i*SIZE_W+:SIZE_W]);
    end
  end

  // a2 checks
  wire                     a2_killed = flush_hit(a2_thread_q, a2_rob_tag_q);
  wire                     a2_match = a2_valid_q & a2_entry_valid &
      (a2_entry_thread == a2_thread_q) & (a2_entry_rob_tag == a2_rob_tag_q) & ~a2_killed;

  wire [WORD_OFS_W-1:0]    a2_offset = a2_addr_q[WORD_OFS_W-1:0];
  wire [WORD_ADDR_W-1:0]   a2_word_addr = a2_addr_q[PA_W-1:WORD_OFS_W];
  reg                      a2_misaligned;
  reg  [MASK_W-1:0]        a2_size_mask;
  wire [FILTER_IDX_W-1:0]  a2_bucket;

  always @(*) begin
    case (a2_entry_size)
      SIZE_BYTE: begin
        a2_misaligned = 1'b0;
        a2_size_mask  = {{(MASK_W - 1) {1'b0}}, 1'b1};
      end
      SIZE_HALF: begin
        a2_misaligned = a2_offset[0];
        a2_size_mask  = {{(MASK_W - 2) {1'b0}}, 2'b11};
      end
      SIZE_WORD: begin
        a2_misaligned = |a2_offset[1:0];
        a2_size_mask  = {{(MASK_W - 4) {1'b0}}, 4'hf};
      end
      default: begin
        a2_misaligned = |a2_offset;
        a2_size_mask  = {MASK_W{1'b1}};
      end
    endcase
  end

  // A trapped store keeps an empty byte mask, so no load forwards from it or
  // waits for it, and no search is made for it.
  wire                     a2_trap  = a2_misaligned | a2_fault_q;
  wire [CAUSE_W-1:0]       a2_cause = a2_misaligned ? CAUSE_ST_MISALIGN : CAUSE_ST_FAULT;
  wire [MASK_W-1:0]        a2_mask  = a2_trap ? {MASK_W{1'b0}} : (a2_size_mask << a2_offset);

  nas_sq_hash u_addr_hash (
      .word_addr(a2_word_addr),
      .bucket   (a2_bucket)
  );

  // resolution search register
  reg                      rsearch_valid_q;
  reg  [TID_W-1:0]         rsearch_thread_q;
  reg  [TAG_W-1:0]         rsearch_tag_q;
  reg  [ROB_TAG_W-1:0]     rsearch_rob_tag_q;
  reg  [WORD_ADDR_W-1:0]   rsearch_addr_q;
  reg  [MASK_W-1:0]        rsearch_mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsearch_valid_q   <= 1'b0;
      rsearch_thread_q  <= {TID_W{1'b0}};
      rsearch_tag_q     <= {TAG_W{1'b0}};
      rsearch_rob_tag_q <= {ROB_TAG_W{1'b0}};
      rsearch_mask_q    <= {MASK_W{1'b0}};
    end else begin
      rsearch_valid_q   <= a2_match & ~a2_trap;
      rsearch_thread_q  <= a2_thread_q;
      rsearch_tag_q     <= a2_entry_tag;
      rsearch_rob_tag_q <= a2_rob_tag_q;
      rsearch_mask_q    <= a2_mask;
    end
  end

  always @(posedge clk) begin
    if (a2_match) begin
      rsearch_addr_q <= a2_word_addr;
    end
  end

  wire                     rsearch_killed = flush_hit(rsearch_thread_q, rsearch_rob_tag_q);

  assign sq_rsearch_valid  = rsearch_valid_q & ~rsearch_killed;
  assign sq_rsearch_thread = rsearch_thread_q;
  assign sq_rsearch_tag    = rsearch_tag_q;
  assign sq_rsearch_addr   = rsearch_addr_q;
  assign sq_rsearch_mask   = rsearch_mask_q;

  // ===========================================================================
  // Store data port
  // ===========================================================================
  // s1 checks the transfer against its entry, as a0 does, and registers it.
  // s2 checks it again and writes the data replicated to every lane position
  // of its size, so the lanes of any aligned address hold it without a shift.
  wire [SQ_ENTRIES-1:0]    s1_dec;
  reg                      s1_entry_valid;
  reg  [TID_W-1:0]         s1_entry_thread;
  reg  [ROB_TAG_W-1:0]     s1_entry_rob_tag;

  always @(*) begin : p_s1_read
    integer i;
    s1_entry_valid   = 1'b0;
    s1_entry_thread  = {TID_W{1'b0}};
    s1_entry_rob_tag = {ROB_TAG_W{1'b0}};
    for (i = 0; i < SQ_ENTRIES; i = i + 1) begin
      s1_entry_valid   = s1_entry_valid | (s1_dec[i] & entry_valid[i]);
      s1_entry_thread  = s1_entry_thread | ({TID_W{s1_dec[i]}} & entry_thread[i*TID_W+:TID_W]);
      s1_entry_rob_tag = s1_entry_rob_tag |
          ({ROB_TAG_W{s1_dec[i]}} & entry_rob_tag[i*ROB_TAG_W+:ROB_TAG_W]);
    end
  end

  wire                     s1_killed = flush_hit(stdata_thread, stdata_rob_tag);
  wire                     s1_take = stdata_valid & s1_entry_valid &
      (s1_entry_thread == stdata_thread) & (s1_entry_rob_tag == stdata_rob_tag) & ~s1_killed;

  reg                      s2_valid_q;
  reg  [SQ_IDX_W-1:0]      s2_idx_q;
  reg  [TID_W-1:0]         s2_thread_q;
  reg  [ROB_TAG_W-1:0]     s2_rob_tag_q;
  reg  [DATA_W-1:0]        s2_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q   <= 1'b0;
      s2_idx_q     <= {SQ_IDX_W{1'b0}};
      s2_thread_q  <= {TID_W{1'b0}};
      s2_rob_tag_q <= {ROB_TAG_W{1'b0}};
    end else begin
      s2_valid_q <= s1_take;
      if (s1_take) begin
        s2_idx_q     <= stdata_sq_idx;
        s2_thread_q  <= stdata_thread;
        s2_rob_tag_q <= stdata_rob_tag;
      end
    end
  end

  always @(posedge clk) begin
    if (s1_take) begin
      s2_data_q <= stdata_data;
    end
  end

  wire [SQ_ENTRIES-1:0]    s2_dec;
  reg                      s2_entry_valid;
  reg  [TID_W-1:0]         s2_entry_thread;
  reg  [ROB_TAG_W-1:0]     s2_entry_rob_tag;
  reg  [SIZE_W-1:0]        s2_entry_size;

  always @(*) begin : p_s2_read
    integer i;
    s2_entry_valid   = 1'b0;
    s2_entry_thread  = {TID_W{1'b0}};
    s2_entry_rob_tag = {ROB_TAG_W{1'b0}};
    s2_entry_size    = {SIZE_W{1'b0}};
    for (i = 0; i < SQ_ENTRIES; i = i + 1) begin
      s2_entry_valid   = s2_entry_valid | (s2_dec[i] & entry_valid[i]);
      s2_entry_thread  = s2_entry_thread | ({TID_W{s2_dec[i]}} & entry_thread[i*TID_W+:TID_W]);
      s2_entry_rob_tag = s2_entry_rob_tag |
          ({ROB_TAG_W{s2_dec[i]}} & entry_rob_tag[i*ROB_TAG_W+:ROB_TAG_W]);
      s2_entry_size    = s2_entry_size | ({SIZE_W{s2_dec[i]}} & entry_size[i*SIZE_W+:SIZE_W]);
    end
  end

  wire                     s2_killed = flush_hit(s2_thread_q, s2_rob_tag_q);
  wire                     s2_match = s2_valid_q & s2_entry_valid &
      (s2_entry_thread == s2_thread_q) & (s2_entry_rob_tag == s2_rob_tag_q) & ~s2_killed;
  reg  [DATA_W-1:0]        s2_lanes;

  always @(*) begin
    case (s2_entry_size)
      SIZE_BYTE: s2_lanes = {(DATA_W / 8) {s2_data_q[7:0]}};
      SIZE_HALF: s2_lanes = {(DATA_W / 16) {s2_data_q[15:0]}};
      SIZE_WORD: s2_lanes = {(DATA_W / 32) {s2_data_q[31:0]}};
      default:   s2_lanes = s2_data_q;
    endcase
  end

  // ===========================================================================
  // Entries
  // ===========================================================================
  generate
    for (e = 0; e < SQ_ENTRIES; e = e + 1) begin : g_entry
      localparam [SQ_IDX_W-1:0] ENTRY_IDX = e;

      reg                     valid_q;
      reg  [TID_W-1:0]        thread_q;
      reg  [ROB_TAG_W-1:0]    rob_tag_q;
      reg  [TAG_W-1:0]        tag_q;
      reg  [SIZE_W-1:0]       size_q;
      reg  [WORD_ADDR_W-1:0]  addr_q;
      reg  [FILTER_IDX_W-1:0] bucket_q;
      reg  [MASK_W-1:0]       mask_q;
      reg  [DATA_W-1:0]       data_q;
      reg                     addr_ok_q;
      reg                     data_ok_q;
      reg                     trap_q;
      reg  [CAUSE_W-1:0]      cause_q;
      reg                     searched_q;
      reg                     done_q;
      reg                     reported_q;
      reg                     committed_q;

      // allocation slot
      reg                     alloc_hit;
      reg  [TID_W-1:0]        alloc_thread;
      reg  [ROB_TAG_W-1:0]    alloc_rob_tag;
      reg  [TAG_W-1:0]        alloc_tag;
      reg  [SIZE_W-1:0]       alloc_size;

      always @(*) begin : p_alloc
        integer slot;
        alloc_hit     = 1'b0;
        alloc_thread  = {TID_W{1'b0}};
        alloc_rob_tag = {ROB_TAG_W{1'b0}};
        alloc_tag     = {TAG_W{1'b0}};
        alloc_size    = {SIZE_W{1'b0}};
        for (slot = 0; slot < DISP_SLOTS; slot = slot + 1) begin
          if (alloc_sq_wr_d0[slot] && (alloc_sq_idx_d0[slot*SQ_IDX_W+:SQ_IDX_W] == ENTRY_IDX)) begin
            alloc_hit     = 1'b1;
            alloc_thread  = disp_thread[slot*TID_W+:TID_W];
            alloc_rob_tag = disp_rob_tag[slot*ROB_TAG_W+:ROB_TAG_W];
            alloc_tag     = alloc_store_tag_d0[slot*TAG_W+:TAG_W];
            alloc_size    = disp_size[slot*SIZE_W+:SIZE_W];
          end
        end
      end

      assign a0_dec[e] = (stop_sq_idx == ENTRY_IDX);
      assign a2_dec[e] = (a2_idx_q == ENTRY_IDX);
      assign s1_dec[e] = (stdata_sq_idx == ENTRY_IDX);
      assign s2_dec[e] = (s2_idx_q == ENTRY_IDX);

      wire addr_wr   = a2_match & a2_dec[e];
      wire data_wr   = s2_match & s2_dec[e];
      wire commit_wr = alloc_sq_commit & (alloc_sq_commit_idx == ENTRY_IDX);
      wire free_wr   = sq_free & (sq_free_idx == ENTRY_IDX);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q     <= 1'b0;
          thread_q    <= {TID_W{1'b0}};
          rob_tag_q   <= {ROB_TAG_W{1'b0}};
          tag_q       <= {TAG_W{1'b0}};
          size_q      <= {SIZE_W{1'b0}};
          bucket_q    <= {FILTER_IDX_W{1'b0}};
          mask_q      <= {MASK_W{1'b0}};
          addr_ok_q   <= 1'b0;
          data_ok_q   <= 1'b0;
          trap_q      <= 1'b0;
          cause_q     <= {CAUSE_W{1'b0}};
          searched_q  <= 1'b0;
          done_q      <= 1'b0;
          reported_q  <= 1'b0;
          committed_q <= 1'b0;
        end else if (alloc_hit) begin
          valid_q     <= 1'b1;
          thread_q    <= alloc_thread;
          rob_tag_q   <= alloc_rob_tag;
          tag_q       <= alloc_tag;
          size_q      <= alloc_size;
          mask_q      <= {MASK_W{1'b0}};
          addr_ok_q   <= 1'b0;
          data_ok_q   <= 1'b0;
          trap_q      <= 1'b0;
          cause_q     <= {CAUSE_W{1'b0}};
          searched_q  <= 1'b0;
          done_q      <= 1'b0;
          reported_q  <= 1'b0;
          committed_q <= 1'b0;
        end else begin
          if (sq_flush_kill[e] || free_wr) begin
            valid_q <= 1'b0;
          end
          if (addr_wr) begin
            bucket_q  <= a2_bucket;
            mask_q    <= a2_mask;
            addr_ok_q <= ~a2_trap;
            trap_q    <= a2_trap;
            cause_q   <= a2_trap ? a2_cause : {CAUSE_W{1'b0}};
          end
          if (data_wr) begin
            data_ok_q <= 1'b1;
          end
          if (search_set[e]) begin
            searched_q <= 1'b1;
          end
          if (done_set[e]) begin
            done_q <= 1'b1;
          end
          if (report_set[e]) begin
            reported_q <= 1'b1;
          end
          if (commit_wr) begin
            committed_q <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (addr_wr) begin
          addr_q <= a2_word_addr;
        end
        if (data_wr) begin
          data_q <= s2_lanes;
        end
      end

      assign entry_valid[e]                                  = valid_q;
      assign entry_thread[e*TID_W+:TID_W]                    = thread_q;
      assign entry_rob_tag[e*ROB_TAG_W+:ROB_TAG_W]           = rob_tag_q;
      assign entry_tag[e*TAG_W+:TAG_W]                       = tag_q;
      assign entry_size[e*SIZE_W+:SIZE_W]                    = size_q;
      assign entry_addr[e*WORD_ADDR_W+:WORD_ADDR_W]          = addr_q;
      assign entry_bucket[e*FILTER_IDX_W+:FILTER_IDX_W]      = bucket_q;
      assign entry_mask[e*MASK_W+:MASK_W]                    = mask_q;
      assign entry_data[e*DATA_W+:DATA_W]                    = data_q;
      assign entry_trap[e]                                   = trap_q;
      assign entry_cause[e*CAUSE_W+:CAUSE_W]                 = cause_q;
      assign entry_searched[e]                               = searched_q;
      assign entry_done[e]                                   = done_q;
      assign entry_reported[e]                               = reported_q;
      assign entry_committed[e]                              = committed_q;
      assign entry_resolved[e]                               = addr_ok_q & data_ok_q;
    end
  endgenerate

  // ===========================================================================
  // Exported state
  // ===========================================================================
  assign sq_valid     = entry_valid;
  assign sq_thread    = entry_thread;
  assign sq_tag       = entry_tag;
  assign sq_rob_tag   = entry_rob_tag;
  // An SC or AMO completes when the atomics unit has performed it, so loads
  // that predict it wait in the matrix until its write is in the L1.
  assign sq_completed = entry_valid & (entry_trap | (entry_resolved & (~amo_sq_atomic | amo_sq_performed)));
  assign sq_committed = entry_committed;
  assign sq_done      = entry_done;
  assign sq_word_addr = entry_addr;
  assign sq_data      = entry_data;
  assign sq_mask      = entry_mask;

  // ===========================================================================
  // Forwarding read ports
  // ===========================================================================
  // An AND-OR over the one-hot prediction, with no decoder and no compare.
  genvar pipe;
  generate
    for (pipe = 0; pipe < LD_PIPES; pipe = pipe + 1) begin : g_fp
      wire [SQ_ENTRIES-1:0] fp = ldp_fp_c2[pipe*SQ_ENTRIES+:SQ_ENTRIES];
      reg  [TID_W-1:0]       rd_thread;
      reg  [TAG_W-1:0]       rd_tag;
      reg  [WORD_ADDR_W-1:0] rd_addr;
      reg  [MASK_W-1:0]      rd_mask;
      reg  [DATA_W-1:0]      rd_data;

      always @(*) begin : p_fp_read
        integer i;
        rd_thread = {TID_W{1'b0}};
        rd_tag    = {TAG_W{1'b0}};
        rd_addr   = {WORD_ADDR_W{1'b0}};
        rd_mask   = {MASK_W{1'b0}};
        rd_data   = {DATA_W{1'b0}};
        for (i = 0; i < SQ_ENTRIES; i = i + 1) begin
          rd_thread = rd_thread | ({TID_W{fp[i]}} & entry_thread[i*TID_W+:TID_W]);
          rd_tag    = rd_tag | ({TAG_W{fp[i]}} & entry_tag[i*TAG_W+:TAG_W]);
          rd_addr   = rd_addr | ({WORD_ADDR_W{fp[i]}} & entry_addr[i*WORD_ADDR_W+:WORD_ADDR_W]);
          rd_mask   = rd_mask | ({MASK_W{fp[i]}} & entry_mask[i*MASK_W+:MASK_W]);
          rd_data   = rd_data | ({DATA_W{fp[i]}} & entry_data[i*DATA_W+:DATA_W]);
        end
      end

      assign sq_fp_valid_c2[pipe]                          = |(fp & entry_valid);
      assign sq_fp_thread_c2[pipe*TID_W+:TID_W]            = rd_thread;
      assign sq_fp_tag_c2[pipe*TAG_W+:TAG_W]               = rd_tag;
      assign sq_fp_addr_c2[pipe*WORD_ADDR_W+:WORD_ADDR_W]  = rd_addr;
      assign sq_fp_mask_c2[pipe*MASK_W+:MASK_W]            = rd_mask;
      assign sq_fp_data_c2[pipe*DATA_W+:DATA_W]            = rd_data;
      assign sq_fp_completed_c2[pipe]                      = |(fp & sq_completed);
      assign sq_fp_searched_c2[pipe]                       = |(fp & entry_valid & entry_searched);
    end
  endgenerate

  // ===========================================================================
  // Commit marking
  // ===========================================================================
  reg  [TID_W-1:0]         commit_thread;

  always @(*) begin : p_commit_read
    integer i;
    commit_thread = {TID_W{1'b0}};
    for (i = 0; i < SQ_ENTRIES; i = i + 1) begin
      commit_thread = commit_thread |
          ({TID_W{alloc_sq_commit_idx == i[SQ_IDX_W-1:0]}} & entry_thread[i*TID_W+:TID_W]);
    end
  end

  // ===========================================================================
  // Sub-units
  // ===========================================================================
  wire                                  filt_inc_valid;
  wire [TID_W-1:0]                      filt_inc_thread;
  wire [FILTER_IDX_W-1:0]               filt_inc_bucket;
  wire [FILTER_BUCKETS*FLUSH_DEC_W-1:0] filt_flush_dec;
  wire [FILTER_IDX_W-1:0]               free_bucket;

  nas_sq_search u_search (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .entry_valid           (entry_valid),
      .entry_thread          (entry_thread),
      .entry_tag             (entry_tag),
      .entry_rob_tag         (entry_rob_tag),
      .entry_addr            (entry_addr),
      .entry_mask            (entry_mask),
      .entry_bucket          (entry_bucket),
      .entry_resolved        (entry_resolved),
      .entry_searched        (entry_searched),
      .entry_done            (entry_done),
      .sq_flush_kill         (sq_flush_kill),
      .commit_valid          (alloc_sq_commit),
      .commit_thread         (commit_thread),
      .alloc_flush_f1        (alloc_flush_f1),
      .alloc_flush_thread_f1 (alloc_flush_thread_f1),
      .alloc_flush_rob_tag_f1(alloc_flush_rob_tag_f1),
      .lq_psearch_done       (lq_psearch_done),
      .lq_psearch_done_thread(lq_psearch_done_thread),
      .lq_psearch_done_tag   (lq_psearch_done_tag),
      .search_set            (search_set),
      .done_set              (done_set),
      .sq_search_ptr         (sq_search_ptr),
      .sq_psearch_valid      (sq_psearch_valid),
      .sq_psearch_thread     (sq_psearch_thread),
      .sq_psearch_tag        (sq_psearch_tag),
      .sq_psearch_addr       (sq_psearch_addr),
      .sq_psearch_mask       (sq_psearch_mask),
      .filt_inc_valid        (filt_inc_valid),
      .filt_inc_thread       (filt_inc_thread),
      .filt_inc_bucket       (filt_inc_bucket),
      .filt_flush_dec        (filt_flush_dec)
  );

  nas_sq_cmpl u_cmpl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .entry_valid           (entry_valid),
      .entry_thread          (entry_thread),
      .entry_rob_tag         (entry_rob_tag),
      .entry_trap            (entry_trap),
      .entry_cause           (entry_cause),
      .entry_done            (entry_done),
      .entry_reported        (entry_reported),
      .entry_atomic          (amo_sq_atomic),
      .done_set              (done_set),
      .alloc_flush_f1        (alloc_flush_f1),
      .alloc_flush_thread_f1 (alloc_flush_thread_f1),
      .alloc_flush_rob_tag_f1(alloc_flush_rob_tag_f1),
      .amo_sq_cmpl_ready     (amo_sq_cmpl_ready),
      .report_set            (report_set),
      .sq_cmpl_valid         (sq_cmpl_valid),
      .sq_cmpl_thread        (sq_cmpl_thread),
      .sq_cmpl_rob_tag       (sq_cmpl_rob_tag),
      .sq_cmpl_trap          (sq_cmpl_trap),
      .sq_cmpl_cause         (sq_cmpl_cause)
  );

  nas_sq_drain u_drain (
      .clk               (clk),
      .rst_n             (rst_n),
      .entry_valid       (entry_valid),
      .entry_thread      (entry_thread),
      .entry_tag         (entry_tag),
      .entry_committed   (entry_committed),
      .entry_addr        (entry_addr),
      .entry_data        (entry_data),
      .entry_mask        (entry_mask),
      .entry_bucket      (entry_bucket),
      .entry_atomic      (amo_sq_atomic),
      .entry_performed   (amo_sq_performed),
      .amo_dr_ready      (amo_dr_ready),
      .amo_dr_resp_valid (amo_dr_resp_valid),
      .amo_dr_resp_status(amo_dr_resp_status),
      .amo_dr_resp_mshr  (amo_dr_resp_mshr),
      .l1fill_valid      (l1fill_valid),
      .l1fill_mshr       (l1fill_mshr),
      .sq_dr_valid       (sq_dr_valid),
      .sq_dr_thread      (sq_dr_thread),
      .sq_dr_kind        (sq_dr_kind),
      .sq_dr_addr        (sq_dr_addr),
      .sq_dr_data        (sq_dr_data),
      .sq_dr_mask        (sq_dr_mask),
      .sq_free           (sq_free),
      .sq_free_thread    (sq_free_thread),
      .sq_free_idx       (sq_free_idx),
      .free_bucket       (free_bucket)
  );

  nas_sq_filter u_filter (
      .clk                  (clk),
      .rst_n                (rst_n),
      .filt_inc_valid       (filt_inc_valid),
      .filt_inc_thread      (filt_inc_thread),
      .filt_inc_bucket      (filt_inc_bucket),
      .filt_ack_valid       (sq_free),
      .filt_ack_thread      (sq_free_thread),
      .filt_ack_bucket      (free_bucket),
      .alloc_flush_f1       (alloc_flush_f1),
      .alloc_flush_thread_f1(alloc_flush_thread_f1),
      .filt_flush_dec       (filt_flush_dec),
      .ldp_filt_rd_c1       (ldp_filt_rd_c1),
      .ldp_filt_thread_c1   (ldp_filt_thread_c1),
      .ldp_filt_addr_c1     (ldp_filt_addr_c1),
      .sq_filt_cnt_c2       (sq_filt_cnt_c2)
  );

endmodule
