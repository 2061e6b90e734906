// =============================================================================
// nas_lq_coh.v : coherence search for invalidations and drains
// =============================================================================

module nas_lq_coh (
    clk,
    rst_n,
    l1inv_valid,
    l1inv_line,
    l1dr_req_valid,
    l1dr_req_ready,
    l1dr_req_thread,
    l1dr_req_addr,
    lsm_older,
    entry_valid,
    entry_thread,
    entry_addr,
    entry_ag,
    entry_trap,
    entry_issued,
    entry_bound,
    entry_kill,
    coh_flag
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                                clk;
  input  wire                                rst_n;

  // written lines
  input  wire                                l1inv_valid;
  input  wire [LINE_ADDR_W-1:0]              l1inv_line;
  input  wire                                l1dr_req_valid;
  input  wire                                l1dr_req_ready;
  input  wire [TID_W-1:0]                    l1dr_req_thread;
  input  wire [PA_W-1:0]                     l1dr_req_addr;

  // load age
  input  wire [LQ_ENTRIES*LQ_ENTRIES-1:0]    lsm_older;

  // entry state
  input  wire [LQ_ENTRIES-1:0]               entry_valid;
  input  wire [LQ_ENTRIES*TID_W-1:0]         entry_thread;
  input  wire [LQ_ENTRIES*PA_W-1:0]          entry_addr;
  input  wire [LQ_ENTRIES-1:0]               entry_ag;
  input  wire [LQ_ENTRIES-1:0]               entry_trap;
  input  wire [LQ_ENTRIES-1:0]               entry_issued;
  input  wire [LQ_ENTRIES-1:0]               entry_bound;
  input  wire [LQ_ENTRIES-1:0]               entry_kill;

  // loads to re-execute
  output wire [LQ_ENTRIES-1:0]               coh_flag;

  // ===========================================================================
  // Written lines, registered
  // ===========================================================================
  // Both lines come from ports with external input delay, so they are
  // registered before the compare. The search acts on the entries one cycle
  // after the invalidation or the drain acceptance.
  reg                                        inv_valid_q;
  reg  [LINE_ADDR_W-1:0]                     inv_line_q;
  reg                                        drain_valid_q;
  reg  [TID_W-1:0]                           drain_thread_q;
  reg  [LINE_ADDR_W-1:0]                     drain_line_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_valid_q    <= 1'b0;
      drain_valid_q  <= 1'b0;
      drain_thread_q <= {TID_W{1'b0}};
    end else begin
      inv_valid_q    <= l1inv_valid;
      drain_valid_q  <= l1dr_req_valid && l1dr_req_ready;
      drain_thread_q <= l1dr_req_thread;
    end
  end

  always @(posedge clk) begin
    inv_line_q   <= l1inv_line;
    drain_line_q <= l1dr_req_addr[PA_W-1:LINE_OFS_W];
  end

  // the offset within the line is not compared
  wire unused_offset;

  assign unused_offset = ^l1dr_req_addr[LINE_OFS_W-1:0];

  // ===========================================================================
  // Line compare
  // ===========================================================================
  // A trapping load has no address to compare.
  reg  [LQ_ENTRIES-1:0]                      inv_same;
  reg  [LQ_ENTRIES-1:0]                      drain_same;
  reg  [LQ_ENTRIES-1:0]                      drain_other;
  integer                                    line_entry;

  always @(*) begin
    for (line_entry = 0; line_entry < LQ_ENTRIES; line_entry = line_entry + 1) begin
      inv_same[line_entry] =
          entry_ag[line_entry] && !entry_trap[line_entry] &&
          (entry_addr[line_entry*PA_W+LINE_OFS_W+:LINE_ADDR_W] == inv_line_q);
      drain_same[line_entry] =
          entry_ag[line_entry] && !entry_trap[line_entry] &&
          (entry_addr[line_entry*PA_W+LINE_OFS_W+:LINE_ADDR_W] == drain_line_q);
      drain_other[line_entry] = (entry_thread[line_entry*TID_W+:TID_W] != drain_thread_q);
    end
  end

  // ===========================================================================
  // Older loads still open
  // ===========================================================================
  // An older load that is not bound and has no address yet, or an address in
  // the written line, may still read the new value.
  wire [LQ_ENTRIES-1:0]                      open_base;
  wire [LQ_ENTRIES-1:0]                      inv_open;
  wire [LQ_ENTRIES-1:0]                      drain_open;

  assign open_base  = entry_valid & ~entry_bound;
  assign inv_open   = open_base & (~entry_ag | inv_same);
  assign drain_open = open_base & (~entry_ag | drain_same);

  // ===========================================================================
  // Younger loads that performed
  // ===========================================================================
  genvar entry;
  generate
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin : g_entry
      wire [LQ_ENTRIES-1:0]                  older;
      wire                                   performed;
      wire                                   inv_hit;
      wire                                   drain_hit;

      assign older     = lsm_older[entry*LQ_ENTRIES+:LQ_ENTRIES];
      assign performed = entry_valid[entry] && !entry_kill[entry] && entry_issued[entry];
      assign inv_hit   = inv_valid_q && inv_same[entry] && (|(older & inv_open));
      assign drain_hit = drain_valid_q && drain_other[entry] && drain_same[entry] &&
                         (|(older & drain_open));

      assign coh_flag[entry] = performed && (inv_hit || drain_hit);
    end
  endgenerate

endmodule
