// =============================================================================
// nas_alloc_room_cov.sv : pool splits and minimums of each queue
// =============================================================================

module nas_alloc_room_cov (
    clk,
    rst_n,
    count,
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

  localparam [CNT_W-1:0] AT_MIN  = CNT_W'(MIN);
  localparam [CNT_W-1:0] AT_FULL = CNT_W'(MIN + POOL);

  input logic                         clk;
  input logic                         rst_n;
  input logic [NAS_THREADS*CNT_W-1:0] count;
  input logic                         turn_q;
  input logic                         split_next;

  logic min0_full1;
  logic min1_full0;

  assign min0_full1 = (count[0+:CNT_W] == AT_MIN) && (count[CNT_W+:CNT_W] == AT_FULL);
  assign min1_full0 = (count[CNT_W+:CNT_W] == AT_MIN) && (count[0+:CNT_W] == AT_FULL);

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
  end

endmodule

bind nas_alloc_room nas_alloc_room_cov #(
    .MIN  (MIN),
    .POOL (POOL),
    .CNT_W(CNT_W)
) u_cov (.*);
