// =============================================================================
// nas_own_match_formal.sv : ownership check against a plain index read
// =============================================================================

module nas_own_match_formal (
    entry_valid,
    entry_thread,
    entry_rob_tag,
    idx,
    thread,
    rob_tag
);

`include "nas_params.vh"

  input wire [LQ_ENTRIES-1:0]           entry_valid;
  input wire [LQ_ENTRIES*TID_W-1:0]     entry_thread;
  input wire [LQ_ENTRIES*ROB_TAG_W-1:0] entry_rob_tag;
  input wire [LQ_IDX_W-1:0]             idx;
  input wire [TID_W-1:0]                thread;
  input wire [ROB_TAG_W-1:0]            rob_tag;

  // ===========================================================================
  // Design, at the size the load pipes use
  // ===========================================================================
  wire match;

  nas_own_match #(
      .ENTRIES(LQ_ENTRIES),
      .IDX_W  (LQ_IDX_W)
  ) u_match (
      .entry_valid  (entry_valid),
      .entry_thread (entry_thread),
      .entry_rob_tag(entry_rob_tag),
      .idx          (idx),
      .thread       (thread),
      .rob_tag      (rob_tag),
      .match        (match)
  );

  // ===========================================================================
  // Reference
  // ===========================================================================
  wire expected = entry_valid[idx] &&
                  entry_thread[idx*TID_W+:TID_W] == thread &&
                  entry_rob_tag[idx*ROB_TAG_W+:ROB_TAG_W] == rob_tag;

  always @(*) begin
    a_match_equal : assert (match == expected);
  end

endmodule
