// =============================================================================
// nas_ldpipe_sva.sv : load pipe assertions
// =============================================================================

module nas_ldpipe_sva (
    clk,
    rst_n,
    alloc_flush_f1,
    alloc_flush_thread_f1,
    alloc_flush_rob_tag_f1,
    lq_rd_valid_c1,
    lq_rd_idx_c1,
    lq_rd_thread_c1,
    lq_rd_rob_tag_c1,
    lq_rd_addr_c1,
    lq_rd_mask_c1,
    lq_rd_size_c1,
    lq_rd_fp_c1,
    lq_rd_fp1_c1,
    lq_rd_trap_c1,
    l1ld_resp_valid,
    l1ld_resp_status,
    l1ld_req_valid,
    l1ld_req_addr,
    l1ld_req_thread,
    l1ld_req_lock,
    ldp_filt_rd_c1,
    ldp_fp_c2,
    ldp_fwd_valid_c2,
    ldp_fwd_idx_c2,
    ldp_fwd_hit_c2,
    ldp_res_valid_c3,
    ldp_res_idx_c3,
    ldp_res_kind_c3,
    wb_valid,
    wb_thread,
    wb_rob_tag,
    wb_data,
    wb_trap,
    ldp_sq_cmp_event,
    ldp_fwd_event,
    ldp_walk_event,
    ldp_hint_event,
    sq_sit_valid_c2,
    sq_sit_idx_c2,
    sq_sit_tag_c2,
    sq_sit_mask_c2,
    sq_sit_ptag_c2,
    sq_fp_tag_c2,
    c2_word_q,
    c2_mask_q,
    c2_fp_q,
    c2_store_tail_q,
    c2_hint_q,
    c2_hint_any,
    c2_hint_tag_q,
    c2_thread_q,
    amo_thread_atomic,
    c2_rob_tag_q,
    c3_thread_q,
    c3_rob_tag_q,
    c1_live,
    c2_valid_q,
    c2_fp1_q,
    c2_walk_go,
    c2_walk_fp,
    c2_walk_q,
    c2_first,
    c2_pass,
    c2_way_exempt,
    c2_wait_named,
    c2_wait_raise,
    c2_wait_dist,
    c3_wait_hint_q,
    ldp_wait_hint_valid_c4,
    ldp_wait_hint_idx_c4,
    ldp_wait_hint_thread_c4,
    ldp_wait_hint_dist_c4,
    c2_full_forward,
    c2_partial,
    c2_waits,
    c3_again_q,
    c3_walk_forward,
    c4_cancel_q
);

  parameter integer PIPE_ID = 0;

`include "nas_params.vh"
`include "nas_defs.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  logic                                clk;
  input  logic                                rst_n;
  input  logic                                alloc_flush_f1;
  input  logic [TID_W-1:0]                    alloc_flush_thread_f1;
  input  logic [ROB_TAG_W-1:0]                alloc_flush_rob_tag_f1;
  input  logic                                lq_rd_valid_c1;
  input  logic [LQ_IDX_W-1:0]                 lq_rd_idx_c1;
  input  logic [TID_W-1:0]                    lq_rd_thread_c1;
  input  logic [ROB_TAG_W-1:0]                lq_rd_rob_tag_c1;
  input  logic [PA_W-1:0]                     lq_rd_addr_c1;
  input  logic [MASK_W-1:0]                   lq_rd_mask_c1;
  input  logic [SIZE_W-1:0]                   lq_rd_size_c1;
  input  logic [SQ_ENTRIES-1:0]               lq_rd_fp_c1;
  input  logic [SQ_ENTRIES-1:0]               lq_rd_fp1_c1;
  input  logic                                lq_rd_trap_c1;
  input  logic                                l1ld_resp_valid;
  input  logic [L1_STATUS_W-1:0]              l1ld_resp_status;
  input  logic                                l1ld_req_valid;
  input  logic [PA_W-1:0]                     l1ld_req_addr;
  input  logic [TID_W-1:0]                    l1ld_req_thread;
  input  logic                                l1ld_req_lock;
  input  logic                                ldp_filt_rd_c1;
  input  logic [SQ_ENTRIES-1:0]               ldp_fp_c2;
  input  logic                                ldp_fwd_valid_c2;
  input  logic [LQ_IDX_W-1:0]                 ldp_fwd_idx_c2;
  input  logic                                ldp_fwd_hit_c2;
  input  logic                                ldp_res_valid_c3;
  input  logic [LQ_IDX_W-1:0]                 ldp_res_idx_c3;
  input  logic [RES_KIND_W-1:0]               ldp_res_kind_c3;
  input  logic                                wb_valid;
  input  logic [TID_W-1:0]                    wb_thread;
  input  logic [ROB_TAG_W-1:0]                wb_rob_tag;
  input  logic [DATA_W-1:0]                   wb_data;
  input  logic                                wb_trap;
  input  logic                                ldp_sq_cmp_event;
  input  logic                                ldp_fwd_event;
  input  logic                                ldp_walk_event;
  input  logic                                ldp_hint_event;
  input  logic [SIT_WAYS-1:0]                 sq_sit_valid_c2;
  input  logic [SIT_WAYS*SQ_IDX_W-1:0]        sq_sit_idx_c2;
  input  logic [SIT_WAYS*TAG_W-1:0]           sq_sit_tag_c2;
  input  logic [SIT_WAYS*MASK_W-1:0]          sq_sit_mask_c2;
  input  logic [SIT_WAYS*SIT_PTAG_W-1:0]      sq_sit_ptag_c2;
  input  logic [TAG_W-1:0]                    sq_fp_tag_c2;
  input  logic [WORD_ADDR_W-1:0]              c2_word_q;
  input  logic [MASK_W-1:0]                   c2_mask_q;
  input  logic [SQ_ENTRIES-1:0]               c2_fp_q;
  input  logic [TAG_W-1:0]                    c2_store_tail_q;
  input  logic                                c2_hint_q;
  input  logic                                c2_hint_any;
  input  logic [TAG_W-1:0]                    c2_hint_tag_q;
  input  logic [TID_W-1:0]                    c2_thread_q;
  input  logic [NAS_THREADS-1:0]              amo_thread_atomic;
  input  logic [ROB_TAG_W-1:0]                c2_rob_tag_q;
  input  logic [TID_W-1:0]                    c3_thread_q;
  input  logic [ROB_TAG_W-1:0]                c3_rob_tag_q;
  input  logic                                c1_live;
  input  logic                                c2_valid_q;
  input  logic [SQ_ENTRIES-1:0]               c2_fp1_q;
  input  logic                                c2_walk_go;
  input  logic [SQ_ENTRIES-1:0]               c2_walk_fp;
  input  logic                                c2_walk_q;
  input  logic                                c2_first;
  input  logic                                c2_pass;
  input  logic                                c2_way_exempt;
  input  logic                                c2_wait_named;
  input  logic                                c2_wait_raise;
  input  logic [DIST_W-1:0]                   c2_wait_dist;
  input  logic                                c3_wait_hint_q;
  input  logic                                ldp_wait_hint_valid_c4;
  input  logic [LQ_IDX_W-1:0]                 ldp_wait_hint_idx_c4;
  input  logic [TID_W-1:0]                    ldp_wait_hint_thread_c4;
  input  logic [DIST_W-1:0]                   ldp_wait_hint_dist_c4;
  input  logic                                c2_full_forward;
  input  logic                                c2_partial;
  input  logic                                c2_waits;
  input  logic                                c3_again_q;
  input  logic                                c3_walk_forward;
  input  logic                                c4_cancel_q;

  // ---------------------------------------------------------------------------
  // Flush reference
  // ---------------------------------------------------------------------------
  function automatic logic killed(input logic [TID_W-1:0] thread,
                                  input logic [ROB_TAG_W-1:0] rob_tag);
    logic [ROB_TAG_W-1:0] diff;
    diff = rob_tag - $sampled(alloc_flush_rob_tag_f1);
    return $sampled(alloc_flush_f1) && (thread == $sampled(alloc_flush_thread_f1)) &&
           !diff[ROB_TAG_W-1];
  endfunction

  function automatic logic tag_older(input logic [TAG_W-1:0] tag_a, input logic [TAG_W-1:0] tag_b);
    logic [TAG_W-1:0] diff;
    diff = tag_a - tag_b;
    return diff[TAG_W-1];
  endfunction

  logic res_writes;
  assign res_writes = ldp_res_valid_c3 &&
                      ((ldp_res_kind_c3 == RES_BOUND) || (ldp_res_kind_c3 == RES_TRAP));

  // ---------------------------------------------------------------------------
  // Single SQ comparison
  // ---------------------------------------------------------------------------
  a_fp_onehot0 :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ldp_fp_c2));

  a_cmp_event :
  assert property (@(posedge clk) disable iff (!rst_n) ldp_sq_cmp_event == (ldp_fp_c2 != '0));

  // the FP of the load read in c1, or the second store of a walking load:
  // FP1, or the table's candidate
  a_fp_from_c1 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_fp_c2 != '0 |->
                   ($past(l1ld_req_valid) && ldp_fp_c2 == $past(lq_rd_fp_c1)) ||
                   ($past(c2_walk_go) && !$past(c2_hint_any) && ldp_fp_c2 == $past(c2_fp1_q)) ||
                   ($past(c2_walk_go) && $past(c2_hint_any) && c2_hint_q));

  a_lq_fp_onehot0 :
  assert property (@(posedge clk) disable iff (!rst_n) lq_rd_valid_c1 |-> $onehot0(lq_rd_fp_c1));

  // FP1 is a second, distinct entry and needs an FP
  a_lq_fp1 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lq_rd_valid_c1 |-> $onehot0(lq_rd_fp1_c1) &&
                                      (lq_rd_fp1_c1 & lq_rd_fp_c1) == '0 &&
                                      (lq_rd_fp1_c1 == '0 || lq_rd_fp_c1 != '0));

  // ---------------------------------------------------------------------------
  // Forwarding walk
  // ---------------------------------------------------------------------------
  // The matrix selects nothing for the pipe in the cycle after a load with an
  // FP1, so its c1 is empty one cycle later.
  a_walk_slot_skipped :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lq_rd_valid_c1 && (lq_rd_fp1_c1 != '0) |=> !lq_rd_valid_c1);

  a_walk_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) c2_walk_go |-> !c1_live);

  a_walk_event :
  assert property (@(posedge clk) disable iff (!rst_n) ldp_walk_event == c2_walk_q);

  a_walk_one_cmp :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_walk_event |-> ldp_sq_cmp_event && !c2_valid_q);

  a_walk_after_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c2_walk_q |-> $past(c2_walk_go) && !$past(c2_walk_q));

  a_walk_again :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c3_again_q |-> $past(c3_walk_forward) && $past(c2_walk_q && c2_full_forward));

  a_walk_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c4_cancel_q |-> $past(c2_walk_q && (c2_full_forward || c2_partial)));

  // ---------------------------------------------------------------------------
  // Table ways by their stored tags
  // ---------------------------------------------------------------------------
  // The references below age the ways by their tags, not by their positions,
  // so they do not rest on the way order that the pipe relies on.
  logic [SIT_PTAG_W-1:0]  load_ptag;
  logic [SIT_WAYS-1:0]    way_writes;
  logic [SIT_WAYS-1:0]    way_at_fp;
  logic [SIT_WAYS-1:0]    way_at_fp1;
  logic [SIT_WAYS-1:0]    way_at_first_fp;
  logic [SIT_WAYS-1:0]    way_at_decider;
  logic [SQ_ENTRIES-1:0]  fp_past_q;
  logic [SQ_ENTRIES-1:0]  decider;
  logic                   ways_ordered;

  wire unused_word;
  assign unused_word = ^c2_word_q[SIT_PTAG_LSB-1:0];

  always_ff @(posedge clk) fp_past_q <= c2_fp_q;

  function automatic logic [TAG_W-1:0] way_tag(input int way);
    return sq_sit_tag_c2[way*TAG_W+:TAG_W];
  endfunction

  function automatic logic [SQ_IDX_W-1:0] way_idx(input int way);
    return sq_sit_idx_c2[way*SQ_IDX_W+:SQ_IDX_W];
  endfunction

  function automatic logic names(input logic [SQ_ENTRIES-1:0] onehot, input int way);
    return (int'(way_idx(way)) < SQ_ENTRIES) && onehot[way_idx(way)];
  endfunction

  // the store that decides a load's compare: FP, or the second store of a walk
  assign decider = c2_walk_go ? c2_walk_fp : c2_fp_q;

  always_comb begin
    // the word address from bit 5 up, folded in three slices
    load_ptag    = c2_word_q[20:5] ^ c2_word_q[36:21] ^ c2_word_q[52:37];
    ways_ordered = 1'b1;
    for (int w = 0; w < SIT_WAYS; w++) begin
      way_writes[w]      = sq_sit_valid_c2[w] && tag_older(way_tag(w), c2_store_tail_q) &&
                           (sq_sit_ptag_c2[w*SIT_PTAG_W+:SIT_PTAG_W] == load_ptag) &&
                           ((sq_sit_mask_c2[w*MASK_W+:MASK_W] & c2_mask_q) != '0);
      way_at_fp[w]       = names(c2_fp_q, w);
      way_at_fp1[w]      = names(c2_fp1_q, w);
      way_at_first_fp[w] = names(fp_past_q, w);
      way_at_decider[w]  = names(decider, w);
      for (int v = w + 1; v < SIT_WAYS; v++) begin
        if (sq_sit_valid_c2[w] && sq_sit_valid_c2[v] && !tag_older(way_tag(v), way_tag(w))) begin
          ways_ordered = 1'b0;
        end
      end
    end
  end

  // youngest way of a set, by tag
  function automatic int youngest(input logic [SIT_WAYS-1:0] ways);
    int pick;
    pick = -1;
    for (int w = 0; w < SIT_WAYS; w++) begin
      if (ways[w] && (pick < 0 || tag_older(way_tag(pick), way_tag(w)))) pick = w;
    end
    return pick;
  endfunction

  // Of any two valid ways the lower position holds the younger store
  a_way_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (c2_valid_q || c2_walk_q) |-> ways_ordered);

  // ---------------------------------------------------------------------------
  // Second candidate by address
  // ---------------------------------------------------------------------------
  // The ways hold from the FP compare to the walk cycle, since the pipe reads
  // nothing in between, and the FP of the first cycle is the past c2_fp_q.
  // Functions that read the ways are called from procedural blocks only,
  // because an assertion does not sample what a function reads.
  int               hint_way;
  int               first_choice;
  logic [TAG_W-1:0] first_tag;

  always_comb begin
    first_choice = youngest(way_writes & ~way_at_first_fp);
    first_tag    = (first_choice >= 0) ? way_tag(first_choice) : '0;
    hint_way     = -1;
    for (int w = 0; w < SIT_WAYS; w++) begin
      if (sq_sit_valid_c2[w] && names(ldp_fp_c2, w) && way_tag(w) == c2_hint_tag_q) hint_way = w;
    end
  end

  a_hint_event :
  assert property (@(posedge clk) disable iff (!rst_n) ldp_hint_event == c2_hint_q);

  a_hint_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) c2_hint_q |-> c2_walk_q);

  // the candidate is a valid way of the load's bucket, older than the load,
  // not its FP store, with its partial tag and a byte of its mask, and the
  // compare reads the entry that way names
  a_hint_rules :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c2_hint_q |-> $onehot(ldp_fp_c2) && hint_way >= 0 &&
                                 way_writes[hint_way] && !way_at_first_fp[hint_way] &&
                                 tag_older(c2_hint_tag_q, c2_store_tail_q) &&
                                 (fp_past_q & ldp_fp_c2) == '0);

  // no younger way that meets the rules was passed over
  a_hint_youngest :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c2_hint_q |-> first_choice >= 0 && first_tag == c2_hint_tag_q);

  // a walk takes FP1 only when no way meets the rules
  a_hint_else_fp1 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c2_walk_q && !c2_hint_q |-> first_choice < 0);

  // ---------------------------------------------------------------------------
  // Exemption of a forwarding store that is a way
  // ---------------------------------------------------------------------------
  // The compared store is a way by SQ index and stored tag, no other way
  // younger than it and older than the load writes one of the load's bytes,
  // and the thread has no SC or AMO in the SQ.
  logic way_exempt_ref;

  always_comb begin
    way_exempt_ref = 1'b0;
    for (int f = 0; f < SIT_WAYS; f++) begin
      logic clear;
      clear = 1'b1;
      for (int w = 0; w < SIT_WAYS; w++) begin
        if (w != f && way_writes[w] && tag_older(way_tag(f), way_tag(w))) clear = 1'b0;
      end
      if (sq_sit_valid_c2[f] && way_at_fp[f] && way_tag(f) == sq_fp_tag_c2 && clear) begin
        way_exempt_ref = 1'b1;
      end
    end
  end

  a_way_exempt :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c2_pass |-> c2_way_exempt == (way_exempt_ref && !amo_thread_atomic[c2_thread_q]));

  // ---------------------------------------------------------------------------
  // Wait hint
  // ---------------------------------------------------------------------------
  // The youngest way that writes the load's bytes, other than the store whose
  // compare decides, is named. A hint is raised unless that way is the FP or
  // FP1 store.
  int                  wait_way;
  logic                wait_raise_ref;
  logic [DIST_W-1:0]   wait_dist_ref;
  logic [TAG_W-1:0]    tail_last;

  assign tail_last = c2_store_tail_q - 1'b1;

  always_comb begin
    wait_way       = youngest(way_writes & ~way_at_decider);
    wait_raise_ref = (wait_way >= 0) && !way_at_fp[wait_way] && !way_at_fp1[wait_way];
    wait_dist_ref  = (wait_way >= 0) ? DIST_W'(tail_last - way_tag(wait_way)) : '0;
  end

  a_wait_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c2_first |-> c2_wait_named == (wait_way >= 0) &&
                                c2_wait_raise == wait_raise_ref &&
                                (!wait_raise_ref || c2_wait_dist == wait_dist_ref));

  // raised at c4 for a load whose outcome at c3 is a filter wait
  a_wait_hint_source :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_wait_hint_valid_c4 |->
                   $past(ldp_res_valid_c3 && (ldp_res_kind_c3 == RES_WAIT_DRAIN) && c3_wait_hint_q) &&
                   $past(c2_first && c2_wait_raise, 2) &&
                   ldp_wait_hint_idx_c4 == $past(ldp_res_idx_c3) &&
                   ldp_wait_hint_thread_c4 == $past(c3_thread_q) &&
                   ldp_wait_hint_dist_c4 == $past(c2_wait_dist, 2));

  a_wait_hint_raised :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_res_valid_c3 && (ldp_res_kind_c3 == RES_WAIT_DRAIN) && c3_wait_hint_q |=>
                   ldp_wait_hint_valid_c4 || killed($past(c3_thread_q), $past(c3_rob_tag_q)));

  a_wait_hint_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_wait_hint_valid_c4 |-> !killed($past(c3_thread_q), $past(c3_rob_tag_q)));

  // ---------------------------------------------------------------------------
  // Grant parity of the pipe
  // ---------------------------------------------------------------------------
  a_grant_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lq_rd_valid_c1 |-> lq_rd_idx_c1[0] == PIPE_ID[0]);

  // ---------------------------------------------------------------------------
  // L1 load port
  // ---------------------------------------------------------------------------
  a_req_only_c1_no_trap :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1ld_req_valid |-> lq_rd_valid_c1 && !lq_rd_trap_c1);

  a_req_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1ld_req_valid |-> l1ld_req_addr[WORD_OFS_W-1:0] == '0 && !l1ld_req_lock &&
                                      l1ld_req_addr[PA_W-1:WORD_OFS_W] == lq_rd_addr_c1[PA_W-1:WORD_OFS_W] &&
                                      l1ld_req_thread == lq_rd_thread_c1);

  // Checks the LQ side: the read mask matches size and offset
  a_c1_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lq_rd_valid_c1 && !lq_rd_trap_c1 |->
                   lq_rd_mask_c1 == (MASK_W'((1 << (1 << lq_rd_size_c1)) - 1)
                                     << lq_rd_addr_c1[WORD_OFS_W-1:0]));

  a_filter_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) ldp_filt_rd_c1 == l1ld_req_valid);

  a_resp_after_req :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1ld_resp_valid |-> $past(l1ld_req_valid, 2));

  // Checks the L1 side of the port
  a_req_answered :
  assert property (@(posedge clk) disable iff (!rst_n) l1ld_req_valid |-> ##2 l1ld_resp_valid);

  a_resp_status :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1ld_resp_valid |-> l1ld_resp_status inside {LD_RESP_HIT, LD_RESP_MISS, LD_RESP_REPLAY});

  // ---------------------------------------------------------------------------
  // Stage order
  // ---------------------------------------------------------------------------
  // from the first compare, or from the FP1 compare of a walking load
  a_fwd_from_c1 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_fwd_valid_c2 |-> ($past(lq_rd_valid_c1) &&
                                         ldp_fwd_idx_c2 == $past(lq_rd_idx_c1)) ||
                                        ($past(c2_walk_go) && c2_walk_q));

  a_walk_report_withheld :
  assert property (@(posedge clk) disable iff (!rst_n) c2_walk_go |-> !ldp_fwd_valid_c2);

  a_walk_report :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c2_walk_q && !killed(c2_thread_q, c2_rob_tag_q) |-> ldp_fwd_valid_c2);

  a_fwd_hit_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ldp_fwd_hit_c2 |-> ldp_fwd_valid_c2);

  // A hit reported without a forward is an issue that waits at c3 for a
  // partial store.
  a_hit_forward_or_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_fwd_hit_c2 |-> c2_full_forward || c2_waits);

  a_wait_retries :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_fwd_valid_c2 && c2_waits && !c2_walk_q |=>
                   !ldp_res_valid_c3 || (ldp_res_kind_c3 == RES_WAIT_STORE));

  a_walk_wait_retries :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_fwd_valid_c2 && c2_waits && c2_walk_q |->
                   ldp_res_valid_c3 && (ldp_res_kind_c3 == RES_WAIT_STORE));

  a_res_from_c2 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_res_valid_c3 |-> ($past(ldp_fwd_valid_c2) &&
                                         ldp_res_idx_c3 == $past(ldp_fwd_idx_c2)) ||
                                        (c2_walk_q && ldp_fwd_valid_c2 &&
                                         ldp_res_idx_c3 == ldp_fwd_idx_c2));

  a_res_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_res_valid_c3 |-> ldp_res_kind_c3 inside
                   {RES_BOUND, RES_MISS, RES_REPLAY, RES_WAIT_STORE, RES_WAIT_DRAIN, RES_TRAP});

  a_fwd_event_binds :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_fwd_event |-> ldp_res_valid_c3 && ldp_res_kind_c3 == RES_BOUND);

  // ---------------------------------------------------------------------------
  // Writeback three cycles after c1
  // ---------------------------------------------------------------------------
  // four cycles after select, or five after a forward from FP1
  a_wb_after_bind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wb_valid |-> ($past(res_writes) &&
                                 $past(lq_rd_valid_c1, 3) &&
                                 wb_thread == $past(lq_rd_thread_c1, 3) &&
                                 wb_rob_tag == $past(lq_rd_rob_tag_c1, 3)) ||
                                ($past(res_writes, 2) && $past(c3_walk_forward, 2) &&
                                 $past(lq_rd_valid_c1, 4) &&
                                 wb_thread == $past(lq_rd_thread_c1, 4) &&
                                 wb_rob_tag == $past(lq_rd_rob_tag_c1, 4)));

  a_bind_then_wb :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_writes && !c3_walk_forward |=> wb_valid || killed(wb_thread, wb_rob_tag));

  a_walk_bind_then_wb :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_writes && c3_walk_forward |=> !wb_valid && c3_again_q);

  a_again_then_wb :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c3_again_q && !killed(c3_thread_q, c3_rob_tag_q) |=>
                   wb_valid || killed(wb_thread, wb_rob_tag));

  a_wb_trap_data :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid && wb_trap |-> wb_data == '0);

  // ---------------------------------------------------------------------------
  // Nothing names a flushed op from the flush cycle on
  // ---------------------------------------------------------------------------
  a_flush_req :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1ld_req_valid |-> !killed(lq_rd_thread_c1, lq_rd_rob_tag_c1));

  a_flush_fwd :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_fwd_valid_c2 |-> !killed(c2_thread_q, c2_rob_tag_q));

  a_flush_res :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_res_valid_c3 |-> !killed(c3_thread_q, c3_rob_tag_q));

  a_flush_wb :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> !killed(wb_thread, wb_rob_tag));

endmodule

bind nas_ldpipe nas_ldpipe_sva #(.PIPE_ID(PIPE_ID)) u_sva (.*);

// =============================================================================
// Address generation
// =============================================================================
// Bound into nas_ldpipe_ag, which holds the A0 to A2 stages. It shares this
// file with the pipe's checker so that every list reading one reads both,
// hence the lint waiver.
// verilator lint_off DECLFILENAME
module nas_ldpipe_ag_sva (
    clk,
    rst_n,
    ldop_valid,
    ldop_lq_idx,
    ldop_thread,
    ldop_rob_tag,
    lq_valid,
    lq_thread,
    lq_rob_tag,
    alloc_flush_f1,
    alloc_flush_thread_f1,
    alloc_flush_rob_tag_f1,
    ldp_ag_wr_a2,
    ldp_ag_idx_a2,
    ldp_ag_mask_a2,
    ldp_ag_trap_a2,
    a1_pass,
    a1_base_q,
    a1_imm_q,
    a2_addr_q,
    a2_fault_q,
    a2_thread_q,
    a2_rob_tag_q
);

`include "nas_params.vh"
`include "nas_defs.vh"

  input  logic                                clk;
  input  logic                                rst_n;
  input  logic                                alloc_flush_f1;
  input  logic [TID_W-1:0]                    alloc_flush_thread_f1;
  input  logic [ROB_TAG_W-1:0]                alloc_flush_rob_tag_f1;
  input  logic                                ldop_valid;
  input  logic [LQ_IDX_W-1:0]                 ldop_lq_idx;
  input  logic [TID_W-1:0]                    ldop_thread;
  input  logic [ROB_TAG_W-1:0]                ldop_rob_tag;
  input  logic [LQ_ENTRIES-1:0]               lq_valid;
  input  logic [LQ_ENTRIES*TID_W-1:0]         lq_thread;
  input  logic [LQ_ENTRIES*ROB_TAG_W-1:0]     lq_rob_tag;
  input  logic                                ldp_ag_wr_a2;
  input  logic [LQ_IDX_W-1:0]                 ldp_ag_idx_a2;
  input  logic [MASK_W-1:0]                   ldp_ag_mask_a2;
  input  logic                                ldp_ag_trap_a2;
  input  logic                                a1_pass;
  input  logic [VA_W-1:0]                     a1_base_q;
  input  logic [IMM_W-1:0]                    a1_imm_q;
  input  logic [PA_W-1:0]                     a2_addr_q;
  input  logic                                a2_fault_q;
  input  logic [TID_W-1:0]                    a2_thread_q;
  input  logic [ROB_TAG_W-1:0]                a2_rob_tag_q;

  // ---------------------------------------------------------------------------
  // Flush reference
  // ---------------------------------------------------------------------------
  function automatic logic killed(input logic [TID_W-1:0] thread,
                                  input logic [ROB_TAG_W-1:0] rob_tag);
    logic [ROB_TAG_W-1:0] diff;
    diff = rob_tag - $sampled(alloc_flush_rob_tag_f1);
    return $sampled(alloc_flush_f1) && (thread == $sampled(alloc_flush_thread_f1)) &&
           !diff[ROB_TAG_W-1];
  endfunction

  // ---------------------------------------------------------------------------
  // LQ address write
  // ---------------------------------------------------------------------------
  a_ag_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_ag_wr_a2 |-> lq_valid[ldp_ag_idx_a2] &&
                                    lq_thread[ldp_ag_idx_a2*TID_W+:TID_W] == a2_thread_q &&
                                    lq_rob_tag[ldp_ag_idx_a2*ROB_TAG_W+:ROB_TAG_W] == a2_rob_tag_q);

  a_ag_from_operand :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_ag_wr_a2 |-> $past(ldop_valid, 2) &&
                                    ldp_ag_idx_a2 == $past(ldop_lq_idx, 2) &&
                                    a2_thread_q == $past(ldop_thread, 2) &&
                                    a2_rob_tag_q == $past(ldop_rob_tag, 2));

  // the carry-select add against a plain 64-bit sum
  logic [VA_W-1:0] a1_sum;
  assign a1_sum = a1_base_q + {{(VA_W - IMM_W) {a1_imm_q[IMM_W-1]}}, a1_imm_q};

  a_ag_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
                   a1_pass |=> a2_addr_q == $past(a1_sum[PA_W-1:0]) &&
                               a2_fault_q == $past(|a1_sum[VA_W-1:PA_W]));

  a_ag_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_ag_wr_a2 |-> (ldp_ag_trap_a2 ? ldp_ag_mask_a2 == '0 :
                                     ($countones(ldp_ag_mask_a2) inside {1, 2, 4, 8})));

  a_flush_ag :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_ag_wr_a2 |-> !killed(a2_thread_q, a2_rob_tag_q));

endmodule

bind nas_ldpipe_ag nas_ldpipe_ag_sva u_sva (.*);
