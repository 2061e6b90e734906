// =============================================================================
// nas_alloc_room_formal.sv : dispatch room of both queues against the rule
// =============================================================================

module nas_alloc_room_formal (
    clk,
    rst_n,
    lq_count,
    lq_alloc,
    sq_count,
    sq_alloc,
    hold,
    flush
);

`include "nas_params.vh"
`include "nas_defs.vh"

  localparam SLOT_CNT_W    = 2;
  localparam QUEUES        = 2;
  localparam WINDOW_CYCLES = 128;
  localparam WINDOW_W      = $clog2(WINDOW_CYCLES);

  input wire                              clk;
  input wire                              rst_n;
  input wire [NAS_THREADS*LQ_CNT_W-1:0]   lq_count;
  input wire [NAS_THREADS*SLOT_CNT_W-1:0] lq_alloc;
  input wire [NAS_THREADS*SQ_CNT_W-1:0]   sq_count;
  input wire [NAS_THREADS*SLOT_CNT_W-1:0] sq_alloc;
  input wire [NAS_THREADS-1:0]            hold;
  input wire [NAS_THREADS-1:0]            flush;

  // ===========================================================================
  // Reference rule
  // ===========================================================================
  `include "sva/nas_alloc_room_rule.svh"

  // ===========================================================================
  // Reset and shared inputs
  // ===========================================================================
  // The flush port carries one thread, and the thread it names takes no
  // entry in that cycle.
  reg started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always @(*) begin
    if (!started_q) assume (!rst_n);
    assume (!(&flush));
  end

  // ===========================================================================
  // One unit per queue
  // ===========================================================================
  generate
    for (genvar q = 0; q < QUEUES; q++) begin : g_queue
      localparam IS_LQ = (q == 0);
      localparam MIN   = IS_LQ ? LQ_MIN : SQ_MIN;
      localparam POOL  = IS_LQ ? LQ_POOL : SQ_POOL;
      localparam CNT_W = IS_LQ ? LQ_CNT_W : SQ_CNT_W;
      localparam HALF  = MIN + POOL / 2;

      wire [NAS_THREADS*CNT_W-1:0]      count;
      wire [NAS_THREADS*SLOT_CNT_W-1:0] alloc;
      wire [NAS_THREADS*ROOM_W-1:0]     room;

      if (IS_LQ) begin : g_lq
        assign count = lq_count;
        assign alloc = lq_alloc;
      end else begin : g_sq
        assign count = sq_count;
        assign alloc = sq_alloc;
      end

      nas_alloc_room #(
          .MIN  (MIN),
          .POOL (POOL),
          .CNT_W(CNT_W)
      ) u_room (
          .clk  (clk),
          .rst_n(rst_n),
          .count(count),
          .alloc(alloc),
          .hold (hold),
          .flush(flush),
          .room (room)
      );

      // counts after this cycle's allocations
      int held[NAS_THREADS];

      always @(*) begin
        for (int t = 0; t < NAS_THREADS; t++) begin
          held[t] = int'(count[t*CNT_W+:CNT_W]) + int'(alloc[t*SLOT_CNT_W+:SLOT_CNT_W]);
        end
      end

      // -----------------------------------------------------------------------
      // Legal inputs
      // -----------------------------------------------------------------------
      // Up to two entries a cycle in all, each thread within the room it was
      // offered, at most M + P per thread and 2M + P together.
      always @(*) begin
        assume (int'(alloc[0+:SLOT_CNT_W]) + int'(alloc[SLOT_CNT_W+:SLOT_CNT_W]) <= 2);
        assume (held[0] + held[1] <= 2 * MIN + POOL);
        for (int t = 0; t < NAS_THREADS; t++) begin
          assume (alloc[t*SLOT_CNT_W+:SLOT_CNT_W] <= room[t*ROOM_W+:ROOM_W]);
          assume (held[t] <= MIN + POOL);
          if (flush[t]) assume (alloc[t*SLOT_CNT_W+:SLOT_CNT_W] == '0);
        end
      end

      // -----------------------------------------------------------------------
      // Contention and cap
      // -----------------------------------------------------------------------
      // The room worked out in cycle n is offered in n + 1, where a thread
      // contends when a counted take of it was accepted in one of the 128
      // cycles before. These are cycle n itself and the 127 cycles that the
      // countdown still covers. A take counts when the thread holds at least
      // MIN - 1 entries after it.
      reg  [NAS_THREADS*WINDOW_W-1:0] contend_q;
      wire [NAS_THREADS-1:0]          counted;
      wire [NAS_THREADS-1:0]          contending;
      wire [NAS_THREADS-1:0]          capped;

      for (genvar t = 0; t < NAS_THREADS; t++) begin : g_contend
        wire [WINDOW_W-1:0] left = contend_q[t*WINDOW_W+:WINDOW_W];

        assign counted[t]    = (alloc[t*SLOT_CNT_W+:SLOT_CNT_W] != '0) && (held[t] >= MIN - 1);
        assign contending[t] = counted[t] || (left != '0);
        assign capped[t]     = (held[t] >= HALF) && (held[1-t] < HALF) && contending[1-t];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            contend_q[t*WINDOW_W+:WINDOW_W] <= '0;
          end else if (counted[t]) begin
            contend_q[t*WINDOW_W+:WINDOW_W] <= WINDOW_W'(WINDOW_CYCLES - 1);
          end else if (left != '0) begin
            contend_q[t*WINDOW_W+:WINDOW_W] <= left - 1'b1;
          end
        end
      end

      // -----------------------------------------------------------------------
      // Model of the room and turn flops
      // -----------------------------------------------------------------------
      // Room starts at none, as both ready flops start low, and the turn at
      // thread 0.
      reg [NAS_THREADS*ROOM_W-1:0] room_expected_q;
      reg                          turn_expected_q;
      reg [NAS_THREADS*CNT_W-1:0]  held_q;
      reg [NAS_THREADS-1:0]        capped_q;

      wire [NAS_THREADS*ROOM_W:0] rule = room_rule(held[0], held[1], hold | flush, capped, |flush,
                                                      turn_expected_q, MIN, POOL);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          room_expected_q <= '0;
          turn_expected_q <= 1'b0;
          held_q          <= '0;
          capped_q        <= '0;
        end else begin
          room_expected_q <= rule[NAS_THREADS*ROOM_W-1:0];
          turn_expected_q <= turn_expected_q ^ rule[NAS_THREADS*ROOM_W];
          held_q          <= {CNT_W'(held[1]), CNT_W'(held[0])};
          capped_q        <= capped;
        end
      end

      // -----------------------------------------------------------------------
      // Properties
      // -----------------------------------------------------------------------
      // The pool part of a thread's room is what exceeds its unused minimum,
      // both taken from the counts the room was worked out from.
      int held_before[NAS_THREADS];
      int unused     [NAS_THREADS];
      int from_pool  [NAS_THREADS];
      int free_pool;

      always @(*) begin
        free_pool = POOL;
        for (int t = 0; t < NAS_THREADS; t++) begin
          held_before[t] = int'(held_q[t*CNT_W+:CNT_W]);
          unused[t]      = (held_before[t] < MIN) ? MIN - held_before[t] : 0;
          from_pool[t]   = int'(room[t*ROOM_W+:ROOM_W]) - unused[t];
          if (from_pool[t] < 0) from_pool[t] = 0;
          if (held_before[t] > MIN) free_pool = free_pool - (held_before[t] - MIN);
        end
      end

      always @(*) begin
        if (rst_n) begin
          a_room_rule : assert (room == room_expected_q);
          a_room_turn : assert (u_room.turn_q == turn_expected_q);
          a_room_pool_free : assert (from_pool[0] + from_pool[1] <= free_pool);
        end
      end

      // The unit's countdown is read by name and compared as a whole vector,
      // so a countdown of another width fails too. The induction needs this
      // tie, because no depth it can reach outlasts the window.
      always @(*) begin
        if (rst_n) begin
          a_room_contend : assert (u_room.contend_q == contend_q);
        end
      end

      for (genvar t = 0; t < NAS_THREADS; t++) begin : g_thread
        always @(*) begin
          if (rst_n) begin
            a_room_keep_minimum : assert (int'(room[t*ROOM_W+:ROOM_W]) + unused[1-t] +
                                          held_before[0] + held_before[1] <= 2 * MIN + POOL);
            if (capped_q[t]) begin
              a_room_cap : assert (room[t*ROOM_W+:ROOM_W] == ROOM_NONE);
            end
          end
        end
      end
    end
  endgenerate

endmodule
