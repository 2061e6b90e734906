// =============================================================================
// nas_sq_operand_cov.sv : store trap causes and resolution flush
// =============================================================================

module nas_sq_operand_cov (
    clk,
    rst_n,
    a2_match,
    a2_misaligned,
    a2_fault_q,
    rsearch_valid_q,
    rsearch_killed
);

  input logic clk;
  input logic rst_n;
  input logic a2_match;
  input logic a2_misaligned;
  input logic a2_fault_q;
  input logic rsearch_valid_q;
  input logic rsearch_killed;

  c_trap_st_both : cover property (@(posedge clk) disable iff (!rst_n)
      a2_match && a2_misaligned && a2_fault_q);

  // the store itself is flushed in the cycle of its resolution search
  c_flush_drops_res_search : cover property (@(posedge clk) disable iff (!rst_n)
      rsearch_valid_q && rsearch_killed);

endmodule

bind nas_sq_operand nas_sq_operand_cov u_cov (.*);
