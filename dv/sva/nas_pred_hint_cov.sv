// =============================================================================
// nas_pred_hint_cov.sv : filter-wait hints pending, replaced, written and dropped
// =============================================================================

module nas_pred_hint_cov (
    clk,
    rst_n,
    epoch_bump,
    train_write,
    train_idx,
    alloc_lq_wr_d0,
    train_idle,
    lq_train_valid,
    arrive,
    arrive_keep,
    pend_valid_q,
    take,
    state_q,
    hint_idx_q,
    hint_thread_q,
    hint_conflict,
    hint_write
);

`include "nas_params.vh"

  input logic                        clk;
  input logic                        rst_n;
  input logic                        epoch_bump;
  input logic                        train_write;
  input logic [PRED_IDX_W-1:0]       train_idx;
  input logic [DISP_SLOTS-1:0]       alloc_lq_wr_d0;
  input logic                        train_idle;
  input logic                        lq_train_valid;
  input logic [NAS_THREADS-1:0]      arrive;
  input logic [NAS_THREADS-1:0]      arrive_keep;
  input logic [NAS_THREADS-1:0]      pend_valid_q;
  input logic [NAS_THREADS-1:0]      take;
  input logic [1:0]                  state_q;
  input logic [PRED_IDX_W-1:0]       hint_idx_q;
  input logic [TID_W-1:0]            hint_thread_q;
  input logic                        hint_conflict;
  input logic                        hint_write;

  // engine idle in state 0, waiting to write in state 2
  localparam logic [1:0] ENGINE_IDLE  = 2'd0;
  localparam logic [1:0] ENGINE_WRITE = 2'd2;

  logic engine_busy;

  assign engine_busy = (state_q != ENGINE_IDLE);

  // ===========================================================================
  // Pending, replaced and written, per thread
  // ===========================================================================
  c_hint_pending_t0 : cover property (@(posedge clk) disable iff (!rst_n)
      arrive_keep[0] && !pend_valid_q[0]);
  c_hint_pending_t1 : cover property (@(posedge clk) disable iff (!rst_n)
      arrive_keep[1] && !pend_valid_q[1]);
  c_hint_replaced_t0 : cover property (@(posedge clk) disable iff (!rst_n)
      arrive_keep[0] && pend_valid_q[0] && !take[0]);
  c_hint_replaced_t1 : cover property (@(posedge clk) disable iff (!rst_n)
      arrive_keep[1] && pend_valid_q[1] && !take[1]);
  c_hint_written_t0 : cover property (@(posedge clk) disable iff (!rst_n)
      hint_write && (hint_thread_q == 1'b0));
  c_hint_written_t1 : cover property (@(posedge clk) disable iff (!rst_n)
      hint_write && (hint_thread_q == 1'b1));

  // ===========================================================================
  // Waits and drops
  // ===========================================================================
  // A hint is dropped when it arrives with training disabled or a distance
  // beyond the vector, when a clear meets it on arrival, pending or in
  // flight, when a training writes its entry between its read and its write,
  // and when its entry is valid and of the other thread.
  logic drop_refused;
  logic drop_clear;
  logic drop_training;

  assign drop_refused  = (|(arrive & ~arrive_keep)) && !epoch_bump;
  assign drop_clear    = epoch_bump && ((|arrive) || (|pend_valid_q) || engine_busy);
  assign drop_training = engine_busy && train_write && (train_idx == hint_idx_q);

  c_hint_wait_dispatch : cover property (@(posedge clk) disable iff (!rst_n)
      (state_q == ENGINE_WRITE) && train_idle && !lq_train_valid && (alloc_lq_wr_d0 != '0));
  c_hint_wait_training : cover property (@(posedge clk) disable iff (!rst_n)
      (state_q == ENGINE_WRITE) && (!train_idle || lq_train_valid));
  c_hint_dropped : cover property (@(posedge clk) disable iff (!rst_n)
      drop_refused || drop_clear || drop_training || hint_conflict);

endmodule

bind nas_pred_hint nas_pred_hint_cov u_cov (.*);
