// =============================================================================
// nas_alloc_room.v : dispatch room of one queue for both threads
// =============================================================================

module nas_alloc_room (
    clk,
    rst_n,
    count,
    alloc,
    block,
    room
);

`include "nas_params.vh"
`include "nas_defs.vh"

  parameter MIN   = 16;
  parameter POOL  = 32;
  parameter CNT_W = 7;

  // ===========================================================================
  // Local sizes
  // ===========================================================================
  localparam SLOT_CNT_W = 2;
  localparam SMALL_W    = 3;

  // Room never exceeds two, so the unused minimum is only needed up to four
  // (two taken this cycle, two offered next) and the free pool up to six.
  localparam [CNT_W-1:0]   MIN_CNT    = MIN;
  localparam [CNT_W-1:0]   POOL_CNT   = POOL;
  localparam [CNT_W-1:0]   UNUSED_CAP = 4;
  localparam [CNT_W-1:0]   FREE_CAP   = 6;
  localparam [SMALL_W-1:0] SMALL_TWO  = 2;
  localparam [SMALL_W-1:0] SMALL_FOUR = 4;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                              clk;
  input  wire                              rst_n;
  input  wire [NAS_THREADS*CNT_W-1:0]      count;
  input  wire [NAS_THREADS*SLOT_CNT_W-1:0] alloc;
  input  wire [NAS_THREADS-1:0]            block;
  output wire [NAS_THREADS*ROOM_W-1:0]     room;

  reg  [NAS_THREADS*ROOM_W-1:0]            room_q;
  reg                                      turn_q;

  // ===========================================================================
  // From the count flops
  // ===========================================================================
  wire [NAS_THREADS*SMALL_W-1:0] unused_cap;
  wire [NAS_THREADS*CNT_W-1:0]   pool_used;
  wire [CNT_W-1:0]               pool_free;
  wire [SMALL_W-1:0]             pool_free_cap;

  genvar thread;
  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_flop_side
      wire [CNT_W-1:0] held;
      wire             below;
      wire [CNT_W-1:0] unused;

      assign held   = count[thread*CNT_W+:CNT_W];
      assign below  = (held < MIN_CNT);
      assign unused = MIN_CNT - held;

      assign unused_cap[thread*SMALL_W+:SMALL_W] = ~below ? {SMALL_W{1'b0}} :
          (unused > UNUSED_CAP) ? UNUSED_CAP[SMALL_W-1:0] : unused[SMALL_W-1:0];
      assign pool_used[thread*CNT_W+:CNT_W] = below ? {CNT_W{1'b0}} : held - MIN_CNT;
    end
  endgenerate

  assign pool_free     = POOL_CNT - pool_used[0+:CNT_W] - pool_used[CNT_W+:CNT_W];
  assign pool_free_cap = (pool_free > FREE_CAP) ? FREE_CAP[SMALL_W-1:0] : pool_free[SMALL_W-1:0];

  // ===========================================================================
  // This cycle's allocations
  // ===========================================================================
  // Each thread takes from its unused minimum first and from the pool after
  // it, the same order in which room was offered.
  wire [NAS_THREADS*SMALL_W-1:0] from_pool;
  wire [NAS_THREADS*SMALL_W-1:0] unused_next;
  wire [SMALL_W-1:0]             pool_next;

  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_take
      wire [SMALL_W-1:0] taken;
      wire [SMALL_W-1:0] unused;
      wire [SMALL_W-1:0] from_min;

      assign taken    = {1'b0, alloc[thread*SLOT_CNT_W+:SLOT_CNT_W]};
      assign unused   = unused_cap[thread*SMALL_W+:SMALL_W];
      assign from_min = (taken < unused) ? taken : unused;

      assign from_pool[thread*SMALL_W+:SMALL_W]   = taken - from_min;
      assign unused_next[thread*SMALL_W+:SMALL_W] = unused - from_min;
    end
  endgenerate

  assign pool_next = pool_free_cap - from_pool[0+:SMALL_W] - from_pool[SMALL_W+:SMALL_W];

  // ===========================================================================
  // Pool split
  // ===========================================================================
  // A thread wants two entries of room and takes what its unused minimum
  // cannot give from the pool. When the pool cannot serve both, each thread
  // gets half and the odd entry goes by turn. A thread that needs less than
  // its half leaves the rest to the other. A blocked thread needs nothing.
  wire [SMALL_W-1:0]             pool_offer;
  wire [SMALL_W-1:0]             half;
  wire [NAS_THREADS*SMALL_W-1:0] own;
  wire [NAS_THREADS*SMALL_W-1:0] need;
  wire [NAS_THREADS*ROOM_W-1:0]  room_next;
  wire                           split;

  assign pool_offer = (pool_next > SMALL_FOUR) ? SMALL_FOUR : pool_next;
  assign half       = {1'b0, pool_offer[SMALL_W-1:1]};

  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_need
      wire [SMALL_W-1:0] unused;
      wire [SMALL_W-1:0] held;

      assign unused = unused_next[thread*SMALL_W+:SMALL_W];
      assign held   = (unused > SMALL_TWO) ? SMALL_TWO : unused;

      assign own[thread*SMALL_W+:SMALL_W]  = block[thread] ? {SMALL_W{1'b0}} : held;
      assign need[thread*SMALL_W+:SMALL_W] = block[thread] ? {SMALL_W{1'b0}} : SMALL_TWO - held;
    end

    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_share
      wire [SMALL_W-1:0] need_own;
      wire [SMALL_W-1:0] need_other;
      wire [SMALL_W-1:0] base;
      wire [SMALL_W-1:0] spare;
      wire [SMALL_W-1:0] share;
      wire [SMALL_W-1:0] take;
      wire [SMALL_W-1:0] total;

      assign need_own   = need[thread*SMALL_W+:SMALL_W];
      assign need_other = need[(1-thread)*SMALL_W+:SMALL_W];
      assign base       = half + {{(SMALL_W - 1) {1'b0}}, pool_offer[0] & (turn_q == thread)};
      assign spare      = (need_other < pool_offer) ? pool_offer - need_other : {SMALL_W{1'b0}};
      assign share      = (spare > base) ? spare : base;
      assign take       = (need_own < share) ? need_own : share;
      assign total      = own[thread*SMALL_W+:SMALL_W] + take;

      assign room_next[thread*ROOM_W+:ROOM_W] = (total == {SMALL_W{1'b0}}) ? ROOM_NONE :
          (total == {{(SMALL_W - 1) {1'b0}}, 1'b1}) ? ROOM_ONE : ROOM_TWO;
    end
  endgenerate

  // the odd entry was given by turn
  assign split = pool_offer[0] & (need[0+:SMALL_W] > half) & (need[SMALL_W+:SMALL_W] > half);

  // ===========================================================================
  // Flops
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= {NAS_THREADS{ROOM_NONE}};
      turn_q <= 1'b0;
    end else begin
      room_q <= room_next;
      turn_q <= turn_q ^ split;
    end
  end

  assign room = room_q;

endmodule
