// =============================================================================
// nas_ldpipe.v : load pipe, address generation to writeback
// =============================================================================

module nas_ldpipe (
    clk,
    rst_n,
    ldop_valid,
    ldop_lq_idx,
    ldop_thread,
    ldop_rob_tag,
    ldop_base,
    ldop_imm,
    lq_valid,
    lq_thread,
    lq_rob_tag,
    lq_size,
    alloc_flush_f1,
    alloc_flush_thread_f1,
    alloc_flush_rob_tag_f1,
    alloc_sq_head_tag,
    lq_rd_valid_c1,
    lq_rd_idx_c1,
    lq_rd_thread_c1,
    lq_rd_rob_tag_c1,
    lq_rd_addr_c1,
    lq_rd_mask_c1,
    lq_rd_size_c1,
    lq_rd_signed_c1,
    lq_rd_store_tail_c1,
    lq_rd_fp_c1,
    lq_rd_fp1_c1,
    lq_rd_trap_c1,
    lq_rd_cause_c1,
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
    amo_lq_lr,
    amo_fp_atomic_c2,
    amo_thread_atomic,
    l1ld_resp_valid,
    l1ld_resp_status,
    l1ld_resp_data,
    l1ld_resp_mshr,
    l1ld_req_valid,
    l1ld_req_addr,
    l1ld_req_thread,
    l1ld_req_lock,
    ldp_ag_wr_a2,
    ldp_ag_idx_a2,
    ldp_ag_addr_a2,
    ldp_ag_mask_a2,
    ldp_ag_trap_a2,
    ldp_ag_cause_a2,
    ldp_filt_rd_c1,
    ldp_filt_thread_c1,
    ldp_filt_addr_c1,
    ldp_fp_c2,
    ldp_fwd_valid_c2,
    ldp_fwd_idx_c2,
    ldp_fwd_hit_c2,
    ldp_fwd_tag_c2,
    ldp_res_valid_c3,
    ldp_res_idx_c3,
    ldp_res_kind_c3,
    ldp_res_mshr_c3,
    ldp_res_wait_tag_c3,
    wb_valid,
    wb_thread,
    wb_rob_tag,
    wb_data,
    wb_trap,
    wb_cause,
    ldp_wait_hint_valid_c4,
    ldp_wait_hint_idx_c4,
    ldp_wait_hint_thread_c4,
    ldp_wait_hint_dist_c4,
    ldp_sq_cmp_event,
    ldp_fwd_event,
    ldp_walk_event,
    ldp_hint_event
);

  parameter integer PIPE_ID = 0;

`include "nas_params.vh"
`include "nas_defs.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                                clk;
  input  wire                                rst_n;

  // load operands
  input  wire                                ldop_valid;
  input  wire [LQ_IDX_W-1:0]                 ldop_lq_idx;
  input  wire [TID_W-1:0]                    ldop_thread;
  input  wire [ROB_TAG_W-1:0]                ldop_rob_tag;
  input  wire [VA_W-1:0]                     ldop_base;
  input  wire [IMM_W-1:0]                    ldop_imm;

  // LQ entry state
  input  wire [LQ_ENTRIES-1:0]               lq_valid;
  input  wire [LQ_ENTRIES*TID_W-1:0]         lq_thread;
  input  wire [LQ_ENTRIES*ROB_TAG_W-1:0]     lq_rob_tag;
  input  wire [LQ_ENTRIES*SIZE_W-1:0]        lq_size;

  // registered flush and SQ head
  input  wire                                alloc_flush_f1;
  input  wire [TID_W-1:0]                    alloc_flush_thread_f1;
  input  wire [ROB_TAG_W-1:0]                alloc_flush_rob_tag_f1;
  input  wire [NAS_THREADS*TAG_W-1:0]        alloc_sq_head_tag;

  // LQ read of the granted entry
  input  wire                                lq_rd_valid_c1;
  input  wire [LQ_IDX_W-1:0]                 lq_rd_idx_c1;
  input  wire [TID_W-1:0]                    lq_rd_thread_c1;
  input  wire [ROB_TAG_W-1:0]                lq_rd_rob_tag_c1;
  input  wire [PA_W-1:0]                     lq_rd_addr_c1;
  input  wire [MASK_W-1:0]                   lq_rd_mask_c1;
  input  wire [SIZE_W-1:0]                   lq_rd_size_c1;
  input  wire                                lq_rd_signed_c1;
  input  wire [TAG_W-1:0]                    lq_rd_store_tail_c1;
  input  wire [SQ_ENTRIES-1:0]               lq_rd_fp_c1;
  input  wire [SQ_ENTRIES-1:0]               lq_rd_fp1_c1;
  input  wire                                lq_rd_trap_c1;
  input  wire [CAUSE_W-1:0]                  lq_rd_cause_c1;

  // SQ entry read through the FP, filter and search pointer
  input  wire                                sq_fp_valid_c2;
  input  wire [TID_W-1:0]                    sq_fp_thread_c2;
  input  wire [TAG_W-1:0]                    sq_fp_tag_c2;
  input  wire [WORD_ADDR_W-1:0]              sq_fp_addr_c2;
  input  wire [MASK_W-1:0]                   sq_fp_mask_c2;
  input  wire [DATA_W-1:0]                   sq_fp_data_c2;
  input  wire                                sq_fp_completed_c2;
  input  wire                                sq_fp_searched_c2;
  input  wire [FILTER_CNT_W-1:0]             sq_filt_cnt_c2;
  input  wire [NAS_THREADS*TAG_W-1:0]        sq_search_ptr;

  // store index table ways of the load's bucket, younger at lower positions,
  // and the floor of the load's bucket and word
  input  wire [SIT_WAYS-1:0]                 sq_sit_valid_c2;
  input  wire [SIT_WAYS*SQ_IDX_W-1:0]        sq_sit_idx_c2;
  input  wire [SIT_WAYS*TAG_W-1:0]           sq_sit_tag_c2;
  input  wire [SIT_WAYS*MASK_W-1:0]          sq_sit_mask_c2;
  input  wire [SIT_WAYS*SIT_PTAG_W-1:0]      sq_sit_ptag_c2;
  input  wire                                sq_sit_floor_c2;

  // LR entries and an SC or AMO read through the FP
  input  wire [LQ_ENTRIES-1:0]               amo_lq_lr;
  input  wire                                amo_fp_atomic_c2;
  input  wire [NAS_THREADS-1:0]              amo_thread_atomic;

  // L1 load response
  input  wire                                l1ld_resp_valid;
  input  wire [L1_STATUS_W-1:0]              l1ld_resp_status;
  input  wire [DATA_W-1:0]                   l1ld_resp_data;
  input  wire [MSHR_W-1:0]                   l1ld_resp_mshr;

  // L1 load request
  output wire                                l1ld_req_valid;
  output wire [PA_W-1:0]                     l1ld_req_addr;
  output wire [TID_W-1:0]                    l1ld_req_thread;
  output wire                                l1ld_req_lock;

  // LQ address write
  output wire                                ldp_ag_wr_a2;
  output wire [LQ_IDX_W-1:0]                 ldp_ag_idx_a2;
  output wire [PA_W-1:0]                     ldp_ag_addr_a2;
  output wire [MASK_W-1:0]                   ldp_ag_mask_a2;
  output wire                                ldp_ag_trap_a2;
  output wire [CAUSE_W-1:0]                  ldp_ag_cause_a2;

  // filter read
  output wire                                ldp_filt_rd_c1;
  output wire [TID_W-1:0]                    ldp_filt_thread_c1;
  output wire [WORD_ADDR_W-1:0]              ldp_filt_addr_c1;

  // FP read and forward outcome
  output wire [SQ_ENTRIES-1:0]               ldp_fp_c2;
  output wire                                ldp_fwd_valid_c2;
  output wire [LQ_IDX_W-1:0]                 ldp_fwd_idx_c2;
  output wire                                ldp_fwd_hit_c2;
  output wire [TAG_W-1:0]                    ldp_fwd_tag_c2;

  // load outcome
  output wire                                ldp_res_valid_c3;
  output wire [LQ_IDX_W-1:0]                 ldp_res_idx_c3;
  output wire [RES_KIND_W-1:0]               ldp_res_kind_c3;
  output wire [MSHR_W-1:0]                   ldp_res_mshr_c3;
  output wire [TAG_W-1:0]                    ldp_res_wait_tag_c3;

  // writeback
  output wire                                wb_valid;
  output wire [TID_W-1:0]                    wb_thread;
  output wire [ROB_TAG_W-1:0]                wb_rob_tag;
  output wire [DATA_W-1:0]                   wb_data;
  output wire                                wb_trap;
  output wire [CAUSE_W-1:0]                  wb_cause;

  // wait hint
  output wire                                ldp_wait_hint_valid_c4;
  output wire [LQ_IDX_W-1:0]                 ldp_wait_hint_idx_c4;
  output wire [TID_W-1:0]                    ldp_wait_hint_thread_c4;
  output wire [DIST_W-1:0]                   ldp_wait_hint_dist_c4;

  // events
  output wire                                ldp_sq_cmp_event;
  output wire                                ldp_fwd_event;
  output wire                                ldp_walk_event;
  output wire                                ldp_hint_event;

  // ===========================================================================
  // Age compares
  // ===========================================================================
  `include "nas_age_fn.vh"
  `include "nas_sit_fn.vh"

  // ===========================================================================
  // A0 to A2: address generation and LQ write
  // ===========================================================================
  nas_ldpipe_ag u_ag (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ldop_valid            (ldop_valid),
      .ldop_lq_idx           (ldop_lq_idx),
      .ldop_thread           (ldop_thread),
      .ldop_rob_tag          (ldop_rob_tag),
      .ldop_base             (ldop_base),
      .ldop_imm              (ldop_imm),
      .lq_valid              (lq_valid),
      .lq_thread             (lq_thread),
      .lq_rob_tag            (lq_rob_tag),
      .lq_size               (lq_size),
      .alloc_flush_f1        (alloc_flush_f1),
      .alloc_flush_thread_f1 (alloc_flush_thread_f1),
      .alloc_flush_rob_tag_f1(alloc_flush_rob_tag_f1),
      .amo_lq_lr             (amo_lq_lr),
      .ldp_ag_wr_a2          (ldp_ag_wr_a2),
      .ldp_ag_idx_a2         (ldp_ag_idx_a2),
      .ldp_ag_addr_a2        (ldp_ag_addr_a2),
      .ldp_ag_mask_a2        (ldp_ag_mask_a2),
      .ldp_ag_trap_a2        (ldp_ag_trap_a2),
      .ldp_ag_cause_a2       (ldp_ag_cause_a2)
  );

  // ===========================================================================
  // C1: L1 request and filter read
  // ===========================================================================
  wire                                       c1_kill;
  wire                                       c1_live;
  wire                                       c1_send;

  assign c1_kill = flush_hit(alloc_flush_f1, alloc_flush_thread_f1, alloc_flush_rob_tag_f1,
                             lq_rd_thread_c1, lq_rd_rob_tag_c1);
  assign c1_live = lq_rd_valid_c1 && !c1_kill;
  assign c1_send = c1_live && !lq_rd_trap_c1;

  assign l1ld_req_valid  = c1_send;
  assign l1ld_req_addr   = {lq_rd_addr_c1[PA_W-1:WORD_OFS_W], {WORD_OFS_W{1'b0}}};
  assign l1ld_req_thread = lq_rd_thread_c1;
  assign l1ld_req_lock   = 1'b0;

  assign ldp_filt_rd_c1     = c1_send;
  assign ldp_filt_thread_c1 = lq_rd_thread_c1;
  assign ldp_filt_addr_c1   = lq_rd_addr_c1[PA_W-1:WORD_OFS_W];

  // ===========================================================================
  // C2: FP read and single compare, then the second compare of a walk
  // ===========================================================================
  // A load with an FP1 stays in c2 for a second cycle when its FP store is
  // completed and writes none of its bytes. The pipe selected nothing in the
  // cycle after it, so c1 is empty, the c2 registers still hold the load, and
  // the same SQ read port and comparator take the second store: the table's
  // candidate, or FP1 when the table names none.
  reg                                        c2_valid_q;
  reg  [LQ_IDX_W-1:0]                        c2_idx_q;
  reg  [TID_W-1:0]                           c2_thread_q;
  reg  [ROB_TAG_W-1:0]                       c2_rob_tag_q;
  reg  [WORD_ADDR_W-1:0]                     c2_word_q;
  reg  [SIT_PTAG_W-1:0]                      c2_ptag_q;
  reg  [WORD_OFS_W-1:0]                      c2_offset_q;
  reg  [MASK_W-1:0]                          c2_mask_q;
  reg  [SIZE_W-1:0]                          c2_size_q;
  reg                                        c2_signed_q;
  reg  [TAG_W-1:0]                           c2_store_tail_q;
  reg  [SQ_ENTRIES-1:0]                      c2_fp_q;
  reg                                        c2_fp_any_q;
  reg  [SQ_ENTRIES-1:0]                      c2_fp1_q;
  reg                                        c2_walk_q;
  reg                                        c2_hint_q;
  reg  [TAG_W-1:0]                           c2_hint_tag_q;
  reg  [FILTER_CNT_W-1:0]                    c2_walk_filt_cnt_q;
  reg                                        c2_trap_q;
  reg  [CAUSE_W-1:0]                         c2_cause_q;
  wire                                       c2_walk_go;
  wire [SQ_ENTRIES-1:0]                      c2_walk_fp;
  wire                                       c2_hint_any;
  reg  [TAG_W-1:0]                           c2_hint_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c2_valid_q      <= 1'b0;
      c2_idx_q        <= {LQ_IDX_W{1'b0}};
      c2_thread_q     <= {TID_W{1'b0}};
      c2_rob_tag_q    <= {ROB_TAG_W{1'b0}};
      c2_offset_q     <= {WORD_OFS_W{1'b0}};
      c2_mask_q       <= {MASK_W{1'b0}};
      c2_size_q       <= {SIZE_W{1'b0}};
      c2_signed_q     <= 1'b0;
      c2_store_tail_q <= {TAG_W{1'b0}};
      c2_fp_q         <= {SQ_ENTRIES{1'b0}};
      c2_fp_any_q     <= 1'b0;
      c2_fp1_q        <= {SQ_ENTRIES{1'b0}};
      c2_walk_q       <= 1'b0;
      c2_hint_q       <= 1'b0;
      c2_hint_tag_q   <= {TAG_W{1'b0}};
      c2_trap_q       <= 1'b0;
      c2_cause_q      <= {CAUSE_W{1'b0}};
    end else begin
      c2_valid_q  <= c1_live;
      c2_fp_q     <= c1_send ? lq_rd_fp_c1 : c2_walk_fp;
      c2_fp_any_q <= (c1_send && (|lq_rd_fp_c1)) || c2_walk_go;
      c2_fp1_q    <= c1_send ? lq_rd_fp1_c1 : {SQ_ENTRIES{1'b0}};
      c2_walk_q   <= c2_walk_go;
      c2_hint_q   <= c2_walk_go && c2_hint_any;
      if (c2_walk_go) begin
        c2_hint_tag_q <= c2_hint_tag;
      end
      if (c1_live) begin
        c2_idx_q        <= lq_rd_idx_c1;
        c2_thread_q     <= lq_rd_thread_c1;
        c2_rob_tag_q    <= lq_rd_rob_tag_c1;
        c2_offset_q     <= lq_rd_addr_c1[WORD_OFS_W-1:0];
        c2_mask_q       <= lq_rd_mask_c1;
        c2_size_q       <= lq_rd_size_c1;
        c2_signed_q     <= lq_rd_signed_c1;
        c2_store_tail_q <= lq_rd_store_tail_c1;
        c2_trap_q       <= lq_rd_trap_c1;
        c2_cause_q      <= lq_rd_cause_c1;
      end
    end
  end

  always @(posedge clk) begin
    if (c1_live) begin
      c2_word_q <= lq_rd_addr_c1[PA_W-1:WORD_OFS_W];
      c2_ptag_q <= sit_ptag(lq_rd_addr_c1[PA_W-1:WORD_OFS_W]);
    end
    if (c2_walk_go) begin
      c2_walk_filt_cnt_q <= sq_filt_cnt_c2;
    end
  end

  wire                                       c2_kill;
  wire                                       c2_pass;
  wire                                       c2_first;

  assign c2_kill  = flush_hit(alloc_flush_f1, alloc_flush_thread_f1, alloc_flush_rob_tag_f1,
                              c2_thread_q, c2_rob_tag_q);
  assign c2_pass  = (c2_valid_q || c2_walk_q) && !c2_kill;
  assign c2_first = c2_valid_q && !c2_kill;

  assign ldp_fp_c2        = c2_fp_q;
  assign ldp_sq_cmp_event = c2_fp_any_q;
  assign ldp_walk_event   = c2_walk_q;
  assign ldp_hint_event   = c2_hint_q;

  // ---------------------------------------------------------------------------
  // Table ways of the load's bucket
  // ---------------------------------------------------------------------------
  // Of any two valid ways the one at the lower position holds the younger
  // store, and valid ways need not be packed, so the first valid way found
  // from position 0 is the youngest. A way writes the load's bytes when it
  // is valid, older than the load, carries the load's partial tag and its
  // mask overlaps the load's. The matches against the ways' partial tags and
  // masks only choose a store, and never decide a forward.
  localparam SQ_SPAN = 1 << SQ_IDX_W;
  localparam SQ_PAD  = SQ_SPAN - SQ_ENTRIES;

  wire [SQ_SPAN-1:0]                         c2_fp_span;
  wire [SQ_SPAN-1:0]                         c2_fp1_span;
  reg  [SIT_WAYS-1:0]                        c2_way_writes;
  reg  [SIT_WAYS-1:0]                        c2_way_is_fp;
  reg  [SIT_WAYS-1:0]                        c2_way_is_fp1;

  // FP and FP1 padded to the index range, so a way's index never reads past them
  generate
    if (SQ_PAD > 0) begin : g_fp_pad
      assign c2_fp_span  = {{SQ_PAD{1'b0}}, c2_fp_q};
      assign c2_fp1_span = {{SQ_PAD{1'b0}}, c2_fp1_q};
    end else begin : g_fp_full
      assign c2_fp_span  = c2_fp_q;
      assign c2_fp1_span = c2_fp1_q;
    end
  endgenerate

  always @(*) begin : p_way_match
    integer way;
    for (way = 0; way < SIT_WAYS; way = way + 1) begin
      c2_way_writes[way] = sq_sit_valid_c2[way] &&
                           tag_older(sq_sit_tag_c2[way*TAG_W+:TAG_W], c2_store_tail_q) &&
                           (sq_sit_ptag_c2[way*SIT_PTAG_W+:SIT_PTAG_W] == c2_ptag_q) &&
                           (|(sq_sit_mask_c2[way*MASK_W+:MASK_W] & c2_mask_q));
      c2_way_is_fp[way]  = c2_fp_span[sq_sit_idx_c2[way*SQ_IDX_W+:SQ_IDX_W]];
      c2_way_is_fp1[way] = c2_fp1_span[sq_sit_idx_c2[way*SQ_IDX_W+:SQ_IDX_W]];
    end
  end

  // ---------------------------------------------------------------------------
  // Second candidate by address
  // ---------------------------------------------------------------------------
  // The youngest way that writes the load's bytes and is not its FP store.
  wire [SIT_WAYS-1:0]                        c2_cand;
  reg  [SIT_WAYS-1:0]                        c2_cand_pick;
  reg  [SQ_IDX_W-1:0]                        c2_hint_idx;
  reg  [SQ_ENTRIES-1:0]                      c2_hint_onehot;

  assign c2_cand     = c2_way_writes & ~c2_way_is_fp;
  assign c2_hint_any = |c2_cand;

  always @(*) begin : p_cand_pick
    integer way;
    reg     taken;
    taken        = 1'b0;
    c2_cand_pick = {SIT_WAYS{1'b0}};
    c2_hint_idx  = {SQ_IDX_W{1'b0}};
    c2_hint_tag  = {TAG_W{1'b0}};
    for (way = 0; way < SIT_WAYS; way = way + 1) begin
      if (c2_cand[way] && !taken) begin
        taken             = 1'b1;
        c2_cand_pick[way] = 1'b1;
        c2_hint_idx       = sq_sit_idx_c2[way*SQ_IDX_W+:SQ_IDX_W];
        c2_hint_tag       = sq_sit_tag_c2[way*TAG_W+:TAG_W];
      end
    end
  end

  always @(*) begin : p_hint_decode
    integer entry;
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin
      c2_hint_onehot[entry] = (c2_hint_idx == entry[SQ_IDX_W-1:0]);
    end
  end

  // store compare
  wire                                       c2_store_done;
  wire                                       c2_word_match;
  wire                                       c2_store_match;
  wire                                       c2_overlap;
  wire                                       c2_covered;
  wire                                       c2_full_forward;
  wire                                       c2_partial;

  // A candidate from the table is taken only while its entry still holds
  // the store the way recorded.
  assign c2_store_done  = c2_fp_any_q && sq_fp_valid_c2 &&
                          (sq_fp_thread_c2 == c2_thread_q) &&
                          sq_fp_completed_c2 &&
                          (!c2_hint_q || (sq_fp_tag_c2 == c2_hint_tag_q));
  assign c2_word_match  = (sq_fp_addr_c2 == c2_word_q);
  assign c2_store_match = c2_store_done &&
                          tag_older(sq_fp_tag_c2, c2_store_tail_q) &&
                          c2_word_match;

  assign c2_overlap      = |(sq_fp_mask_c2 & c2_mask_q);
  assign c2_covered      = ((c2_mask_q & ~sq_fp_mask_c2) == {MASK_W{1'b0}});
  // An SC or AMO completes only once it has written the L1, so a load never
  // forwards from it or waits for it and reads the L1 instead.
  assign c2_full_forward = c2_store_match && c2_covered && !amo_fp_atomic_c2;
  assign c2_partial      = c2_store_match && c2_overlap && !c2_covered && !amo_fp_atomic_c2;

  // walk to the second store, only into a free slot
  assign c2_walk_go = c2_first && (|c2_fp1_q) && !c1_live && c2_store_done &&
                      (!c2_word_match || !c2_overlap);
  assign c2_walk_fp = !c2_walk_go ? {SQ_ENTRIES{1'b0}} :
                      c2_hint_any ? c2_hint_onehot : c2_fp1_q;

  // searched-store filter
  wire [TAG_W-1:0]                           c2_head_tag;
  wire [TAG_W-1:0]                           c2_search_ptr;
  wire                                       c2_stores_left;
  wire [FILTER_CNT_W-1:0]                    c2_filter_count;
  wire                                       c2_filter_hit;
  wire                                       c2_filter_exempt;
  wire                                       c2_filter_wait;
  wire [TAG_W-1:0]                           c2_drain_tag;
  wire [TAG_W-1:0]                           c2_wait_tag;

  // The filter is read in c1, so the second compare takes the count
  // registered at the FP compare. The table's ways hold over both compares.
  assign c2_head_tag     = alloc_sq_head_tag[c2_thread_q*TAG_W+:TAG_W];
  assign c2_search_ptr   = sq_search_ptr[c2_thread_q*TAG_W+:TAG_W];
  assign c2_stores_left  = tag_older(c2_head_tag, c2_store_tail_q);
  assign c2_filter_count = c2_walk_q ? c2_walk_filt_cnt_q : sq_filt_cnt_c2;
  assign c2_filter_hit   = (c2_filter_count != {FILTER_CNT_W{1'b0}});

  // Searches run in program order, so while no store after the forwarding
  // store is searched every counted store of the thread is that store or
  // older and hidden by its bytes. A count of one with the forwarding store
  // searched is its own. Every resolved plain store of the bucket outside its
  // ways is older than every way, so a forwarding store that is a way hides
  // them, unless a way between it and the load writes one of the load's
  // bytes. The ways are in age order, so those lie at lower positions.
  //
  // With the floor bit clear every resolved, undrained plain store of the
  // load's word is a way, and a counted store entered the table before it was
  // counted. A load whose bucket holds no older way of its partial tag and
  // bytes then has no counted plain store on its bytes, so with no SC or AMO
  // of the thread in the SQ it need not wait. Ways and floor come from the c1
  // read.
  // They are the same at both compares of a walk, so the rule is decided at
  // the FP compare.
  wire [TAG_W-1:0]                           c2_tail_last;
  wire [TAG_W-1:0]                           c2_search_last;
  wire                                       c2_none_between;
  reg  [SIT_WAYS-1:0]                        c2_way_fwd;
  reg  [SIT_WAYS-1:0]                        c2_way_clear;
  wire                                       c2_way_exempt;
  wire                                       c2_forward_exempt;
  wire                                       c2_bucket_exempt;

  assign c2_tail_last    = c2_store_tail_q - {{(TAG_W - 1) {1'b0}}, 1'b1};
  assign c2_search_last  = c2_search_ptr - {{(TAG_W - 1) {1'b0}}, 1'b1};
  assign c2_none_between = (sq_fp_tag_c2 == c2_tail_last) ||
                           !tag_older(sq_fp_tag_c2, c2_search_last);

  // forwarding store as a way, and the ways younger than each position
  always @(*) begin : p_way_fwd
    integer way;
    reg     younger;
    younger = 1'b0;
    for (way = 0; way < SIT_WAYS; way = way + 1) begin
      c2_way_fwd[way]   = sq_sit_valid_c2[way] && c2_way_is_fp[way] &&
                          (sq_fp_tag_c2 == sq_sit_tag_c2[way*TAG_W+:TAG_W]);
      c2_way_clear[way] = !younger;
      younger           = younger || c2_way_writes[way];
    end
  end

  assign c2_way_exempt    = |(c2_way_fwd & c2_way_clear) && !amo_thread_atomic[c2_thread_q];
  assign c2_bucket_exempt = !(|c2_way_writes) && !sq_sit_floor_c2 &&
                            !amo_thread_atomic[c2_thread_q];

  assign c2_forward_exempt = c2_full_forward &&
                             (!sq_fp_searched_c2 || c2_none_between ||
                              (c2_filter_count == {{(FILTER_CNT_W - 1) {1'b0}}, 1'b1}) ||
                              c2_way_exempt);
  assign c2_filter_exempt  = c2_forward_exempt || c2_bucket_exempt;

  assign c2_filter_wait = !c2_trap_q && c2_filter_hit && c2_stores_left && !c2_filter_exempt;

  assign c2_drain_tag = tag_older(c2_search_ptr, c2_store_tail_q) ? c2_search_ptr :
                                                                   c2_store_tail_q;
  assign c2_wait_tag  = c2_partial ? (sq_fp_tag_c2 + {{(TAG_W - 1) {1'b0}}, 1'b1}) :
                                     c2_drain_tag;

  // The forward outcome goes to the LQ from the compare that decides, so a
  // walking load reports from its FP1 compare and its recheck marks wait for it.
  wire                                       c2_report;

  assign c2_report = c2_pass && !c2_walk_go;

  // A load that waits at c3 for a partial store fixes no value in this issue,
  // so it reports a forward from the store just before its store tail. No
  // recheck mark or search then flags it, and the retry at c3 clears the
  // saved tag. A filter wait is still flagged, because that flag is often the
  // only training of a load that has no prediction yet.
  wire                                       c2_waits;

  assign c2_waits = c2_partial;

  assign ldp_fwd_valid_c2 = c2_report;
  assign ldp_fwd_idx_c2   = c2_idx_q;
  assign ldp_fwd_hit_c2   = c2_report && (c2_full_forward || c2_waits);
  assign ldp_fwd_tag_c2   = c2_waits ? (c2_store_tail_q - {{(TAG_W - 1) {1'b0}}, 1'b1}) :
                                       sq_fp_tag_c2;

  // ---------------------------------------------------------------------------
  // Way named by a filter wait
  // ---------------------------------------------------------------------------
  // A load that waits on the filter names the youngest way that writes its
  // bytes, other than the store whose compare decided: the FP store, or the
  // second store of a walk. Its bit is already in the prediction when that
  // way is the FP or FP1 store, so no hint is raised then. Both choices come
  // from registered state, and the walk decision only selects between them.
  wire [SIT_WAYS-1:0]                        c2_walk_left;
  reg  [SIT_WAYS-1:0]                        c2_walk_pick;
  reg  [DIST_W-1:0]                          c2_walk_dist;
  wire                                       c2_wait_named;
  wire                                       c2_wait_held;
  wire                                       c2_wait_raise;
  wire [DIST_W-1:0]                          c2_wait_dist;

  assign c2_walk_left = c2_way_writes & ~(c2_hint_any ? c2_cand_pick : c2_way_is_fp1);

  // distance (store tail - 1 - tag) mod 64
  always @(*) begin : p_walk_pick
    integer way;
    reg     taken;
    taken        = 1'b0;
    c2_walk_pick = {SIT_WAYS{1'b0}};
    c2_walk_dist = {DIST_W{1'b0}};
    for (way = 0; way < SIT_WAYS; way = way + 1) begin
      if (c2_walk_left[way] && !taken) begin
        taken             = 1'b1;
        c2_walk_pick[way] = 1'b1;
        c2_walk_dist      = c2_tail_last[DIST_W-1:0] - sq_sit_tag_c2[way*TAG_W+:DIST_W];
      end
    end
  end

  assign c2_wait_named = c2_walk_go ? (|c2_walk_pick) : c2_hint_any;
  assign c2_wait_held  = c2_walk_go ? (|(c2_walk_pick & (c2_way_is_fp | c2_way_is_fp1))) :
                                      (|(c2_cand_pick & c2_way_is_fp1));
  assign c2_wait_raise = c2_wait_named && !c2_wait_held;
  assign c2_wait_dist  = c2_walk_go ? c2_walk_dist :
                                      (c2_tail_last[DIST_W-1:0] - c2_hint_tag[DIST_W-1:0]);

  // ===========================================================================
  // C3: outcome, merge and alignment
  // ===========================================================================
  reg                                        c3_valid_q;
  reg  [LQ_IDX_W-1:0]                        c3_idx_q;
  reg  [TID_W-1:0]                           c3_thread_q;
  reg  [ROB_TAG_W-1:0]                       c3_rob_tag_q;
  reg  [WORD_OFS_W-1:0]                      c3_offset_q;
  reg  [SIZE_W-1:0]                          c3_size_q;
  reg                                        c3_signed_q;
  reg                                        c3_trap_q;
  reg  [CAUSE_W-1:0]                         c3_cause_q;
  reg                                        c3_partial_q;
  reg                                        c3_filter_wait_q;
  reg                                        c3_full_forward_q;
  reg  [TAG_W-1:0]                           c3_wait_tag_q;
  reg  [DATA_W-1:0]                          c3_forward_data_q;
  reg                                        c3_again_q;
  reg                                        c3_wait_hint_q;
  reg  [DIST_W-1:0]                          c3_wait_dist_q;
  wire                                       c3_walk_forward;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c3_valid_q        <= 1'b0;
      c3_idx_q          <= {LQ_IDX_W{1'b0}};
      c3_thread_q       <= {TID_W{1'b0}};
      c3_rob_tag_q      <= {ROB_TAG_W{1'b0}};
      c3_offset_q       <= {WORD_OFS_W{1'b0}};
      c3_size_q         <= {SIZE_W{1'b0}};
      c3_signed_q       <= 1'b0;
      c3_trap_q         <= 1'b0;
      c3_cause_q        <= {CAUSE_W{1'b0}};
      c3_partial_q      <= 1'b0;
      c3_filter_wait_q  <= 1'b0;
      c3_full_forward_q <= 1'b0;
      c3_wait_tag_q     <= {TAG_W{1'b0}};
      c3_again_q        <= 1'b0;
      c3_wait_hint_q    <= 1'b0;
      c3_wait_dist_q    <= {DIST_W{1'b0}};
    end else begin
      c3_valid_q <= c2_first || c3_walk_forward;
      c3_again_q <= c3_walk_forward;
      if (c2_first) begin
        c3_idx_q          <= c2_idx_q;
        c3_thread_q       <= c2_thread_q;
        c3_rob_tag_q      <= c2_rob_tag_q;
        c3_offset_q       <= c2_offset_q;
        c3_size_q         <= c2_size_q;
        c3_signed_q       <= c2_signed_q;
        c3_trap_q         <= c2_trap_q;
        c3_cause_q        <= c2_cause_q;
        c3_partial_q      <= c2_partial;
        c3_filter_wait_q  <= c2_filter_wait;
        c3_full_forward_q <= c2_full_forward;
        c3_wait_tag_q     <= c2_wait_tag;
        c3_wait_hint_q    <= c2_wait_raise;
        c3_wait_dist_q    <= c2_wait_dist;
      end else if (c3_walk_forward) begin
        c3_partial_q      <= 1'b0;
        c3_filter_wait_q  <= 1'b0;
        c3_full_forward_q <= 1'b1;
        c3_wait_hint_q    <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (c2_pass && c2_full_forward) begin
      c3_forward_data_q <= sq_fp_data_c2;
    end
  end

  wire                                       c3_kill;
  wire                                       c3_pass;
  wire                                       c3_hit;
  wire                                       c3_miss;
  wire                                       c3_partial;
  wire                                       c3_filter_wait;
  wire                                       c3_full_forward;
  wire                                       c3_waits;
  reg  [RES_KIND_W-1:0]                      c3_kind;

  assign c3_kill = flush_hit(alloc_flush_f1, alloc_flush_thread_f1, alloc_flush_rob_tag_f1,
                             c3_thread_q, c3_rob_tag_q);
  assign c3_pass = c3_valid_q && !c3_kill;

  assign c3_hit   = l1ld_resp_valid && (l1ld_resp_status == LD_RESP_HIT);
  assign c3_miss  = l1ld_resp_valid && (l1ld_resp_status == LD_RESP_MISS);

  // A walking load takes its outcome from the FP1 compare in c2. Only a
  // forward from FP1 lifts a filter wait, because the write into c4 follows
  // the FP compare, and a wait lifted without a forward would write nothing.
  assign c3_partial      = c3_partial_q || (c2_walk_q && c2_partial);
  assign c3_filter_wait  = c3_filter_wait_q && !(c2_walk_q && c2_forward_exempt);
  assign c3_full_forward = c3_full_forward_q || (c2_walk_q && c2_full_forward);

  assign c3_waits = c3_trap_q || c3_partial || c3_filter_wait;

  // a forward from FP1 passes c3 again
  assign c3_walk_forward = c3_pass && c2_walk_q && c2_full_forward && !c3_waits;

  // outcome priority
  always @(*) begin
    if (c3_trap_q) begin
      c3_kind = RES_TRAP;
    end else if (c3_partial) begin
      c3_kind = RES_WAIT_STORE;
    end else if (c3_filter_wait) begin
      c3_kind = RES_WAIT_DRAIN;
    end else if (c3_full_forward || c3_hit) begin
      c3_kind = RES_BOUND;
    end else if (c3_miss) begin
      c3_kind = RES_MISS;
    end else begin
      c3_kind = RES_REPLAY;
    end
  end

  assign ldp_res_valid_c3    = c3_pass && !c3_again_q;
  assign ldp_res_idx_c3      = c3_idx_q;
  assign ldp_res_kind_c3     = c3_kind;
  assign ldp_res_mshr_c3     = l1ld_resp_mshr;
  assign ldp_res_wait_tag_c3 = c2_walk_q ? c2_wait_tag : c3_wait_tag_q;

  assign ldp_fwd_event = c3_pass && !c3_again_q && !c3_waits && c3_full_forward;

  // A full forward covers every byte of the load, so the store word replaces
  // the L1 word rather than being merged byte by byte.
  wire [DATA_W-1:0]                          c3_word;
  wire [DATA_W-1:0]                          c3_shifted;
  reg  [DATA_W-1:0]                          c3_value;

  assign c3_word    = c3_full_forward_q ? c3_forward_data_q : l1ld_resp_data;
  assign c3_shifted = c3_word >> {c3_offset_q, 3'b000};

  // sign or zero extension
  always @(*) begin
    case (c3_size_q)
      SIZE_BYTE: c3_value = {{(DATA_W - 8) {c3_signed_q && c3_shifted[7]}}, c3_shifted[7:0]};
      SIZE_HALF: c3_value = {{(DATA_W - 16) {c3_signed_q && c3_shifted[15]}}, c3_shifted[15:0]};
      SIZE_WORD: c3_value = {{(DATA_W - 32) {c3_signed_q && c3_shifted[31]}}, c3_shifted[31:0]};
      default:   c3_value = c3_shifted;
    endcase
  end

  // ===========================================================================
  // C4: writeback
  // ===========================================================================
  reg                                        c4_valid_q;
  reg  [TID_W-1:0]                           c4_thread_q;
  reg  [ROB_TAG_W-1:0]                       c4_rob_tag_q;
  reg                                        c4_trap_q;
  reg  [CAUSE_W-1:0]                         c4_cause_q;
  reg  [DATA_W-1:0]                          c4_data_q;
  reg                                        c4_cancel_q;

  // The write into c4 follows the registered outcome only, so a walking load
  // that hits is written with its L1 value. Its write-back is cancelled in c4
  // when the FP1 compare matched, which keeps the compare off this enable.
  wire                                       c3_bind_early;
  wire                                       c3_write;
  wire                                       c3_cancel;

  assign c3_bind_early = !(c3_trap_q || c3_partial_q || c3_filter_wait_q) &&
                         (c3_full_forward_q || c3_hit);
  assign c3_write      = c3_pass && (c3_trap_q || c3_bind_early);
  assign c3_cancel     = c2_walk_q && (c2_full_forward || c2_partial);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c4_valid_q   <= 1'b0;
      c4_thread_q  <= {TID_W{1'b0}};
      c4_rob_tag_q <= {ROB_TAG_W{1'b0}};
      c4_trap_q    <= 1'b0;
      c4_cause_q   <= {CAUSE_W{1'b0}};
      c4_cancel_q  <= 1'b0;
    end else begin
      c4_valid_q  <= c3_write;
      c4_cancel_q <= c3_cancel;
      if (c3_write) begin
        c4_thread_q  <= c3_thread_q;
        c4_rob_tag_q <= c3_rob_tag_q;
        c4_trap_q    <= c3_trap_q;
        c4_cause_q   <= c3_cause_q;
      end
    end
  end

  always @(posedge clk) begin
    if (c3_write) begin
      c4_data_q <= c3_trap_q ? {DATA_W{1'b0}} : c3_value;
    end
  end

  wire                                       c4_kill;

  assign c4_kill = flush_hit(alloc_flush_f1, alloc_flush_thread_f1, alloc_flush_rob_tag_f1,
                             c4_thread_q, c4_rob_tag_q);

  assign wb_valid   = c4_valid_q && !c4_kill && !c4_cancel_q;
  assign wb_thread  = c4_thread_q;
  assign wb_rob_tag = c4_rob_tag_q;
  assign wb_data    = c4_data_q;
  assign wb_trap    = c4_trap_q;
  assign wb_cause   = c4_cause_q;

  // ===========================================================================
  // Wait hint
  // ===========================================================================
  // No search flags a load whose store was searched before the load issued,
  // so without a hint such a load would wait on the filter in every instance.
  // The hint is raised only for a load that waits on the filter in this issue.
  reg                                        c4_wait_hint_q;
  reg  [LQ_IDX_W-1:0]                        c4_wait_idx_q;
  reg  [TID_W-1:0]                           c4_wait_thread_q;
  reg  [ROB_TAG_W-1:0]                       c4_wait_rob_tag_q;
  reg  [DIST_W-1:0]                          c4_wait_dist_q;
  wire                                       c3_wait_hint;
  wire                                       c4_wait_kill;

  assign c3_wait_hint = c3_pass && !c3_again_q && c3_wait_hint_q && !c3_trap_q && !c3_partial &&
                        c3_filter_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c4_wait_hint_q    <= 1'b0;
      c4_wait_idx_q     <= {LQ_IDX_W{1'b0}};
      c4_wait_thread_q  <= {TID_W{1'b0}};
      c4_wait_rob_tag_q <= {ROB_TAG_W{1'b0}};
      c4_wait_dist_q    <= {DIST_W{1'b0}};
    end else begin
      c4_wait_hint_q <= c3_wait_hint;
      if (c3_wait_hint) begin
        c4_wait_idx_q     <= c3_idx_q;
        c4_wait_thread_q  <= c3_thread_q;
        c4_wait_rob_tag_q <= c3_rob_tag_q;
        c4_wait_dist_q    <= c3_wait_dist_q;
      end
    end
  end

  assign c4_wait_kill = flush_hit(alloc_flush_f1, alloc_flush_thread_f1, alloc_flush_rob_tag_f1,
                                  c4_wait_thread_q, c4_wait_rob_tag_q);

  assign ldp_wait_hint_valid_c4  = c4_wait_hint_q && !c4_wait_kill;
  assign ldp_wait_hint_idx_c4    = c4_wait_idx_q;
  assign ldp_wait_hint_thread_c4 = c4_wait_thread_q;
  assign ldp_wait_hint_dist_c4   = c4_wait_dist_q;

endmodule
