// =============================================================================
// nas_sq_drain_cov.sv : drain misses, retries and rewinds
// =============================================================================

module nas_sq_drain_cov (
    clk,
    rst_n,
    amo_dr_resp_valid,
    amo_dr_resp_status,
    amo_dr_resp_mshr,
    l1fill_valid,
    l1fill_mshr,
    resp_live,
    resp_miss,
    resp_refuse,
    epoch,
    offer_stale,
    accept,
    offer_thread_q,
    drain_skip,
    flight1_valid_q,
    flight1_thread_q,
    flight1_epoch_q,
    flight1_skip_q,
    flight2_valid_q,
    flight2_thread_q,
    flight2_epoch_q,
    flight2_skip_q
);

`include "nas_params.vh"
`include "nas_defs.vh"

  input logic                   clk;
  input logic                   rst_n;
  input logic                   amo_dr_resp_valid;
  input logic [L1_STATUS_W-1:0] amo_dr_resp_status;
  input logic [MSHR_W-1:0]      amo_dr_resp_mshr;
  input logic                   l1fill_valid;
  input logic [MSHR_W-1:0]      l1fill_mshr;
  input logic                   resp_live;
  input logic                   resp_miss;
  input logic                   resp_refuse;
  input logic [NAS_THREADS-1:0] epoch;
  input logic                   offer_stale;
  input logic                   accept;
  input logic [TID_W-1:0]       offer_thread_q;
  input logic                   drain_skip;
  input logic                   flight1_valid_q;
  input logic [TID_W-1:0]       flight1_thread_q;
  input logic                   flight1_epoch_q;
  input logic                   flight1_skip_q;
  input logic                   flight2_valid_q;
  input logic [TID_W-1:0]       flight2_thread_q;
  input logic                   flight2_epoch_q;
  input logic                   flight2_skip_q;

  // ===========================================================================
  // Refusals by thread
  // ===========================================================================
  logic retry;
  logic fill_now;

  assign retry    = resp_live && (amo_dr_resp_status == DR_RESP_RETRY);
  assign fill_now = l1fill_valid && (l1fill_mshr == amo_dr_resp_mshr);

  c_drain_miss_t0 : cover property (@(posedge clk) disable iff (!rst_n)
      resp_miss && (flight2_thread_q == 1'b0));
  c_drain_miss_t1 : cover property (@(posedge clk) disable iff (!rst_n)
      resp_miss && (flight2_thread_q == 1'b1));
  c_drain_retry_t0 : cover property (@(posedge clk) disable iff (!rst_n)
      retry && (flight2_thread_q == 1'b0));
  c_drain_retry_t1 : cover property (@(posedge clk) disable iff (!rst_n)
      retry && (flight2_thread_q == 1'b1));
  c_drain_miss_fill_same_cycle : cover property (@(posedge clk) disable iff (!rst_n)
      resp_miss && fill_now);

  // ===========================================================================
  // Rewind
  // ===========================================================================
  // A rewind with a later drain of the thread still in flight, whose answer
  // then carries the old epoch and is ignored
  c_drain_rewind_in_flight : cover property (@(posedge clk) disable iff (!rst_n)
      resp_refuse && flight1_valid_q && !flight1_skip_q &&
      (flight1_thread_q == flight2_thread_q) && (flight1_epoch_q == flight2_epoch_q));
  c_drain_old_epoch_answer : cover property (@(posedge clk) disable iff (!rst_n)
      amo_dr_resp_valid && flight2_valid_q && !flight2_skip_q &&
      (flight2_epoch_q != epoch[flight2_thread_q]));
  c_drain_offer_withdrawn : cover property (@(posedge clk) disable iff (!rst_n) offer_stale);
  c_drain_atomic_turn : cover property (@(posedge clk) disable iff (!rst_n) drain_skip);

  // ===========================================================================
  // Other thread drains while one waits for its fill
  // ===========================================================================
  logic [NAS_THREADS-1:0] fill_wait_q;
  logic [MSHR_W-1:0]      fill_mshr_q [NAS_THREADS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_wait_q <= '0;
      for (int t = 0; t < NAS_THREADS; t++) fill_mshr_q[t] <= '0;
    end else begin
      for (int t = 0; t < NAS_THREADS; t++) begin
        if (resp_miss && (flight2_thread_q == TID_W'(t))) begin
          fill_wait_q[t] <= !fill_now;
          fill_mshr_q[t] <= amo_dr_resp_mshr;
        end else if (l1fill_valid && (l1fill_mshr == fill_mshr_q[t])) begin
          fill_wait_q[t] <= 1'b0;
        end
      end
    end
  end

  c_drain_other_during_fill : cover property (@(posedge clk) disable iff (!rst_n)
      accept && !drain_skip && fill_wait_q[!offer_thread_q]);

endmodule

bind nas_sq_drain nas_sq_drain_cov u_cov (.*);
