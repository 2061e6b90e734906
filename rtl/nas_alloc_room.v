// =============================================================================
// nas_alloc_room.v : dispatch room of one queue for both threads
// =============================================================================

module nas_alloc_room (
    clk,
    rst_n,
    count,
    alloc,
    hold,
    flush,
    room
);

`include "nas_params.vh"
`include "nas_defs.vh"

  parameter MIN   = LQ_MIN;
  parameter POOL  = LQ_POOL;
  parameter CNT_W = LQ_CNT_W;

  // ===========================================================================
  // Local sizes
  // ===========================================================================
  localparam SLOT_CNT_W = 2;
  localparam SMALL_W    = 3;
  localparam TAKES      = 3;
  localparam COMBOS     = TAKES * TAKES;

  // Room never exceeds two, so the unused minimum is only needed up to four
  // (two taken this cycle, two offered next) and the free pool up to six.
  localparam [CNT_W-1:0]   MIN_CNT    = MIN;
  localparam [CNT_W-1:0]   POOL_CNT   = POOL[CNT_W-1:0];
  localparam [CNT_W-1:0]   UNUSED_CAP = 4;
  localparam [CNT_W-1:0]   FREE_CAP   = 6;
  localparam [SMALL_W-1:0] SMALL_TWO  = 2;
  localparam [SMALL_W-1:0] SMALL_FOUR = 4;

  // A counted take reloads the contention countdown with one less than the
  // window, because the countdown covers the cycles before the current one
  // and the take of the current cycle is added per pair. A take counts only
  // when it leaves the thread at its minimum less one or more.
  localparam                 HALF         = MIN + POOL / 2;
  localparam                 COUNTED_FROM = MIN - 1;
  localparam                 CONTEND_LAST = CONTEND_CYCLES - 1;
  localparam [CONTEND_W-1:0] CONTEND_LOAD = CONTEND_LAST[CONTEND_W-1:0];

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                              clk;
  input  wire                              rst_n;
  input  wire [NAS_THREADS*CNT_W-1:0]      count;
  input  wire [NAS_THREADS*SLOT_CNT_W-1:0] alloc;
  input  wire [NAS_THREADS-1:0]            hold;
  input  wire [NAS_THREADS-1:0]            flush;
  output wire [NAS_THREADS*ROOM_W-1:0]     room;

  reg  [NAS_THREADS*ROOM_W-1:0]            room_q;
  reg                                      turn_q;
  reg  [NAS_THREADS*CONTEND_W-1:0]         contend_q;

  // room of none, one, or two and more entries
  function [ROOM_W-1:0] room_code;
    input [SMALL_W-1:0] total;
    begin
      case (total)
        3'd0:    room_code = ROOM_NONE;
        3'd1:    room_code = ROOM_ONE;
        default: room_code = ROOM_TWO;
      endcase
    end
  endfunction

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
  // Contention and half holdings
  // ===========================================================================
  wire [NAS_THREADS-1:0]           contend_left;
  wire [NAS_THREADS*CONTEND_W-1:0] contend_next;
  wire [NAS_THREADS*TAKES-1:0]     at_half;
  wire [NAS_THREADS*TAKES-1:0]     counted;
  wire [NAS_THREADS*TAKES-1:0]     counted_taken;

  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_contend
      wire [CONTEND_W-1:0] left;
      wire                 reload;

      assign left                 = contend_q[thread*CONTEND_W+:CONTEND_W];
      assign reload               = |counted_taken[thread*TAKES+:TAKES];
      assign contend_left[thread] = |left;

      assign contend_next[thread*CONTEND_W+:CONTEND_W] = reload ? CONTEND_LOAD :
          left - {{(CONTEND_W - 1) {1'b0}}, contend_left[thread]};
    end
  endgenerate

  // count plus each number of takes against half and against the counted
  // level, as compares of the flops
  genvar take;
  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_level
      for (take = 0; take < TAKES; take = take + 1) begin : g_take
        localparam                  HALF_TAKEN = HALF - take;
        localparam [CNT_W-1:0]      HALF_LESS  = HALF_TAKEN[CNT_W-1:0];
        localparam [SLOT_CNT_W-1:0] TAKEN      = take;

        assign at_half[thread*TAKES+take] = (count[thread*CNT_W+:CNT_W] >= HALF_LESS);

        // At small minimums the takes alone can reach the counted level, and
        // the compare constant would go below zero.
        if (take == 0) begin : g_none
          assign counted[thread*TAKES+take] = 1'b0;
        end else if (COUNTED_FROM <= take) begin : g_always
          assign counted[thread*TAKES+take] = 1'b1;
        end else begin : g_some
          localparam             COUNTED_TAKEN = COUNTED_FROM - take;
          localparam [CNT_W-1:0] COUNTED_LESS  = COUNTED_TAKEN[CNT_W-1:0];

          assign counted[thread*TAKES+take] = (count[thread*CNT_W+:CNT_W] >= COUNTED_LESS);
        end

        assign counted_taken[thread*TAKES+take] = counted[thread*TAKES+take] &
            (alloc[thread*SLOT_CNT_W+:SLOT_CNT_W] == TAKEN);
      end
    end
  endgenerate

  // ===========================================================================
  // Per thread and number taken this cycle
  // ===========================================================================
  // Each thread takes from its unused minimum first and from the pool after
  // it, the same order in which room is offered. A held thread is offered
  // nothing and needs nothing from the pool.
  wire [NAS_THREADS*TAKES*SMALL_W-1:0] from_pool;
  wire [NAS_THREADS*TAKES*SMALL_W-1:0] own;
  wire [NAS_THREADS*TAKES*SMALL_W-1:0] need;

  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_thread
      for (take = 0; take < TAKES; take = take + 1) begin : g_take
        localparam [SMALL_W-1:0] TAKEN = take;
        localparam               SLICE = (thread * TAKES + take) * SMALL_W;

        wire [SMALL_W-1:0] unused;
        wire [SMALL_W-1:0] from_min;
        wire [SMALL_W-1:0] left;
        wire [SMALL_W-1:0] held;

        assign unused   = unused_cap[thread*SMALL_W+:SMALL_W];
        assign from_min = (TAKEN < unused) ? TAKEN : unused;
        assign left     = unused - from_min;
        assign held     = (left > SMALL_TWO) ? SMALL_TWO : left;

        assign from_pool[SLICE+:SMALL_W] = TAKEN - from_min;
        assign own[SLICE+:SMALL_W]       = hold[thread] ? {SMALL_W{1'b0}} : held;
        assign need[SLICE+:SMALL_W]      = hold[thread] ? {SMALL_W{1'b0}} : SMALL_TWO - held;
      end
    end
  endgenerate

  // ===========================================================================
  // Pool split for every pair of takes
  // ===========================================================================
  // Room is prepared for each pair of takes from the flops, and the late
  // allocation counts only select one pair. Each pair gives the room of both
  // threads, and the room of each thread alone for a cycle in which the
  // other is flushed.
  //
  // A thread wants two entries of room and takes what its unused minimum
  // cannot give from the pool. When the pool cannot serve both, each thread
  // gets half and the odd entry goes by turn. A thread that needs less than
  // its half leaves the rest to the other. A capped thread needs nothing
  // from the pool, like a held one, both beside the other thread and alone.
  wire [COMBOS*NAS_THREADS*ROOM_W-1:0] room_pair;
  wire [COMBOS*NAS_THREADS*ROOM_W-1:0] room_alone;
  wire [COMBOS-1:0]                    split;
  wire [COMBOS-1:0]                    select;

  genvar take0;
  genvar take1;
  generate
    for (take0 = 0; take0 < TAKES; take0 = take0 + 1) begin : g_take0
      for (take1 = 0; take1 < TAKES; take1 = take1 + 1) begin : g_take1
        localparam                  COMBO = take0 * TAKES + take1;
        localparam [SLOT_CNT_W-1:0] TAKE0 = take0;
        localparam [SLOT_CNT_W-1:0] TAKE1 = take1;

        if (take0 + take1 > DISP_SLOTS) begin : g_never
          assign room_pair[COMBO*NAS_THREADS*ROOM_W+:NAS_THREADS*ROOM_W]  =
              {NAS_THREADS{ROOM_NONE}};
          assign room_alone[COMBO*NAS_THREADS*ROOM_W+:NAS_THREADS*ROOM_W] =
              {NAS_THREADS{ROOM_NONE}};
          assign split[COMBO]  = 1'b0;
          assign select[COMBO] = 1'b0;
        end else begin : g_pair
          wire [NAS_THREADS-1:0]         pair_contend;
          wire [NAS_THREADS-1:0]         pair_half;
          wire [NAS_THREADS-1:0]         pair_cap;
          wire [NAS_THREADS*SMALL_W-1:0] pair_own;
          wire [NAS_THREADS*SMALL_W-1:0] pair_need;
          wire [SMALL_W-1:0]             pool_next;
          wire [SMALL_W-1:0]             pool_offer;
          wire [SMALL_W-1:0]             half;

          // cap of a thread at half or more beside a contending thread below it
          assign pair_contend = {counted[1*TAKES+take1] | contend_left[1],
                                 counted[0*TAKES+take0] | contend_left[0]};
          assign pair_half    = {at_half[1*TAKES+take1], at_half[0*TAKES+take0]};
          assign pair_cap     = pair_half & ~{pair_half[0], pair_half[1]} &
              {pair_contend[0], pair_contend[1]};

          assign pair_own  = {own[(1*TAKES+take1)*SMALL_W+:SMALL_W],
                              own[(0*TAKES+take0)*SMALL_W+:SMALL_W]};
          assign pair_need[0+:SMALL_W]       = pair_cap[0] ? {SMALL_W{1'b0}} :
              need[(0*TAKES+take0)*SMALL_W+:SMALL_W];
          assign pair_need[SMALL_W+:SMALL_W] = pair_cap[1] ? {SMALL_W{1'b0}} :
              need[(1*TAKES+take1)*SMALL_W+:SMALL_W];

          assign pool_next  = pool_free_cap - from_pool[(0*TAKES+take0)*SMALL_W+:SMALL_W] -
              from_pool[(1*TAKES+take1)*SMALL_W+:SMALL_W];
          assign pool_offer = (pool_next > SMALL_FOUR) ? SMALL_FOUR : pool_next;
          assign half       = {1'b0, pool_offer[SMALL_W-1:1]};

          for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_share
            localparam SLICE = (COMBO * NAS_THREADS + thread) * ROOM_W;

            wire [SMALL_W-1:0] need_own;
            wire [SMALL_W-1:0] need_other;
            wire [SMALL_W-1:0] base;
            wire [SMALL_W-1:0] spare;
            wire [SMALL_W-1:0] share;
            wire [SMALL_W-1:0] pair_take;
            wire [SMALL_W-1:0] alone_take;
            wire [SMALL_W-1:0] pair_total;
            wire [SMALL_W-1:0] alone_total;

            assign need_own    = pair_need[thread*SMALL_W+:SMALL_W];
            assign need_other  = pair_need[(1-thread)*SMALL_W+:SMALL_W];
            assign base        = half + {{(SMALL_W - 1) {1'b0}}, pool_offer[0] & (turn_q == thread)};
            assign spare       = (need_other < pool_offer) ? pool_offer - need_other :
                {SMALL_W{1'b0}};
            assign share       = (spare > base) ? spare : base;
            assign pair_take   = (need_own < share) ? need_own : share;
            assign alone_take  = (need_own < pool_offer) ? need_own : pool_offer;
            assign pair_total  = pair_own[thread*SMALL_W+:SMALL_W] + pair_take;
            assign alone_total = pair_own[thread*SMALL_W+:SMALL_W] + alone_take;

            assign room_pair[SLICE+:ROOM_W]  = room_code(pair_total);
            assign room_alone[SLICE+:ROOM_W] = room_code(alone_total);
          end

          // the odd entry is given by turn
          assign split[COMBO] = pool_offer[0] & (pair_need[0+:SMALL_W] > half) &
              (pair_need[SMALL_W+:SMALL_W] > half);

          assign select[COMBO] = (alloc[0+:SLOT_CNT_W] == TAKE0) &
              (alloc[SLOT_CNT_W+:SLOT_CNT_W] == TAKE1);
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Late select
  // ===========================================================================
  // A flush of a thread on the port is only known this cycle. The flushed
  // thread is offered nothing, and the other takes the room it has alone.
  reg  [NAS_THREADS*ROOM_W-1:0] pair_picked;
  reg  [NAS_THREADS*ROOM_W-1:0] alone_picked;
  wire [NAS_THREADS*ROOM_W-1:0] room_next;
  wire                          split_next;

  integer combo;
  always @(*) begin
    pair_picked  = {(NAS_THREADS * ROOM_W) {1'b0}};
    alone_picked = {(NAS_THREADS * ROOM_W) {1'b0}};
    for (combo = 0; combo < COMBOS; combo = combo + 1) begin
      pair_picked  = pair_picked |
          ({(NAS_THREADS * ROOM_W) {select[combo]}} &
           room_pair[combo*NAS_THREADS*ROOM_W+:NAS_THREADS*ROOM_W]);
      alone_picked = alone_picked |
          ({(NAS_THREADS * ROOM_W) {select[combo]}} &
           room_alone[combo*NAS_THREADS*ROOM_W+:NAS_THREADS*ROOM_W]);
    end
  end

  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_pick
      assign room_next[thread*ROOM_W+:ROOM_W] = flush[thread] ? ROOM_NONE :
          flush[1-thread] ? alone_picked[thread*ROOM_W+:ROOM_W] :
          pair_picked[thread*ROOM_W+:ROOM_W];
    end
  endgenerate

  assign split_next = |(select & split) & ~|flush;

  // ===========================================================================
  // Flops
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q    <= {NAS_THREADS{ROOM_NONE}};
      turn_q    <= 1'b0;
      contend_q <= {(NAS_THREADS * CONTEND_W) {1'b0}};
    end else begin
      room_q    <= room_next;
      turn_q    <= turn_q ^ split_next;
      contend_q <= contend_next;
    end
  end

  assign room = room_q;

endmodule
