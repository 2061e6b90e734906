// =============================================================================
// nas_dc_if.sv : testbench signal bundle of nas_dc
// =============================================================================

interface nas_dc_if;

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic         rst_n;

  // ===========================================================================
  // Load ports and fill
  // ===========================================================================
  logic [  1:0] l1ld_req_valid;
  logic [111:0] l1ld_req_addr;
  logic [  1:0] l1ld_req_thread;
  logic [  1:0] l1ld_req_lock;
  logic [  1:0] l1ld_resp_valid;
  logic [  3:0] l1ld_resp_status;
  logic [127:0] l1ld_resp_data;
  logic [  7:0] l1ld_resp_mshr;
  logic         l1fill_valid;
  logic [  3:0] l1fill_mshr;

  // ===========================================================================
  // Drain and invalidation
  // ===========================================================================
  logic         l1dr_req_valid;
  logic         l1dr_req_ready;
  logic         l1dr_req_thread;
  logic [  1:0] l1dr_req_kind;
  logic [ 55:0] l1dr_req_addr;
  logic [ 63:0] l1dr_req_data;
  logic [  7:0] l1dr_req_mask;
  logic         l1dr_resp_valid;
  logic [  1:0] l1dr_resp_status;
  logic [  3:0] l1dr_resp_mshr;
  logic         l1inv_valid;
  logic [ 49:0] l1inv_line;

  // ===========================================================================
  // Link
  // ===========================================================================
  logic         link_a_valid;
  logic         link_a_ready;
  logic [ 49:0] link_a_line;
  logic [  1:0] link_a_grow;
  logic [  2:0] link_a_mshr;
  logic         link_b_valid;
  logic         link_b_ready;
  logic [ 49:0] link_b_line;
  logic         link_b_cap;
  logic         link_c_valid;
  logic         link_c_ready;
  logic         link_c_kind;
  logic [ 49:0] link_c_line;
  logic [  1:0] link_c_held;
  logic [  1:0] link_c_left;
  logic         link_c_has_data;
  logic         link_c_beat;
  logic [255:0] link_c_data;
  logic         link_c_wb;
  logic         link_d_valid;
  logic         link_d_ready;
  logic         link_d_kind;
  logic [  2:0] link_d_mshr;
  logic         link_d_wb;
  logic         link_d_unique;
  logic [  3:0] link_d_sink;
  logic         link_d_has_data;
  logic         link_d_beat;
  logic [255:0] link_d_data;
  logic         link_e_valid;
  logic         link_e_ready;
  logic [  3:0] link_e_sink;

  // ===========================================================================
  // Observation nets
  // ===========================================================================
  logic [  7:0] obs_ld_cause;
  logic [  3:0] obs_dr_cause;
  logic [  7:0] obs_mshr_busy;
  logic [  3:0] obs_wq_busy;

endinterface
