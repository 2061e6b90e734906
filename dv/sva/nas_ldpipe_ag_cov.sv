// =============================================================================
// nas_ldpipe_ag_cov.sv : flushes and traps of the address stages
// =============================================================================

module nas_ldpipe_ag_cov (
    clk,
    rst_n,
    ldop_valid,
    amo_lq_lr,
    ldp_ag_wr_a2,
    a0_entry_match,
    a0_kill,
    a1_valid_q,
    a1_kill,
    a2_valid_q,
    a2_entry_match,
    a2_kill,
    a2_idx_q,
    a2_misaligned,
    a2_fault_q
);

`include "nas_params.vh"

  input logic                    clk;
  input logic                    rst_n;
  input logic                    ldop_valid;
  input logic [LQ_ENTRIES-1:0]   amo_lq_lr;
  input logic                    ldp_ag_wr_a2;
  input logic                    a0_entry_match;
  input logic                    a0_kill;
  input logic                    a1_valid_q;
  input logic                    a1_kill;
  input logic                    a2_valid_q;
  input logic                    a2_entry_match;
  input logic                    a2_kill;
  input logic [LQ_IDX_W-1:0]     a2_idx_q;
  input logic                    a2_misaligned;
  input logic                    a2_fault_q;

  // Both pipes bind this checker, and each point counts the two together.

  // ===========================================================================
  // Flush in each stage
  // ===========================================================================
  c_flush_a0 : cover property (@(posedge clk) disable iff (!rst_n)
      ldop_valid && a0_entry_match && a0_kill);
  c_flush_a1 : cover property (@(posedge clk) disable iff (!rst_n) a1_valid_q && a1_kill);
  c_flush_a2 : cover property (@(posedge clk) disable iff (!rst_n)
      a2_valid_q && a2_entry_match && a2_kill);

  // ===========================================================================
  // Address traps
  // ===========================================================================
  logic lr;

  assign lr = amo_lq_lr[a2_idx_q];

  c_trap_ld_misalign : cover property (@(posedge clk) disable iff (!rst_n)
      ldp_ag_wr_a2 && !lr && a2_misaligned && !a2_fault_q);
  c_trap_ld_fault : cover property (@(posedge clk) disable iff (!rst_n)
      ldp_ag_wr_a2 && !lr && !a2_misaligned && a2_fault_q);
  c_trap_ld_both : cover property (@(posedge clk) disable iff (!rst_n)
      ldp_ag_wr_a2 && !lr && a2_misaligned && a2_fault_q);
  c_trap_lr_misalign : cover property (@(posedge clk) disable iff (!rst_n)
      ldp_ag_wr_a2 && lr && a2_misaligned);
  c_trap_lr_fault : cover property (@(posedge clk) disable iff (!rst_n)
      ldp_ag_wr_a2 && lr && !a2_misaligned && a2_fault_q);

endmodule

bind nas_ldpipe_ag nas_ldpipe_ag_cov u_cov (.*);
