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
    c2_filter_exempt,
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
    c4_kill
);

`include "nas_params.vh"
`include "nas_defs.vh"

  input logic                    clk;
  input logic                    rst_n;
  input logic                    c1_live;
  input logic                    c2_valid_q;
  input logic                    c2_walk_q;
  input logic                    c2_kill;
  input logic                    c2_pass;
  input logic                    c2_first;
  input logic [SQ_ENTRIES-1:0]   c2_fp1_q;
  input logic                    c2_store_done;
  input logic                    c2_word_match;
  input logic                    c2_overlap;
  input logic                    c2_walk_go;
  input logic                    c2_partial;
  input logic                    c2_full_forward;
  input logic                    c2_trap_q;
  input logic                    c2_filter_hit;
  input logic [FILTER_CNT_W-1:0] c2_filter_count;
  input logic                    c2_filter_exempt;
  input logic                    c2_stores_left;
  input logic                    sq_fp_searched_c2;
  input logic                    amo_fp_atomic_c2;
  input logic                    c3_valid_q;
  input logic                    c3_again_q;
  input logic                    c3_kill;
  input logic                    c3_filter_wait_q;
  input logic                    ldp_res_valid_c3;
  input logic [RES_KIND_W-1:0]   ldp_res_kind_c3;
  input logic                    c4_valid_q;
  input logic                    c4_cancel_q;
  input logic                    c4_kill;

  // Both pipes bind this checker, and each point counts the two together.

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
      c2_walk_q && c2_pass && c3_filter_wait_q && !c2_filter_exempt);
  c_filter_exempt_unsearched : cover property (@(posedge clk) disable iff (!rst_n)
      filter_case && c2_full_forward && !sq_fp_searched_c2);
  c_filter_exempt_count_one : cover property (@(posedge clk) disable iff (!rst_n)
      filter_case && c2_full_forward && sq_fp_searched_c2 && (c2_filter_count == 1));
  c_filter_no_exempt_count_two : cover property (@(posedge clk) disable iff (!rst_n)
      filter_case && c2_full_forward && sq_fp_searched_c2 && (c2_filter_count > 1));
  c_filter_exempt_fp1 : cover property (@(posedge clk) disable iff (!rst_n)
      c2_walk_q && c2_pass && c3_filter_wait_q && c2_filter_exempt);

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

bind nas_ldpipe nas_ldpipe_cov u_cov (.*);
