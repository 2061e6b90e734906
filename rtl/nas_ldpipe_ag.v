// =============================================================================
// nas_ldpipe_ag.v : load address generation, operand to LQ write
// =============================================================================

module nas_ldpipe_ag (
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
    amo_lq_lr,
    ldp_ag_wr_a2,
    ldp_ag_idx_a2,
    ldp_ag_addr_a2,
    ldp_ag_mask_a2,
    ldp_ag_trap_a2,
    ldp_ag_cause_a2
);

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

  // registered flush
  input  wire                                alloc_flush_f1;
  input  wire [TID_W-1:0]                    alloc_flush_thread_f1;
  input  wire [ROB_TAG_W-1:0]                alloc_flush_rob_tag_f1;

  // LR entries
  input  wire [LQ_ENTRIES-1:0]               amo_lq_lr;

  // LQ address write
  output wire                                ldp_ag_wr_a2;
  output wire [LQ_IDX_W-1:0]                 ldp_ag_idx_a2;
  output wire [PA_W-1:0]                     ldp_ag_addr_a2;
  output wire [MASK_W-1:0]                   ldp_ag_mask_a2;
  output wire                                ldp_ag_trap_a2;
  output wire [CAUSE_W-1:0]                  ldp_ag_cause_a2;

  `include "nas_age_fn.vh"

  // ===========================================================================
  // A0: operand arrival
  // ===========================================================================
  // The entry is checked on arrival as well as in A2. An operand of a flushed
  // load may arrive after its entry was freed and just before it is given to a
  // new load with the same ROB tag, which the A2 check alone would accept.
  wire                                       a0_entry_match;
  wire                                       a0_kill;
  wire                                       a0_take;

  nas_own_match #(
      .ENTRIES               (LQ_ENTRIES),
      .IDX_W                 (LQ_IDX_W)
  ) u_a0_own (
      .entry_valid           (lq_valid),
      .entry_thread          (lq_thread),
      .entry_rob_tag         (lq_rob_tag),
      .idx                   (ldop_lq_idx),
      .thread                (ldop_thread),
      .rob_tag               (ldop_rob_tag),
      .match                 (a0_entry_match)
  );

  assign a0_kill = flush_hit(alloc_flush_f1, alloc_flush_thread_f1, alloc_flush_rob_tag_f1,
                             ldop_thread, ldop_rob_tag);

  assign a0_take = ldop_valid && a0_entry_match && !a0_kill;

  // ===========================================================================
  // A1: address add
  // ===========================================================================
  reg                                        a1_valid_q;
  reg  [LQ_IDX_W-1:0]                        a1_idx_q;
  reg  [TID_W-1:0]                           a1_thread_q;
  reg  [ROB_TAG_W-1:0]                       a1_rob_tag_q;
  reg  [VA_W-1:0]                            a1_base_q;
  reg  [IMM_W-1:0]                           a1_imm_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid_q   <= 1'b0;
      a1_idx_q     <= {LQ_IDX_W{1'b0}};
      a1_thread_q  <= {TID_W{1'b0}};
      a1_rob_tag_q <= {ROB_TAG_W{1'b0}};
    end else begin
      a1_valid_q <= a0_take;
      if (a0_take) begin
        a1_idx_q     <= ldop_lq_idx;
        a1_thread_q  <= ldop_thread;
        a1_rob_tag_q <= ldop_rob_tag;
      end
    end
  end

  always @(posedge clk) begin
    if (a0_take) begin
      a1_base_q <= ldop_base;
      a1_imm_q  <= ldop_imm;
    end
  end

  wire                                       a1_kill;
  wire                                       a1_pass;
  wire [PA_W-1:0]                            a1_addr;
  wire                                       a1_fault;

  assign a1_kill = flush_hit(alloc_flush_f1, alloc_flush_thread_f1, alloc_flush_rob_tag_f1,
                             a1_thread_q, a1_rob_tag_q);
  assign a1_pass = a1_valid_q && !a1_kill;

  // carry-select add and range check
  nas_ag_add u_ag_add (
      .base (a1_base_q),
      .imm  (a1_imm_q),
      .addr (a1_addr),
      .fault(a1_fault)
  );

  // ===========================================================================
  // A2: checks, byte mask and LQ write
  // ===========================================================================
  reg                                        a2_valid_q;
  reg  [LQ_IDX_W-1:0]                        a2_idx_q;
  reg  [TID_W-1:0]                           a2_thread_q;
  reg  [ROB_TAG_W-1:0]                       a2_rob_tag_q;
  reg  [PA_W-1:0]                            a2_addr_q;
  reg                                        a2_fault_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a2_valid_q   <= 1'b0;
      a2_idx_q     <= {LQ_IDX_W{1'b0}};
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

  wire [SIZE_W-1:0]                          a2_size;
  wire [WORD_OFS_W-1:0]                      a2_offset;
  wire                                       a2_misaligned;
  wire                                       a2_trap;
  reg  [MASK_W-1:0]                          a2_size_mask;
  wire                                       a2_entry_match;
  wire                                       a2_kill;

  assign a2_size   = lq_size[a2_idx_q*SIZE_W+:SIZE_W];
  assign a2_offset = a2_addr_q[WORD_OFS_W-1:0];

  assign a2_misaligned = ((a2_size == SIZE_HALF) && a2_offset[0]) ||
                         ((a2_size == SIZE_WORD) && (a2_offset[1:0] != 2'b00)) ||
                         ((a2_size == SIZE_DOUBLE) && (a2_offset != 3'b000));
  assign a2_trap       = a2_misaligned || a2_fault_q;

  always @(*) begin
    case (a2_size)
      SIZE_BYTE: a2_size_mask = 8'h01;
      SIZE_HALF: a2_size_mask = 8'h03;
      SIZE_WORD: a2_size_mask = 8'h0f;
      default:   a2_size_mask = 8'hff;
    endcase
  end

  nas_own_match #(
      .ENTRIES               (LQ_ENTRIES),
      .IDX_W                 (LQ_IDX_W)
  ) u_a2_own (
      .entry_valid           (lq_valid),
      .entry_thread          (lq_thread),
      .entry_rob_tag         (lq_rob_tag),
      .idx                   (a2_idx_q),
      .thread                (a2_thread_q),
      .rob_tag               (a2_rob_tag_q),
      .match                 (a2_entry_match)
  );

  assign a2_kill = flush_hit(alloc_flush_f1, alloc_flush_thread_f1, alloc_flush_rob_tag_f1,
                             a2_thread_q, a2_rob_tag_q);

  // A trap writes an empty mask, so no store search flags the entry
  assign ldp_ag_wr_a2    = a2_valid_q && a2_entry_match && !a2_kill;
  assign ldp_ag_idx_a2   = a2_idx_q;
  assign ldp_ag_addr_a2  = a2_addr_q;
  assign ldp_ag_mask_a2  = a2_trap ? {MASK_W{1'b0}} : (a2_size_mask << a2_offset);
  assign ldp_ag_trap_a2  = a2_trap;
  assign ldp_ag_cause_a2 = !a2_misaligned ? CAUSE_LD_FAULT :
                           amo_lq_lr[a2_idx_q] ? CAUSE_ST_MISALIGN : CAUSE_LD_MISALIGN;

endmodule
