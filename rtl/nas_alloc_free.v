// =============================================================================
// nas_alloc_free.v : LQ and SQ free lists, entry picks, kill counts
// =============================================================================

module nas_alloc_free (
    clk,
    rst_n,
    slot_lq_wr,
    slot_sq_wr,
    want_parity,
    lq_commit,
    lq_commit_idx,
    sq_drain,
    sq_drain_idx,
    flush_f1,
    lq_flush_kill,
    sq_flush_kill,
    lq_pick_idx,
    sq_pick_idx,
    lq_kill_count,
    sq_kill_count
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // The LQ size must be a power of two, because each parity half is picked by
  // a full tree and the kill count is one tree over the whole queue.
  parameter LQ_SIZE = LQ_ENTRIES;
  parameter SQ_SIZE = SQ_ENTRIES;

  // ===========================================================================
  // Local sizes
  // ===========================================================================
  localparam CMT_SLOTS    = DISP_SLOTS;
  localparam LQ_INDEX_W   = $clog2(LQ_SIZE);
  localparam SQ_INDEX_W   = $clog2(SQ_SIZE);
  localparam LQ_COUNT_W   = $clog2(LQ_SIZE + 1);
  localparam SQ_COUNT_W   = $clog2(SQ_SIZE + 1);
  localparam LQ_HALF_W    = LQ_INDEX_W - 1;
  localparam SQ_PICK_W    = 1 << SQ_INDEX_W;
  localparam SQ_PAD       = SQ_PICK_W - SQ_SIZE;

  // SQ kill count in two trees, a full one of the low half and one of the rest
  localparam SQ_LOW       = 1 << (SQ_INDEX_W - 1);
  localparam SQ_HIGH      = SQ_SIZE - SQ_LOW;
  localparam HIGH_LEVELS  = (SQ_HIGH > 1) ? $clog2(SQ_HIGH) : 1;
  localparam HIGH_TREE    = 1 << HIGH_LEVELS;
  localparam HIGH_COUNT_W = HIGH_LEVELS + 1;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                            clk;
  input  wire                            rst_n;

  input  wire [DISP_SLOTS-1:0]           slot_lq_wr;
  input  wire [DISP_SLOTS-1:0]           slot_sq_wr;
  input  wire [DISP_SLOTS-1:0]           want_parity;
  input  wire [CMT_SLOTS-1:0]            lq_commit;
  input  wire [CMT_SLOTS*LQ_INDEX_W-1:0] lq_commit_idx;
  input  wire                            sq_drain;
  input  wire [SQ_INDEX_W-1:0]           sq_drain_idx;
  input  wire                            flush_f1;
  input  wire [LQ_SIZE-1:0]              lq_flush_kill;
  input  wire [SQ_SIZE-1:0]              sq_flush_kill;

  output wire [DISP_SLOTS*LQ_INDEX_W-1:0] lq_pick_idx;
  output wire [DISP_SLOTS*SQ_INDEX_W-1:0] sq_pick_idx;
  output wire [LQ_COUNT_W-1:0]            lq_kill_count;
  output wire [SQ_COUNT_W-1:0]            sq_kill_count;

  // ===========================================================================
  // State
  // ===========================================================================
  reg  [LQ_SIZE-1:0]    lq_free_q;
  reg  [SQ_SIZE-1:0]    sq_free_q;
  reg                   sq_drained_q;
  reg  [SQ_INDEX_W-1:0] sq_drained_idx_q;

  // ===========================================================================
  // LQ entry pick
  // ===========================================================================
  // Each parity half has a low and a high picker. Slot 0 takes the low pick
  // and slot 1 the high pick, so the two never collide within a half.
  wire [LQ_SIZE/2-1:0] lq_free_even;
  wire [LQ_SIZE/2-1:0] lq_free_odd;

  genvar entry;
  generate
    for (entry = 0; entry < LQ_SIZE / 2; entry = entry + 1) begin : g_lq_half
      assign lq_free_even[entry] = lq_free_q[2*entry];
      assign lq_free_odd[entry]  = lq_free_q[2*entry+1];
    end
  endgenerate

  wire [1:0]             half_found;
  wire [1:0]             half_found_two;
  wire [2*LQ_HALF_W-1:0] half_low;
  wire [2*LQ_HALF_W-1:0] half_high;

  nas_alloc_pick #(
      .IDX_W(LQ_HALF_W)
  ) u_pick_even (
      .bits    (lq_free_even),
      .low_idx (half_low[0+:LQ_HALF_W]),
      .high_idx(half_high[0+:LQ_HALF_W])
  );

  nas_alloc_pick #(
      .IDX_W(LQ_HALF_W)
  ) u_pick_odd (
      .bits    (lq_free_odd),
      .low_idx (half_low[LQ_HALF_W+:LQ_HALF_W]),
      .high_idx(half_high[LQ_HALF_W+:LQ_HALF_W])
  );

  assign half_found[0]     = |lq_free_even;
  assign half_found[1]     = |lq_free_odd;
  assign half_found_two[0] = half_found[0] & (half_low[0+:LQ_HALF_W] != half_high[0+:LQ_HALF_W]);
  assign half_found_two[1] = half_found[1] &
      (half_low[LQ_HALF_W+:LQ_HALF_W] != half_high[LQ_HALF_W+:LQ_HALF_W]);

  wire want_parity0;
  wire want_parity1;
  wire take_parity0;
  wire take_parity1;
  wire room_parity1;

  assign want_parity0 = want_parity[0];
  assign want_parity1 = want_parity[1];
  assign take_parity0 = half_found[want_parity0] ? want_parity0 : ~want_parity0;

  // the wanted half must still hold an entry after slot 0 took one from it
  assign room_parity1 = (slot_lq_wr[0] & (take_parity0 == want_parity1)) ?
      half_found_two[want_parity1] : half_found[want_parity1];
  assign take_parity1 = room_parity1 ? want_parity1 : ~want_parity1;

  wire [LQ_INDEX_W-1:0] lq_idx0;
  wire [LQ_INDEX_W-1:0] lq_idx1;

  assign lq_idx0 = {half_low[take_parity0*LQ_HALF_W+:LQ_HALF_W], take_parity0};
  assign lq_idx1 = {half_high[take_parity1*LQ_HALF_W+:LQ_HALF_W], take_parity1};

  // ===========================================================================
  // SQ entry pick
  // ===========================================================================
  wire [SQ_PICK_W-1:0]  sq_pick_bits;
  wire [SQ_INDEX_W-1:0] sq_idx0;
  wire [SQ_INDEX_W-1:0] sq_idx1;

  generate
    if (SQ_PAD > 0) begin : g_sq_pad
      assign sq_pick_bits = {{SQ_PAD{1'b0}}, sq_free_q};
    end else begin : g_sq_full
      assign sq_pick_bits = sq_free_q;
    end
  endgenerate

  nas_alloc_pick #(
      .IDX_W(SQ_INDEX_W)
  ) u_pick_sq (
      .bits    (sq_pick_bits),
      .low_idx (sq_idx0),
      .high_idx(sq_idx1)
  );

  // ===========================================================================
  // Flush reclaim
  // ===========================================================================
  wire [LQ_SIZE-1:0]      lq_kill;
  wire [SQ_SIZE-1:0]      sq_kill;
  wire [HIGH_TREE-1:0]    sq_kill_high;
  wire [SQ_INDEX_W-1:0]   sq_kill_count_low;
  wire [HIGH_COUNT_W-1:0] sq_kill_count_high;

  assign lq_kill = flush_f1 ? lq_flush_kill : {LQ_SIZE{1'b0}};
  assign sq_kill = flush_f1 ? sq_flush_kill : {SQ_SIZE{1'b0}};

  generate
    if (HIGH_TREE > SQ_HIGH) begin : g_high_pad
      assign sq_kill_high = {{(HIGH_TREE - SQ_HIGH) {1'b0}}, sq_kill[SQ_LOW+:SQ_HIGH]};
    end else begin : g_high_full
      assign sq_kill_high = sq_kill[SQ_LOW+:SQ_HIGH];
    end
  endgenerate

  nas_alloc_count #(
      .LEVELS(LQ_INDEX_W)
  ) u_count_lq_kill (
      .bits (lq_kill),
      .count(lq_kill_count)
  );

  nas_alloc_count #(
      .LEVELS(SQ_INDEX_W - 1)
  ) u_count_sq_kill_low (
      .bits (sq_kill[0+:SQ_LOW]),
      .count(sq_kill_count_low)
  );

  nas_alloc_count #(
      .LEVELS(HIGH_LEVELS)
  ) u_count_sq_kill_high (
      .bits (sq_kill_high),
      .count(sq_kill_count_high)
  );

  wire [SQ_COUNT_W-1:0] sq_kill_sum_low;
  wire [SQ_COUNT_W-1:0] sq_kill_sum_high;

  generate
    if (SQ_COUNT_W > SQ_INDEX_W) begin : g_low_wide
      assign sq_kill_sum_low = {{(SQ_COUNT_W - SQ_INDEX_W) {1'b0}}, sq_kill_count_low};
    end else begin : g_low_fit
      assign sq_kill_sum_low = sq_kill_count_low;
    end

    if (SQ_COUNT_W > HIGH_COUNT_W) begin : g_high_wide
      assign sq_kill_sum_high = {{(SQ_COUNT_W - HIGH_COUNT_W) {1'b0}}, sq_kill_count_high};
    end else begin : g_high_fit
      assign sq_kill_sum_high = sq_kill_count_high;
    end
  endgenerate

  assign sq_kill_count = sq_kill_sum_low + sq_kill_sum_high;

  // ===========================================================================
  // Free lists
  // ===========================================================================
  // A drained SQ entry is held out of the pick for one cycle, because the
  // second-store compare of a load may still read it two cycles after its
  // ack. Room counts it only from the same cycle, so room and pick agree.
  wire [LQ_SIZE-1:0]    lq_free_next;
  wire [SQ_SIZE-1:0]    sq_free_next;
  wire [LQ_INDEX_W-1:0] cmt_lq_idx0;
  wire [LQ_INDEX_W-1:0] cmt_lq_idx1;

  assign cmt_lq_idx0 = lq_commit_idx[0+:LQ_INDEX_W];
  assign cmt_lq_idx1 = lq_commit_idx[LQ_INDEX_W+:LQ_INDEX_W];

  generate
    for (entry = 0; entry < LQ_SIZE; entry = entry + 1) begin : g_lq_free
      localparam [LQ_INDEX_W-1:0] IDX = entry;

      assign lq_free_next[entry] = (lq_free_q[entry] &
          ~(slot_lq_wr[0] & (lq_idx0 == IDX)) &
          ~(slot_lq_wr[1] & (lq_idx1 == IDX))) |
          (lq_commit[0] & (cmt_lq_idx0 == IDX)) |
          (lq_commit[1] & (cmt_lq_idx1 == IDX)) |
          lq_kill[entry];
    end

    for (entry = 0; entry < SQ_SIZE; entry = entry + 1) begin : g_sq_free
      localparam [SQ_INDEX_W-1:0] IDX = entry;

      assign sq_free_next[entry] = (sq_free_q[entry] &
          ~(slot_sq_wr[0] & (sq_idx0 == IDX)) &
          ~(slot_sq_wr[1] & (sq_idx1 == IDX))) |
          (sq_drained_q & (sq_drained_idx_q == IDX)) |
          sq_kill[entry];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lq_free_q        <= {LQ_SIZE{1'b1}};
      sq_free_q        <= {SQ_SIZE{1'b1}};
      sq_drained_q     <= 1'b0;
      sq_drained_idx_q <= {SQ_INDEX_W{1'b0}};
    end else begin
      lq_free_q        <= lq_free_next;
      sq_free_q        <= sq_free_next;
      sq_drained_q     <= sq_drain;
      sq_drained_idx_q <= sq_drain_idx;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign lq_pick_idx = {lq_idx1, lq_idx0};
  assign sq_pick_idx = {sq_idx1, sq_idx0};

endmodule
