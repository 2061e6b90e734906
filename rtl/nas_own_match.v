// =============================================================================
// nas_own_match.v : entry ownership check at an index
// =============================================================================

module nas_own_match (
    entry_valid,
    entry_thread,
    entry_rob_tag,
    idx,
    thread,
    rob_tag,
    match
);

`include "nas_params.vh"

  parameter ENTRIES = 48;
  parameter IDX_W   = 6;

  input  wire [ENTRIES-1:0]            entry_valid;
  input  wire [ENTRIES*TID_W-1:0]      entry_thread;
  input  wire [ENTRIES*ROB_TAG_W-1:0]  entry_rob_tag;
  input  wire [IDX_W-1:0]              idx;
  input  wire [TID_W-1:0]              thread;
  input  wire [ROB_TAG_W-1:0]          rob_tag;
  output wire                          match;

  // ---------------------------------------------------------------------------
  // Entry read through a decoded index
  // ---------------------------------------------------------------------------
  reg                  read_valid;
  reg  [TID_W-1:0]     read_thread;
  reg  [ROB_TAG_W-1:0] read_rob_tag;

  always @(*) begin : p_read
    integer i;
    read_valid   = 1'b0;
    read_thread  = {TID_W{1'b0}};
    read_rob_tag = {ROB_TAG_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (idx == i[IDX_W-1:0]) begin
        read_valid   = read_valid | entry_valid[i];
        read_thread  = read_thread | entry_thread[i*TID_W+:TID_W];
        read_rob_tag = read_rob_tag | entry_rob_tag[i*ROB_TAG_W+:ROB_TAG_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Same op
  // ---------------------------------------------------------------------------
  assign match = read_valid & (read_thread == thread) & (read_rob_tag == rob_tag);

endmodule
