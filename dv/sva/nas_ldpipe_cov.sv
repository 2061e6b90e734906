// =============================================================================
// nas_ldpipe_cov.sv : load pipe walks, waits, flushes and traps
// =============================================================================

module nas_ldpipe_cov (
    clk,
    rst_n,
    c1_live,
    c2_valid_q,
    c2_walk_q,
    c2_kill,
    c2_pass,
    c2_first,
    c2_fp1_q,
    c2_store_done,
    c2_word_match,
    c2_overlap,
    c2_walk_go,
    c2_partial,
    c2_full_forward,
    c2_trap_q,
    c2_filter_hit,
    c2_filter_count,
    c2_stores_left,
    sq_fp_searched_c2,
    amo_fp_atomic_c2,
    c3_valid_q,
    c3_again_q,
    c3_kill,
    c3_filter_wait_q,
    ldp_res_valid_c3,
    ldp_res_kind_c3,
    c4_valid_q,
    c4_cancel_q,
    c4_kill,
    sq_sit_valid_c2,
    sq_sit_tag_c2,
    sq_sit_mask_c2,
    sq_sit_ptag_c2,
    c2_store_tail_q,
    c2_mask_q,
    c2_ptag_q,
    c2_way_is_fp,
    c2_way_writes,
    c2_way_fwd,
    c2_way_exempt,
    c2_bucket_exempt,
    c2_none_between,
    c2_hint_any,
    c2_cand_pick,
    c2_wait_named,
    c2_wait_held,
    c3_filter_wait,
    c3_pass,
    c3_trap_q,
    c3_partial,
    ldp_wait_hint_valid_c4
);

  parameter integer PIPE_ID = 0;

`include "nas_params.vh"
`include "nas_defs.vh"

  input logic                               clk;
  input logic                               rst_n;
  input logic                               c1_live;
  input logic                               c2_valid_q;
  input logic                               c2_walk_q;
  input logic                               c2_kill;
  input logic                               c2_pass;
  input logic                               c2_first;
  input logic [SQ_ENTRIES-1:0]              c2_fp1_q;
  input logic                               c2_store_done;
  input logic                               c2_word_match;
  input logic                               c2_overlap;
  input logic                               c2_walk_go;
  input logic                               c2_partial;
  input logic                               c2_full_forward;
  input logic                               c2_trap_q;
  input logic                               c2_filter_hit;
  input logic [FILTER_CNT_W-1:0]            c2_filter_count;
  input logic                               c2_stores_left;
  input logic                               sq_fp_searched_c2;
  input logic                               amo_fp_atomic_c2;
  input logic                               c3_valid_q;
  input logic                               c3_again_q;
  input logic                               c3_kill;
  input logic                               c3_filter_wait_q;
  input logic                               ldp_res_valid_c3;
  input logic [RES_KIND_W-1:0]              ldp_res_kind_c3;
  input logic                               c4_valid_q;
  input logic                               c4_cancel_q;
  input logic                               c4_kill;
  input logic [SIT_WAYS-1:0]                sq_sit_valid_c2;
  input logic [SIT_WAYS*TAG_W-1:0]          sq_sit_tag_c2;
  input logic [SIT_WAYS*MASK_W-1:0]         sq_sit_mask_c2;
  input logic [SIT_WAYS*SIT_PTAG_W-1:0]     sq_sit_ptag_c2;
  input logic [TAG_W-1:0]                   c2_store_tail_q;
  input logic [MASK_W-1:0]                  c2_mask_q;
  input logic [SIT_PTAG_W-1:0]              c2_ptag_q;
  input logic [SIT_WAYS-1:0]                c2_way_is_fp;
  input logic [SIT_WAYS-1:0]                c2_way_writes;
  input logic [SIT_WAYS-1:0]                c2_way_fwd;
  input logic                               c2_way_exempt;
  input logic                               c2_bucket_exempt;
  input logic                               c2_none_between;
  input logic                               c2_hint_any;
  input logic [SIT_WAYS-1:0]                c2_cand_pick;
  input logic                               c2_wait_named;
  input logic                               c2_wait_held;
  input logic                               c3_filter_wait;
  input logic                               c3_pass;
  input logic                               c3_trap_q;
  input logic                               c3_partial;
  input logic                               ldp_wait_hint_valid_c4;

  `include "nas_age_fn.vh"

  // Both pipes bind this checker, and each point counts the two together,
  // except the points that name a pipe.

  // ===========================================================================
  // Forwarding walk
  // ===========================================================================
  // A load would walk when its FP store is done and misses its bytes. The
  // walk needs c1 empty, which the matrix skip gives, so a walk wanted with
  // c1 busy should never be hit.
  logic walk_wanted;

  assign walk_wanted = c2_first && (|c2_fp1_q) && c2_store_done && (!c2_word_match || !c2_overlap);

  c_walk_free_slot : cover property (@(posedge clk) disable iff (!rst_n)
      walk_wanted && !c1_live && c2_walk_go);
  c_walk_slot_taken : cover property (@(posedge clk) disable iff (!rst_n)
      walk_wanted && c1_live);
  c_walk_fp1_no_match : cover property (@(posedge clk) disable iff (!rst_n)
      c2_walk_q && c2_pass && !c2_full_forward && !c2_partial);

  // ===========================================================================
  // Store waits
  // ===========================================================================
  c_partial_wait_fp : cover property (@(posedge clk) disable iff (!rst_n)
      c2_first && c2_partial);
  c_partial_wait_fp1 : cover property (@(posedge clk) disable iff (!rst_n)
      c2_walk_q && c2_pass && c2_partial);
  c_fp_atomic_no_forward : cover property (@(posedge clk) disable iff (!rst_n)
      c2_first && amo_fp_atomic_c2 && c2_store_done && c2_word_match && c2_overlap);

  // ===========================================================================
  // Searched-store filter
  // ===========================================================================
  logic filter_case;

  assign filter_case = c2_first && !c2_walk_go && !c2_trap_q && c2_filter_hit && c2_stores_left;

  c_filter_wait : cover property (@(posedge clk) disable iff (!rst_n)
      ldp_res_valid_c3 && (ldp_res_kind_c3 == RES_WAIT_DRAIN));
  c_filter_wait_after_walk : cover property (@(posedge clk) disable iff (!rst_n)
      c2_walk_q && c2_pass && c3_filter_wait);
  c_filter_exempt_unsearched : cover property (@(posedge clk) disable iff (!rst_n)
      filter_case && c2_full_forward && !sq_fp_searched_c2);
  c_filter_exempt_count_one : cover property (@(posedge clk) disable iff (!rst_n)
      filter_case && c2_full_forward && sq_fp_searched_c2 && (c2_filter_count == 1));
  c_filter_no_exempt_count_two : cover property (@(posedge clk) disable iff (!rst_n)
      filter_case && c2_full_forward && sq_fp_searched_c2 && (c2_filter_count > 1));
  c_filter_exempt_fp1 : cover property (@(posedge clk) disable iff (!rst_n)
      c2_walk_q && c2_pass && c3_filter_wait_q && !c3_filter_wait);

  // ===========================================================================
  // Second candidate by address and the way exemption
  // ===========================================================================
  // Way positions are counted up to four, so a table of fewer ways leaves
  // the upper points unhit.
  localparam COUNTED_WAYS = 4;

  logic                    cand_taken;
  logic [COUNTED_WAYS-1:0] cand_way;
  logic [LD_PIPES-1:0]     on_pipe;

  assign cand_taken = c2_first && c2_walk_go && c2_hint_any;
  assign on_pipe    = LD_PIPES'(1) << PIPE_ID;

  always_comb begin
    cand_way = '0;
    for (int w = 0; w < SIT_WAYS && w < COUNTED_WAYS; w++) cand_way[w] = cand_taken && c2_cand_pick[w];
  end

  c_hint_way0_p0 : cover property (@(posedge clk) disable iff (!rst_n) on_pipe[0] && cand_way[0]);
  c_hint_way1_p0 : cover property (@(posedge clk) disable iff (!rst_n) on_pipe[0] && cand_way[1]);
  c_hint_way2_p0 : cover property (@(posedge clk) disable iff (!rst_n) on_pipe[0] && cand_way[2]);
  c_hint_way3_p0 : cover property (@(posedge clk) disable iff (!rst_n) on_pipe[0] && cand_way[3]);
  c_hint_way0_p1 : cover property (@(posedge clk) disable iff (!rst_n) on_pipe[1] && cand_way[0]);
  c_hint_way1_p1 : cover property (@(posedge clk) disable iff (!rst_n) on_pipe[1] && cand_way[1]);
  c_hint_way2_p1 : cover property (@(posedge clk) disable iff (!rst_n) on_pipe[1] && cand_way[2]);
  c_hint_way3_p1 : cover property (@(posedge clk) disable iff (!rst_n) on_pipe[1] && cand_way[3]);

  // A way that would write the load's bytes but for its partial tag, at the
  // first compare of a load with a walk slot
  logic [SIT_WAYS-1:0] way_other_word;

  always_comb begin
    for (int w = 0; w < SIT_WAYS; w++) begin
      way_other_word[w] = sq_sit_valid_c2[w] && !c2_way_is_fp[w] &&
                          tag_older(sq_sit_tag_c2[w*TAG_W+:TAG_W], c2_store_tail_q) &&
                          ((sq_sit_mask_c2[w*MASK_W+:MASK_W] & c2_mask_q) != '0) &&
                          (sq_sit_ptag_c2[w*SIT_PTAG_W+:SIT_PTAG_W] != c2_ptag_q);
    end
  end

  c_hint_ptag_ruled_out : cover property (@(posedge clk) disable iff (!rst_n)
      c2_first && (|c2_fp1_q) && (way_other_word != '0));

  // An exemption of a forwarding store that is a way, with a younger way of
  // the load's word between it and the load that writes none of its bytes
  logic way_between_other_bytes;

  always_comb begin
    logic below;
    below                   = 1'b0;
    way_between_other_bytes = 1'b0;
    for (int w = 0; w < SIT_WAYS; w++) begin
      if (c2_way_fwd[w] && below) way_between_other_bytes = 1'b1;
      below = below || (sq_sit_valid_c2[w] && !c2_way_writes[w] &&
                        tag_older(sq_sit_tag_c2[w*TAG_W+:TAG_W], c2_store_tail_q) &&
                        (sq_sit_ptag_c2[w*SIT_PTAG_W+:SIT_PTAG_W] == c2_ptag_q));
    end
  end

  c_filter_exempt_way : cover property (@(posedge clk) disable iff (!rst_n)
      c2_pass && !c2_walk_go && c2_filter_hit && c2_stores_left && c2_full_forward &&
      sq_fp_searched_c2 && !c2_none_between && (c2_filter_count > 1) && c2_way_exempt);
  c_filter_exempt_way_between : cover property (@(posedge clk) disable iff (!rst_n)
      c2_pass && !c2_walk_go && c2_filter_hit && c2_stores_left && c2_full_forward &&
      c2_way_exempt && way_between_other_bytes);

  // A load that takes no bytes from a store, exempt because no way of its
  // bucket writes its bytes
  c_filter_exempt_bucket : cover property (@(posedge clk) disable iff (!rst_n)
      c2_first && !c2_trap_q && c2_filter_hit && c2_stores_left && !c2_full_forward &&
      c2_bucket_exempt);

  // ===========================================================================
  // Wait hint
  // ===========================================================================
  // The way named at the first compare is held to the filter wait at c3.
  logic wait_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_held_q <= 1'b0;
    end else if (c2_first) begin
      wait_held_q <= c2_wait_named && c2_wait_held;
    end
  end

  c_wait_hint_raised : cover property (@(posedge clk) disable iff (!rst_n) ldp_wait_hint_valid_c4);
  c_wait_hint_held_fp : cover property (@(posedge clk) disable iff (!rst_n)
      c3_pass && !c3_again_q && !c3_trap_q && !c3_partial && c3_filter_wait && wait_held_q);

  // ===========================================================================
  // Flush in each stage
  // ===========================================================================
  // The LQ read drops an entry killed in c1, so a flush in c1 is counted at
  // the top, from the grant.
  c_flush_c2 : cover property (@(posedge clk) disable iff (!rst_n) c2_valid_q && c2_kill);
  c_flush_c2_walk : cover property (@(posedge clk) disable iff (!rst_n) c2_walk_q && c2_kill);
  c_flush_c3 : cover property (@(posedge clk) disable iff (!rst_n)
      c3_valid_q && !c3_again_q && c3_kill);
  c_flush_c3_again : cover property (@(posedge clk) disable iff (!rst_n)
      c3_valid_q && c3_again_q && c3_kill);
  c_flush_c4 : cover property (@(posedge clk) disable iff (!rst_n)
      c4_valid_q && !c4_cancel_q && c4_kill);

endmodule

bind nas_ldpipe nas_ldpipe_cov #(.PIPE_ID(PIPE_ID)) u_cov (.*);
