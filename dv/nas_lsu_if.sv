// =============================================================================
// nas_lsu_if.sv : testbench signal bundle of nas_lsu
// =============================================================================

interface nas_lsu_if;

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic         rst_n;

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  logic [1:0]   disp_valid;
  logic [1:0]   disp_thread;
  logic [5:0]   disp_kind;
  logic [3:0]   disp_size;
  logic [1:0]   disp_signed;
  logic [127:0] disp_pc;
  logic [15:0]  disp_rob_tag;
  logic [7:0]   disp_amo_op;
  logic [1:0]   disp_aq;
  logic [1:0]   disp_rl;
  logic [7:0]   disp_fence_pred;
  logic [7:0]   disp_fence_succ;
  logic [1:0]   disp_ready;
  logic [3:0]   disp_lq_room;
  logic [3:0]   disp_sq_room;
  logic [1:0]   disp_resp_valid;
  logic [11:0]  disp_resp_lq_idx;
  logic [11:0]  disp_resp_sq_idx;

  // ===========================================================================
  // Operands and store data
  // ===========================================================================
  logic [1:0]   ldop_valid;
  logic [11:0]  ldop_lq_idx;
  logic [1:0]   ldop_thread;
  logic [15:0]  ldop_rob_tag;
  logic [127:0] ldop_base;
  logic [23:0]  ldop_imm;
  logic         stop_valid;
  logic [5:0]   stop_sq_idx;
  logic         stop_thread;
  logic [7:0]   stop_rob_tag;
  logic [63:0]  stop_base;
  logic [11:0]  stop_imm;
  logic         stdata_valid;
  logic [5:0]   stdata_sq_idx;
  logic         stdata_thread;
  logic [7:0]   stdata_rob_tag;
  logic [63:0]  stdata_data;

  // ===========================================================================
  // Writeback and completion
  // ===========================================================================
  logic [1:0]   wb_valid;
  logic [1:0]   wb_thread;
  logic [15:0]  wb_rob_tag;
  logic [127:0] wb_data;
  logic [1:0]   wb_trap;
  logic [7:0]   wb_cause;
  logic         cmpl_valid;
  logic         cmpl_thread;
  logic [7:0]   cmpl_rob_tag;
  logic         cmpl_trap;
  logic [3:0]   cmpl_cause;
  logic [63:0]  cmpl_data;

  // ===========================================================================
  // ROB head, commit, flush and ordering flush
  // ===========================================================================
  logic [1:0]   head_valid;
  logic [15:0]  head_rob_tag;
  logic [1:0]   cmt_valid;
  logic [1:0]   cmt_thread;
  logic [15:0]  cmt_rob_tag;
  logic         flush_valid;
  logic         flush_thread;
  logic [7:0]   flush_rob_tag;
  logic [1:0]   ordf_valid;
  logic [15:0]  ordf_rob_tag;
  logic [1:0]   ordf_ready;

  // ===========================================================================
  // L1 load ports and fill
  // ===========================================================================
  logic [1:0]   l1ld_req_valid;
  logic [111:0] l1ld_req_addr;
  logic [1:0]   l1ld_req_thread;
  logic [1:0]   l1ld_req_lock;
  logic [1:0]   l1ld_resp_valid;
  logic [3:0]   l1ld_resp_status;
  logic [127:0] l1ld_resp_data;
  logic [7:0]   l1ld_resp_mshr;
  logic         l1fill_valid;
  logic [3:0]   l1fill_mshr;

  // ===========================================================================
  // L1 drain and invalidation
  // ===========================================================================
  logic         l1dr_req_valid;
  logic         l1dr_req_ready;
  logic         l1dr_req_thread;
  logic [1:0]   l1dr_req_kind;
  logic [55:0]  l1dr_req_addr;
  logic [63:0]  l1dr_req_data;
  logic [7:0]   l1dr_req_mask;
  logic         l1dr_resp_valid;
  logic [1:0]   l1dr_resp_status;
  logic [3:0]   l1dr_resp_mshr;
  logic         l1inv_valid;
  logic [49:0]  l1inv_line;

  // ===========================================================================
  // Register port
  // ===========================================================================
  logic         reg_req_valid;
  logic         reg_req_ready;
  logic         reg_req_write;
  logic [7:0]   reg_req_addr;
  logic [63:0]  reg_req_wdata;
  logic         reg_resp_valid;
  logic [63:0]  reg_resp_rdata;

  // ===========================================================================
  // Observation points
  // ===========================================================================
  logic [1:0]   obs_sq_cmp;
  logic [1:0]   obs_fwd;
  logic [1:0]   obs_sel;

endinterface
