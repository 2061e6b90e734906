// =============================================================================
// nas_dc_ldpipe_sva.sv : bound checker for nas_dc_ldpipe
// =============================================================================

module nas_dc_ldpipe_sva (
    clk,
    rst_n,
    dc_run,
    req_valid,
    req_addr,
    req_lock,
    resp_valid,
    resp_status,
    resp_data,
    resp_mshr,
    tag_wr_busy,
    tag_tags_l1,
    tag_valid_l1,
    tag_unique_l1,
    ldp_line_l1,
    ldp_half_l1,
    mshr_match_l1,
    mshr_match_id_l1,
    mshr_leaving_l1,
    wb_match_l1,
    stp_wq_ways_l1,
    tag_lock_valid,
    stp_st_we_s1,
    stp_st_set_s1,
    stp_st_way_s1,
    ldp_bank_req_l1,
    ldp_bank_l1,
    ldp_row_l1,
    data_ld_gnt_l1,
    data_rdata,
    ldp_alloc_req_l1,
    ldp_alloc_grow_l1,
    ldp_alloc_way_l1,
    ldp_alloc_hold_l1,
    mshr_alloc_gnt_l1,
    mshr_alloc_id_l1,
    mshr_alloc_cause_l1,
    ldp_touch_l1,
    ldp_touch_set_l1,
    ldp_touch_way_l1,
    ldp_lock_set_l2,
    ldp_lock_set_set_l2,
    ldp_lock_set_way_l2,
    ldp_lock_set_line_l2,
    ldp_locked_l1,
    ldp_locked_l2,
    ldp_lockhit_l1,
    ldp_lockhit_l2,
    ldp_cause_l2
);

  parameter PORT = 0;

  `include "nas_dc_params.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input logic clk;
  input logic rst_n;
  input logic dc_run;
  input logic req_valid;
  input logic [DC_PA_W-1:0] req_addr;
  input logic req_lock;
  input logic resp_valid;
  input logic [DC_STATUS_W-1:0] resp_status;
  input logic [DC_WORD_W-1:0] resp_data;
  input logic [DC_MSHR_PORT_W-1:0] resp_mshr;
  input logic tag_wr_busy;
  input logic [DC_WAYS*DC_TAG_W-1:0] tag_tags_l1;
  input logic [DC_WAYS-1:0] tag_valid_l1;
  input logic [DC_WAYS-1:0] tag_unique_l1;
  input logic [DC_LINE_W-1:0] ldp_line_l1;
  input logic ldp_half_l1;
  input logic mshr_match_l1;
  input logic [DC_MSHR_W-1:0] mshr_match_id_l1;
  input logic [DC_WAYS-1:0] mshr_leaving_l1;
  input logic wb_match_l1;
  input logic [DC_WAYS-1:0] stp_wq_ways_l1;
  input logic tag_lock_valid;
  input logic stp_st_we_s1;
  input logic [DC_SET_W-1:0] stp_st_set_s1;
  input logic [DC_WAY_W-1:0] stp_st_way_s1;
  input logic ldp_bank_req_l1;
  input logic [DC_BANK_W-1:0] ldp_bank_l1;
  input logic [DC_ROW_W-1:0] ldp_row_l1;
  input logic data_ld_gnt_l1;
  input logic [DC_BANKS*DC_ROW_BITS-1:0] data_rdata;
  input logic ldp_alloc_req_l1;
  input logic [DC_GROW_W-1:0] ldp_alloc_grow_l1;
  input logic [DC_WAY_W-1:0] ldp_alloc_way_l1;
  input logic ldp_alloc_hold_l1;
  input logic mshr_alloc_gnt_l1;
  input logic [DC_MSHR_W-1:0] mshr_alloc_id_l1;
  input logic [DC_CAUSE_W-1:0] mshr_alloc_cause_l1;
  input logic ldp_touch_l1;
  input logic [DC_SET_W-1:0] ldp_touch_set_l1;
  input logic [DC_WAY_W-1:0] ldp_touch_way_l1;
  input logic ldp_lock_set_l2;
  input logic [DC_SET_W-1:0] ldp_lock_set_set_l2;
  input logic [DC_WAY_W-1:0] ldp_lock_set_way_l2;
  input logic [DC_LINE_W-1:0] ldp_lock_set_line_l2;
  input logic ldp_locked_l1;
  input logic ldp_locked_l2;
  input logic ldp_lockhit_l1;
  input logic ldp_lockhit_l2;
  input logic [DC_CAUSE_W-1:0] ldp_cause_l2;

  // ===========================================================================
  // Reference pipe kept by the checker
  // ===========================================================================
  logic                     ref_valid_l1;
  logic                     ref_lost_l1;
  logic                     ref_lock_l1;
  logic [      DC_PA_W-1:0] ref_addr_l1;
  logic [      DC_WAYS-1:0] hit_ways_l1;
  logic [     DC_WAY_W-1:0] hit_way_l1;
  logic [     DC_SET_W-1:0] set_l1;
  logic                     met_l1;

  logic                     ref_valid_l2;
  logic                     ref_lost_l2;
  logic                     ref_lock_l2;
  logic                     ref_hit_l2;
  logic                     ref_unique_l2;
  logic                     ref_leaving_l2;
  logic                     ref_lock_held_l2;
  logic                     ref_read_l2;
  logic                     ref_met_l2;
  logic                     ref_miss_ok_l2;
  logic [    DC_MSHR_W-1:0] ref_miss_id_l2;
  logic [    DC_LINE_W-1:0] ref_line_l2;
  logic [     DC_WAY_W-1:0] ref_way_l2;
  logic [    DC_BANK_W-1:0] ref_bank_l2;
  logic [DC_WORD_SEL_W-1:0] ref_word_l2;

  assign set_l1 = ref_addr_l1[DC_TAG_LSB-1:DC_LINE_LSB];

  always_comb begin
    hit_way_l1 = '0;
    for (int way = 0; way < DC_WAYS; way++) begin
      hit_ways_l1[way] = tag_valid_l1[way] &&
          tag_tags_l1[way*DC_TAG_W+:DC_TAG_W] == ref_addr_l1[DC_PA_W-1:DC_TAG_LSB];
      if (hit_ways_l1[way]) hit_way_l1 = hit_way_l1 | DC_WAY_W'(way);
    end
  end

  assign met_l1 = stp_st_we_s1 && stp_st_set_s1 == set_l1 && hit_ways_l1[stp_st_way_s1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid_l1     <= 1'b0;
      ref_lost_l1      <= 1'b0;
      ref_lock_l1      <= 1'b0;
      ref_valid_l2     <= 1'b0;
      ref_lost_l2      <= 1'b0;
      ref_lock_l2      <= 1'b0;
      ref_hit_l2       <= 1'b0;
      ref_unique_l2    <= 1'b0;
      ref_leaving_l2   <= 1'b0;
      ref_lock_held_l2 <= 1'b0;
      ref_read_l2      <= 1'b0;
      ref_met_l2       <= 1'b0;
      ref_miss_ok_l2   <= 1'b0;
    end else begin
      ref_valid_l1     <= req_valid && dc_run;
      ref_lost_l1      <= tag_wr_busy;
      ref_lock_l1      <= req_valid && dc_run && req_lock && PORT == 0;
      ref_valid_l2     <= ref_valid_l1;
      ref_lost_l2      <= ref_lost_l1;
      ref_lock_l2      <= ref_lock_l1;
      ref_hit_l2       <= |hit_ways_l1;
      ref_unique_l2    <= |(hit_ways_l1 & tag_unique_l1);
      ref_leaving_l2   <= |(hit_ways_l1 & mshr_leaving_l1);
      ref_lock_held_l2 <= tag_lock_valid;
      ref_read_l2      <= ldp_bank_req_l1 && data_ld_gnt_l1;
      ref_met_l2       <= met_l1;
      ref_miss_ok_l2   <= mshr_match_l1 || (ldp_alloc_req_l1 && mshr_alloc_gnt_l1);
    end
  end

  always_ff @(posedge clk) begin
    ref_addr_l1    <= req_addr;
    ref_miss_id_l2 <= mshr_match_l1 ? mshr_match_id_l1 : mshr_alloc_id_l1;
    ref_line_l2    <= ref_addr_l1[DC_PA_W-1:DC_LINE_LSB];
    ref_way_l2     <= hit_way_l1;
    ref_bank_l2    <= ref_addr_l1[DC_LINE_LSB:DC_LINE_LSB-1];
    ref_word_l2    <= ref_addr_l1[DC_LINE_LSB-2:DC_LINE_LSB-3];
  end

  logic [DC_WORD_W-1:0] ref_word_data_l2;
  logic                 state_write_l2;

  assign ref_word_data_l2 = data_rdata[int'(ref_bank_l2)*DC_ROW_BITS+int'(ref_word_l2)*DC_WORD_W+:DC_WORD_W];
  assign state_write_l2 = stp_st_we_s1 && stp_st_set_s1 == ref_line_l2[DC_SET_W-1:0] &&
      stp_st_way_s1 == ref_way_l2;

  // ===========================================================================
  // Response timing and encoding
  // ===========================================================================
  a_resp_two_after_req :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && dc_run |-> ##2 resp_valid);

  a_resp_only_after_req :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid == ref_valid_l2);

  a_status_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   resp_valid |-> resp_status inside {DC_ST_HIT, DC_ST_MISS, DC_ST_REPLAY});

  a_mshr_bit3_zero :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid |-> !resp_mshr[DC_MSHR_W]);

  a_line_l1 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ref_valid_l1 |-> ldp_line_l1 == ref_addr_l1[DC_PA_W-1:DC_LINE_LSB] &&
                                    ldp_half_l1 == ref_addr_l1[DC_LINE_LSB-1]);

  // ===========================================================================
  // Tag compare
  // ===========================================================================
  // Two valid ways with one tag would be a fault of the tag contents.
  a_one_hit_way :
  assert property (@(posedge clk) disable iff (!rst_n) ref_valid_l1 && !ref_lost_l1 |-> $onehot0(
      hit_ways_l1
  ));

  a_lost_replays :
  assert property (@(posedge clk) disable iff (!rst_n)
                   resp_valid && ref_lost_l2 |-> resp_status == DC_ST_REPLAY &&
                                                 ldp_cause_l2 == DC_CAUSE_TAG_WRITE);

  a_hit_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
                   resp_valid && resp_status == DC_ST_HIT |-> !ref_lost_l2 && ref_hit_l2);

  // ===========================================================================
  // Hits and bank reads
  // ===========================================================================
  a_bank_req_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_bank_req_l1 |-> ref_valid_l1 && !ref_lost_l1 && (|hit_ways_l1) &&
                                       !(|(hit_ways_l1 & stp_wq_ways_l1)));

  a_bank_row :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_bank_req_l1 |-> ldp_bank_l1 == ref_addr_l1[DC_LINE_LSB:DC_LINE_LSB-1] &&
                                       ldp_row_l1 == {set_l1[DC_SET_W-1:1], hit_way_l1});

  a_touch_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_touch_l1 |-> ldp_bank_req_l1 && data_ld_gnt_l1 &&
                                    ldp_touch_set_l1 == set_l1 && ldp_touch_way_l1 == hit_way_l1);

  a_hit_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   resp_valid && resp_status == DC_ST_HIT |-> ref_read_l2);

  a_hit_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   resp_valid && resp_status == DC_ST_HIT |-> resp_data == ref_word_data_l2);

  // ===========================================================================
  // Misses
  // ===========================================================================
  a_miss_has_mshr :
  assert property (@(posedge clk) disable iff (!rst_n)
                   resp_valid && resp_status == DC_ST_MISS |-> ref_miss_ok_l2 &&
                                 resp_mshr[DC_MSHR_W-1:0] == ref_miss_id_l2);

  a_alloc_req_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_alloc_req_l1 |-> ref_valid_l1 && !ref_lost_l1 && !mshr_match_l1 &&
                                        ((!(|hit_ways_l1) && !wb_match_l1) ||
                                         (ref_lock_l1 && !(|(hit_ways_l1 & tag_unique_l1)))));

  a_alloc_grow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_alloc_req_l1 |-> ldp_alloc_hold_l1 == ref_lock_l1 &&
                                        ldp_alloc_grow_l1 == (!ref_lock_l1 ? DC_GROW_NTOS :
                                                              (|hit_ways_l1) ? DC_GROW_STOU :
                                                              DC_GROW_NTOU) &&
                                        (!(|hit_ways_l1) || ldp_alloc_way_l1 == hit_way_l1));

  // a refused allocation must name why
  a_alloc_cause_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_alloc_req_l1 && !mshr_alloc_gnt_l1 |->
                   mshr_alloc_cause_l1 inside {DC_CAUSE_ALLOC, DC_CAUSE_MSHR_FULL,
                                               DC_CAUSE_NO_VICTIM, DC_CAUSE_WB_FULL});

  // ===========================================================================
  // Replay causes
  // ===========================================================================
  a_replay_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
                   resp_valid |-> (resp_status == DC_ST_REPLAY) == (ldp_cause_l2 != DC_CAUSE_NONE));

  a_replay_cause_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   resp_valid && resp_status == DC_ST_REPLAY |->
                   ldp_cause_l2 inside {[DC_CAUSE_TAG_WRITE : DC_CAUSE_LOCK_BUSY]});

  a_cause_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !resp_valid |-> ldp_cause_l2 == DC_CAUSE_NONE);

  // ===========================================================================
  // Locked load
  // ===========================================================================
  a_locked_hit_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
                   resp_valid && resp_status == DC_ST_HIT && ref_lock_l2 |->
                   ref_unique_l2 && !ref_leaving_l2 && !ref_lock_held_l2);

  a_lock_set_on_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_lock_set_l2 |-> resp_valid && resp_status == DC_ST_HIT && ref_lock_l2 &&
                                       ldp_lock_set_line_l2 == ref_line_l2 &&
                                       ldp_lock_set_set_l2 == ref_line_l2[DC_SET_W-1:0] &&
                                       ldp_lock_set_way_l2 == ref_way_l2);

  a_locked_hit_sets_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
                   resp_valid && resp_status == DC_ST_HIT && ref_lock_l2 |-> ldp_lock_set_l2);

  a_lock_set_no_state_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_lock_set_l2 |-> !ref_met_l2 && !state_write_l2);

  // The pipe checks only the L1 cycle. The S-pipe refuses a probe or eviction
  // of the line while the locked load is in L1, and a fill writes only an
  // invalid way or its own line held in S, so nothing writes the hit way in L2.
  a_locked_hit_no_state_write_l2 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ref_valid_l2 && ref_lock_l2 && !ref_lost_l2 && ref_hit_l2 && ref_unique_l2 |->
                   !state_write_l2);

  a_locked_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ref_lock_l1 |-> ldp_locked_l1 && (!(|hit_ways_l1) || ref_lost_l1 || ldp_lockhit_l1));

  a_lockhit_l2 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldp_lockhit_l2 |-> ldp_locked_l2 && ref_lock_l2 && ref_unique_l2);

  a_locked_l2 :
  assert property (@(posedge clk) disable iff (!rst_n) ref_lock_l2 |-> ldp_locked_l2);

  // ---------------------------------------------------------------------------
  // Port 1 ignores its lock input
  // ---------------------------------------------------------------------------
  generate
    if (PORT != 0) begin : g_port1
      a_port1_no_lock_out :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !ldp_locked_l1 && !ldp_locked_l2 && !ldp_lockhit_l1 && !ldp_lockhit_l2 &&
                       !ldp_lock_set_l2);

      a_port1_plain_alloc :
      assert property (@(posedge clk) disable iff (!rst_n)
                       ldp_alloc_req_l1 |-> ldp_alloc_grow_l1 == DC_GROW_NTOS && !ldp_alloc_hold_l1);

      a_port1_no_lock_cause :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !(ldp_cause_l2 inside {DC_CAUSE_LOCK_HIT, DC_CAUSE_LOCK_BUSY}));
    end
  endgenerate

endmodule

bind nas_dc_ldpipe nas_dc_ldpipe_sva #(.PORT(PORT)) u_sva (.*);
