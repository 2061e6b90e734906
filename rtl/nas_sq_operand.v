// =============================================================================
// nas_sq_operand.v : store-address pipe and store data port
// =============================================================================

module nas_sq_operand (
    clk,
    rst_n,
    entry_valid,
    entry_thread,
    entry_rob_tag,
    entry_tag,
    entry_size,
    alloc_flush_f1,
    alloc_flush_thread_f1,
    alloc_flush_rob_tag_f1,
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
    addr_wr_a2,
    addr_wr_idx_a2,
    addr_thread_a2,
    addr_tag_a2,
    addr_word_a2,
    addr_bucket_a2,
    addr_mask_a2,
    addr_trap_a2,
    addr_cause_a2,
    data_wr_s2,
    data_wr_idx_s2,
    data_lanes_s2,
    sq_rsearch_valid,
    sq_rsearch_thread,
    sq_rsearch_tag,
    sq_rsearch_addr,
    sq_rsearch_mask
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                                clk;
  input  wire                                rst_n;

  // entry state
  input  wire [SQ_ENTRIES-1:0]               entry_valid;
  input  wire [SQ_ENTRIES*TID_W-1:0]         entry_thread;
  input  wire [SQ_ENTRIES*ROB_TAG_W-1:0]     entry_rob_tag;
  input  wire [SQ_ENTRIES*TAG_W-1:0]         entry_tag;
  input  wire [SQ_ENTRIES*SIZE_W-1:0]        entry_size;

  // flush
  input  wire                                alloc_flush_f1;
  input  wire [TID_W-1:0]                    alloc_flush_thread_f1;
  input  wire [ROB_TAG_W-1:0]                alloc_flush_rob_tag_f1;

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

  // address write
  output wire                                addr_wr_a2;
  output wire [SQ_IDX_W-1:0]                 addr_wr_idx_a2;
  output wire [TID_W-1:0]                    addr_thread_a2;
  output wire [TAG_W-1:0]                    addr_tag_a2;
  output wire [WORD_ADDR_W-1:0]              addr_word_a2;
  output wire [FILTER_IDX_W-1:0]             addr_bucket_a2;
  output wire [MASK_W-1:0]                   addr_mask_a2;
  output wire                                addr_trap_a2;
  output wire [CAUSE_W-1:0]                  addr_cause_a2;

  // data write
  output wire                                data_wr_s2;
  output wire [SQ_IDX_W-1:0]                 data_wr_idx_s2;
  output wire [DATA_W-1:0]                   data_lanes_s2;

  // resolution search
  output wire                                sq_rsearch_valid;
  output wire [TID_W-1:0]                    sq_rsearch_thread;
  output wire [TAG_W-1:0]                    sq_rsearch_tag;
  output wire [WORD_ADDR_W-1:0]              sq_rsearch_addr;
  output wire [MASK_W-1:0]                   sq_rsearch_mask;

  // ===========================================================================
  // Flush kill
  // ===========================================================================
  `include "nas_age_fn.vh"

  // ===========================================================================
  // Store-address pipe
  // ===========================================================================
  // a0 checks the operands against their entry and registers them, a1 adds
  // base and immediate and checks the range, a2 checks alignment, writes the
  // entry and registers the resolution search, which goes out in a3.

  // An operand is checked against its entry on arrival, and again in a2. A
  // late operand of a flushed store may arrive just before its entry is given
  // to a new store with the same ROB tag, which the a2 check alone would take.
  wire                     a0_owned;

  nas_own_match #(
      .ENTRIES(SQ_ENTRIES),
      .IDX_W  (SQ_IDX_W)
  ) u_a0_own (
      .entry_valid  (entry_valid),
      .entry_thread (entry_thread),
      .entry_rob_tag(entry_rob_tag),
      .idx          (stop_sq_idx),
      .thread       (stop_thread),
      .rob_tag      (stop_rob_tag),
      .match        (a0_owned)
  );

  wire                     a0_killed = flush_hit(alloc_flush_f1, alloc_flush_thread_f1,
      alloc_flush_rob_tag_f1, stop_thread, stop_rob_tag);
  wire                     a0_take = stop_valid & a0_owned & ~a0_killed;

  // a1 operand register
  reg                      a1_valid_q;
  reg  [SQ_IDX_W-1:0]      a1_idx_q;
  reg  [TID_W-1:0]         a1_thread_q;
  reg  [ROB_TAG_W-1:0]     a1_rob_tag_q;
  reg  [VA_W-1:0]          a1_base_q;
  reg  [IMM_W-1:0]         a1_imm_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid_q   <= 1'b0;
      a1_idx_q     <= {SQ_IDX_W{1'b0}};
      a1_thread_q  <= {TID_W{1'b0}};
      a1_rob_tag_q <= {ROB_TAG_W{1'b0}};
    end else begin
      a1_valid_q <= a0_take;
      if (a0_take) begin
        a1_idx_q     <= stop_sq_idx;
        a1_thread_q  <= stop_thread;
        a1_rob_tag_q <= stop_rob_tag;
      end
    end
  end

  always @(posedge clk) begin
    if (a0_take) begin
      a1_base_q <= stop_base;
      a1_imm_q  <= stop_imm;
    end
  end

  // a1 address add
  wire                     a1_killed = flush_hit(alloc_flush_f1, alloc_flush_thread_f1,
      alloc_flush_rob_tag_f1, a1_thread_q, a1_rob_tag_q);
  wire                     a1_pass = a1_valid_q & ~a1_killed;
  wire [PA_W-1:0]          a1_addr;
  wire                     a1_fault;

  nas_ag_add u_ag_add (
      .base (a1_base_q),
      .imm  (a1_imm_q),
      .addr (a1_addr),
      .fault(a1_fault)
  );

  // a2 register
  reg                      a2_valid_q;
  reg  [SQ_IDX_W-1:0]      a2_idx_q;
  reg  [TID_W-1:0]         a2_thread_q;
  reg  [ROB_TAG_W-1:0]     a2_rob_tag_q;
  reg  [PA_W-1:0]          a2_addr_q;
  reg                      a2_fault_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a2_valid_q   <= 1'b0;
      a2_idx_q     <= {SQ_IDX_W{1'b0}};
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

  // a2 entry read
  wire                     a2_owned;
  reg  [TAG_W-1:0]         a2_entry_tag;
  reg  [SIZE_W-1:0]        a2_entry_size;

  nas_own_match #(
      .ENTRIES(SQ_ENTRIES),
      .IDX_W  (SQ_IDX_W)
  ) u_a2_own (
      .entry_valid  (entry_valid),
      .entry_thread (entry_thread),
      .entry_rob_tag(entry_rob_tag),
      .idx          (a2_idx_q),
      .thread       (a2_thread_q),
      .rob_tag      (a2_rob_tag_q),
      .match        (a2_owned)
  );

  always @(*) begin : p_a2_read
    integer i;
    a2_entry_tag  = {TAG_W{1'b0}};
    a2_entry_size = {SIZE_W{1'b0}};
    for (i = 0; i < SQ_ENTRIES; i = i + 1) begin
      if (a2_idx_q == i[SQ_IDX_W-1:0]) begin
        a2_entry_tag  = a2_entry_tag | entry_tag[i*TAG_W+:TAG_W];
        a2_entry_size = a2_entry_size | entry_size[i*SIZE_W+:SIZE_W];
      end
    end
  end

  // a2 checks
  wire                     a2_killed = flush_hit(alloc_flush_f1, alloc_flush_thread_f1,
      alloc_flush_rob_tag_f1, a2_thread_q, a2_rob_tag_q);
  wire                     a2_match = a2_valid_q & a2_owned & ~a2_killed;

  wire [WORD_OFS_W-1:0]    a2_offset = a2_addr_q[WORD_OFS_W-1:0];
  wire [WORD_ADDR_W-1:0]   a2_word_addr = a2_addr_q[PA_W-1:WORD_OFS_W];
  reg                      a2_misaligned;
  reg  [MASK_W-1:0]        a2_size_mask;
  wire [FILTER_IDX_W-1:0]  a2_bucket;

  always @(*) begin
    case (a2_entry_size)
      SIZE_BYTE: begin
        a2_misaligned = 1'b0;
        a2_size_mask  = {{(MASK_W - 1) {1'b0}}, 1'b1};
      end
      SIZE_HALF: begin
        a2_misaligned = a2_offset[0];
        a2_size_mask  = {{(MASK_W - 2) {1'b0}}, 2'b11};
      end
      SIZE_WORD: begin
        a2_misaligned = |a2_offset[1:0];
        a2_size_mask  = {{(MASK_W - 4) {1'b0}}, 4'hf};
      end
      default: begin
        a2_misaligned = |a2_offset;
        a2_size_mask  = {MASK_W{1'b1}};
      end
    endcase
  end

  // A trapped store keeps an empty byte mask, so no load forwards from it or
  // waits for it, and no search is made for it.
  wire                     a2_trap  = a2_misaligned | a2_fault_q;
  wire [CAUSE_W-1:0]       a2_cause = a2_misaligned ? CAUSE_ST_MISALIGN : CAUSE_ST_FAULT;
  wire [MASK_W-1:0]        a2_mask  = a2_trap ? {MASK_W{1'b0}} : (a2_size_mask << a2_offset);

  nas_sq_hash u_addr_hash (
      .word_addr(a2_word_addr),
      .bucket   (a2_bucket)
  );

  assign addr_wr_a2     = a2_match;
  assign addr_wr_idx_a2 = a2_idx_q;
  assign addr_thread_a2 = a2_thread_q;
  assign addr_tag_a2    = a2_entry_tag;
  assign addr_word_a2   = a2_word_addr;
  assign addr_bucket_a2 = a2_bucket;
  assign addr_mask_a2   = a2_mask;
  assign addr_trap_a2   = a2_trap;
  assign addr_cause_a2  = a2_trap ? a2_cause : {CAUSE_W{1'b0}};

  // resolution search register
  reg                      rsearch_valid_q;
  reg  [TID_W-1:0]         rsearch_thread_q;
  reg  [TAG_W-1:0]         rsearch_tag_q;
  reg  [ROB_TAG_W-1:0]     rsearch_rob_tag_q;
  reg  [WORD_ADDR_W-1:0]   rsearch_addr_q;
  reg  [MASK_W-1:0]        rsearch_mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsearch_valid_q   <= 1'b0;
      rsearch_thread_q  <= {TID_W{1'b0}};
      rsearch_tag_q     <= {TAG_W{1'b0}};
      rsearch_rob_tag_q <= {ROB_TAG_W{1'b0}};
      rsearch_mask_q    <= {MASK_W{1'b0}};
    end else begin
      rsearch_valid_q   <= a2_match & ~a2_trap;
      rsearch_thread_q  <= a2_thread_q;
      rsearch_tag_q     <= a2_entry_tag;
      rsearch_rob_tag_q <= a2_rob_tag_q;
      rsearch_mask_q    <= a2_mask;
    end
  end

  always @(posedge clk) begin
    if (a2_match) begin
      rsearch_addr_q <= a2_word_addr;
    end
  end

  wire                     rsearch_killed = flush_hit(alloc_flush_f1, alloc_flush_thread_f1,
      alloc_flush_rob_tag_f1, rsearch_thread_q, rsearch_rob_tag_q);

  assign sq_rsearch_valid  = rsearch_valid_q & ~rsearch_killed;
  assign sq_rsearch_thread = rsearch_thread_q;
  assign sq_rsearch_tag    = rsearch_tag_q;
  assign sq_rsearch_addr   = rsearch_addr_q;
  assign sq_rsearch_mask   = rsearch_mask_q;

  // ===========================================================================
  // Store data port
  // ===========================================================================
  // s1 checks the transfer against its entry, as a0 does, and registers it.
  // s2 checks it again and writes the data replicated to every lane position
  // of its size, so the lanes of any aligned address hold it without a shift.
  wire                     s1_owned;

  nas_own_match #(
      .ENTRIES(SQ_ENTRIES),
      .IDX_W  (SQ_IDX_W)
  ) u_s1_own (
      .entry_valid  (entry_valid),
      .entry_thread (entry_thread),
      .entry_rob_tag(entry_rob_tag),
      .idx          (stdata_sq_idx),
      .thread       (stdata_thread),
      .rob_tag      (stdata_rob_tag),
      .match        (s1_owned)
  );

  wire                     s1_killed = flush_hit(alloc_flush_f1, alloc_flush_thread_f1,
      alloc_flush_rob_tag_f1, stdata_thread, stdata_rob_tag);
  wire                     s1_take = stdata_valid & s1_owned & ~s1_killed;

  reg                      s2_valid_q;
  reg  [SQ_IDX_W-1:0]      s2_idx_q;
  reg  [TID_W-1:0]         s2_thread_q;
  reg  [ROB_TAG_W-1:0]     s2_rob_tag_q;
  reg  [DATA_W-1:0]        s2_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q   <= 1'b0;
      s2_idx_q     <= {SQ_IDX_W{1'b0}};
      s2_thread_q  <= {TID_W{1'b0}};
      s2_rob_tag_q <= {ROB_TAG_W{1'b0}};
    end else begin
      s2_valid_q <= s1_take;
      if (s1_take) begin
        s2_idx_q     <= stdata_sq_idx;
        s2_thread_q  <= stdata_thread;
        s2_rob_tag_q <= stdata_rob_tag;
      end
    end
  end

  always @(posedge clk) begin
    if (s1_take) begin
      s2_data_q <= stdata_data;
    end
  end

  // s2 entry read
  wire                     s2_owned;
  reg  [SIZE_W-1:0]        s2_entry_size;

  nas_own_match #(
      .ENTRIES(SQ_ENTRIES),
      .IDX_W  (SQ_IDX_W)
  ) u_s2_own (
      .entry_valid  (entry_valid),
      .entry_thread (entry_thread),
      .entry_rob_tag(entry_rob_tag),
      .idx          (s2_idx_q),
      .thread       (s2_thread_q),
      .rob_tag      (s2_rob_tag_q),
      .match        (s2_owned)
  );

  always @(*) begin : p_s2_read
    integer i;
    s2_entry_size = {SIZE_W{1'b0}};
    for (i = 0; i < SQ_ENTRIES; i = i + 1) begin
      if (s2_idx_q == i[SQ_IDX_W-1:0]) begin
        s2_entry_size = s2_entry_size | entry_size[i*SIZE_W+:SIZE_W];
      end
    end
  end

  wire                     s2_killed = flush_hit(alloc_flush_f1, alloc_flush_thread_f1,
      alloc_flush_rob_tag_f1, s2_thread_q, s2_rob_tag_q);
  wire                     s2_match = s2_valid_q & s2_owned & ~s2_killed;
  reg  [DATA_W-1:0]        s2_lanes;

  always @(*) begin
    case (s2_entry_size)
      SIZE_BYTE: s2_lanes = {(DATA_W / 8) {s2_data_q[7:0]}};
      SIZE_HALF: s2_lanes = {(DATA_W / 16) {s2_data_q[15:0]}};
      SIZE_WORD: s2_lanes = {(DATA_W / 32) {s2_data_q[31:0]}};
      default:   s2_lanes = s2_data_q;
    endcase
  end

  assign data_wr_s2     = s2_match;
  assign data_wr_idx_s2 = s2_idx_q;
  assign data_lanes_s2  = s2_lanes;

endmodule
