// =============================================================================
// nas_amo_sva.sv : drain and completion port assertions
// =============================================================================

module nas_amo_sva (
    clk,
    rst_n,
    disp_thread,
    alloc_accept_d0,
    alloc_flush_f1,
    alloc_flush_thread_f1,
    alloc_flush_rob_tag_f1,
    sq_dr_valid,
    sq_dr_thread,
    sq_dr_kind,
    sq_dr_addr,
    sq_dr_data,
    sq_dr_mask,
    sq_cmpl_valid,
    sq_cmpl_thread,
    sq_cmpl_rob_tag,
    sq_cmpl_trap,
    sq_cmpl_cause,
    l1dr_req_ready,
    l1dr_resp_valid,
    l1dr_resp_status,
    l1dr_resp_mshr,
    l1dr_req_valid,
    l1dr_req_thread,
    l1dr_req_kind,
    l1dr_req_addr,
    l1dr_req_data,
    l1dr_req_mask,
    amo_dr_ready,
    amo_dr_resp_valid,
    amo_dr_resp_status,
    amo_dr_resp_mshr,
    amo_sq_cmpl_ready,
    cmpl_valid,
    cmpl_thread,
    cmpl_rob_tag,
    cmpl_trap,
    cmpl_cause,
    cmpl_data,
    amo_disp_ready,
    run_q,
    push,
    push_count,
    queue_count,
    queue_live_q,
    head_live,
    head_drop,
    queue_grant,
    queue_pop,
    sq_take
);

`include "nas_params.vh"
`include "nas_defs.vh"

  localparam integer QUEUE_DEPTH = 4;
  localparam integer QUEUE_CNT_W = 3;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  logic                                clk;
  input  logic                                rst_n;
  input  logic [DISP_SLOTS*TID_W-1:0]         disp_thread;
  input  logic [DISP_SLOTS-1:0]               alloc_accept_d0;
  input  logic                                alloc_flush_f1;
  input  logic [TID_W-1:0]                    alloc_flush_thread_f1;
  input  logic [ROB_TAG_W-1:0]                alloc_flush_rob_tag_f1;
  input  logic                                sq_dr_valid;
  input  logic [TID_W-1:0]                    sq_dr_thread;
  input  logic [DRAIN_KIND_W-1:0]             sq_dr_kind;
  input  logic [PA_W-1:0]                     sq_dr_addr;
  input  logic [DATA_W-1:0]                   sq_dr_data;
  input  logic [MASK_W-1:0]                   sq_dr_mask;
  input  logic                                sq_cmpl_valid;
  input  logic [TID_W-1:0]                    sq_cmpl_thread;
  input  logic [ROB_TAG_W-1:0]                sq_cmpl_rob_tag;
  input  logic                                sq_cmpl_trap;
  input  logic [CAUSE_W-1:0]                  sq_cmpl_cause;
  input  logic                                l1dr_req_ready;
  input  logic                                l1dr_resp_valid;
  input  logic [L1_STATUS_W-1:0]              l1dr_resp_status;
  input  logic [MSHR_W-1:0]                   l1dr_resp_mshr;
  input  logic                                l1dr_req_valid;
  input  logic [TID_W-1:0]                    l1dr_req_thread;
  input  logic [DRAIN_KIND_W-1:0]             l1dr_req_kind;
  input  logic [PA_W-1:0]                     l1dr_req_addr;
  input  logic [DATA_W-1:0]                   l1dr_req_data;
  input  logic [MASK_W-1:0]                   l1dr_req_mask;
  input  logic                                amo_dr_ready;
  input  logic                                amo_dr_resp_valid;
  input  logic [L1_STATUS_W-1:0]              amo_dr_resp_status;
  input  logic [MSHR_W-1:0]                   amo_dr_resp_mshr;
  input  logic                                amo_sq_cmpl_ready;
  input  logic                                cmpl_valid;
  input  logic [TID_W-1:0]                    cmpl_thread;
  input  logic [ROB_TAG_W-1:0]                cmpl_rob_tag;
  input  logic                                cmpl_trap;
  input  logic [CAUSE_W-1:0]                  cmpl_cause;
  input  logic [DATA_W-1:0]                   cmpl_data;
  input  logic [NAS_THREADS-1:0]              amo_disp_ready;
  input  logic                                run_q;
  input  logic [DISP_SLOTS-1:0]               push;
  input  logic [QUEUE_CNT_W-1:0]              push_count;
  input  logic [QUEUE_CNT_W-1:0]              queue_count;
  input  logic [QUEUE_DEPTH-1:0]              queue_live_q;
  input  logic                                head_live;
  input  logic                                head_drop;
  input  logic                                queue_grant;
  input  logic                                queue_pop;
  input  logic                                sq_take;

  // ---------------------------------------------------------------------------
  // Flush reference
  // ---------------------------------------------------------------------------
  function automatic logic killed(input logic [TID_W-1:0] thread,
                                  input logic [ROB_TAG_W-1:0] rob_tag);
    logic [ROB_TAG_W-1:0] diff;
    diff = rob_tag - $sampled(alloc_flush_rob_tag_f1);
    return $sampled(alloc_flush_f1) && (thread == $sampled(alloc_flush_thread_f1)) &&
           !diff[ROB_TAG_W-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Flops are reset at the first edge when the reset starts low without a
  // falling edge, so that edge is not checked.
  logic past_first_edge_q;

  initial past_first_edge_q = 1'b0;

  always @(posedge clk) past_first_edge_q <= 1'b1;

  a_quiet_in_reset :
  assert property (@(posedge clk)
                   past_first_edge_q && !rst_n |-> !l1dr_req_valid && !amo_dr_ready && !cmpl_valid &&
                              !amo_sq_cmpl_ready && amo_disp_ready == '0);

  // ---------------------------------------------------------------------------
  // Drain pass-through
  // ---------------------------------------------------------------------------
  a_drain_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1dr_req_valid == (sq_dr_valid && run_q) &&
                   amo_dr_ready == (l1dr_req_ready && run_q));

  a_drain_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1dr_req_valid |-> l1dr_req_thread == sq_dr_thread &&
                                      l1dr_req_kind == sq_dr_kind &&
                                      l1dr_req_addr == sq_dr_addr &&
                                      l1dr_req_data == sq_dr_data &&
                                      l1dr_req_mask == sq_dr_mask);

  a_drain_response_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   amo_dr_resp_valid == (l1dr_resp_valid && run_q));

  a_drain_response :
  assert property (@(posedge clk) disable iff (!rst_n)
                   amo_dr_resp_valid |-> amo_dr_resp_status == l1dr_resp_status &&
                                         amo_dr_resp_mshr == l1dr_resp_mshr);

  a_drain_addr_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1dr_req_valid |-> l1dr_req_addr[WORD_OFS_W-1:0] == '0);

  // A refused request is held, unless a refusing response rewinds its thread
  a_drain_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1dr_req_valid && !l1dr_req_ready &&
                   !(l1dr_resp_valid && l1dr_resp_status != DR_RESP_ACK) |=>
                   (l1dr_req_valid && $stable(l1dr_req_thread) && $stable(l1dr_req_kind) &&
                    $stable(l1dr_req_addr) && $stable(l1dr_req_data) &&
                    $stable(l1dr_req_mask)) ||
                   (l1dr_resp_valid && l1dr_resp_status != DR_RESP_ACK));

  a_drain_resp_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1dr_resp_valid |-> $past(l1dr_req_valid && l1dr_req_ready, 2));

  // ---------------------------------------------------------------------------
  // SQ completion offer
  // ---------------------------------------------------------------------------
  a_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sq_cmpl_valid && !amo_sq_cmpl_ready |=>
                   (sq_cmpl_valid && $stable(sq_cmpl_thread) && $stable(sq_cmpl_rob_tag) &&
                    $stable(sq_cmpl_trap) && $stable(sq_cmpl_cause)) ||
                   killed($past(sq_cmpl_thread), $past(sq_cmpl_rob_tag)));

  a_offer_not_flushed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sq_cmpl_valid |-> !killed(sq_cmpl_thread, sq_cmpl_rob_tag));

  a_offer_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sq_take |-> cmpl_valid && cmpl_thread == sq_cmpl_thread &&
                               cmpl_rob_tag == sq_cmpl_rob_tag && cmpl_trap == sq_cmpl_trap &&
                               cmpl_cause == sq_cmpl_cause);

  // ---------------------------------------------------------------------------
  // Completion port
  // ---------------------------------------------------------------------------
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmpl_valid == (sq_take || queue_grant) && !(sq_take && queue_grant));

  a_queue_report :
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_grant |-> cmpl_trap && cmpl_cause == CAUSE_ILLEGAL);

  a_cmpl_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n) cmpl_valid |-> cmpl_data == '0);

  a_cmpl_not_flushed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmpl_valid |-> !killed(cmpl_thread, cmpl_rob_tag));

  // each side waits at most one cycle for the other
  a_fair_sq :
  assert property (@(posedge clk) disable iff (!rst_n)
                   run_q && sq_cmpl_valid && !amo_sq_cmpl_ready |=> amo_sq_cmpl_ready);

  a_fair_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
                   run_q && head_live && !queue_grant |=> queue_grant || head_drop);

  // ---------------------------------------------------------------------------
  // Queue bounds
  // ---------------------------------------------------------------------------
  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= QUEUE_CNT_W'(QUEUE_DEPTH));

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   int'(queue_count) + int'(push_count) - int'(queue_pop) <= QUEUE_DEPTH);

  a_queue_full_no_push :
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_count == QUEUE_CNT_W'(QUEUE_DEPTH) |-> push_count == '0);

  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_count != '0);

  a_queue_live_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $countones(queue_live_q) <= int'(queue_count));

  a_push_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
                   push != '0 |-> amo_disp_ready == '1);

  a_ready_threads :
  assert property (@(posedge clk) disable iff (!rst_n)
                   amo_disp_ready == '0 || amo_disp_ready == '1);

  // Checks nas_alloc: no op of a thread is accepted in the cycle after its flush
  a_no_accept_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_flush_f1 |->
                   !(alloc_accept_d0[0] && disp_thread[0+:TID_W] == alloc_flush_thread_f1) &&
                   !(alloc_accept_d0[1] && disp_thread[TID_W+:TID_W] == alloc_flush_thread_f1));

endmodule

bind nas_amo nas_amo_sva u_sva (.*);
