// =============================================================================
// nas_amo_fence_sva.sv : FENCE tracker assertions
// =============================================================================

module nas_amo_fence_sva (
    clk,
    rst_n,
    disp_thread,
    lq_valid,
    lq_thread,
    rep_valid,
    fence_hold,
    fence_disp_ready,
    busy,
    block,
    pend_live,
    alloc_new,
    slot_fence,
    dep_all
);

`include "nas_params.vh"
`include "nas_defs.vh"

  localparam TRACKERS = NAS_THREADS * FENCE_TRACKERS;
  localparam REPORTS  = 2;
  localparam BOUND    = 4 * TRACKERS * REPORTS;

  input  logic                                clk;
  input  logic                                rst_n;
  input  logic [DISP_SLOTS*TID_W-1:0]         disp_thread;
  input  logic [LQ_ENTRIES-1:0]               lq_valid;
  input  logic [LQ_ENTRIES*TID_W-1:0]         lq_thread;
  input  logic                                rep_valid;
  input  logic [LQ_ENTRIES-1:0]               fence_hold;
  input  logic [NAS_THREADS-1:0]              fence_disp_ready;
  input  logic [TRACKERS-1:0]                 busy;
  input  logic [TRACKERS-1:0]                 block;
  input  logic [TRACKERS*REPORTS-1:0]         pend_live;
  input  logic [TRACKERS-1:0]                 alloc_new;
  input  logic [DISP_SLOTS-1:0]               slot_fence;
  input  logic [LQ_ENTRIES*FENCE_TRACKERS-1:0] dep_all;

  a_block_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (block & ~busy) == '0);

  a_rep_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rep_valid == (pend_live != '0));

  a_hold_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (fence_hold & ~lq_valid) == '0);

  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_new & busy) == '0);

  generate
    for (genvar t = 0; t < NAS_THREADS; t++) begin : g_thread
      // ready is low exactly while both trackers of the thread are busy, from
      // the second cycle out of reset
      a_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
                       $past(rst_n) |->
                       fence_disp_ready[t] == !(&busy[t*FENCE_TRACKERS+:FENCE_TRACKERS]));

      // a FENCE group takes exactly one free tracker of its thread
      a_take_free :
      assert property (@(posedge clk) disable iff (!rst_n)
                       (slot_fence[0] && disp_thread[0+:TID_W] == TID_W'(t)) ||
                       (slot_fence[1] && disp_thread[TID_W+:TID_W] == TID_W'(t)) |->
                       !(&busy[t*FENCE_TRACKERS+:FENCE_TRACKERS]) &&
                               $onehot(alloc_new[t*FENCE_TRACKERS+:FENCE_TRACKERS]));

      a_take_by_fence :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !(slot_fence[0] && disp_thread[0+:TID_W] == TID_W'(t)) &&
                       !(slot_fence[1] && disp_thread[TID_W+:TID_W] == TID_W'(t)) |->
                       alloc_new[t*FENCE_TRACKERS+:FENCE_TRACKERS] == '0);
    end

    // a load only waits on a tracker of its own thread that still blocks
    for (genvar i = 0; i < LQ_ENTRIES; i++) begin : g_entry
      a_dep_blocks :
      assert property (@(posedge clk) disable iff (!rst_n)
                       lq_valid[i] |-> (dep_all[i*FENCE_TRACKERS+:FENCE_TRACKERS] &
                                        ~block[int'(lq_thread[i*TID_W+:TID_W])*FENCE_TRACKERS+:
                                               FENCE_TRACKERS]) == '0);
    end

    // every FENCE is reported within a bounded time
    for (genvar i = 0; i < TRACKERS * REPORTS; i++) begin : g_report
      a_reported :
      assert property (@(posedge clk) disable iff (!rst_n)
                       pend_live[i] |-> ##[0:BOUND] !pend_live[i]);
    end
  endgenerate

endmodule

bind nas_amo_fence nas_amo_fence_sva u_sva (.*);
