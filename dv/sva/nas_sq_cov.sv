// =============================================================================
// nas_sq_cov.sv : store and atomic address traps
// =============================================================================

module nas_sq_cov (
    clk,
    rst_n,
    addr_wr_a2,
    addr_wr_idx_a2,
    addr_trap_a2,
    addr_cause_a2,
    amo_sq_atomic
);

`include "nas_params.vh"
`include "nas_defs.vh"

  input logic                  clk;
  input logic                  rst_n;
  input logic                  addr_wr_a2;
  input logic [SQ_IDX_W-1:0]   addr_wr_idx_a2;
  input logic                  addr_trap_a2;
  input logic [CAUSE_W-1:0]    addr_cause_a2;
  input logic [SQ_ENTRIES-1:0] amo_sq_atomic;

  // ===========================================================================
  // Address traps by op
  // ===========================================================================
  logic trap;
  logic atomic;

  assign trap   = addr_wr_a2 && addr_trap_a2;
  assign atomic = amo_sq_atomic[addr_wr_idx_a2];

  c_trap_st_misalign : cover property (@(posedge clk) disable iff (!rst_n)
      trap && !atomic && (addr_cause_a2 == CAUSE_ST_MISALIGN));
  c_trap_st_fault : cover property (@(posedge clk) disable iff (!rst_n)
      trap && !atomic && (addr_cause_a2 == CAUSE_ST_FAULT));
  c_trap_atomic_misalign : cover property (@(posedge clk) disable iff (!rst_n)
      trap && atomic && (addr_cause_a2 == CAUSE_ST_MISALIGN));
  c_trap_atomic_fault : cover property (@(posedge clk) disable iff (!rst_n)
      trap && atomic && (addr_cause_a2 == CAUSE_ST_FAULT));

endmodule

bind nas_sq nas_sq_cov u_cov (.*);
