// =============================================================================
// nas_dc.v : Nasturtium L1 data cache top level
// =============================================================================

module nas_dc (
    clk,
    rst_n,
    l1ld_req_valid,
    l1ld_req_addr,
    l1ld_req_thread,
    l1ld_req_lock,
    l1ld_resp_valid,
    l1ld_resp_status,
    l1ld_resp_data,
    l1ld_resp_mshr,
    l1fill_valid,
    l1fill_mshr,
    l1dr_req_valid,
    l1dr_req_ready,
    l1dr_req_thread,
    l1dr_req_kind,
    l1dr_req_addr,
    l1dr_req_data,
    l1dr_req_mask,
    l1dr_resp_valid,
    l1dr_resp_status,
    l1dr_resp_mshr,
    l1inv_valid,
    l1inv_line,
    link_a_valid,
    link_a_ready,
    link_a_line,
    link_a_grow,
    link_a_mshr,
    link_b_valid,
    link_b_ready,
    link_b_line,
    link_b_cap,
    link_c_valid,
    link_c_ready,
    link_c_kind,
    link_c_line,
    link_c_held,
    link_c_left,
    link_c_has_data,
    link_c_beat,
    link_c_data,
    link_c_wb,
    link_d_valid,
    link_d_ready,
    link_d_kind,
    link_d_mshr,
    link_d_wb,
    link_d_unique,
    link_d_sink,
    link_d_has_data,
    link_d_beat,
    link_d_data,
    link_e_valid,
    link_e_ready,
    link_e_sink
);

  `include "nas_dc_params.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;

  // load ports
  input wire [DC_LD_PORTS-1:0] l1ld_req_valid;
  input wire [DC_LD_PORTS*DC_PA_W-1:0] l1ld_req_addr;
  input wire [DC_LD_PORTS*DC_TID_W-1:0] l1ld_req_thread;
  input wire [DC_LD_PORTS-1:0] l1ld_req_lock;
  output wire [DC_LD_PORTS-1:0] l1ld_resp_valid;
  output wire [DC_LD_PORTS*DC_STATUS_W-1:0] l1ld_resp_status;
  output wire [DC_LD_PORTS*DC_WORD_W-1:0] l1ld_resp_data;
  output wire [DC_LD_PORTS*DC_MSHR_PORT_W-1:0] l1ld_resp_mshr;

  // fill
  output wire l1fill_valid;
  output wire [DC_MSHR_PORT_W-1:0] l1fill_mshr;

  // drain
  input wire l1dr_req_valid;
  output wire l1dr_req_ready;
  input wire [DC_TID_W-1:0] l1dr_req_thread;
  input wire [DC_KIND_W-1:0] l1dr_req_kind;
  input wire [DC_PA_W-1:0] l1dr_req_addr;
  input wire [DC_WORD_W-1:0] l1dr_req_data;
  input wire [DC_MASK_W-1:0] l1dr_req_mask;
  output wire l1dr_resp_valid;
  output wire [DC_STATUS_W-1:0] l1dr_resp_status;
  output wire [DC_MSHR_PORT_W-1:0] l1dr_resp_mshr;

  // invalidation
  output wire l1inv_valid;
  output wire [DC_LINE_W-1:0] l1inv_line;

  // link A
  output wire link_a_valid;
  input wire link_a_ready;
  output wire [DC_LINE_W-1:0] link_a_line;
  output wire [DC_GROW_W-1:0] link_a_grow;
  output wire [DC_MSHR_W-1:0] link_a_mshr;

  // link B
  input wire link_b_valid;
  output wire link_b_ready;
  input wire [DC_LINE_W-1:0] link_b_line;
  input wire link_b_cap;

  // link C
  output wire link_c_valid;
  input wire link_c_ready;
  output wire link_c_kind;
  output wire [DC_LINE_W-1:0] link_c_line;
  output wire [DC_PERM_W-1:0] link_c_held;
  output wire [DC_PERM_W-1:0] link_c_left;
  output wire link_c_has_data;
  output wire link_c_beat;
  output wire [DC_BEAT_BITS-1:0] link_c_data;
  output wire [DC_WB_W-1:0] link_c_wb;

  // link D
  input wire link_d_valid;
  output wire link_d_ready;
  input wire link_d_kind;
  input wire [DC_MSHR_W-1:0] link_d_mshr;
  input wire [DC_WB_W-1:0] link_d_wb;
  input wire link_d_unique;
  input wire [DC_SINK_W-1:0] link_d_sink;
  input wire link_d_has_data;
  input wire link_d_beat;
  input wire [DC_BEAT_BITS-1:0] link_d_data;

  // link E
  output wire link_e_valid;
  input wire link_e_ready;
  output wire [DC_SINK_W-1:0] link_e_sink;

  // ===========================================================================
  // Reset and run
  // ===========================================================================
  // The ports open one edge after the synchronized reset is released.
  wire rst_sync_n;
  reg  dc_run;

  nas_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      dc_run <= 1'b0;
    end else begin
      dc_run <= 1'b1;
    end
  end

  // ===========================================================================
  // Inter-unit nets
  // ===========================================================================

  // tag unit
  wire                                    tag_wr_busy;
  wire [DC_LD_PORTS*DC_WAYS*DC_TAG_W-1:0] tag_tags_l1;
  wire [         DC_LD_PORTS*DC_WAYS-1:0] tag_valid_l1;
  wire [         DC_LD_PORTS*DC_WAYS-1:0] tag_unique_l1;
  wire [         DC_LD_PORTS*DC_WAYS-1:0] tag_dirty_l1;
  wire [       DC_LD_PORTS*DC_PLRU_W-1:0] tag_plru_l1;
  wire [            DC_WAYS*DC_TAG_W-1:0] tag_tags_s1;
  wire [                     DC_WAYS-1:0] tag_valid_s1;
  wire [                     DC_WAYS-1:0] tag_unique_s1;
  wire [                     DC_WAYS-1:0] tag_dirty_s1;
  wire [                   DC_PLRU_W-1:0] tag_plru_s1;
  wire                                    tag_lock_valid;
  wire [                    DC_SET_W-1:0] tag_lock_set;
  wire [                    DC_WAY_W-1:0] tag_lock_way;
  wire [                   DC_LINE_W-1:0] tag_lock_line;

  // data unit
  wire [                    DC_BANKS-1:0] data_hold_bank;
  wire                                    data_wq_gnt;
  wire [                 DC_LD_PORTS-1:0] data_ld_gnt_l1;
  wire [        DC_BANKS*DC_ROW_BITS-1:0] data_rdata;

  // load pipes, port p at [p*W +: W]
  wire [                 DC_LD_PORTS-1:0] ldp_valid_l0;
  wire [        DC_LD_PORTS*DC_SET_W-1:0] ldp_set_l0;
  wire [       DC_LD_PORTS*DC_LINE_W-1:0] ldp_line_l1;
  wire [                 DC_LD_PORTS-1:0] ldp_half_l1;
  wire [                 DC_LD_PORTS-1:0] ldp_bank_req_l1;
  wire [       DC_LD_PORTS*DC_BANK_W-1:0] ldp_bank_l1;
  wire [        DC_LD_PORTS*DC_ROW_W-1:0] ldp_row_l1;
  wire [                 DC_LD_PORTS-1:0] ldp_alloc_req_l1;
  wire [       DC_LD_PORTS*DC_GROW_W-1:0] ldp_alloc_grow_l1;
  wire [        DC_LD_PORTS*DC_WAY_W-1:0] ldp_alloc_way_l1;
  wire [                 DC_LD_PORTS-1:0] ldp_alloc_hold_l1;
  wire [                 DC_LD_PORTS-1:0] ldp_touch_l1;
  wire [        DC_LD_PORTS*DC_SET_W-1:0] ldp_touch_set_l1;
  wire [        DC_LD_PORTS*DC_WAY_W-1:0] ldp_touch_way_l1;
  wire [                  DC_CAUSE_W-1:0] ldp0_cause_l2;
  wire [                  DC_CAUSE_W-1:0] ldp1_cause_l2;

  // locked load of port 0
  wire                                    ldp0_lock_set_l2;
  wire [                    DC_SET_W-1:0] ldp0_lock_set_set_l2;
  wire [                    DC_WAY_W-1:0] ldp0_lock_set_way_l2;
  wire [                   DC_LINE_W-1:0] ldp0_lock_set_line_l2;
  wire                                    ldp0_locked_l1;
  wire                                    ldp0_locked_l2;
  wire [                   DC_LINE_W-1:0] ldp0_locked_line_l1;
  wire [                   DC_LINE_W-1:0] ldp0_locked_line_l2;
  wire                                    ldp0_lockhit_l1;
  wire [                    DC_SET_W-1:0] ldp0_lockhit_set_l1;
  wire [                    DC_WAY_W-1:0] ldp0_lockhit_way_l1;
  wire                                    ldp0_lockhit_l2;
  wire [                    DC_SET_W-1:0] ldp0_lockhit_set_l2;
  wire [                    DC_WAY_W-1:0] ldp0_lockhit_way_l2;

  // port 1 has no locked load
  wire                                    ldp1_lock_set_l2;
  wire [                    DC_SET_W-1:0] ldp1_lock_set_set_l2;
  wire [                    DC_WAY_W-1:0] ldp1_lock_set_way_l2;
  wire [                   DC_LINE_W-1:0] ldp1_lock_set_line_l2;
  wire                                    ldp1_locked_l1;
  wire                                    ldp1_locked_l2;
  wire [                   DC_LINE_W-1:0] ldp1_locked_line_l1;
  wire [                   DC_LINE_W-1:0] ldp1_locked_line_l2;
  wire                                    ldp1_lockhit_l1;
  wire [                    DC_SET_W-1:0] ldp1_lockhit_set_l1;
  wire [                    DC_WAY_W-1:0] ldp1_lockhit_way_l1;
  wire                                    ldp1_lockhit_l2;
  wire [                    DC_SET_W-1:0] ldp1_lockhit_set_l2;
  wire [                    DC_WAY_W-1:0] ldp1_lockhit_way_l2;

  // S-pipe
  wire [                  DC_CAUSE_W-1:0] stp_cause_s2;
  wire                                    stp_rd_s0;
  wire [                    DC_SET_W-1:0] stp_set_s0;
  wire                                    stp_tag_wr_s1;
  wire [                    DC_SET_W-1:0] stp_tag_set_s1;
  wire [                    DC_WAY_W-1:0] stp_tag_way_s1;
  wire [                    DC_TAG_W-1:0] stp_tag_tag_s1;
  wire                                    stp_st_we_s1;
  wire [                    DC_SET_W-1:0] stp_st_set_s1;
  wire [                    DC_WAY_W-1:0] stp_st_way_s1;
  wire                                    stp_st_valid_s1;
  wire                                    stp_st_unique_s1;
  wire [                   DC_LINE_W-1:0] stp_st_line_s1;
  wire                                    stp_dirty_we_s1;
  wire [                    DC_SET_W-1:0] stp_dirty_set_s1;
  wire [                    DC_WAY_W-1:0] stp_dirty_way_s1;
  wire                                    stp_touch_s1;
  wire [                    DC_SET_W-1:0] stp_touch_set_s1;
  wire [                    DC_WAY_W-1:0] stp_touch_way_s1;
  wire                                    stp_unlock_s1;
  wire [                   DC_LINE_W-1:0] stp_line_s1;
  wire                                    stp_alloc_req_s1;
  wire [                   DC_GROW_W-1:0] stp_alloc_grow_s1;
  wire [                    DC_WAY_W-1:0] stp_alloc_way_s1;
  wire                                    stp_alloc_hold_s1;
  wire                                    prb_gnt_s0;
  wire                                    prb_done_s2;
  wire [                   DC_PERM_W-1:0] prb_held_s2;
  wire [                   DC_PERM_W-1:0] prb_left_s2;
  wire                                    prb_dirty_s2;
  wire [                DC_LINE_BITS-1:0] stp_line_data_s2;
  wire                                    mshr_ev_gnt_s0;
  wire                                    ev_done_s2;
  wire [                   DC_MSHR_W-1:0] ev_id_s2;
  wire [                     DC_WB_W-1:0] ev_wb_s2;
  wire                                    ev_present_s2;
  wire [                   DC_PERM_W-1:0] ev_held_s2;
  wire                                    ev_dirty_s2;
  wire                                    mshr_fl_gnt_s0;
  wire                                    stp_fill_s1;
  wire [                   DC_MSHR_W-1:0] stp_fill_id_s1;
  wire                                    stp_upg_lost_s1;
  wire [                   DC_MSHR_W-1:0] stp_upg_lost_id_s1;
  wire [         DC_LD_PORTS*DC_WAYS-1:0] stp_wq_ways_l1;
  wire                                    stp_wq_req;
  wire                                    stp_wq_write;
  wire [                   DC_BANK_W-1:0] stp_wq_bank;
  wire [                    DC_ROW_W-1:0] stp_wq_row;
  wire [                 DC_ROW_BITS-1:0] stp_wq_wdata;
  wire                                    stp_lread_s1;
  wire [                    DC_SET_W-1:0] stp_lread_set_s1;
  wire [                    DC_WAY_W-1:0] stp_lread_way_s1;
  wire [               DC_WQ_ENTRIES-1:0] stp_wq_busy;

  // MSHRs
  wire [                 DC_LD_PORTS-1:0] mshr_match_l1;
  wire [       DC_LD_PORTS*DC_MSHR_W-1:0] mshr_match_id_l1;
  wire                                    mshr_match_s1;
  wire [                   DC_MSHR_W-1:0] mshr_match_id_s1;
  wire                                    mshr_match_upg_s1;
  wire [         DC_LD_PORTS*DC_WAYS-1:0] mshr_leaving_l1;
  wire [                     DC_WAYS-1:0] mshr_leaving_s1;
  wire [                 DC_LD_PORTS-1:0] mshr_alloc_gnt_l1;
  wire [       DC_LD_PORTS*DC_MSHR_W-1:0] mshr_alloc_id_l1;
  wire [      DC_LD_PORTS*DC_CAUSE_W-1:0] mshr_alloc_cause_l1;
  wire                                    mshr_alloc_gnt_s1;
  wire [                   DC_MSHR_W-1:0] mshr_alloc_id_s1;
  wire [                  DC_CAUSE_W-1:0] mshr_alloc_cause_s1;
  wire                                    mshr_wb_alloc;
  wire [                   DC_LINE_W-1:0] mshr_wb_alloc_line;
  wire                                    mshr_ev_req;
  wire [                   DC_MSHR_W-1:0] mshr_ev_id;
  wire [                    DC_SET_W-1:0] mshr_ev_set;
  wire [                    DC_WAY_W-1:0] mshr_ev_way;
  wire [                   DC_LINE_W-1:0] mshr_ev_line;
  wire [                     DC_WB_W-1:0] mshr_ev_wb;
  wire                                    mshr_d_ready;
  wire                                    mshr_fwr;
  wire [                   DC_BANK_W-1:0] mshr_fwr_bank;
  wire [                    DC_ROW_W-1:0] mshr_fwr_row;
  wire                                    mshr_fl_req;
  wire [                   DC_MSHR_W-1:0] mshr_fl_id;
  wire [                    DC_SET_W-1:0] mshr_fl_set;
  wire [                    DC_WAY_W-1:0] mshr_fl_way;
  wire [                    DC_TAG_W-1:0] mshr_fl_tag;
  wire                                    mshr_fl_unique;
  wire                                    mshr_fl_wtag;
  wire                                    mshr_hold_fill;
  wire [                   DC_LINE_W-1:0] mshr_hold_line;
  wire [                    DC_MSHRS-1:0] mshr_busy;

  // probe unit
  wire [                   DC_LINE_W-1:0] prb_head_line;
  wire                                    prb_req;
  wire [                   DC_LINE_W-1:0] prb_req_line;
  wire                                    prb_req_cap;
  wire                                    prb_c_valid;
  wire [                   DC_LINE_W-1:0] prb_c_line;
  wire [                   DC_PERM_W-1:0] prb_c_held;
  wire [                   DC_PERM_W-1:0] prb_c_left;
  wire                                    prb_c_has_data;
  wire [                DC_LINE_BITS-1:0] prb_c_data;

  // writeback buffer
  wire                                    wb_free;
  wire [                     DC_WB_W-1:0] wb_free_id;
  wire [                 DC_LD_PORTS-1:0] wb_match_l1;
  wire                                    wb_match_s1;
  wire                                    wb_prb_wait;
  wire                                    prb_c_taken;
  wire                                    wb_d_ready;

  // ===========================================================================
  // Tag unit
  // ===========================================================================
  // The load set index goes from the port pins to the tag macros.
  genvar port;
  generate
    for (port = 0; port < DC_LD_PORTS; port = port + 1) begin : g_ld_set
      assign ldp_valid_l0[port] = l1ld_req_valid[port] && dc_run;
      assign ldp_set_l0[port*DC_SET_W+:DC_SET_W] =
          l1ld_req_addr[port*DC_PA_W+DC_LINE_LSB+:DC_SET_W];
    end
  endgenerate

  nas_dc_tag u_tag (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .ldp_valid_l0         (ldp_valid_l0),
      .ldp_set_l0           (ldp_set_l0),
      .stp_rd_s0            (stp_rd_s0),
      .stp_set_s0           (stp_set_s0),
      .stp_tag_wr_s1        (stp_tag_wr_s1),
      .stp_tag_set_s1       (stp_tag_set_s1),
      .stp_tag_way_s1       (stp_tag_way_s1),
      .stp_tag_tag_s1       (stp_tag_tag_s1),
      .tag_wr_busy          (tag_wr_busy),
      .tag_tags_l1          (tag_tags_l1),
      .tag_tags_s1          (tag_tags_s1),
      .tag_valid_l1         (tag_valid_l1),
      .tag_unique_l1        (tag_unique_l1),
      .tag_dirty_l1         (tag_dirty_l1),
      .tag_plru_l1          (tag_plru_l1),
      .tag_valid_s1         (tag_valid_s1),
      .tag_unique_s1        (tag_unique_s1),
      .tag_dirty_s1         (tag_dirty_s1),
      .tag_plru_s1          (tag_plru_s1),
      .stp_st_we_s1         (stp_st_we_s1),
      .stp_st_set_s1        (stp_st_set_s1),
      .stp_st_way_s1        (stp_st_way_s1),
      .stp_st_valid_s1      (stp_st_valid_s1),
      .stp_st_unique_s1     (stp_st_unique_s1),
      .stp_st_line_s1       (stp_st_line_s1),
      .l1inv_valid          (l1inv_valid),
      .l1inv_line           (l1inv_line),
      .stp_dirty_we_s1      (stp_dirty_we_s1),
      .stp_dirty_set_s1     (stp_dirty_set_s1),
      .stp_dirty_way_s1     (stp_dirty_way_s1),
      .ldp_touch_l1         (ldp_touch_l1),
      .ldp_touch_set_l1     (ldp_touch_set_l1),
      .ldp_touch_way_l1     (ldp_touch_way_l1),
      .stp_touch_s1         (stp_touch_s1),
      .stp_touch_set_s1     (stp_touch_set_s1),
      .stp_touch_way_s1     (stp_touch_way_s1),
      .ldp0_lock_set_l2     (ldp0_lock_set_l2),
      .ldp0_lock_set_set_l2 (ldp0_lock_set_set_l2),
      .ldp0_lock_set_way_l2 (ldp0_lock_set_way_l2),
      .ldp0_lock_set_line_l2(ldp0_lock_set_line_l2),
      .stp_unlock_s1        (stp_unlock_s1),
      .tag_lock_valid       (tag_lock_valid),
      .tag_lock_set         (tag_lock_set),
      .tag_lock_way         (tag_lock_way),
      .tag_lock_line        (tag_lock_line)
  );

  // ===========================================================================
  // Data unit
  // ===========================================================================
  nas_dc_data u_data (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .stp_lread_s1    (stp_lread_s1),
      .stp_lread_set_s1(stp_lread_set_s1),
      .stp_lread_way_s1(stp_lread_way_s1),
      .data_hold_bank  (data_hold_bank),
      .mshr_fwr        (mshr_fwr),
      .mshr_fwr_bank   (mshr_fwr_bank),
      .mshr_fwr_row    (mshr_fwr_row),
      .link_d_data     (link_d_data),
      .stp_wq_req      (stp_wq_req),
      .stp_wq_write    (stp_wq_write),
      .stp_wq_bank     (stp_wq_bank),
      .stp_wq_row      (stp_wq_row),
      .stp_wq_wdata    (stp_wq_wdata),
      .data_wq_gnt     (data_wq_gnt),
      .ldp_bank_req_l1 (ldp_bank_req_l1),
      .ldp_bank_l1     (ldp_bank_l1),
      .ldp_row_l1      (ldp_row_l1),
      .data_ld_gnt_l1  (data_ld_gnt_l1),
      .data_rdata      (data_rdata)
  );

  // ===========================================================================
  // Load pipes
  // ===========================================================================
  nas_dc_ldpipe #(
      .PORT(0)
  ) u_ldp0 (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .dc_run              (dc_run),
      .req_valid           (l1ld_req_valid[0]),
      .req_addr            (l1ld_req_addr[0+:DC_PA_W]),
      .req_lock            (l1ld_req_lock[0]),
      .resp_valid          (l1ld_resp_valid[0]),
      .resp_status         (l1ld_resp_status[0+:DC_STATUS_W]),
      .resp_data           (l1ld_resp_data[0+:DC_WORD_W]),
      .resp_mshr           (l1ld_resp_mshr[0+:DC_MSHR_PORT_W]),
      .tag_wr_busy         (tag_wr_busy),
      .tag_tags_l1         (tag_tags_l1[0+:DC_WAYS*DC_TAG_W]),
      .tag_valid_l1        (tag_valid_l1[0+:DC_WAYS]),
      .tag_unique_l1       (tag_unique_l1[0+:DC_WAYS]),
      .ldp_line_l1         (ldp_line_l1[0+:DC_LINE_W]),
      .ldp_half_l1         (ldp_half_l1[0]),
      .mshr_match_l1       (mshr_match_l1[0]),
      .mshr_match_id_l1    (mshr_match_id_l1[0+:DC_MSHR_W]),
      .mshr_leaving_l1     (mshr_leaving_l1[0+:DC_WAYS]),
      .wb_match_l1         (wb_match_l1[0]),
      .stp_wq_ways_l1      (stp_wq_ways_l1[0+:DC_WAYS]),
      .tag_lock_valid      (tag_lock_valid),
      .tag_lock_set        (tag_lock_set),
      .tag_lock_way        (tag_lock_way),
      .stp_st_we_s1        (stp_st_we_s1),
      .stp_st_set_s1       (stp_st_set_s1),
      .stp_st_way_s1       (stp_st_way_s1),
      .ldp_bank_req_l1     (ldp_bank_req_l1[0]),
      .ldp_bank_l1         (ldp_bank_l1[0+:DC_BANK_W]),
      .ldp_row_l1          (ldp_row_l1[0+:DC_ROW_W]),
      .data_ld_gnt_l1      (data_ld_gnt_l1[0]),
      .data_rdata          (data_rdata),
      .ldp_alloc_req_l1    (ldp_alloc_req_l1[0]),
      .ldp_alloc_grow_l1   (ldp_alloc_grow_l1[0+:DC_GROW_W]),
      .ldp_alloc_way_l1    (ldp_alloc_way_l1[0+:DC_WAY_W]),
      .ldp_alloc_hold_l1   (ldp_alloc_hold_l1[0]),
      .mshr_alloc_gnt_l1   (mshr_alloc_gnt_l1[0]),
      .mshr_alloc_id_l1    (mshr_alloc_id_l1[0+:DC_MSHR_W]),
      .mshr_alloc_cause_l1 (mshr_alloc_cause_l1[0+:DC_CAUSE_W]),
      .ldp_touch_l1        (ldp_touch_l1[0]),
      .ldp_touch_set_l1    (ldp_touch_set_l1[0+:DC_SET_W]),
      .ldp_touch_way_l1    (ldp_touch_way_l1[0+:DC_WAY_W]),
      .ldp_lock_set_l2     (ldp0_lock_set_l2),
      .ldp_lock_set_set_l2 (ldp0_lock_set_set_l2),
      .ldp_lock_set_way_l2 (ldp0_lock_set_way_l2),
      .ldp_lock_set_line_l2(ldp0_lock_set_line_l2),
      .ldp_locked_l1       (ldp0_locked_l1),
      .ldp_locked_l2       (ldp0_locked_l2),
      .ldp_locked_line_l1  (ldp0_locked_line_l1),
      .ldp_locked_line_l2  (ldp0_locked_line_l2),
      .ldp_lockhit_l1      (ldp0_lockhit_l1),
      .ldp_lockhit_set_l1  (ldp0_lockhit_set_l1),
      .ldp_lockhit_way_l1  (ldp0_lockhit_way_l1),
      .ldp_lockhit_l2      (ldp0_lockhit_l2),
      .ldp_lockhit_set_l2  (ldp0_lockhit_set_l2),
      .ldp_lockhit_way_l2  (ldp0_lockhit_way_l2),
      .ldp_cause_l2        (ldp0_cause_l2)
  );

  // Port 1 never takes a locked load, so its lock input is tied low.
  nas_dc_ldpipe #(
      .PORT(1)
  ) u_ldp1 (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .dc_run              (dc_run),
      .req_valid           (l1ld_req_valid[1]),
      .req_addr            (l1ld_req_addr[DC_PA_W+:DC_PA_W]),
      .req_lock            (1'b0),
      .resp_valid          (l1ld_resp_valid[1]),
      .resp_status         (l1ld_resp_status[DC_STATUS_W+:DC_STATUS_W]),
      .resp_data           (l1ld_resp_data[DC_WORD_W+:DC_WORD_W]),
      .resp_mshr           (l1ld_resp_mshr[DC_MSHR_PORT_W+:DC_MSHR_PORT_W]),
      .tag_wr_busy         (tag_wr_busy),
      .tag_tags_l1         (tag_tags_l1[DC_WAYS*DC_TAG_W+:DC_WAYS*DC_TAG_W]),
      .tag_valid_l1        (tag_valid_l1[DC_WAYS+:DC_WAYS]),
      .tag_unique_l1       (tag_unique_l1[DC_WAYS+:DC_WAYS]),
      .ldp_line_l1         (ldp_line_l1[DC_LINE_W+:DC_LINE_W]),
      .ldp_half_l1         (ldp_half_l1[1]),
      .mshr_match_l1       (mshr_match_l1[1]),
      .mshr_match_id_l1    (mshr_match_id_l1[DC_MSHR_W+:DC_MSHR_W]),
      .mshr_leaving_l1     (mshr_leaving_l1[DC_WAYS+:DC_WAYS]),
      .wb_match_l1         (wb_match_l1[1]),
      .stp_wq_ways_l1      (stp_wq_ways_l1[DC_WAYS+:DC_WAYS]),
      .tag_lock_valid      (tag_lock_valid),
      .tag_lock_set        (tag_lock_set),
      .tag_lock_way        (tag_lock_way),
      .stp_st_we_s1        (stp_st_we_s1),
      .stp_st_set_s1       (stp_st_set_s1),
      .stp_st_way_s1       (stp_st_way_s1),
      .ldp_bank_req_l1     (ldp_bank_req_l1[1]),
      .ldp_bank_l1         (ldp_bank_l1[DC_BANK_W+:DC_BANK_W]),
      .ldp_row_l1          (ldp_row_l1[DC_ROW_W+:DC_ROW_W]),
      .data_ld_gnt_l1      (data_ld_gnt_l1[1]),
      .data_rdata          (data_rdata),
      .ldp_alloc_req_l1    (ldp_alloc_req_l1[1]),
      .ldp_alloc_grow_l1   (ldp_alloc_grow_l1[DC_GROW_W+:DC_GROW_W]),
      .ldp_alloc_way_l1    (ldp_alloc_way_l1[DC_WAY_W+:DC_WAY_W]),
      .ldp_alloc_hold_l1   (ldp_alloc_hold_l1[1]),
      .mshr_alloc_gnt_l1   (mshr_alloc_gnt_l1[1]),
      .mshr_alloc_id_l1    (mshr_alloc_id_l1[DC_MSHR_W+:DC_MSHR_W]),
      .mshr_alloc_cause_l1 (mshr_alloc_cause_l1[DC_CAUSE_W+:DC_CAUSE_W]),
      .ldp_touch_l1        (ldp_touch_l1[1]),
      .ldp_touch_set_l1    (ldp_touch_set_l1[DC_SET_W+:DC_SET_W]),
      .ldp_touch_way_l1    (ldp_touch_way_l1[DC_WAY_W+:DC_WAY_W]),
      .ldp_lock_set_l2     (ldp1_lock_set_l2),
      .ldp_lock_set_set_l2 (ldp1_lock_set_set_l2),
      .ldp_lock_set_way_l2 (ldp1_lock_set_way_l2),
      .ldp_lock_set_line_l2(ldp1_lock_set_line_l2),
      .ldp_locked_l1       (ldp1_locked_l1),
      .ldp_locked_l2       (ldp1_locked_l2),
      .ldp_locked_line_l1  (ldp1_locked_line_l1),
      .ldp_locked_line_l2  (ldp1_locked_line_l2),
      .ldp_lockhit_l1      (ldp1_lockhit_l1),
      .ldp_lockhit_set_l1  (ldp1_lockhit_set_l1),
      .ldp_lockhit_way_l1  (ldp1_lockhit_way_l1),
      .ldp_lockhit_l2      (ldp1_lockhit_l2),
      .ldp_lockhit_set_l2  (ldp1_lockhit_set_l2),
      .ldp_lockhit_way_l2  (ldp1_lockhit_way_l2),
      .ldp_cause_l2        (ldp1_cause_l2)
  );

  // ===========================================================================
  // Drain and probe pipe
  // ===========================================================================
  nas_dc_stpipe u_stp (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .dc_run             (dc_run),
      .l1dr_req_valid     (l1dr_req_valid),
      .l1dr_req_thread    (l1dr_req_thread),
      .l1dr_req_kind      (l1dr_req_kind),
      .l1dr_req_addr      (l1dr_req_addr),
      .l1dr_req_data      (l1dr_req_data),
      .l1dr_req_mask      (l1dr_req_mask),
      .l1dr_req_ready     (l1dr_req_ready),
      .l1dr_resp_valid    (l1dr_resp_valid),
      .l1dr_resp_status   (l1dr_resp_status),
      .l1dr_resp_mshr     (l1dr_resp_mshr),
      .stp_cause_s2       (stp_cause_s2),
      .stp_rd_s0          (stp_rd_s0),
      .stp_set_s0         (stp_set_s0),
      .tag_tags_s1        (tag_tags_s1),
      .tag_valid_s1       (tag_valid_s1),
      .tag_unique_s1      (tag_unique_s1),
      .tag_dirty_s1       (tag_dirty_s1),
      .stp_tag_wr_s1      (stp_tag_wr_s1),
      .stp_tag_set_s1     (stp_tag_set_s1),
      .stp_tag_way_s1     (stp_tag_way_s1),
      .stp_tag_tag_s1     (stp_tag_tag_s1),
      .stp_st_we_s1       (stp_st_we_s1),
      .stp_st_set_s1      (stp_st_set_s1),
      .stp_st_way_s1      (stp_st_way_s1),
      .stp_st_valid_s1    (stp_st_valid_s1),
      .stp_st_unique_s1   (stp_st_unique_s1),
      .stp_st_line_s1     (stp_st_line_s1),
      .stp_dirty_we_s1    (stp_dirty_we_s1),
      .stp_dirty_set_s1   (stp_dirty_set_s1),
      .stp_dirty_way_s1   (stp_dirty_way_s1),
      .stp_touch_s1       (stp_touch_s1),
      .stp_touch_set_s1   (stp_touch_set_s1),
      .stp_touch_way_s1   (stp_touch_way_s1),
      .stp_unlock_s1      (stp_unlock_s1),
      .tag_lock_valid     (tag_lock_valid),
      .tag_lock_line      (tag_lock_line),
      .ldp0_locked_l1     (ldp0_locked_l1),
      .ldp0_locked_l2     (ldp0_locked_l2),
      .ldp0_locked_line_l1(ldp0_locked_line_l1),
      .ldp0_locked_line_l2(ldp0_locked_line_l2),
      .stp_line_s1        (stp_line_s1),
      .mshr_match_s1      (mshr_match_s1),
      .mshr_match_id_s1   (mshr_match_id_s1),
      .mshr_match_upg_s1  (mshr_match_upg_s1),
      .mshr_leaving_s1    (mshr_leaving_s1),
      .wb_match_s1        (wb_match_s1),
      .stp_alloc_req_s1   (stp_alloc_req_s1),
      .stp_alloc_grow_s1  (stp_alloc_grow_s1),
      .stp_alloc_way_s1   (stp_alloc_way_s1),
      .stp_alloc_hold_s1  (stp_alloc_hold_s1),
      .mshr_alloc_gnt_s1  (mshr_alloc_gnt_s1),
      .mshr_alloc_id_s1   (mshr_alloc_id_s1),
      .mshr_alloc_cause_s1(mshr_alloc_cause_s1),
      .prb_req            (prb_req),
      .prb_req_line       (prb_req_line),
      .prb_req_cap        (prb_req_cap),
      .prb_gnt_s0         (prb_gnt_s0),
      .prb_done_s2        (prb_done_s2),
      .prb_held_s2        (prb_held_s2),
      .prb_left_s2        (prb_left_s2),
      .prb_dirty_s2       (prb_dirty_s2),
      .stp_line_data_s2   (stp_line_data_s2),
      .mshr_ev_req        (mshr_ev_req),
      .mshr_ev_id         (mshr_ev_id),
      .mshr_ev_set        (mshr_ev_set),
      .mshr_ev_way        (mshr_ev_way),
      .mshr_ev_line       (mshr_ev_line),
      .mshr_ev_wb         (mshr_ev_wb),
      .mshr_ev_gnt_s0     (mshr_ev_gnt_s0),
      .ev_done_s2         (ev_done_s2),
      .ev_id_s2           (ev_id_s2),
      .ev_wb_s2           (ev_wb_s2),
      .ev_present_s2      (ev_present_s2),
      .ev_held_s2         (ev_held_s2),
      .ev_dirty_s2        (ev_dirty_s2),
      .mshr_fl_req        (mshr_fl_req),
      .mshr_fl_id         (mshr_fl_id),
      .mshr_fl_set        (mshr_fl_set),
      .mshr_fl_way        (mshr_fl_way),
      .mshr_fl_tag        (mshr_fl_tag),
      .mshr_fl_unique     (mshr_fl_unique),
      .mshr_fl_wtag       (mshr_fl_wtag),
      .mshr_fl_gnt_s0     (mshr_fl_gnt_s0),
      .stp_fill_s1        (stp_fill_s1),
      .stp_fill_id_s1     (stp_fill_id_s1),
      .stp_upg_lost_s1    (stp_upg_lost_s1),
      .stp_upg_lost_id_s1 (stp_upg_lost_id_s1),
      .stp_wq_ways_l1     (stp_wq_ways_l1),
      .ldp_line_l1        (ldp_line_l1),
      .ldp_half_l1        (ldp_half_l1),
      .stp_wq_req         (stp_wq_req),
      .stp_wq_write       (stp_wq_write),
      .stp_wq_bank        (stp_wq_bank),
      .stp_wq_row         (stp_wq_row),
      .stp_wq_wdata       (stp_wq_wdata),
      .data_wq_gnt        (data_wq_gnt),
      .stp_lread_s1       (stp_lread_s1),
      .stp_lread_set_s1   (stp_lread_set_s1),
      .stp_lread_way_s1   (stp_lread_way_s1),
      .data_rdata         (data_rdata),
      .stp_wq_busy        (stp_wq_busy)
  );

  // ===========================================================================
  // MSHRs
  // ===========================================================================
  nas_dc_mshr u_mshr (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .ldp_line_l1        (ldp_line_l1),
      .stp_line_s1        (stp_line_s1),
      .mshr_match_l1      (mshr_match_l1),
      .mshr_match_id_l1   (mshr_match_id_l1),
      .mshr_match_s1      (mshr_match_s1),
      .mshr_match_id_s1   (mshr_match_id_s1),
      .mshr_match_upg_s1  (mshr_match_upg_s1),
      .mshr_leaving_l1    (mshr_leaving_l1),
      .mshr_leaving_s1    (mshr_leaving_s1),
      .ldp_alloc_req_l1   (ldp_alloc_req_l1),
      .ldp_alloc_grow_l1  (ldp_alloc_grow_l1),
      .ldp_alloc_way_l1   (ldp_alloc_way_l1),
      .ldp_alloc_hold_l1  (ldp_alloc_hold_l1),
      .tag_tags_l1        (tag_tags_l1),
      .tag_valid_l1       (tag_valid_l1),
      .tag_plru_l1        (tag_plru_l1),
      .stp_alloc_req_s1   (stp_alloc_req_s1),
      .stp_alloc_grow_s1  (stp_alloc_grow_s1),
      .stp_alloc_way_s1   (stp_alloc_way_s1),
      .stp_alloc_hold_s1  (stp_alloc_hold_s1),
      .tag_tags_s1        (tag_tags_s1),
      .tag_valid_s1       (tag_valid_s1),
      .tag_plru_s1        (tag_plru_s1),
      .mshr_alloc_gnt_l1  (mshr_alloc_gnt_l1),
      .mshr_alloc_id_l1   (mshr_alloc_id_l1),
      .mshr_alloc_cause_l1(mshr_alloc_cause_l1),
      .mshr_alloc_gnt_s1  (mshr_alloc_gnt_s1),
      .mshr_alloc_id_s1   (mshr_alloc_id_s1),
      .mshr_alloc_cause_s1(mshr_alloc_cause_s1),
      .tag_lock_valid     (tag_lock_valid),
      .tag_lock_set       (tag_lock_set),
      .tag_lock_way       (tag_lock_way),
      .ldp0_lockhit_l1    (ldp0_lockhit_l1),
      .ldp0_lockhit_set_l1(ldp0_lockhit_set_l1),
      .ldp0_lockhit_way_l1(ldp0_lockhit_way_l1),
      .ldp0_lockhit_l2    (ldp0_lockhit_l2),
      .ldp0_lockhit_set_l2(ldp0_lockhit_set_l2),
      .ldp0_lockhit_way_l2(ldp0_lockhit_way_l2),
      .wb_free            (wb_free),
      .wb_free_id         (wb_free_id),
      .mshr_wb_alloc      (mshr_wb_alloc),
      .mshr_wb_alloc_line (mshr_wb_alloc_line),
      .mshr_ev_req        (mshr_ev_req),
      .mshr_ev_id         (mshr_ev_id),
      .mshr_ev_set        (mshr_ev_set),
      .mshr_ev_way        (mshr_ev_way),
      .mshr_ev_line       (mshr_ev_line),
      .mshr_ev_wb         (mshr_ev_wb),
      .mshr_ev_gnt_s0     (mshr_ev_gnt_s0),
      .ev_done_s2         (ev_done_s2),
      .ev_id_s2           (ev_id_s2),
      .ev_present_s2      (ev_present_s2),
      .link_a_valid       (link_a_valid),
      .link_a_ready       (link_a_ready),
      .link_a_line        (link_a_line),
      .link_a_grow        (link_a_grow),
      .link_a_mshr        (link_a_mshr),
      .link_d_valid       (link_d_valid),
      .link_d_kind        (link_d_kind),
      .link_d_mshr        (link_d_mshr),
      .link_d_unique      (link_d_unique),
      .link_d_sink        (link_d_sink),
      .link_d_has_data    (link_d_has_data),
      .link_d_beat        (link_d_beat),
      .mshr_d_ready       (mshr_d_ready),
      .data_hold_bank     (data_hold_bank),
      .mshr_fwr           (mshr_fwr),
      .mshr_fwr_bank      (mshr_fwr_bank),
      .mshr_fwr_row       (mshr_fwr_row),
      .mshr_fl_req        (mshr_fl_req),
      .mshr_fl_id         (mshr_fl_id),
      .mshr_fl_set        (mshr_fl_set),
      .mshr_fl_way        (mshr_fl_way),
      .mshr_fl_tag        (mshr_fl_tag),
      .mshr_fl_unique     (mshr_fl_unique),
      .mshr_fl_wtag       (mshr_fl_wtag),
      .mshr_fl_gnt_s0     (mshr_fl_gnt_s0),
      .stp_fill_s1        (stp_fill_s1),
      .stp_fill_id_s1     (stp_fill_id_s1),
      .stp_upg_lost_s1    (stp_upg_lost_s1),
      .stp_upg_lost_id_s1 (stp_upg_lost_id_s1),
      .l1fill_valid       (l1fill_valid),
      .l1fill_mshr        (l1fill_mshr),
      .mshr_hold_fill     (mshr_hold_fill),
      .mshr_hold_line     (mshr_hold_line),
      .link_e_valid       (link_e_valid),
      .link_e_ready       (link_e_ready),
      .link_e_sink        (link_e_sink),
      .mshr_busy          (mshr_busy)
  );

  // ===========================================================================
  // Probe queue
  // ===========================================================================
  nas_dc_probe u_prb (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .dc_run          (dc_run),
      .link_b_valid    (link_b_valid),
      .link_b_ready    (link_b_ready),
      .link_b_line     (link_b_line),
      .link_b_cap      (link_b_cap),
      .tag_lock_valid  (tag_lock_valid),
      .tag_lock_line   (tag_lock_line),
      .prb_head_line   (prb_head_line),
      .wb_prb_wait     (wb_prb_wait),
      .mshr_hold_fill  (mshr_hold_fill),
      .mshr_hold_line  (mshr_hold_line),
      .prb_req         (prb_req),
      .prb_req_line    (prb_req_line),
      .prb_req_cap     (prb_req_cap),
      .prb_gnt_s0      (prb_gnt_s0),
      .prb_done_s2     (prb_done_s2),
      .prb_held_s2     (prb_held_s2),
      .prb_left_s2     (prb_left_s2),
      .prb_dirty_s2    (prb_dirty_s2),
      .stp_line_data_s2(stp_line_data_s2),
      .prb_c_valid     (prb_c_valid),
      .prb_c_line      (prb_c_line),
      .prb_c_held      (prb_c_held),
      .prb_c_left      (prb_c_left),
      .prb_c_has_data  (prb_c_has_data),
      .prb_c_data      (prb_c_data),
      .prb_c_taken     (prb_c_taken)
  );

  // ===========================================================================
  // Writeback buffer and C channel
  // ===========================================================================
  nas_dc_wb u_wb (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .wb_free           (wb_free),
      .wb_free_id        (wb_free_id),
      .mshr_wb_alloc     (mshr_wb_alloc),
      .mshr_wb_alloc_line(mshr_wb_alloc_line),
      .ev_done_s2        (ev_done_s2),
      .ev_wb_s2          (ev_wb_s2),
      .ev_present_s2     (ev_present_s2),
      .ev_held_s2        (ev_held_s2),
      .ev_dirty_s2       (ev_dirty_s2),
      .stp_line_data_s2  (stp_line_data_s2),
      .ldp_line_l1       (ldp_line_l1),
      .wb_match_l1       (wb_match_l1),
      .stp_line_s1       (stp_line_s1),
      .wb_match_s1       (wb_match_s1),
      .prb_head_line     (prb_head_line),
      .wb_prb_wait       (wb_prb_wait),
      .prb_c_valid       (prb_c_valid),
      .prb_c_line        (prb_c_line),
      .prb_c_held        (prb_c_held),
      .prb_c_left        (prb_c_left),
      .prb_c_has_data    (prb_c_has_data),
      .prb_c_data        (prb_c_data),
      .prb_c_taken       (prb_c_taken),
      .link_c_valid      (link_c_valid),
      .link_c_ready      (link_c_ready),
      .link_c_kind       (link_c_kind),
      .link_c_line       (link_c_line),
      .link_c_held       (link_c_held),
      .link_c_left       (link_c_left),
      .link_c_has_data   (link_c_has_data),
      .link_c_beat       (link_c_beat),
      .link_c_data       (link_c_data),
      .link_c_wb         (link_c_wb),
      .link_d_valid      (link_d_valid),
      .link_d_kind       (link_d_kind),
      .link_d_wb         (link_d_wb),
      .wb_d_ready        (wb_d_ready)
  );

  // ===========================================================================
  // D ready
  // ===========================================================================
  // A ReleaseAck is always taken. A Grant beat waits while a line read holds
  // its bank.
  assign link_d_ready = dc_run && ((link_d_kind == DC_D_RELEASEACK) ? wb_d_ready : mshr_d_ready);

  // ===========================================================================
  // Observation nets
  // ===========================================================================
  wire [DC_LD_PORTS*DC_CAUSE_W-1:0] dc_ld_cause;
  wire [            DC_CAUSE_W-1:0] dc_dr_cause;
  wire [              DC_MSHRS-1:0] dc_mshr_busy;
  wire [         DC_WQ_ENTRIES-1:0] dc_wq_busy;

  assign dc_ld_cause  = {ldp1_cause_l2, ldp0_cause_l2};
  assign dc_dr_cause  = stp_cause_s2;
  assign dc_mshr_busy = mshr_busy;
  assign dc_wq_busy   = stp_wq_busy;

  // ---------------------------------------------------------------------------
  // Inputs and outputs the cache does not use
  // ---------------------------------------------------------------------------
  // The load thread is checked by the testbench only. No unit reads the dirty
  // bits of the load sets. Port 1 has no locked load, so its lock outputs stay
  // open.
  wire unused_ld_inputs;
  wire unused_ldp1_lock;

  assign unused_ld_inputs = ^{l1ld_req_thread, l1ld_req_lock[1], tag_dirty_l1};
  assign unused_ldp1_lock = ^{
    ldp1_lock_set_l2,
    ldp1_lock_set_set_l2,
    ldp1_lock_set_way_l2,
    ldp1_lock_set_line_l2,
    ldp1_locked_l1,
    ldp1_locked_l2,
    ldp1_locked_line_l1,
    ldp1_locked_line_l2,
    ldp1_lockhit_l1,
    ldp1_lockhit_set_l1,
    ldp1_lockhit_way_l1,
    ldp1_lockhit_l2,
    ldp1_lockhit_set_l2,
    ldp1_lockhit_way_l2
  };

endmodule
