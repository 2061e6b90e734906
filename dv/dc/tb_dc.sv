// =============================================================================
// tb_dc.sv : top-level testbench of nas_dc
// =============================================================================

module tb_dc;

  import nas_dc_tb_pkg::*;

  logic clk;
  nas_dc_if bus ();
  nas_dc_model_cases env;

  // ===========================================================================
  // Clock
  // ===========================================================================
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  nas_dc dut (
      .clk             (clk),
      .rst_n           (bus.rst_n),
      .l1ld_req_valid  (bus.l1ld_req_valid),
      .l1ld_req_addr   (bus.l1ld_req_addr),
      .l1ld_req_thread (bus.l1ld_req_thread),
      .l1ld_req_lock   (bus.l1ld_req_lock),
      .l1ld_resp_valid (bus.l1ld_resp_valid),
      .l1ld_resp_status(bus.l1ld_resp_status),
      .l1ld_resp_data  (bus.l1ld_resp_data),
      .l1ld_resp_mshr  (bus.l1ld_resp_mshr),
      .l1fill_valid    (bus.l1fill_valid),
      .l1fill_mshr     (bus.l1fill_mshr),
      .l1dr_req_valid  (bus.l1dr_req_valid),
      .l1dr_req_ready  (bus.l1dr_req_ready),
      .l1dr_req_thread (bus.l1dr_req_thread),
      .l1dr_req_kind   (bus.l1dr_req_kind),
      .l1dr_req_addr   (bus.l1dr_req_addr),
      .l1dr_req_data   (bus.l1dr_req_data),
      .l1dr_req_mask   (bus.l1dr_req_mask),
      .l1dr_resp_valid (bus.l1dr_resp_valid),
      .l1dr_resp_status(bus.l1dr_resp_status),
      .l1dr_resp_mshr  (bus.l1dr_resp_mshr),
      .l1inv_valid     (bus.l1inv_valid),
      .l1inv_line      (bus.l1inv_line),
      .link_a_valid    (bus.link_a_valid),
      .link_a_ready    (bus.link_a_ready),
      .link_a_line     (bus.link_a_line),
      .link_a_grow     (bus.link_a_grow),
      .link_a_mshr     (bus.link_a_mshr),
      .link_b_valid    (bus.link_b_valid),
      .link_b_ready    (bus.link_b_ready),
      .link_b_line     (bus.link_b_line),
      .link_b_cap      (bus.link_b_cap),
      .link_c_valid    (bus.link_c_valid),
      .link_c_ready    (bus.link_c_ready),
      .link_c_kind     (bus.link_c_kind),
      .link_c_line     (bus.link_c_line),
      .link_c_held     (bus.link_c_held),
      .link_c_left     (bus.link_c_left),
      .link_c_has_data (bus.link_c_has_data),
      .link_c_beat     (bus.link_c_beat),
      .link_c_data     (bus.link_c_data),
      .link_c_wb       (bus.link_c_wb),
      .link_d_valid    (bus.link_d_valid),
      .link_d_ready    (bus.link_d_ready),
      .link_d_kind     (bus.link_d_kind),
      .link_d_mshr     (bus.link_d_mshr),
      .link_d_wb       (bus.link_d_wb),
      .link_d_unique   (bus.link_d_unique),
      .link_d_sink     (bus.link_d_sink),
      .link_d_has_data (bus.link_d_has_data),
      .link_d_beat     (bus.link_d_beat),
      .link_d_data     (bus.link_d_data),
      .link_e_valid    (bus.link_e_valid),
      .link_e_ready    (bus.link_e_ready),
      .link_e_sink     (bus.link_e_sink)
  );

  // ===========================================================================
  // Observation nets
  // ===========================================================================
  assign bus.obs_ld_cause  = dut.dc_ld_cause;
  assign bus.obs_dr_cause  = dut.dc_dr_cause;
  assign bus.obs_mshr_busy = dut.dc_mshr_busy;
  assign bus.obs_wq_busy   = dut.dc_wq_busy;

  // ===========================================================================
  // Link handshakes
  // ===========================================================================
  // Valid is held with its payload until the transfer on every channel that
  // the cache drives.
  property p_held(logic valid, logic ready, logic [511:0] payload);
    @(posedge clk) disable iff (bus.rst_n !== 1'b1) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_hold_a :
  assert property (p_held(
      bus.link_a_valid, bus.link_a_ready, 512'({bus.link_a_line, bus.link_a_grow, bus.link_a_mshr})
  ))
  else $error("link A valid dropped or payload changed before the transfer");

  a_hold_c :
  assert property (p_held(
      bus.link_c_valid,
      bus.link_c_ready,
      512'({
        bus.link_c_kind,
        bus.link_c_line,
        bus.link_c_held,
        bus.link_c_left,
        bus.link_c_has_data,
        bus.link_c_beat,
        bus.link_c_data,
        bus.link_c_wb
      })
  ))
  else $error("link C valid dropped or payload changed before the transfer");

  a_hold_e :
  assert property (p_held(bus.link_e_valid, bus.link_e_ready, 512'(bus.link_e_sink)))
  else $error("link E valid dropped or payload changed before the transfer");

  // ===========================================================================
  // Cycle loop
  // ===========================================================================
  // Inputs change one time unit after the rising edge and outputs are sampled
  // one unit before the next edge, so the ready outputs that depend on B and D
  // valid have settled. Reset falls one unit after time zero, so that it is a
  // real edge for the asynchronous reset from a random start state.
  //
  // The outputs are checked in reset from the first clock edge on. From a
  // random two-state start the reset synchronizer may already hold zero, so
  // the units see no reset edge, and the simulator clears their flops only at
  // the first clock edge in reset. The silicon clears them at once.
  initial begin
    env = new(bus);
    env.start();
    #1;
    bus.rst_n = 1'b0;
    forever begin
      @(posedge clk);
      #1;
      env.drive();
      #8;
      env.sample();
      if (env.finished) break;
    end
    env.finish();
  end

endmodule
