// =============================================================================
// nas_alloc_room_sva.sv : dispatch room against the split and the cap
// =============================================================================

module nas_alloc_room_sva (
    clk,
    rst_n,
    count,
    alloc,
    hold,
    flush,
    room,
    turn_q
);

`include "nas_params.vh"
`include "nas_defs.vh"

  parameter MIN   = 16;
  parameter POOL  = 32;
  parameter CNT_W = 7;

  localparam SLOT_CNT_W    = 2;
  localparam HALF          = MIN + POOL / 2;
  localparam WINDOW_CYCLES = 128;
  localparam WINDOW_W      = $clog2(WINDOW_CYCLES);

  input logic                              clk;
  input logic                              rst_n;
  input logic [NAS_THREADS*CNT_W-1:0]      count;
  input logic [NAS_THREADS*SLOT_CNT_W-1:0] alloc;
  input logic [NAS_THREADS-1:0]            hold;
  input logic [NAS_THREADS-1:0]            flush;
  input logic [NAS_THREADS*ROOM_W-1:0]     room;
  input logic                              turn_q;

  // ===========================================================================
  // Reference rule
  // ===========================================================================
  `include "sva/nas_alloc_room_rule.svh"

  // ===========================================================================
  // Contention and cap
  // ===========================================================================
  // Room worked out in cycle n is offered in n + 1, where a thread contends
  // when a counted take of it was accepted in one of the 128 cycles before.
  // These are cycle n itself and the 127 cycles that the countdown still
  // covers. A take counts when the thread holds at least MIN - 1 entries
  // after it.
  logic [NAS_THREADS-1:0][WINDOW_W-1:0] contend_q;
  logic [NAS_THREADS-1:0]               counted;
  logic [NAS_THREADS-1:0]               contending;
  logic [NAS_THREADS-1:0]               capped;
  int                                   held[NAS_THREADS];

  always_comb begin
    for (int t = 0; t < NAS_THREADS; t++) begin
      held[t]       = int'(count[t*CNT_W+:CNT_W]) + int'(alloc[t*SLOT_CNT_W+:SLOT_CNT_W]);
      counted[t]    = (alloc[t*SLOT_CNT_W+:SLOT_CNT_W] != '0) && (held[t] >= MIN - 1);
      contending[t] = counted[t] || (contend_q[t] != '0);
    end
    for (int t = 0; t < NAS_THREADS; t++) begin
      capped[t] = (held[t] >= HALF) && (held[1-t] < HALF) && contending[1-t];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      contend_q <= '0;
    end else begin
      for (int t = 0; t < NAS_THREADS; t++) begin
        if (counted[t]) begin
          contend_q[t] <= WINDOW_W'(WINDOW_CYCLES - 1);
        end else if (contend_q[t] != '0) begin
          contend_q[t] <= contend_q[t] - 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Room and turn one cycle later
  // ===========================================================================
  logic [NAS_THREADS*ROOM_W:0]   rule;
  logic [NAS_THREADS*ROOM_W-1:0] room_expected_q;
  logic                          turn_expected_q;
  logic [NAS_THREADS-1:0]        capped_q;
  int                            held_q[NAS_THREADS];

  assign rule = room_rule(held[0], held[1], hold | flush, capped, |flush, turn_expected_q, MIN,
                          POOL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_expected_q <= '0;
      turn_expected_q <= 1'b0;
      capped_q        <= '0;
      held_q[0]       <= 0;
      held_q[1]       <= 0;
    end else begin
      room_expected_q <= rule[NAS_THREADS*ROOM_W-1:0];
      turn_expected_q <= turn_expected_q ^ rule[NAS_THREADS*ROOM_W];
      capped_q        <= capped;
      held_q[0]       <= held[0];
      held_q[1]       <= held[1];
    end
  end

  a_room_rule : assert property (@(posedge clk) disable iff (!rst_n) room == room_expected_q);
  a_room_turn : assert property (@(posedge clk) disable iff (!rst_n) turn_q == turn_expected_q);

  // ===========================================================================
  // Pool and minimums
  // ===========================================================================
  // The pool part of a thread's room is what exceeds its unused minimum,
  // both taken from the counts the room was worked out from.
  int unused   [NAS_THREADS];
  int from_pool[NAS_THREADS];
  int free_pool;

  always_comb begin
    free_pool = POOL;
    for (int t = 0; t < NAS_THREADS; t++) begin
      unused[t]    = (held_q[t] < MIN) ? MIN - held_q[t] : 0;
      from_pool[t] = int'(room[t*ROOM_W+:ROOM_W]) - unused[t];
      if (from_pool[t] < 0) from_pool[t] = 0;
      if (held_q[t] > MIN) free_pool = free_pool - (held_q[t] - MIN);
    end
  end

  a_room_pool_free : assert property (@(posedge clk) disable iff (!rst_n)
      from_pool[0] + from_pool[1] <= free_pool);

  generate
    for (genvar t = 0; t < NAS_THREADS; t++) begin : g_thread
      a_room_keep_minimum : assert property (@(posedge clk) disable iff (!rst_n)
          int'(room[t*ROOM_W+:ROOM_W]) + unused[1-t] + held_q[0] + held_q[1] <= 2 * MIN + POOL);
      a_room_cap : assert property (@(posedge clk) disable iff (!rst_n)
          capped_q[t] |-> room[t*ROOM_W+:ROOM_W] == ROOM_NONE);
    end
  endgenerate

endmodule

bind nas_alloc_room nas_alloc_room_sva #(
    .MIN  (MIN),
    .POOL (POOL),
    .CNT_W(CNT_W)
) u_sva (.*);
