// =============================================================================
// nas_sq_cmpl.v : store completion offer towards the completion port
// =============================================================================

module nas_sq_cmpl (
    clk,
    rst_n,
    entry_valid,
    entry_thread,
    entry_rob_tag,
    entry_trap,
    entry_cause,
    entry_done,
    entry_reported,
    entry_atomic,
    done_set,
    alloc_flush_f1,
    alloc_flush_thread_f1,
    alloc_flush_rob_tag_f1,
    amo_sq_cmpl_ready,
    report_set,
    sq_cmpl_valid,
    sq_cmpl_thread,
    sq_cmpl_rob_tag,
    sq_cmpl_trap,
    sq_cmpl_cause
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                            clk;
  input  wire                            rst_n;

  // entry state
  input  wire [SQ_ENTRIES-1:0]           entry_valid;
  input  wire [SQ_ENTRIES*TID_W-1:0]     entry_thread;
  input  wire [SQ_ENTRIES*ROB_TAG_W-1:0] entry_rob_tag;
  input  wire [SQ_ENTRIES-1:0]           entry_trap;
  input  wire [SQ_ENTRIES*CAUSE_W-1:0]   entry_cause;
  input  wire [SQ_ENTRIES-1:0]           entry_done;
  input  wire [SQ_ENTRIES-1:0]           entry_reported;
  input  wire [SQ_ENTRIES-1:0]           entry_atomic;
  input  wire [SQ_ENTRIES-1:0]           done_set;

  // flush
  input  wire                            alloc_flush_f1;
  input  wire [TID_W-1:0]                alloc_flush_thread_f1;
  input  wire [ROB_TAG_W-1:0]            alloc_flush_rob_tag_f1;

  // completion port
  input  wire                            amo_sq_cmpl_ready;
  output wire [SQ_ENTRIES-1:0]           report_set;
  output wire                            sq_cmpl_valid;
  output wire [TID_W-1:0]                sq_cmpl_thread;
  output wire [ROB_TAG_W-1:0]            sq_cmpl_rob_tag;
  output wire                            sq_cmpl_trap;
  output wire [CAUSE_W-1:0]              sq_cmpl_cause;

  // ===========================================================================
  // Offer register
  // ===========================================================================
  reg                      offer_valid_q;
  reg  [TID_W-1:0]         offer_thread_q;
  reg  [ROB_TAG_W-1:0]     offer_rob_tag_q;
  reg                      offer_trap_q;
  reg  [CAUSE_W-1:0]       offer_cause_q;
  reg                      last_grant_q;

  `include "nas_age_fn.vh"

  wire                     offer_killed = offer_valid_q &
      flush_hit(alloc_flush_f1, alloc_flush_thread_f1, alloc_flush_rob_tag_f1,
                offer_thread_q, offer_rob_tag_q);
  wire                     offer_taken = offer_valid_q & ~offer_killed & amo_sq_cmpl_ready;
  wire                     offer_load = ~offer_valid_q | offer_killed | offer_taken;

  assign sq_cmpl_valid   = offer_valid_q & ~offer_killed;
  assign sq_cmpl_thread  = offer_thread_q;
  assign sq_cmpl_rob_tag = offer_rob_tag_q;
  assign sq_cmpl_trap    = offer_trap_q;
  assign sq_cmpl_cause   = offer_cause_q;

  // ===========================================================================
  // Pending reports
  // ===========================================================================
  // A search report is taken in the cycle it arrives. The flushed thread picks
  // nothing in the flush cycle, so a pick never names an entry being removed.
  wire [SQ_ENTRIES-1:0]             pending;
  wire [NAS_THREADS-1:0]            available;
  wire [NAS_THREADS*SQ_ENTRIES-1:0] first;

  genvar e;
  generate
    for (e = 0; e < SQ_ENTRIES; e = e + 1) begin : g_pending
      // an SC or AMO reports its result from the atomics unit, only its trap here
      assign pending[e] = entry_valid[e] & ~entry_reported[e] &
          (entry_trap[e] | ((entry_done[e] | done_set[e]) & ~entry_atomic[e])) &
          ~(alloc_flush_f1 & (entry_thread[e*TID_W+:TID_W] == alloc_flush_thread_f1));
    end
  endgenerate

  genvar thread;
  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_thread
      localparam [TID_W-1:0] THREAD_ID = thread;

      reg [SQ_ENTRIES-1:0] pick;

      // lowest pending entry of the thread
      always @(*) begin : p_first
        integer i;
        reg     found;
        found = 1'b0;
        for (i = 0; i < SQ_ENTRIES; i = i + 1) begin
          pick[i] = pending[i] & (entry_thread[i*TID_W+:TID_W] == THREAD_ID) & ~found;
          found   = found | pick[i];
        end
      end

      assign available[thread]                    = |pick;
      assign first[thread*SQ_ENTRIES+:SQ_ENTRIES] = pick;
    end
  endgenerate

  // ===========================================================================
  // Thread arbitration
  // ===========================================================================
  wire                  grant_valid  = |available;
  wire [TID_W-1:0]      grant_thread =
      (available[1] && (!available[0] || (last_grant_q == 1'b0))) ? 1'b1 : 1'b0;
  wire [SQ_ENTRIES-1:0] grant_sel    = first[grant_thread*SQ_ENTRIES+:SQ_ENTRIES];

  reg  [ROB_TAG_W-1:0]  pick_rob_tag;
  reg                   pick_trap;
  reg  [CAUSE_W-1:0]    pick_cause;

  always @(*) begin : p_pick_read
    integer i;
    pick_rob_tag = {ROB_TAG_W{1'b0}};
    pick_trap    = 1'b0;
    pick_cause   = {CAUSE_W{1'b0}};
    for (i = 0; i < SQ_ENTRIES; i = i + 1) begin
      pick_rob_tag = pick_rob_tag | ({ROB_TAG_W{grant_sel[i]}} &
          entry_rob_tag[i*ROB_TAG_W+:ROB_TAG_W]);
      pick_trap    = pick_trap | (grant_sel[i] & entry_trap[i]);
      pick_cause   = pick_cause | ({CAUSE_W{grant_sel[i]}} & entry_cause[i*CAUSE_W+:CAUSE_W]);
    end
  end

  assign report_set = (offer_load && grant_valid) ? grant_sel : {SQ_ENTRIES{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_grant_q    <= 1'b0;
      offer_valid_q   <= 1'b0;
      offer_thread_q  <= {TID_W{1'b0}};
      offer_rob_tag_q <= {ROB_TAG_W{1'b0}};
      offer_trap_q    <= 1'b0;
      offer_cause_q   <= {CAUSE_W{1'b0}};
    end else if (offer_load) begin
      offer_valid_q <= grant_valid;
      if (grant_valid) begin
        last_grant_q    <= grant_thread;
        offer_thread_q  <= grant_thread;
        offer_rob_tag_q <= pick_rob_tag;
        offer_trap_q    <= pick_trap;
        offer_cause_q   <= pick_cause;
      end
    end
  end

endmodule
