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
    alloc_sq_head_tag,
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
    ldp_walk_event,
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
    amo_sq_release,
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
    sq_sit_valid_c2,
    sq_sit_idx_c2,
    sq_sit_tag_c2,
    sq_sit_mask_c2,
    sq_sit_ptag_c2,
    sq_sit_floor_c2,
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
    sq_flush_busy,
    sq_cmpl_valid,
    sq_cmpl_thread,
    sq_cmpl_rob_tag,
    sq_cmpl_trap,
    sq_cmpl_cause
);

`include "nas_params.vh"
`include "nas_defs.vh"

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
  input  wire [NAS_THREADS*TAG_W-1:0]        alloc_sq_head_tag;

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
  input  wire [LD_PIPES-1:0]                 ldp_walk_event;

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

  // SC and AMO entries, those the atomics unit has performed, and the one
  // whose filter count ends
  input  wire [SQ_ENTRIES-1:0]               amo_sq_atomic;
  input  wire [SQ_ENTRIES-1:0]               amo_sq_performed;
  input  wire [SQ_ENTRIES-1:0]               amo_sq_release;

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

  // store index table reads
  output wire [LD_PIPES*SIT_WAYS-1:0]        sq_sit_valid_c2;
  output wire [LD_PIPES*SIT_WAYS*SQ_IDX_W-1:0] sq_sit_idx_c2;
  output wire [LD_PIPES*SIT_WAYS*TAG_W-1:0]  sq_sit_tag_c2;
  output wire [LD_PIPES*SIT_WAYS*MASK_W-1:0] sq_sit_mask_c2;
  output wire [LD_PIPES*SIT_WAYS*SIT_PTAG_W-1:0] sq_sit_ptag_c2;
  output wire [LD_PIPES-1:0]                 sq_sit_floor_c2;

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

  // dispatch hold after a flush
  output wire [NAS_THREADS-1:0]              sq_flush_busy;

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
  `include "nas_age_fn.vh"
  `include "nas_sit_fn.vh"

  genvar e;
  generate
    for (e = 0; e < SQ_ENTRIES; e = e + 1) begin : g_kill
      assign sq_flush_kill[e] = entry_valid[e] & ~entry_committed[e] &
          flush_hit(alloc_flush_f1, alloc_flush_thread_f1, alloc_flush_rob_tag_f1,
                    entry_thread[e*TID_W+:TID_W], entry_rob_tag[e*ROB_TAG_W+:ROB_TAG_W]);
    end
  endgenerate

  // ===========================================================================
  // Store-address pipe and store data port
  // ===========================================================================
  wire                     addr_wr_a2;
  wire [SQ_IDX_W-1:0]      addr_wr_idx_a2;
  wire [TID_W-1:0]         addr_thread_a2;
  wire [TAG_W-1:0]         addr_tag_a2;
  wire [WORD_ADDR_W-1:0]   addr_word_a2;
  wire [FILTER_IDX_W-1:0]  addr_bucket_a2;
  wire [MASK_W-1:0]        addr_mask_a2;
  wire                     addr_trap_a2;
  wire [CAUSE_W-1:0]       addr_cause_a2;
  wire                     data_wr_s2;
  wire [SQ_IDX_W-1:0]      data_wr_idx_s2;
  wire [DATA_W-1:0]        data_lanes_s2;

  nas_sq_operand u_operand (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .entry_valid           (entry_valid),
      .entry_thread          (entry_thread),
      .entry_rob_tag         (entry_rob_tag),
      .entry_tag             (entry_tag),
      .entry_size            (entry_size),
      .alloc_flush_f1        (alloc_flush_f1),
      .alloc_flush_thread_f1 (alloc_flush_thread_f1),
      .alloc_flush_rob_tag_f1(alloc_flush_rob_tag_f1),
      .stop_valid            (stop_valid),
      .stop_sq_idx           (stop_sq_idx),
      .stop_thread           (stop_thread),
      .stop_rob_tag          (stop_rob_tag),
      .stop_base             (stop_base),
      .stop_imm              (stop_imm),
      .stdata_valid          (stdata_valid),
      .stdata_sq_idx         (stdata_sq_idx),
      .stdata_thread         (stdata_thread),
      .stdata_rob_tag        (stdata_rob_tag),
      .stdata_data           (stdata_data),
      .addr_wr_a2            (addr_wr_a2),
      .addr_wr_idx_a2        (addr_wr_idx_a2),
      .addr_thread_a2        (addr_thread_a2),
      .addr_tag_a2           (addr_tag_a2),
      .addr_word_a2          (addr_word_a2),
      .addr_bucket_a2        (addr_bucket_a2),
      .addr_mask_a2          (addr_mask_a2),
      .addr_trap_a2          (addr_trap_a2),
      .addr_cause_a2         (addr_cause_a2),
      .data_wr_s2            (data_wr_s2),
      .data_wr_idx_s2        (data_wr_idx_s2),
      .data_lanes_s2         (data_lanes_s2),
      .sq_rsearch_valid      (sq_rsearch_valid),
      .sq_rsearch_thread     (sq_rsearch_thread),
      .sq_rsearch_tag        (sq_rsearch_tag),
      .sq_rsearch_addr       (sq_rsearch_addr),
      .sq_rsearch_mask       (sq_rsearch_mask)
  );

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

      wire addr_wr   = addr_wr_a2 & (addr_wr_idx_a2 == ENTRY_IDX);
      wire data_wr   = data_wr_s2 & (data_wr_idx_s2 == ENTRY_IDX);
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
            bucket_q  <= addr_bucket_a2;
            mask_q    <= addr_mask_a2;
            addr_ok_q <= ~addr_trap_a2;
            trap_q    <= addr_trap_a2;
            cause_q   <= addr_cause_a2;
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
          addr_q <= addr_word_a2;
        end
        if (data_wr) begin
          data_q <= data_lanes_s2;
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
  // Dispatch hold
  // ===========================================================================
  // The filter and window take out a flush in the cycle after f1, before a
  // store dispatched after the flush can reach its pre-commit search, so
  // dispatch is never held here.
  assign sq_flush_busy = {NAS_THREADS{1'b0}};

  // ===========================================================================
  // Forwarding read ports
  // ===========================================================================
  // An AND-OR over the one-hot prediction, with no decoder and no compare.
  //
  // A store acked in the cycle of a load's L1 request can still forward to
  // it, but its entry is freed at the ack. The FP compare therefore also
  // reads an entry freed in the previous cycle, and the FP1 compare one cycle
  // later also an entry freed two cycles before. The allocator holds a freed
  // entry out of its pick for one cycle, so such an entry is unchanged.
  reg  [SQ_ENTRIES-1:0] freed1_q;
  reg  [SQ_ENTRIES-1:0] freed2_q;

  always @(posedge clk or negedge rst_n) begin : p_freed
    integer i;
    if (!rst_n) begin
      freed1_q <= {SQ_ENTRIES{1'b0}};
      freed2_q <= {SQ_ENTRIES{1'b0}};
    end else begin
      for (i = 0; i < SQ_ENTRIES; i = i + 1) begin
        freed1_q[i] <= sq_free & (sq_free_idx == i[SQ_IDX_W-1:0]);
      end
      freed2_q <= freed1_q;
    end
  end

  genvar pipe;
  generate
    for (pipe = 0; pipe < LD_PIPES; pipe = pipe + 1) begin : g_fp
      wire [SQ_ENTRIES-1:0] fp = ldp_fp_c2[pipe*SQ_ENTRIES+:SQ_ENTRIES];
      wire [SQ_ENTRIES-1:0] freed = freed1_q | ({SQ_ENTRIES{ldp_walk_event[pipe]}} & freed2_q);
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

      assign sq_fp_valid_c2[pipe]                          = |(fp & (entry_valid | freed));
      assign sq_fp_thread_c2[pipe*TID_W+:TID_W]            = rd_thread;
      assign sq_fp_tag_c2[pipe*TAG_W+:TAG_W]               = rd_tag;
      assign sq_fp_addr_c2[pipe*WORD_ADDR_W+:WORD_ADDR_W]  = rd_addr;
      assign sq_fp_mask_c2[pipe*MASK_W+:MASK_W]            = rd_mask;
      assign sq_fp_data_c2[pipe*DATA_W+:DATA_W]            = rd_data;
      assign sq_fp_completed_c2[pipe]                      = |(fp & (sq_completed | freed));
      assign sq_fp_searched_c2[pipe]                       =
          |(fp & ((entry_valid & entry_searched) | freed));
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
  wire                                  filt_dec_valid;
  wire [TID_W-1:0]                      filt_dec_thread;
  wire [FILTER_BUCKETS*FILTER_DEC_W-1:0] filt_dec_count;
  wire [FILTER_IDX_W-1:0]               free_bucket;
  wire                                  free_store;
  wire                                  drain_skip;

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
      .filt_dec_valid        (filt_dec_valid),
      .filt_dec_thread       (filt_dec_thread),
      .filt_dec_count        (filt_dec_count)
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
      .free_bucket       (free_bucket),
      .free_store        (free_store),
      .drain_skip        (drain_skip)
  );

  // filter count of an SC or AMO, named one-hot by the atomics unit
  reg                                   release_valid;
  reg  [TID_W-1:0]                      release_thread;
  reg  [FILTER_IDX_W-1:0]               release_bucket;

  always @(*) begin : p_release
    integer entry;
    release_valid  = 1'b0;
    release_thread = {TID_W{1'b0}};
    release_bucket = {FILTER_IDX_W{1'b0}};
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin
      release_valid  = release_valid | amo_sq_release[entry];
      release_thread = release_thread |
          ({TID_W{amo_sq_release[entry]}} & entry_thread[entry*TID_W+:TID_W]);
      release_bucket = release_bucket | ({FILTER_IDX_W{amo_sq_release[entry]}} &
          entry_bucket[entry*FILTER_IDX_W+:FILTER_IDX_W]);
    end
  end

  nas_sq_filter u_filter (
      .clk                  (clk),
      .rst_n                (rst_n),
      .filt_inc_valid       (filt_inc_valid),
      .filt_inc_thread      (filt_inc_thread),
      .filt_inc_bucket      (filt_inc_bucket),
      .filt_ack_valid       (free_store),
      .filt_ack_thread      (sq_free_thread),
      .filt_ack_bucket      (free_bucket),
      .filt_rel_valid       (release_valid),
      .filt_rel_thread      (release_thread),
      .filt_rel_bucket      (release_bucket),
      .filt_dec_valid       (filt_dec_valid),
      .filt_dec_thread      (filt_dec_thread),
      .filt_dec_count       (filt_dec_count),
      .ldp_filt_rd_c1       (ldp_filt_rd_c1),
      .ldp_filt_thread_c1   (ldp_filt_thread_c1),
      .ldp_filt_addr_c1     (ldp_filt_addr_c1),
      .sq_filt_cnt_c2       (sq_filt_cnt_c2)
  );

  // ===========================================================================
  // Store index table
  // ===========================================================================
  // SC and AMO never enter the table, and a trapped store has no address.
  localparam SIT_SLOTS = NAS_THREADS * SIT_BUCKETS * SIT_WAYS;

  localparam SQ_SPAN   = 1 << SQ_IDX_W;
  localparam SQ_PAD    = SQ_SPAN - SQ_ENTRIES;

  wire                                  sit_write;
  wire [SQ_SPAN-1:0]                    atomic_span;
  wire [SIT_SLOTS-1:0]                  sit_way_valid;
  wire [SIT_SLOTS*SQ_IDX_W-1:0]         sit_way_idx;
  wire [SIT_SLOTS*TAG_W-1:0]            sit_way_tag;
  wire [SIT_SLOTS*MASK_W-1:0]           sit_way_mask;
  wire [SIT_SLOTS*SIT_PTAG_W-1:0]       sit_way_ptag;
  wire                                  sit_upd_valid;
  wire [SQ_IDX_W-1:0]                   sit_upd_idx;
  wire [NAS_THREADS*SIT_BUCKETS-1:0]    sit_floor_valid;
  wire [NAS_THREADS*SIT_BUCKETS*TAG_W-1:0] sit_floor_tag;
  wire [NAS_THREADS-1:0]                sit_word_valid;
  wire [NAS_THREADS*SIT_IDX_W-1:0]      sit_word_bucket;
  wire [NAS_THREADS*SIT_PTAG_W-1:0]     sit_word_ptag;
  wire [NAS_THREADS*TAG_W-1:0]          sit_word_tag;

  // atomic flags padded to the index range, so the read never leaves the vector
  generate
    if (SQ_PAD > 0) begin : g_atomic_pad
      assign atomic_span = {{SQ_PAD{1'b0}}, amo_sq_atomic};
    end else begin : g_atomic_full
      assign atomic_span = amo_sq_atomic;
    end
  endgenerate

  assign sit_write = addr_wr_a2 & ~addr_trap_a2 & ~atomic_span[addr_wr_idx_a2];

  nas_sq_sit u_sit (
      .clk                  (clk),
      .rst_n                (rst_n),
      .disp_thread          (disp_thread),
      .alloc_sq_wr_d0       (alloc_sq_wr_d0),
      .alloc_store_tag_d0   (alloc_store_tag_d0),
      .alloc_flush_f1       (alloc_flush_f1),
      .alloc_flush_thread_f1(alloc_flush_thread_f1),
      .alloc_sq_head_tag    (alloc_sq_head_tag),
      .sq_flush_kill        (sq_flush_kill),
      .upd_valid_a2         (sit_write),
      .upd_thread_a2        (addr_thread_a2),
      .upd_idx_a2           (addr_wr_idx_a2),
      .upd_tag_a2           (addr_tag_a2),
      .upd_bucket_a2        (addr_bucket_a2),
      .upd_mask_a2          (addr_mask_a2),
      .upd_ptag_a2          (sit_ptag(addr_word_a2)),
      .free_valid           (free_store),
      .free_thread          (sq_free_thread),
      .free_idx             (sq_free_idx),
      .free_bucket          (free_bucket),
      .ldp_filt_rd_c1       (ldp_filt_rd_c1),
      .ldp_filt_thread_c1   (ldp_filt_thread_c1),
      .ldp_filt_addr_c1     (ldp_filt_addr_c1),
      .sq_sit_valid_c2      (sq_sit_valid_c2),
      .sq_sit_idx_c2        (sq_sit_idx_c2),
      .sq_sit_tag_c2        (sq_sit_tag_c2),
      .sq_sit_mask_c2       (sq_sit_mask_c2),
      .sq_sit_ptag_c2       (sq_sit_ptag_c2),
      .sq_sit_floor_c2      (sq_sit_floor_c2),
      .sit_way_valid        (sit_way_valid),
      .sit_way_idx          (sit_way_idx),
      .sit_way_tag          (sit_way_tag),
      .sit_way_mask         (sit_way_mask),
      .sit_way_ptag         (sit_way_ptag),
      .sit_upd_valid        (sit_upd_valid),
      .sit_upd_idx          (sit_upd_idx),
      .sit_floor_valid      (sit_floor_valid),
      .sit_floor_tag        (sit_floor_tag),
      .sit_word_valid       (sit_word_valid),
      .sit_word_bucket      (sit_word_bucket),
      .sit_word_ptag        (sit_word_ptag),
      .sit_word_tag         (sit_word_tag)
  );

endmodule
