// =============================================================================
// nas_alloc_room_cov.sv : pool splits, caps and minimums of each queue
// =============================================================================

module nas_alloc_room_cov (
    clk,
    rst_n,
    count,
    alloc,
    hold,
    flush,
    contend_q,
    turn_q,
    split_next
);

`include "nas_params.vh"

  parameter MIN   = 16;
  parameter POOL  = 32;
  parameter CNT_W = 7;

  // Both queues bind this checker, told apart by their sizes. The odd entry
  // of a short pool goes to the thread that the turn flop names.
  localparam bit IS_LQ = (MIN == LQ_MIN) && (POOL == LQ_POOL);
  localparam bit IS_SQ = (MIN == SQ_MIN) && (POOL == SQ_POOL);

  localparam int SLOT_CNT_W = 2;
  localparam int HALF       = MIN + POOL / 2;

  localparam [CNT_W-1:0] AT_MIN  = CNT_W'(MIN);
  localparam [CNT_W-1:0] AT_FULL = CNT_W'(MIN + POOL);

  input logic                              clk;
  input logic                              rst_n;
  input logic [NAS_THREADS*CNT_W-1:0]      count;
  input logic [NAS_THREADS*SLOT_CNT_W-1:0] alloc;
  input logic [NAS_THREADS-1:0]            hold;
  input logic [NAS_THREADS-1:0]            flush;
  input logic [NAS_THREADS*CONTEND_W-1:0]  contend_q;
  input logic                              turn_q;
  input logic                              split_next;

  logic min0_full1;
  logic min1_full0;

  assign min0_full1 = (count[0+:CNT_W] == AT_MIN) && (count[CNT_W+:CNT_W] == AT_FULL);
  assign min1_full0 = (count[CNT_W+:CNT_W] == AT_MIN) && (count[0+:CNT_W] == AT_FULL);

  // Worked out again from the counts and takes of the cycle. A take counts
  // when it leaves the thread at its minimum less one or more. A capped
  // thread counts only while it is neither held nor flushed, so the cap is
  // what keeps it from the pool. A lapse is the last cycle of the other
  // thread's countdown without a counted take, with the thread at half or
  // more.
  logic [NAS_THREADS-1:0] at_half;
  logic [NAS_THREADS-1:0] counted;
  logic [NAS_THREADS-1:0] contends;
  logic [NAS_THREADS-1:0] cap_only;
  logic [NAS_THREADS-1:0] lapse;

  always_comb begin
    for (int t = 0; t < NAS_THREADS; t++) begin
      at_half[t]  = int'(count[t*CNT_W+:CNT_W]) + int'(alloc[t*SLOT_CNT_W+:SLOT_CNT_W]) >= HALF;
      counted[t]  = (alloc[t*SLOT_CNT_W+:SLOT_CNT_W] != '0) &&
          int'(count[t*CNT_W+:CNT_W]) + int'(alloc[t*SLOT_CNT_W+:SLOT_CNT_W]) >= MIN - 1;
      contends[t] = counted[t] || (contend_q[t*CONTEND_W+:CONTEND_W] != '0);
    end
    for (int t = 0; t < NAS_THREADS; t++) begin
      cap_only[t] = at_half[t] && !at_half[1-t] && contends[1-t] && !hold[t] && !flush[t];
      lapse[t]    = at_half[t] && (contend_q[(1-t)*CONTEND_W+:CONTEND_W] == CONTEND_W'(1)) &&
          !counted[1-t];
    end
  end

  // ===========================================================================
  // Load queue
  // ===========================================================================
  if (IS_LQ) begin : g_lq
    c_lq_split_odd_t0 : cover property (@(posedge clk) disable iff (!rst_n)
        split_next && (turn_q == 1'b0));
    c_lq_split_odd_t1 : cover property (@(posedge clk) disable iff (!rst_n)
        split_next && (turn_q == 1'b1));
    c_lq_min_t0_pool_t1 : cover property (@(posedge clk) disable iff (!rst_n) min0_full1);
    c_lq_min_t1_pool_t0 : cover property (@(posedge clk) disable iff (!rst_n) min1_full0);
    c_lq_cap_t0 : cover property (@(posedge clk) disable iff (!rst_n) cap_only[0]);
    c_lq_cap_t1 : cover property (@(posedge clk) disable iff (!rst_n) cap_only[1]);
    c_lq_lapse_t0 : cover property (@(posedge clk) disable iff (!rst_n) lapse[0]);
    c_lq_lapse_t1 : cover property (@(posedge clk) disable iff (!rst_n) lapse[1]);
  end

  // ===========================================================================
  // Store queue
  // ===========================================================================
  if (IS_SQ) begin : g_sq
    c_sq_split_odd_t0 : cover property (@(posedge clk) disable iff (!rst_n)
        split_next && (turn_q == 1'b0));
    c_sq_split_odd_t1 : cover property (@(posedge clk) disable iff (!rst_n)
        split_next && (turn_q == 1'b1));
    c_sq_min_t0_pool_t1 : cover property (@(posedge clk) disable iff (!rst_n) min0_full1);
    c_sq_min_t1_pool_t0 : cover property (@(posedge clk) disable iff (!rst_n) min1_full0);
    c_sq_cap_t0 : cover property (@(posedge clk) disable iff (!rst_n) cap_only[0]);
    c_sq_cap_t1 : cover property (@(posedge clk) disable iff (!rst_n) cap_only[1]);
    c_sq_lapse_t0 : cover property (@(posedge clk) disable iff (!rst_n) lapse[0]);
    c_sq_lapse_t1 : cover property (@(posedge clk) disable iff (!rst_n) lapse[1]);
  end

endmodule

bind nas_alloc_room nas_alloc_room_cov #(
    .MIN  (MIN),
    .POOL (POOL),
    .CNT_W(CNT_W)
) u_cov (.*);
