// =============================================================================
// nas_amo_exec_cov.sv : SC outcomes and AMO operations
// =============================================================================

module nas_amo_exec_cov (
    clk,
    rst_n,
    state_q,
    start,
    read_sc,
    start_resv_ok,
    resv_ok,
    sc_shown_q,
    dr_resp_valid,
    dr_resp_status,
    ld_resp_valid,
    ld_resp_status,
    op_q,
    mask_q
);

`include "nas_params.vh"
`include "nas_defs.vh"

  input logic                    clk;
  input logic                    rst_n;
  input logic [EXEC_STATE_W-1:0] state_q;
  input logic                    start;
  input logic                    read_sc;
  input logic                    start_resv_ok;
  input logic                    resv_ok;
  input logic                    sc_shown_q;
  input logic                    dr_resp_valid;
  input logic [L1_STATUS_W-1:0]  dr_resp_status;
  input logic                    ld_resp_valid;
  input logic [L1_STATUS_W-1:0]  ld_resp_status;
  input logic [AMO_OP_W-1:0]     op_q;
  input logic [MASK_W-1:0]       mask_q;

  // ===========================================================================
  // SC success and each failure cause
  // ===========================================================================
  logic sc_wait;
  logic sc_ack;
  logic sc_miss;
  logic sc_retry;

  assign sc_wait  = (state_q == EXEC_SC_WAIT) && dr_resp_valid;
  assign sc_ack   = sc_wait && (dr_resp_status == DR_RESP_ACK);
  assign sc_miss  = sc_wait && (dr_resp_status == DR_RESP_MISS);
  assign sc_retry = sc_wait && (dr_resp_status == DR_RESP_RETRY);

  c_sc_success : cover property (@(posedge clk) disable iff (!rst_n) sc_ack);
  c_sc_fail_no_resv : cover property (@(posedge clk) disable iff (!rst_n)
      (state_q == EXEC_IDLE) && start && read_sc && !start_resv_ok);
  c_sc_fail_lost_before_send : cover property (@(posedge clk) disable iff (!rst_n)
      (state_q == EXEC_SC_SEND) && !resv_ok && !sc_shown_q);
  c_sc_fail_miss : cover property (@(posedge clk) disable iff (!rst_n) sc_miss && !resv_ok);
  c_sc_fail_retry : cover property (@(posedge clk) disable iff (!rst_n) sc_retry && !resv_ok);
  c_sc_fail_in_fill : cover property (@(posedge clk) disable iff (!rst_n)
      (state_q == EXEC_SC_FILL) && !resv_ok);
  c_sc_resend_miss : cover property (@(posedge clk) disable iff (!rst_n) sc_miss && resv_ok);
  c_sc_resend_retry : cover property (@(posedge clk) disable iff (!rst_n) sc_retry && resv_ok);

  // ===========================================================================
  // AMO operation and size
  // ===========================================================================
  // The operation is applied in the ALU state, a doubleword with every lane
  logic alu;
  logic dword;

  assign alu   = (state_q == EXEC_AMO_ALU);
  assign dword = (mask_q == {MASK_W{1'b1}});

  c_amo_swap_w : cover property (@(posedge clk) disable iff (!rst_n) alu && !dword && (op_q == AMO_SWAP));
  c_amo_swap_d : cover property (@(posedge clk) disable iff (!rst_n) alu && dword && (op_q == AMO_SWAP));
  c_amo_add_w  : cover property (@(posedge clk) disable iff (!rst_n) alu && !dword && (op_q == AMO_ADD));
  c_amo_add_d  : cover property (@(posedge clk) disable iff (!rst_n) alu && dword && (op_q == AMO_ADD));
  c_amo_and_w  : cover property (@(posedge clk) disable iff (!rst_n) alu && !dword && (op_q == AMO_AND));
  c_amo_and_d  : cover property (@(posedge clk) disable iff (!rst_n) alu && dword && (op_q == AMO_AND));
  c_amo_or_w   : cover property (@(posedge clk) disable iff (!rst_n) alu && !dword && (op_q == AMO_OR));
  c_amo_or_d   : cover property (@(posedge clk) disable iff (!rst_n) alu && dword && (op_q == AMO_OR));
  c_amo_xor_w  : cover property (@(posedge clk) disable iff (!rst_n) alu && !dword && (op_q == AMO_XOR));
  c_amo_xor_d  : cover property (@(posedge clk) disable iff (!rst_n) alu && dword && (op_q == AMO_XOR));
  c_amo_min_w  : cover property (@(posedge clk) disable iff (!rst_n) alu && !dword && (op_q == AMO_MIN));
  c_amo_min_d  : cover property (@(posedge clk) disable iff (!rst_n) alu && dword && (op_q == AMO_MIN));
  c_amo_max_w  : cover property (@(posedge clk) disable iff (!rst_n) alu && !dword && (op_q == AMO_MAX));
  c_amo_max_d  : cover property (@(posedge clk) disable iff (!rst_n) alu && dword && (op_q == AMO_MAX));
  c_amo_minu_w : cover property (@(posedge clk) disable iff (!rst_n) alu && !dword && (op_q == AMO_MINU));
  c_amo_minu_d : cover property (@(posedge clk) disable iff (!rst_n) alu && dword && (op_q == AMO_MINU));
  c_amo_maxu_w : cover property (@(posedge clk) disable iff (!rst_n) alu && !dword && (op_q == AMO_MAXU));
  c_amo_maxu_d : cover property (@(posedge clk) disable iff (!rst_n) alu && dword && (op_q == AMO_MAXU));

  // ===========================================================================
  // Locked load answers
  // ===========================================================================
  logic locked_answer;

  assign locked_answer = (state_q == EXEC_AMO_RESP) && ld_resp_valid;

  c_amo_locked_miss : cover property (@(posedge clk) disable iff (!rst_n)
      locked_answer && (ld_resp_status == LD_RESP_MISS));
  c_amo_locked_replay : cover property (@(posedge clk) disable iff (!rst_n)
      locked_answer && (ld_resp_status == LD_RESP_REPLAY));

endmodule

bind nas_amo_exec nas_amo_exec_cov u_cov (.*);
