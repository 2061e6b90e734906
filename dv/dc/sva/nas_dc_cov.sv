// =============================================================================
// nas_dc_cov.sv : L1 data cache cover points
// =============================================================================

module nas_dc_cov (
    clk,
    rst_n,
    dc_run,
    dc_ld_cause,
    dc_dr_cause,
    dc_mshr_busy,
    ldp_bank_req_l1,
    ldp_bank_l1,
    ldp_row_l1,
    data_ld_gnt_l1,
    ldp0_lock_set_l2,
    ldp0_locked_l1,
    ldp0_locked_l2,
    ldp0_locked_line_l1,
    ldp0_locked_line_l2,
    stp_wq_req,
    stp_wq_bank,
    stp_upg_lost_s1,
    ev_done_s2,
    ev_present_s2,
    mshr_d_ready,
    prb_c_valid,
    link_c_valid,
    link_c_ready,
    link_c_kind,
    link_c_held,
    link_c_left,
    link_c_has_data,
    link_c_beat,
    link_d_valid,
    link_d_ready,
    link_d_kind,
    link_d_has_data,
    link_d_beat,
    window_open,
    wq_room,
    wq_merge,
    wq_clean_merge,
    wq_write_gnt,
    wq_req_phase,
    wq_urgent,
    refuse_full,
    refuse_bank,
    slot_line,
    slot_op_line,
    prb_head_ask,
    prb_head_locked,
    prb_head_held,
    wb_prb_wait,
    wb_busy,
    wb_prb_behind,
    grant_stou,
    mshr_ack_req,
    mshr_line,
    mshr_way
);

  `include "nas_dc_params.vh"

  localparam int WQ_PHASE_W = 2;
  localparam logic [WQ_PHASE_W-1:0] WQ_PHASE_READ = 2'd0;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input logic clk;
  input logic rst_n;
  input logic dc_run;

  // answers
  input logic [DC_LD_PORTS*DC_CAUSE_W-1:0] dc_ld_cause;
  input logic [DC_CAUSE_W-1:0] dc_dr_cause;
  input logic [DC_MSHRS-1:0] dc_mshr_busy;

  // load pipes and banks
  input logic [DC_LD_PORTS-1:0] ldp_bank_req_l1;
  input logic [DC_LD_PORTS*DC_BANK_W-1:0] ldp_bank_l1;
  input logic [DC_LD_PORTS*DC_ROW_W-1:0] ldp_row_l1;
  input logic [DC_LD_PORTS-1:0] data_ld_gnt_l1;
  input logic ldp0_lock_set_l2;
  input logic ldp0_locked_l1;
  input logic ldp0_locked_l2;
  input logic [DC_LINE_W-1:0] ldp0_locked_line_l1;
  input logic [DC_LINE_W-1:0] ldp0_locked_line_l2;

  // S-pipe and write queue
  input logic stp_wq_req;
  input logic [DC_BANK_W-1:0] stp_wq_bank;
  input logic stp_upg_lost_s1;
  input logic ev_done_s2;
  input logic ev_present_s2;
  input logic window_open;
  input logic wq_room;
  input logic wq_merge;
  input logic wq_clean_merge;
  input logic wq_write_gnt;
  input logic [WQ_PHASE_W-1:0] wq_req_phase;
  input logic wq_urgent;
  input logic [DC_LD_PORTS-1:0] refuse_full;
  input logic [DC_LD_PORTS*DC_BANK_W-1:0] refuse_bank;
  input logic slot_line;
  input logic [DC_LINE_W-1:0] slot_op_line;

  // probes, writeback and link
  input logic prb_c_valid;
  input logic prb_head_ask;
  input logic prb_head_locked;
  input logic prb_head_held;
  input logic wb_prb_wait;
  input logic [DC_WB_ENTRIES-1:0] wb_busy;
  input logic wb_prb_behind;
  input logic link_c_valid;
  input logic link_c_ready;
  input logic link_c_kind;
  input logic [DC_PERM_W-1:0] link_c_held;
  input logic [DC_PERM_W-1:0] link_c_left;
  input logic link_c_has_data;
  input logic link_c_beat;
  input logic link_d_valid;
  input logic link_d_ready;
  input logic link_d_kind;
  input logic link_d_has_data;
  input logic link_d_beat;

  // MSHRs
  input logic mshr_d_ready;
  input logic grant_stou;
  input logic [DC_MSHRS-1:0] mshr_ack_req;
  input logic [DC_MSHRS*DC_LINE_W-1:0] mshr_line;
  input logic [DC_MSHRS*DC_WAY_W-1:0] mshr_way;

  // ===========================================================================
  // Load replay causes
  // ===========================================================================
  logic [DC_CAUSE_W-1:0] ld0_cause;
  logic [DC_CAUSE_W-1:0] ld1_cause;

  assign ld0_cause = dc_ld_cause[0+:DC_CAUSE_W];
  assign ld1_cause = dc_ld_cause[DC_CAUSE_W+:DC_CAUSE_W];

  c_ld0_tag_write :
  cover property (@(posedge clk) disable iff (!rst_n) ld0_cause == DC_CAUSE_TAG_WRITE);
  c_ld0_bank :
  cover property (@(posedge clk) disable iff (!rst_n) ld0_cause == DC_CAUSE_BANK);
  c_ld0_wq_row :
  cover property (@(posedge clk) disable iff (!rst_n) ld0_cause == DC_CAUSE_WQ_ROW);
  c_ld0_mshr_full :
  cover property (@(posedge clk) disable iff (!rst_n) ld0_cause == DC_CAUSE_MSHR_FULL);
  c_ld0_no_victim :
  cover property (@(posedge clk) disable iff (!rst_n) ld0_cause == DC_CAUSE_NO_VICTIM);
  c_ld0_wb_full :
  cover property (@(posedge clk) disable iff (!rst_n) ld0_cause == DC_CAUSE_WB_FULL);
  c_ld0_wb_line :
  cover property (@(posedge clk) disable iff (!rst_n) ld0_cause == DC_CAUSE_WB_LINE);
  c_ld0_alloc :
  cover property (@(posedge clk) disable iff (!rst_n) ld0_cause == DC_CAUSE_ALLOC);
  c_ld0_leaving :
  cover property (@(posedge clk) disable iff (!rst_n) ld0_cause == DC_CAUSE_LEAVING);
  c_ld0_lock_hit :
  cover property (@(posedge clk) disable iff (!rst_n) ld0_cause == DC_CAUSE_LOCK_HIT);
  c_ld0_lock_busy :
  cover property (@(posedge clk) disable iff (!rst_n) ld0_cause == DC_CAUSE_LOCK_BUSY);

  c_ld1_tag_write :
  cover property (@(posedge clk) disable iff (!rst_n) ld1_cause == DC_CAUSE_TAG_WRITE);
  c_ld1_bank :
  cover property (@(posedge clk) disable iff (!rst_n) ld1_cause == DC_CAUSE_BANK);
  c_ld1_wq_row :
  cover property (@(posedge clk) disable iff (!rst_n) ld1_cause == DC_CAUSE_WQ_ROW);
  c_ld1_mshr_full :
  cover property (@(posedge clk) disable iff (!rst_n) ld1_cause == DC_CAUSE_MSHR_FULL);
  c_ld1_no_victim :
  cover property (@(posedge clk) disable iff (!rst_n) ld1_cause == DC_CAUSE_NO_VICTIM);
  c_ld1_wb_full :
  cover property (@(posedge clk) disable iff (!rst_n) ld1_cause == DC_CAUSE_WB_FULL);
  c_ld1_wb_line :
  cover property (@(posedge clk) disable iff (!rst_n) ld1_cause == DC_CAUSE_WB_LINE);
  c_ld1_alloc :
  cover property (@(posedge clk) disable iff (!rst_n) ld1_cause == DC_CAUSE_ALLOC);
  c_ld1_leaving :
  cover property (@(posedge clk) disable iff (!rst_n) ld1_cause == DC_CAUSE_LEAVING);
  c_ld1_lock_hit :
  cover property (@(posedge clk) disable iff (!rst_n) ld1_cause == DC_CAUSE_LOCK_HIT);
  c_ld1_lock_busy :
  cover property (@(posedge clk) disable iff (!rst_n) ld1_cause == DC_CAUSE_LOCK_BUSY);

  // ===========================================================================
  // Drain retry causes and windows
  // ===========================================================================
  c_dr_mshr_full :
  cover property (@(posedge clk) disable iff (!rst_n) dc_dr_cause == DC_CAUSE_MSHR_FULL);
  c_dr_no_victim :
  cover property (@(posedge clk) disable iff (!rst_n) dc_dr_cause == DC_CAUSE_NO_VICTIM);
  c_dr_wb_full :
  cover property (@(posedge clk) disable iff (!rst_n) dc_dr_cause == DC_CAUSE_WB_FULL);
  c_dr_wb_line :
  cover property (@(posedge clk) disable iff (!rst_n) dc_dr_cause == DC_CAUSE_WB_LINE);
  c_dr_alloc :
  cover property (@(posedge clk) disable iff (!rst_n) dc_dr_cause == DC_CAUSE_ALLOC);
  c_dr_leaving :
  cover property (@(posedge clk) disable iff (!rst_n) dc_dr_cause == DC_CAUSE_LEAVING);
  c_dr_window :
  cover property (@(posedge clk) disable iff (!rst_n) dc_dr_cause == DC_CAUSE_WINDOW);
  c_dr_window_open :
  cover property (@(posedge clk) disable iff (!rst_n) window_open);

  // ===========================================================================
  // Lock
  // ===========================================================================
  logic locked_load_line;

  assign locked_load_line = (ldp0_locked_l1 && (ldp0_locked_line_l1 == slot_op_line)) ||
      (ldp0_locked_l2 && (ldp0_locked_line_l2 == slot_op_line));

  c_lock_set :
  cover property (@(posedge clk) disable iff (!rst_n) ldp0_lock_set_l2);
  c_slot_locked_load_drop :
  cover property (@(posedge clk) disable iff (!rst_n) slot_line && locked_load_line);

  // ===========================================================================
  // Probes
  // ===========================================================================
  logic c_first;
  logic probe_ack;
  logic release_msg;

  assign c_first     = link_c_valid && link_c_ready && !link_c_beat;
  assign probe_ack   = c_first && (link_c_kind == DC_C_PROBEACK);
  assign release_msg = c_first && (link_c_kind == DC_C_RELEASE);

  c_probe_wait_lock :
  cover property (@(posedge clk) disable iff (!rst_n) prb_head_ask && prb_head_locked);
  c_probe_wait_release :
  cover property (@(posedge clk) disable iff (!rst_n) prb_head_ask && wb_prb_wait);
  c_probe_wait_hold :
  cover property (@(posedge clk) disable iff (!rst_n) prb_head_ask && prb_head_held);
  c_probe_ton_m :
  cover property (@(posedge clk) disable iff (!rst_n)
      probe_ack && (link_c_held == DC_PERM_U) && (link_c_left == DC_PERM_N) && link_c_has_data);
  c_probe_tos_e :
  cover property (@(posedge clk) disable iff (!rst_n)
      probe_ack && (link_c_held == DC_PERM_U) && (link_c_left == DC_PERM_S) && !link_c_has_data);
  c_probe_upgrade_lost :
  cover property (@(posedge clk) disable iff (!rst_n) stp_upg_lost_s1);
  c_probe_ack_behind_release :
  cover property (@(posedge clk) disable iff (!rst_n) prb_c_valid && wb_prb_behind);

  // ===========================================================================
  // Grants
  // ===========================================================================
  logic grant_first;

  assign grant_first = link_d_valid && link_d_ready && (link_d_kind == DC_D_GRANT) && !link_d_beat;

  c_grant_dataless :
  cover property (@(posedge clk) disable iff (!rst_n) grant_first && !link_d_has_data);
  c_grant_upgrade_data :
  cover property (@(posedge clk) disable iff (!rst_n) grant_first && link_d_has_data && grant_stou);
  c_grant_line_read_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      dc_run && link_d_valid && (link_d_kind == DC_D_GRANT) && !mshr_d_ready);

  // ===========================================================================
  // Evictions and Releases
  // ===========================================================================
  c_evict_gone :
  cover property (@(posedge clk) disable iff (!rst_n) ev_done_s2 && !ev_present_s2);
  c_release_dirty :
  cover property (@(posedge clk) disable iff (!rst_n) release_msg && link_c_has_data);
  c_release_clean :
  cover property (@(posedge clk) disable iff (!rst_n) release_msg && !link_c_has_data);

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  c_mshr_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) &dc_mshr_busy);
  c_wb_full :
  cover property (@(posedge clk) disable iff (!rst_n) &wb_busy);

  // Two fills outstanding to ways of one tag macro row
  logic tag_row_pair;

  always_comb begin
    tag_row_pair = 1'b0;
    for (int first = 0; first < DC_MSHRS; first++) begin
      for (int second = first + 1; second < DC_MSHRS; second++) begin
        if (dc_mshr_busy[first] && !mshr_ack_req[first] && dc_mshr_busy[second] &&
            !mshr_ack_req[second] &&
            (mshr_line[first*DC_LINE_W+:DC_SET_W] == mshr_line[second*DC_LINE_W+:DC_SET_W]) &&
            (mshr_way[first*DC_WAY_W+DC_WAY_W-1] == mshr_way[second*DC_WAY_W+DC_WAY_W-1])) begin
          tag_row_pair = 1'b1;
        end
      end
    end
  end

  c_fill_tag_row_pair :
  cover property (@(posedge clk) disable iff (!rst_n) tag_row_pair);

  // ===========================================================================
  // Write queue
  // ===========================================================================
  c_wq_full :
  cover property (@(posedge clk) disable iff (!rst_n) dc_run && !wq_room);
  c_wq_merge :
  cover property (@(posedge clk) disable iff (!rst_n) wq_merge);
  // A full row mask or a merge into a clean copy leaves a write only
  c_wq_write_no_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      (wq_write_gnt && (wq_req_phase == WQ_PHASE_READ)) || wq_clean_merge);
  c_wq_head_urgent :
  cover property (@(posedge clk) disable iff (!rst_n) stp_wq_req && wq_urgent);

  // ===========================================================================
  // Banks
  // ===========================================================================
  // The queue yields when a port at its refusal bound asks for the bank of
  // an urgent head.
  logic wq_yield;
  logic row_shared;

  always_comb begin
    wq_yield = 1'b0;
    for (int port = 0; port < DC_LD_PORTS; port++) begin
      if (refuse_full[port] && ldp_bank_req_l1[port] &&
          (ldp_bank_l1[port*DC_BANK_W+:DC_BANK_W] == stp_wq_bank) &&
          (refuse_bank[port*DC_BANK_W+:DC_BANK_W] == stp_wq_bank)) begin
        wq_yield = stp_wq_req && wq_urgent;
      end
    end
  end

  assign row_shared = (&data_ld_gnt_l1) &&
      (ldp_bank_l1[0+:DC_BANK_W] == ldp_bank_l1[DC_BANK_W+:DC_BANK_W]) &&
      (ldp_row_l1[0+:DC_ROW_W] == ldp_row_l1[DC_ROW_W+:DC_ROW_W]);

  c_wq_yield :
  cover property (@(posedge clk) disable iff (!rst_n) wq_yield);
  c_ld_row_shared :
  cover property (@(posedge clk) disable iff (!rst_n) row_shared);

endmodule

// Unit nets are taken from inside the cache by name.
bind nas_dc nas_dc_cov u_cov (
    .*,
    .window_open    (u_stp.s2_drain_q && u_stp.s2_opened_q),
    .wq_room        (u_stp.wq_room),
    .wq_merge       (u_stp.wq_merge),
    .wq_clean_merge (u_stp.u_wq.push_s1 && |(u_stp.u_wq.row_match & u_stp.u_wq.entry_clean)),
    .wq_write_gnt   (u_stp.u_wq.write_gnt),
    .wq_req_phase   (u_stp.u_wq.entry_phase[u_stp.u_wq.req_idx*2+:2]),
    .wq_urgent      (u_data.wq_urgent),
    .refuse_full    (u_data.refuse_full),
    .refuse_bank    (u_data.refuse_bank_q),
    .slot_line      (u_stp.u_slot.line_slot),
    .slot_op_line   (u_stp.u_slot.op_line),
    .prb_head_ask   (u_prb.head_ask),
    .prb_head_locked(u_prb.head_locked),
    .prb_head_held  (u_prb.head_held),
    .wb_busy        (u_wb.entry_busy),
    .wb_prb_behind  (u_wb.prb_behind),
    .grant_stou     (u_mshr.grant_stou),
    .mshr_ack_req   (u_mshr.entry_ack_req),
    .mshr_line      (u_mshr.entry_line),
    .mshr_way       (u_mshr.entry_way)
);
