// =============================================================================
// nas_amo_hold_sva.sv : load hold count assertions
// =============================================================================

module nas_amo_hold_sva (
    clk,
    rst_n,
    alloc_flush_f1,
    lq_valid,
    lq_flush_kill,
    sq_hold_kill,
    sq_finish,
    disp_count,
    done_count,
    lr_finish,
    amo_load_hold
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // A thread holds at most 48 LQ and 36 SQ entries, each at most one hold op
  localparam HOLD_MAX = 84;

  input  logic                                clk;
  input  logic                                rst_n;
  input  logic                                alloc_flush_f1;
  input  logic [LQ_ENTRIES-1:0]               lq_valid;
  input  logic [LQ_ENTRIES-1:0]               lq_flush_kill;
  input  logic [SQ_ENTRIES-1:0]               sq_hold_kill;
  input  logic [NAS_THREADS-1:0]              sq_finish;
  input  logic [NAS_THREADS*HOLD_SEQ_W-1:0]   disp_count;
  input  logic [NAS_THREADS*HOLD_SEQ_W-1:0]   done_count;
  input  logic [NAS_THREADS-1:0]              lr_finish;
  input  logic [LQ_ENTRIES-1:0]               amo_load_hold;

  a_hold_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $past(rst_n) |-> (amo_load_hold & ~$past(lq_valid)) == '0);

  a_kill_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !alloc_flush_f1 |-> lq_flush_kill == '0 && sq_hold_kill == '0);

  generate
    for (genvar t = 0; t < NAS_THREADS; t++) begin : g_thread
      // ended ops never pass the dispatched ones
      a_count_order :
      assert property (@(posedge clk) disable iff (!rst_n)
                       int'(HOLD_SEQ_W'(disp_count[t*HOLD_SEQ_W+:HOLD_SEQ_W] -
                                        done_count[t*HOLD_SEQ_W+:HOLD_SEQ_W])) <= HOLD_MAX);

      // hold ops end one at a time, at the head of their thread
      a_one_end :
      assert property (@(posedge clk) disable iff (!rst_n) !(lr_finish[t] && sq_finish[t]));
    end
  endgenerate

endmodule

bind nas_amo_hold nas_amo_hold_sva u_sva (.*);
