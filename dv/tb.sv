// =============================================================================
// tb.sv : top-level testbench of nas_lsu
// =============================================================================

module tb;

  import nas_tb_pkg::*;

  logic      clk;
  nas_lsu_if bus ();
  nas_env    env;

  // ===========================================================================
  // Clock
  // ===========================================================================
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  nas_lsu dut (
      .clk              (clk),
      .rst_n            (bus.rst_n),
      .disp_valid       (bus.disp_valid),
      .disp_thread      (bus.disp_thread),
      .disp_kind        (bus.disp_kind),
      .disp_size        (bus.disp_size),
      .disp_signed      (bus.disp_signed),
      .disp_pc          (bus.disp_pc),
      .disp_rob_tag     (bus.disp_rob_tag),
      .disp_amo_op      (bus.disp_amo_op),
      .disp_aq          (bus.disp_aq),
      .disp_rl          (bus.disp_rl),
      .disp_fence_pred  (bus.disp_fence_pred),
      .disp_fence_succ  (bus.disp_fence_succ),
      .disp_ready       (bus.disp_ready),
      .disp_lq_room     (bus.disp_lq_room),
      .disp_sq_room     (bus.disp_sq_room),
      .disp_resp_valid  (bus.disp_resp_valid),
      .disp_resp_lq_idx (bus.disp_resp_lq_idx),
      .disp_resp_sq_idx (bus.disp_resp_sq_idx),
      .ldop_valid       (bus.ldop_valid),
      .ldop_lq_idx      (bus.ldop_lq_idx),
      .ldop_thread      (bus.ldop_thread),
      .ldop_rob_tag     (bus.ldop_rob_tag),
      .ldop_base        (bus.ldop_base),
      .ldop_imm         (bus.ldop_imm),
      .stop_valid       (bus.stop_valid),
      .stop_sq_idx      (bus.stop_sq_idx),
      .stop_thread      (bus.stop_thread),
      .stop_rob_tag     (bus.stop_rob_tag),
      .stop_base        (bus.stop_base),
      .stop_imm         (bus.stop_imm),
      .stdata_valid     (bus.stdata_valid),
      .stdata_sq_idx    (bus.stdata_sq_idx),
      .stdata_thread    (bus.stdata_thread),
      .stdata_rob_tag   (bus.stdata_rob_tag),
      .stdata_data      (bus.stdata_data),
      .wb_valid         (bus.wb_valid),
      .wb_thread        (bus.wb_thread),
      .wb_rob_tag       (bus.wb_rob_tag),
      .wb_data          (bus.wb_data),
      .wb_trap          (bus.wb_trap),
      .wb_cause         (bus.wb_cause),
      .cmpl_valid       (bus.cmpl_valid),
      .cmpl_thread      (bus.cmpl_thread),
      .cmpl_rob_tag     (bus.cmpl_rob_tag),
      .cmpl_trap        (bus.cmpl_trap),
      .cmpl_cause       (bus.cmpl_cause),
      .cmpl_data        (bus.cmpl_data),
      .head_valid       (bus.head_valid),
      .head_rob_tag     (bus.head_rob_tag),
      .cmt_valid        (bus.cmt_valid),
      .cmt_thread       (bus.cmt_thread),
      .cmt_rob_tag      (bus.cmt_rob_tag),
      .flush_valid      (bus.flush_valid),
      .flush_thread     (bus.flush_thread),
      .flush_rob_tag    (bus.flush_rob_tag),
      .ordf_valid       (bus.ordf_valid),
      .ordf_rob_tag     (bus.ordf_rob_tag),
      .ordf_ready       (bus.ordf_ready),
      .l1ld_req_valid   (bus.l1ld_req_valid),
      .l1ld_req_addr    (bus.l1ld_req_addr),
      .l1ld_req_thread  (bus.l1ld_req_thread),
      .l1ld_req_lock    (bus.l1ld_req_lock),
      .l1ld_resp_valid  (bus.l1ld_resp_valid),
      .l1ld_resp_status (bus.l1ld_resp_status),
      .l1ld_resp_data   (bus.l1ld_resp_data),
      .l1ld_resp_mshr   (bus.l1ld_resp_mshr),
      .l1fill_valid     (bus.l1fill_valid),
      .l1fill_mshr      (bus.l1fill_mshr),
      .l1dr_req_valid   (bus.l1dr_req_valid),
      .l1dr_req_ready   (bus.l1dr_req_ready),
      .l1dr_req_thread  (bus.l1dr_req_thread),
      .l1dr_req_kind    (bus.l1dr_req_kind),
      .l1dr_req_addr    (bus.l1dr_req_addr),
      .l1dr_req_data    (bus.l1dr_req_data),
      .l1dr_req_mask    (bus.l1dr_req_mask),
      .l1dr_resp_valid  (bus.l1dr_resp_valid),
      .l1dr_resp_status (bus.l1dr_resp_status),
      .l1dr_resp_mshr   (bus.l1dr_resp_mshr),
      .l1inv_valid      (bus.l1inv_valid),
      .l1inv_line       (bus.l1inv_line),
      .reg_req_valid    (bus.reg_req_valid),
      .reg_req_ready    (bus.reg_req_ready),
      .reg_req_write    (bus.reg_req_write),
      .reg_req_addr     (bus.reg_req_addr),
      .reg_req_wdata    (bus.reg_req_wdata),
      .reg_resp_valid   (bus.reg_resp_valid),
      .reg_resp_rdata   (bus.reg_resp_rdata)
  );

  // ===========================================================================
  // Observation points
  // ===========================================================================
  // Synthesis renames the nets of nas_lsu, so the netlist run reads the same
  // events at the ports of the units, which it keeps.
`ifdef NAS_NETLIST
  assign bus.obs_sq_cmp = dut.u_csr.ldp_sq_cmp_event;
  assign bus.obs_fwd    = dut.u_csr.ldp_fwd_event;
  assign bus.obs_sel    = dut.u_lsm.lsm_sel_valid_c0;
`else
  assign bus.obs_sq_cmp = dut.ldp_sq_cmp_event;
  assign bus.obs_fwd    = dut.ldp_fwd_event;
  assign bus.obs_sel    = dut.lsm_sel_valid_c0;
`endif

  // The signal bundle has no member for this net, so it is driven into the
  // package, where the reference model reads it.
`ifdef NAS_NETLIST
  always_comb obs_walk_event = dut.u_sq.ldp_walk_event;
`else
  always_comb obs_walk_event = dut.ldp_walk_event;
`endif

  // pre-commit search port, the same way
`ifdef NAS_NETLIST
  always_comb begin
    obs_psearch_valid  = dut.u_lq.sq_psearch_valid;
    obs_psearch_thread = dut.u_lq.sq_psearch_thread;
    obs_psearch_word   = dut.u_lq.sq_psearch_addr;
    obs_psearch_mask   = dut.u_lq.sq_psearch_mask;
  end
`else
  always_comb begin
    obs_psearch_valid  = dut.sq_psearch_valid;
    obs_psearch_thread = dut.sq_psearch_thread;
    obs_psearch_word   = dut.sq_psearch_addr;
    obs_psearch_mask   = dut.sq_psearch_mask;
  end
`endif

  // ===========================================================================
  // Control outputs known after reset
  // ===========================================================================
  // With +reset_x_check every sample after reset checks the valid, ready and
  // room outputs for X. A run from X fails here if a control flop lacks its
  // reset, because an unreset flop can still read as 0 in a two-state run.
  bit     reset_x_check;
  longint reset_x_samples;

  initial reset_x_check = $test$plusargs("reset_x_check");

  function automatic void check_control_known();
    if (bus.rst_n !== 1'b1) return;
    reset_x_samples++;
    if ($isunknown({bus.disp_ready, bus.disp_lq_room, bus.disp_sq_room, bus.disp_resp_valid,
                    bus.wb_valid, bus.cmpl_valid, bus.ordf_valid, bus.l1ld_req_valid,
                    bus.l1dr_req_valid, bus.reg_req_ready, bus.reg_resp_valid}))
      fail($sformatf({"control output unknown after reset: disp_ready %b lq_room %b sq_room %b ",
                      "disp_resp %b wb %b cmpl %b ordf %b l1ld %b l1dr %b reg %b/%b"},
                     bus.disp_ready, bus.disp_lq_room, bus.disp_sq_room, bus.disp_resp_valid,
                     bus.wb_valid, bus.cmpl_valid, bus.ordf_valid, bus.l1ld_req_valid,
                     bus.l1dr_req_valid, bus.reg_req_ready, bus.reg_resp_valid));
  endfunction

  function automatic void report_control_known();
    if (reset_x_samples == 0) fail("reset X check: no sample after reset");
    else $display("RESET X CHECK: %0d samples after reset checked", reset_x_samples);
  endfunction

  // Nothing in the design reads ldp_hint_event, so synthesis removes it and
  // the netlist run leaves out the checks that use it.
`ifdef NAS_NETLIST
  always_comb obs_hint_event = '0;
`else
  always_comb obs_hint_event = dut.ldp_hint_event;
`endif

  // ===========================================================================
  // Cycle loop
  // ===========================================================================
  // Inputs change one and two time units after the rising edge and outputs
  // are sampled one unit before the next edge, so the testbench never races
  // the design's own edge.
  // Reset falls one unit after time zero, so that it is a real edge for the
  // asynchronous reset even when the design starts from random values.
  initial begin
    env = new(bus);
    env.start();
    #1;
    bus.rst_n = 1'b0;
    forever begin
      @(posedge clk);
      #1;
      env.drive_early();
      #1;
      env.drive_late();
      #7;
      if (reset_x_check) check_control_known();
      env.sample();
      if (env.finished) break;
    end
    if (reset_x_check) report_control_known();
    env.finish();
  end

endmodule
