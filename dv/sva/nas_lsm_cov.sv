// =============================================================================
// nas_lsm_cov.sv : walk skips of the scheduling matrix
// =============================================================================

module nas_lsm_cov (
    clk,
    rst_n,
    skip_q,
    matrix_q,
    column_keep,
    lq_issue_ok,
    amo_load_hold,
    amo_sel_block
);

`include "nas_params.vh"

  input logic                             clk;
  input logic                             rst_n;
  input logic [LD_PIPES-1:0]              skip_q;
  input logic [LQ_ENTRIES*SQ_ENTRIES-1:0] matrix_q;
  input logic [SQ_ENTRIES-1:0]            column_keep;
  input logic [LQ_ENTRIES-1:0]            lq_issue_ok;
  input logic [LQ_ENTRIES-1:0]            amo_load_hold;
  input logic [LD_PIPES-1:0]              amo_sel_block;

  // ===========================================================================
  // Ready but for the skip
  // ===========================================================================
  // A skip cycle is free when no load of the pipe would have been ready in
  // it, and taken when the skip holds back a ready load.
  logic [LD_PIPES-1:0] held_back;

  always_comb begin
    held_back = '0;
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      if (lq_issue_ok[e] && !amo_load_hold[e] && !amo_sel_block[e%LD_PIPES] &&
          !(|(matrix_q[e*SQ_ENTRIES+:SQ_ENTRIES] & column_keep))) begin
        held_back[e%LD_PIPES] = 1'b1;
      end
    end
  end

  c_walk_skip_free_p0 : cover property (@(posedge clk) disable iff (!rst_n)
      skip_q[0] && !held_back[0]);
  c_walk_skip_free_p1 : cover property (@(posedge clk) disable iff (!rst_n)
      skip_q[1] && !held_back[1]);
  c_walk_skip_taken_p0 : cover property (@(posedge clk) disable iff (!rst_n)
      skip_q[0] && held_back[0]);
  c_walk_skip_taken_p1 : cover property (@(posedge clk) disable iff (!rst_n)
      skip_q[1] && held_back[1]);

endmodule

bind nas_lsm nas_lsm_cov u_cov (.*);
