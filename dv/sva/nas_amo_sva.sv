// =============================================================================
// nas_amo_sva.sv : atomics, fences and port assertions
// =============================================================================

// =============================================================================
// Unit ports, drain lock and completion
// =============================================================================
module nas_amo_sva (
    clk,
    rst_n,
    alloc_accept_d0,
    disp_thread,
    alloc_flush_f1,
    alloc_flush_thread_f1,
    alloc_flush_rob_tag_f1,
    sq_valid,
    sq_flush_kill,
    sq_cmpl_valid,
    sq_cmpl_thread,
    sq_cmpl_rob_tag,
    sq_cmpl_trap,
    sq_cmpl_cause,
    ldp_ld_req_valid,
    ldp_ld_req_lock,
    l1ld_resp_valid,
    l1ld_resp0_status,
    l1ld_req_valid,
    l1ld_req_lock,
    amo_ld_resp_valid,
    l1dr_req_ready,
    l1dr_resp_valid,
    l1dr_resp_status,
    l1dr_req_valid,
    l1dr_req_thread,
    l1dr_req_kind,
    l1dr_req_addr,
    l1dr_req_data,
    l1dr_req_mask,
    amo_dr_ready,
    amo_dr_resp_valid,
    amo_sq_cmpl_ready,
    cmpl_valid,
    cmpl_thread,
    cmpl_rob_tag,
    cmpl_trap,
    cmpl_cause,
    cmpl_data,
    amo_disp_ready,
    amo_sel_block,
    run_q,
    show_sq,
    show_amo,
    held_sq_q,
    own_flight2_q,
    lock_flight1_q,
    lock_flight2_q,
    entry_atomic,
    entry_performed,
    sq_thread,
    amo_sq_release,
    head_done,
    resv_valid,
    resv_addr,
    resv_set,
    exec_sel_block,
    exec_ld_req_valid,
    exec_drain_gate,
    exec_rep_valid,
    exec_perform,
    exec_entry,
    exec_thread,
    exec_active,
    sq_take,
    fence_take,
    exec_take,
    fence_rep_valid
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  logic                                clk;
  input  logic                                rst_n;
  input  logic [DISP_SLOTS-1:0]               alloc_accept_d0;
  input  logic [DISP_SLOTS*TID_W-1:0]         disp_thread;
  input  logic                                alloc_flush_f1;
  input  logic [TID_W-1:0]                    alloc_flush_thread_f1;
  input  logic [ROB_TAG_W-1:0]                alloc_flush_rob_tag_f1;
  input  logic [SQ_ENTRIES-1:0]               sq_valid;
  input  logic [SQ_ENTRIES-1:0]               sq_flush_kill;
  input  logic                                sq_cmpl_valid;
  input  logic [TID_W-1:0]                    sq_cmpl_thread;
  input  logic [ROB_TAG_W-1:0]                sq_cmpl_rob_tag;
  input  logic                                sq_cmpl_trap;
  input  logic [CAUSE_W-1:0]                  sq_cmpl_cause;
  input  logic [LD_PIPES-1:0]                 ldp_ld_req_valid;
  input  logic [LD_PIPES-1:0]                 ldp_ld_req_lock;
  input  logic [LD_PIPES-1:0]                 l1ld_resp_valid;
  input  logic [L1_STATUS_W-1:0]              l1ld_resp0_status;
  input  logic [LD_PIPES-1:0]                 l1ld_req_valid;
  input  logic [LD_PIPES-1:0]                 l1ld_req_lock;
  input  logic [LD_PIPES-1:0]                 amo_ld_resp_valid;
  input  logic                                l1dr_req_ready;
  input  logic                                l1dr_resp_valid;
  input  logic [L1_STATUS_W-1:0]              l1dr_resp_status;
  input  logic                                l1dr_req_valid;
  input  logic [TID_W-1:0]                    l1dr_req_thread;
  input  logic [DRAIN_KIND_W-1:0]             l1dr_req_kind;
  input  logic [PA_W-1:0]                     l1dr_req_addr;
  input  logic [DATA_W-1:0]                   l1dr_req_data;
  input  logic [MASK_W-1:0]                   l1dr_req_mask;
  input  logic                                amo_dr_ready;
  input  logic                                amo_dr_resp_valid;
  input  logic                                amo_sq_cmpl_ready;
  input  logic                                cmpl_valid;
  input  logic [TID_W-1:0]                    cmpl_thread;
  input  logic [ROB_TAG_W-1:0]                cmpl_rob_tag;
  input  logic                                cmpl_trap;
  input  logic [CAUSE_W-1:0]                  cmpl_cause;
  input  logic [DATA_W-1:0]                   cmpl_data;
  input  logic [NAS_THREADS-1:0]              amo_disp_ready;
  input  logic [LD_PIPES-1:0]                 amo_sel_block;
  input  logic                                run_q;
  input  logic                                show_sq;
  input  logic                                show_amo;
  input  logic                                held_sq_q;
  input  logic                                own_flight2_q;
  input  logic                                lock_flight1_q;
  input  logic                                lock_flight2_q;
  input  logic [SQ_ENTRIES-1:0]               entry_atomic;
  input  logic [SQ_ENTRIES-1:0]               entry_performed;
  input  logic [SQ_ENTRIES*TID_W-1:0]         sq_thread;
  input  logic [SQ_ENTRIES-1:0]               amo_sq_release;
  input  logic [NAS_THREADS-1:0]              head_done;
  input  logic [NAS_THREADS-1:0]              resv_valid;
  input  logic [NAS_THREADS*WORD_ADDR_W-1:0]  resv_addr;
  input  logic [NAS_THREADS-1:0]              resv_set;
  input  logic                                exec_sel_block;
  input  logic                                exec_ld_req_valid;
  input  logic                                exec_drain_gate;
  input  logic                                exec_rep_valid;
  input  logic                                exec_perform;
  input  logic [SQ_ENTRIES-1:0]               exec_entry;
  input  logic [TID_W-1:0]                    exec_thread;
  input  logic                                exec_active;
  input  logic                                sq_take;
  input  logic                                fence_take;
  input  logic                                exec_take;
  input  logic                                fence_rep_valid;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic killed(input logic [TID_W-1:0] thread,
                                  input logic [ROB_TAG_W-1:0] rob_tag);
    logic [ROB_TAG_W-1:0] diff;
    diff = rob_tag - $sampled(alloc_flush_rob_tag_f1);
    return $sampled(alloc_flush_f1) && (thread == $sampled(alloc_flush_thread_f1)) &&
           !diff[ROB_TAG_W-1];
  endfunction

  // the reservation of a thread holds the granule of a drain address
  function automatic logic resv_holds(input logic [TID_W-1:0] thread,
                                      input logic [WORD_ADDR_W-1:0] word);
    logic [NAS_THREADS-1:0]             valids;
    logic [NAS_THREADS*WORD_ADDR_W-1:0] addrs;
    valids = $sampled(resv_valid);
    addrs  = $sampled(resv_addr);
    return valids[thread] && (addrs[thread*WORD_ADDR_W+:WORD_ADDR_W] == word);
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
                              !amo_sq_cmpl_ready && amo_disp_ready == '0 && !exec_ld_req_valid &&
                              amo_sel_block == '0);

  // ---------------------------------------------------------------------------
  // Drain port
  // ---------------------------------------------------------------------------
  a_drain_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(show_sq && show_amo));

  a_drain_addr_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1dr_req_valid |-> l1dr_req_addr[WORD_OFS_W-1:0] == '0);

  a_drain_resp_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1dr_resp_valid |-> $past((l1dr_req_valid && l1dr_req_ready), 2));

  a_drain_sq_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   show_sq |-> l1dr_req_kind == DRAIN_STORE);

  a_drain_ready_sq :
  assert property (@(posedge clk) disable iff (!rst_n)
                   amo_dr_ready |-> show_sq && l1dr_req_ready);

  a_drain_resp_sq :
  assert property (@(posedge clk) disable iff (!rst_n)
                   amo_dr_resp_valid |-> l1dr_resp_valid && !own_flight2_q);

  // A refused request is held, unless a refusing response rewinds its thread
  a_drain_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1dr_req_valid && !l1dr_req_ready &&
                   !(l1dr_resp_valid && l1dr_resp_status != DR_RESP_ACK) |=>
                   (l1dr_req_valid && $stable(l1dr_req_thread) && $stable(l1dr_req_kind) &&
                    $stable(l1dr_req_addr) && $stable(l1dr_req_data) &&
                    $stable(l1dr_req_mask)) ||
                   (l1dr_resp_valid && l1dr_resp_status != DR_RESP_ACK));

  a_held_source :
  assert property (@(posedge clk) disable iff (!rst_n)
                   held_sq_q && $past(sq_valid) != '0 |-> !show_amo);

  // an SC is first shown to the L1 only while its thread holds the granule
  logic sc_waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sc_waiting_q <= 1'b0;
    else sc_waiting_q <= l1dr_req_valid && !l1dr_req_ready && l1dr_req_kind == DRAIN_SC;
  end

  a_sc_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1dr_req_valid && l1dr_req_kind == DRAIN_SC && !sc_waiting_q |->
                   resv_holds(l1dr_req_thread, l1dr_req_addr[PA_W-1:WORD_OFS_W]));

  a_atomic_drains_own :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1dr_req_valid && l1dr_req_kind != DRAIN_STORE |-> show_amo);

  // ---------------------------------------------------------------------------
  // Line lock
  // ---------------------------------------------------------------------------
  // From the locked request until the unlocking drain is accepted, no other
  // drain is accepted. The request cycle is included, because a drain taken
  // then would not be seen by the locked read.
  logic lock_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lock_q <= 1'b0;
    else if ((l1dr_req_valid && l1dr_req_ready) && l1dr_req_kind == DRAIN_UNLOCK) lock_q <= 1'b0;
    else if (lock_flight2_q && l1ld_resp_valid[0] && l1ld_resp0_status == LD_RESP_HIT) lock_q <= 1'b1;
  end

  a_lock_no_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (lock_q || exec_ld_req_valid || lock_flight1_q || lock_flight2_q) &&
                   l1dr_req_valid && l1dr_req_ready |-> l1dr_req_kind == DRAIN_UNLOCK);

  a_unlock_in_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1dr_req_valid && l1dr_req_kind == DRAIN_UNLOCK |-> lock_q);

  // input assumption: the L1 acks every unlocking drain
  a_unlock_acked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (l1dr_req_valid && l1dr_req_ready) && l1dr_req_kind == DRAIN_UNLOCK |->
                   ##2 l1dr_resp_valid && l1dr_resp_status == DR_RESP_ACK);

  // ---------------------------------------------------------------------------
  // L1 load port 0
  // ---------------------------------------------------------------------------
  a_lock_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   exec_ld_req_valid |-> !ldp_ld_req_valid[0] && l1ld_req_valid[0] && l1ld_req_lock[0]);

  a_lock_only_amo :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_ld_req_lock == '0 && (l1ld_req_lock[0] == exec_ld_req_valid));

  a_block_before_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
                   exec_ld_req_valid |-> $past(exec_sel_block));

  a_block_from_exec :
  assert property (@(posedge clk) disable iff (!rst_n)
                   amo_sel_block == {{(LD_PIPES - 1) {1'b0}}, exec_sel_block});

  a_lock_resp_hidden :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lock_flight2_q |-> !amo_ld_resp_valid[0] && l1ld_resp_valid[0]);

  a_pipe1_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
                   amo_ld_resp_valid[LD_PIPES-1] == l1ld_resp_valid[LD_PIPES-1] &&
                   l1ld_req_valid[LD_PIPES-1] == ldp_ld_req_valid[LD_PIPES-1] &&
                   l1ld_req_lock[LD_PIPES-1] == ldp_ld_req_lock[LD_PIPES-1]);

  // ---------------------------------------------------------------------------
  // SC and AMO execution
  // ---------------------------------------------------------------------------
  a_exec_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   exec_active |-> $onehot(exec_entry));

  // input assumption of the ROB: no flush removes a started SC or AMO
  a_started_not_flushed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   exec_active |-> (exec_entry & sq_flush_kill) == '0 && (exec_entry & sq_valid) != '0);

  // at most one LR, SC or AMO of a thread executes
  a_one_atomic_per_thread :
  assert property (@(posedge clk) disable iff (!rst_n)
                   exec_active |-> !resv_set[exec_thread]);

  a_perform_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   exec_perform |-> (exec_entry & entry_performed) == '0 &&
                                    (exec_entry & entry_atomic) != '0);

  a_performed_atomic :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (entry_performed & sq_valid & ~entry_atomic) == '0);

  // A performed entry is the oldest of its thread, so the drain tag steps
  // over at most one entry a thread
  function automatic int performed_of(input int thread);
    int                         count;
    logic [SQ_ENTRIES-1:0]       valid;
    logic [SQ_ENTRIES-1:0]       performed;
    logic [SQ_ENTRIES*TID_W-1:0] threads;
    valid     = $sampled(sq_valid);
    performed = $sampled(entry_performed);
    threads   = $sampled(sq_thread);
    count     = 0;
    for (int e = 0; e < SQ_ENTRIES; e++) begin
      if (valid[e] && performed[e] && int'(threads[e*TID_W+:TID_W]) == thread) count++;
    end
    return count;
  endfunction

  generate
    for (genvar t = 0; t < NAS_THREADS; t++) begin : g_head_done
      a_one_performed :
      assert property (@(posedge clk) disable iff (!rst_n)
                       performed_of(t) <= 1 && head_done[t] == (performed_of(t) == 1));
    end
  endgenerate

  // the filter count of an SC or AMO is released once, one cycle after its
  // write or SC outcome
  a_release_atomic :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $onehot0(amo_sq_release) && (amo_sq_release & ~entry_atomic) == '0);

  a_gate_in_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
                   exec_ld_req_valid || lock_flight1_q || lock_flight2_q |-> exec_drain_gate);

  // ---------------------------------------------------------------------------
  // Completion port
  // ---------------------------------------------------------------------------
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmpl_valid == (sq_take || fence_take || exec_take) &&
                   $onehot0({sq_take, fence_take, exec_take}));

  a_offer_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sq_take |-> cmpl_valid && cmpl_thread == sq_cmpl_thread &&
                               cmpl_rob_tag == sq_cmpl_rob_tag && cmpl_trap == sq_cmpl_trap &&
                               cmpl_cause == sq_cmpl_cause && cmpl_data == '0);

  a_own_no_trap :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (fence_take || exec_take) |-> !cmpl_trap && cmpl_cause == '0);

  a_fence_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fence_take |-> cmpl_data == '0);

  a_cmpl_not_flushed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmpl_valid |-> !killed(cmpl_thread, cmpl_rob_tag));

  a_exec_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   run_q && exec_rep_valid |-> exec_take);

  // the SQ and the fences wait at most two cycles for each other
  a_fair_sq :
  assert property (@(posedge clk) disable iff (!rst_n)
                   run_q && sq_cmpl_valid && !amo_sq_cmpl_ready |->
                   ##[1:3] (amo_sq_cmpl_ready || !sq_cmpl_valid));

  a_fair_fence :
  assert property (@(posedge clk) disable iff (!rst_n)
                   run_q && fence_rep_valid && !fence_take |->
                   ##[1:3] (fence_take || !fence_rep_valid));

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  // Checks nas_alloc: no op of a thread is accepted in the cycle after its flush
  a_no_accept_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_flush_f1 |->
                   !(alloc_accept_d0[0] && disp_thread[0+:TID_W] == alloc_flush_thread_f1) &&
                   !(alloc_accept_d0[1] && disp_thread[TID_W+:TID_W] == alloc_flush_thread_f1));

endmodule

bind nas_amo nas_amo_sva u_sva (.*);
