// =============================================================================
// nas_dc_stpipe_sva.sv : bound checker for nas_dc_stpipe
// =============================================================================

module nas_dc_stpipe_sva (
    clk,
    rst_n,
    dc_run,
    l1dr_req_valid,
    l1dr_req_thread,
    l1dr_req_kind,
    l1dr_req_addr,
    l1dr_req_ready,
    l1dr_resp_valid,
    l1dr_resp_status,
    l1dr_resp_mshr,
    stp_cause_s2,
    tag_tags_s1,
    tag_valid_s1,
    tag_unique_s1,
    mshr_leaving_s1,
    stp_tag_wr_s1,
    stp_st_we_s1,
    stp_dirty_we_s1,
    tag_lock_valid,
    tag_lock_line,
    ldp0_locked_l1,
    ldp0_locked_l2,
    ldp0_locked_line_l1,
    ldp0_locked_line_l2,
    prb_req,
    prb_req_line,
    prb_gnt_s0,
    prb_done_s2,
    mshr_ev_req,
    mshr_ev_line,
    mshr_ev_gnt_s0,
    ev_done_s2,
    mshr_fl_req,
    mshr_fl_wtag,
    mshr_fl_gnt_s0,
    stp_fill_s1,
    stp_lread_s1,
    stp_wq_req,
    stp_wq_write,
    data_wq_gnt,
    stp_wq_busy,
    op_pending,
    wq_count,
    wq_push_new,
    wq_free,
    wq_entry_line,
    probe_we,
    evict_we,
    fill_we,
    wq_clean,
    wq_phase,
    wq_bank,
    wq_row,
    wq_mask,
    wq_req_idx,
    wq_fold,
    wq_fold_idx
);

  `include "nas_dc_params.vh"

  // write queue index and entry phases
  localparam int WQ_IDX_W = 2;
  localparam int WQ_PHASE_W = 2;
  localparam logic [WQ_PHASE_W-1:0] PHASE_READ = 2'd0;
  localparam logic [WQ_PHASE_W-1:0] PHASE_FOLD = 2'd1;
  localparam logic [WQ_PHASE_W-1:0] PHASE_WRITE = 2'd2;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input logic clk;
  input logic rst_n;
  input logic dc_run;
  input logic l1dr_req_valid;
  input logic [DC_TID_W-1:0] l1dr_req_thread;
  input logic [DC_KIND_W-1:0] l1dr_req_kind;
  input logic [DC_PA_W-1:0] l1dr_req_addr;
  input logic l1dr_req_ready;
  input logic l1dr_resp_valid;
  input logic [DC_STATUS_W-1:0] l1dr_resp_status;
  input logic [DC_MSHR_PORT_W-1:0] l1dr_resp_mshr;
  input logic [DC_CAUSE_W-1:0] stp_cause_s2;
  input logic [DC_WAYS*DC_TAG_W-1:0] tag_tags_s1;
  input logic [DC_WAYS-1:0] tag_valid_s1;
  input logic [DC_WAYS-1:0] tag_unique_s1;
  input logic [DC_WAYS-1:0] mshr_leaving_s1;
  input logic stp_tag_wr_s1;
  input logic stp_st_we_s1;
  input logic stp_dirty_we_s1;
  input logic tag_lock_valid;
  input logic [DC_LINE_W-1:0] tag_lock_line;
  input logic ldp0_locked_l1;
  input logic ldp0_locked_l2;
  input logic [DC_LINE_W-1:0] ldp0_locked_line_l1;
  input logic [DC_LINE_W-1:0] ldp0_locked_line_l2;
  input logic prb_req;
  input logic [DC_LINE_W-1:0] prb_req_line;
  input logic prb_gnt_s0;
  input logic prb_done_s2;
  input logic mshr_ev_req;
  input logic [DC_LINE_W-1:0] mshr_ev_line;
  input logic mshr_ev_gnt_s0;
  input logic ev_done_s2;
  input logic mshr_fl_req;
  input logic mshr_fl_wtag;
  input logic mshr_fl_gnt_s0;
  input logic stp_fill_s1;
  input logic stp_lread_s1;
  input logic stp_wq_req;
  input logic stp_wq_write;
  input logic data_wq_gnt;
  input logic [DC_WQ_ENTRIES-1:0] stp_wq_busy;
  input logic op_pending;
  input logic [DC_WQ_CNT_W-1:0] wq_count;
  input logic wq_push_new;
  input logic wq_free;
  input logic [DC_WQ_ENTRIES*DC_LINE_W-1:0] wq_entry_line;
  input logic probe_we;
  input logic evict_we;
  input logic fill_we;
  input logic [DC_WQ_ENTRIES-1:0] wq_clean;
  input logic [DC_WQ_ENTRIES*WQ_PHASE_W-1:0] wq_phase;
  input logic [DC_WQ_ENTRIES*DC_BANK_W-1:0] wq_bank;
  input logic [DC_WQ_ENTRIES*DC_ROW_W-1:0] wq_row;
  input logic [DC_WQ_ENTRIES*DC_ROW_BYTES-1:0] wq_mask;
  input logic [WQ_IDX_W-1:0] wq_req_idx;
  input logic wq_fold;
  input logic [WQ_IDX_W-1:0] wq_fold_idx;

  // ===========================================================================
  // Drains in flight, kept by the checker
  // ===========================================================================
  logic accept;
  logic op_s0;
  logic fill_tag_s0;

  assign accept      = l1dr_req_valid && l1dr_req_ready && dc_run;
  assign op_s0       = prb_gnt_s0 || mshr_ev_gnt_s0 || mshr_fl_gnt_s0;
  assign fill_tag_s0 = mshr_fl_gnt_s0 && mshr_fl_wtag;

  logic                 d1_valid;
  logic [ DC_TID_W-1:0] d1_thread;
  logic [DC_KIND_W-1:0] d1_kind;
  logic [DC_LINE_W-1:0] d1_line;
  logic                 d2_valid;
  logic [ DC_TID_W-1:0] d2_thread;
  logic [DC_KIND_W-1:0] d2_kind;
  logic                 d2_em;
  logic                 op1_valid;

  // line in E or M and not leaving, seen in S1
  logic                 em_s1;

  always_comb begin
    em_s1 = 1'b0;
    for (int way = 0; way < DC_WAYS; way++) begin
      if (tag_valid_s1[way] && tag_unique_s1[way] && !mshr_leaving_s1[way] &&
          tag_tags_s1[way*DC_TAG_W+:DC_TAG_W] == d1_line[DC_LINE_W-1:DC_SET_W]) begin
        em_s1 = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid  <= 1'b0;
      d2_valid  <= 1'b0;
      op1_valid <= 1'b0;
    end else begin
      d1_valid  <= accept;
      d2_valid  <= d1_valid;
      op1_valid <= op_s0;
    end
  end

  always_ff @(posedge clk) begin
    d1_thread <= l1dr_req_thread;
    d1_kind   <= l1dr_req_kind;
    d1_line   <= l1dr_req_addr[DC_PA_W-1:DC_LINE_LSB];
    d2_thread <= d1_thread;
    d2_kind   <= d1_kind;
    d2_em     <= em_s1;
  end

  logic unused_offsets;
  assign unused_offsets = ^{l1dr_req_addr[DC_LINE_LSB-1:0], d1_line[DC_SET_W-1:0]};

  // ===========================================================================
  // Refusal windows, kept by the checker
  // ===========================================================================
  // A refused drain that was not inside a window opens one. It covers the
  // drains of its thread whose responses come in the next two cycles.
  logic                h1_opened;
  logic [DC_TID_W-1:0] h1_thread;
  logic                h2_opened;
  logic [DC_TID_W-1:0] h2_thread;
  logic                in_window;
  logic                refused;

  assign in_window = (h1_opened && h1_thread == d2_thread) || (h2_opened && h2_thread == d2_thread);
  assign refused = l1dr_resp_valid && l1dr_resp_status != DC_ST_HIT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h1_opened <= 1'b0;
      h1_thread <= '0;
      h2_opened <= 1'b0;
      h2_thread <= '0;
    end else begin
      h1_opened <= refused && !in_window;
      h1_thread <= d2_thread;
      h2_opened <= h1_opened;
      h2_thread <= h1_thread;
    end
  end

  // ===========================================================================
  // Rows of a probed or evicted line in the write queue
  // ===========================================================================
  logic probe_line_in_wq;
  logic evict_line_in_wq;

  always_comb begin
    probe_line_in_wq = 1'b0;
    evict_line_in_wq = 1'b0;
    for (int idx = 0; idx < DC_WQ_ENTRIES; idx++) begin
      if (stp_wq_busy[idx] && wq_entry_line[idx*DC_LINE_W+:DC_LINE_W] == prb_req_line) begin
        probe_line_in_wq = 1'b1;
      end
      if (stp_wq_busy[idx] && wq_entry_line[idx*DC_LINE_W+:DC_LINE_W] == mshr_ev_line) begin
        evict_line_in_wq = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Drain handshake and response
  // ===========================================================================
  a_resp_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> ##2 l1dr_resp_valid);

  a_resp_only_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) l1dr_resp_valid |-> d2_valid);

  a_resp_status_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1dr_resp_valid |-> l1dr_resp_status != 2'd3 && !l1dr_resp_mshr[DC_MSHR_PORT_W-1]);

  a_sc_ack_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1dr_resp_valid && d2_kind == DC_KIND_SC && l1dr_resp_status == DC_ST_HIT |-> d2_em);

  a_unlock_acked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1dr_resp_valid && d2_kind == DC_KIND_UNLOCK |-> l1dr_resp_status == DC_ST_HIT);

  // ===========================================================================
  // Retry causes
  // ===========================================================================
  a_cause_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1dr_resp_valid && l1dr_resp_status == DC_ST_REPLAY |->
                   stp_cause_s2 inside {DC_CAUSE_MSHR_FULL, DC_CAUSE_NO_VICTIM, DC_CAUSE_WB_FULL,
                                        DC_CAUSE_WB_LINE, DC_CAUSE_ALLOC, DC_CAUSE_LEAVING,
                                        DC_CAUSE_WINDOW});

  a_cause_only_on_retry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(l1dr_resp_valid && l1dr_resp_status == DC_ST_REPLAY) |-> stp_cause_s2 == DC_CAUSE_NONE);

  // ===========================================================================
  // Refusal windows
  // ===========================================================================
  a_window_retry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1dr_resp_valid && in_window && d2_kind != DC_KIND_UNLOCK |->
                   l1dr_resp_status == DC_ST_REPLAY && stp_cause_s2 == DC_CAUSE_WINDOW);

  // A retry inside a window opens none, so the window ends with the
  // response of the drain that opened it.
  a_window_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1dr_resp_valid && !in_window |-> stp_cause_s2 != DC_CAUSE_WINDOW);

  // ===========================================================================
  // Drain ready
  // ===========================================================================
  // Sampled on the falling edge, because a random start state that gives the
  // units no reset edge is cleared only by the first rising edge in reset.
  // A random start can also make a falling clock edge at time zero, before
  // any rising edge, so that one is skipped.
  a_ready_low_in_reset :
  assert property (@(negedge clk) disable iff ($realtime == 0) !rst_n |-> !l1dr_req_ready);

  a_ready_needs_run :
  assert property (@(posedge clk) disable iff (!rst_n) !dc_run |-> !l1dr_req_ready);

  a_ready_low_wq :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      stp_wq_busy
  ) > DC_WQ_ENTRIES - 2 |-> !l1dr_req_ready);

  a_ready_low_pending :
  assert property (@(posedge clk) disable iff (!rst_n) op_pending |-> !l1dr_req_ready);

  a_ready_low_op_s0 :
  assert property (@(posedge clk) disable iff (!rst_n) op_s0 |-> !l1dr_req_ready);

  a_ready_low_fill_s1 :
  assert property (@(posedge clk) disable iff (!rst_n) stp_fill_s1 |-> !l1dr_req_ready);

  // Ready rises whenever no rule lowers it and two entries are free.
  a_ready_high :
  assert property (@(posedge clk) disable iff (!rst_n) dc_run && $countones(
      stp_wq_busy
  ) <= DC_WQ_ENTRIES - 2 && !op_pending && !op_s0 && !stp_fill_s1 |-> l1dr_req_ready);

  a_no_accept_in_tag_fill :
  assert property (@(posedge clk) disable iff (!rst_n) fill_tag_s0 || stp_tag_wr_s1 |-> !accept);

  // ===========================================================================
  // S0 owner and internal operations
  // ===========================================================================
  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {accept, prb_gnt_s0, mshr_ev_gnt_s0, mshr_fl_gnt_s0}
  ));

  a_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!prb_gnt_s0 || prb_req) && (!mshr_ev_gnt_s0 || mshr_ev_req) &&
                   (!mshr_fl_gnt_s0 || mshr_fl_req));

  a_probe_line_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prb_gnt_s0 |-> !d1_valid && !probe_line_in_wq);

  a_evict_line_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mshr_ev_gnt_s0 |-> !d1_valid && !evict_line_in_wq);

  // A locked load in L1 or L2 counts as holding the lock.
  logic op_line_locked;
  logic [DC_LINE_W-1:0] op_line_s0;

  always_comb begin
    op_line_s0 = prb_gnt_s0 ? prb_req_line : mshr_ev_line;
    op_line_locked = (tag_lock_valid && tag_lock_line == op_line_s0) ||
                     (ldp0_locked_l1 && ldp0_locked_line_l1 == op_line_s0) ||
                     (ldp0_locked_l2 && ldp0_locked_line_l2 == op_line_s0);
  end

  a_op_line_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prb_gnt_s0 || mshr_ev_gnt_s0 |-> !op_line_locked);

  a_probe_done :
  assert property (@(posedge clk) disable iff (!rst_n) prb_gnt_s0 |-> ##2 prb_done_s2);

  a_evict_done :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_ev_gnt_s0 |-> ##2 ev_done_s2);

  a_fill_s1 :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_fl_gnt_s0 |=> stp_fill_s1);

  a_tag_write_in_fill :
  assert property (@(posedge clk) disable iff (!rst_n) stp_tag_wr_s1 |-> stp_fill_s1);

  a_line_read_by_op :
  assert property (@(posedge clk) disable iff (!rst_n) stp_lread_s1 |-> op1_valid && !d1_valid);

  // ===========================================================================
  // State port
  // ===========================================================================
  a_one_state_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({probe_we, evict_we, fill_we}));

  a_state_write_by_op :
  assert property (@(posedge clk) disable iff (!rst_n) stp_st_we_s1 |-> op1_valid);

  a_dirty_by_drain :
  assert property (@(posedge clk) disable iff (!rst_n) stp_dirty_we_s1 |-> d1_valid && !stp_st_we_s1);

  // ===========================================================================
  // Write queue
  // ===========================================================================
  a_wq_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) int'(wq_count) <= DC_WQ_ENTRIES);

  a_wq_count_busy :
  assert property (@(posedge clk) disable iff (!rst_n) int'(wq_count) == $countones(stp_wq_busy));

  a_wq_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) wq_free |-> wq_count != '0);

  a_wq_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) wq_push_new |-> int'(wq_count) < DC_WQ_ENTRIES);

  a_wq_busy_next :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      stp_wq_busy
  ) + int'(wq_push_new) - int'(wq_free) <= DC_WQ_ENTRIES |=> int'(wq_count) <= DC_WQ_ENTRIES);

  a_wq_push_by_drain :
  assert property (@(posedge clk) disable iff (!rst_n) wq_push_new |-> d1_valid);

  // ===========================================================================
  // Write queue entries
  // ===========================================================================
  // A busy entry holds bytes not yet written, a clean one a copy of its row.
  for (genvar i = 0; i < DC_WQ_ENTRIES; i++) begin : g_entry
    a_wq_busy_or_clean :
    assert property (@(posedge clk) disable iff (!rst_n) !(stp_wq_busy[i] && wq_clean[i]));

    a_wq_write_full_row :
    assert property (@(posedge clk) disable iff (!rst_n)
                     stp_wq_busy[i] && wq_phase[i*WQ_PHASE_W+:WQ_PHASE_W] == PHASE_WRITE |->
                     &wq_mask[i*DC_ROW_BYTES+:DC_ROW_BYTES]);

    for (genvar j = i + 1; j < DC_WQ_ENTRIES; j++) begin : g_other
      a_wq_row_once :
      assert property (@(posedge clk) disable iff (!rst_n)
                       (stp_wq_busy[i] || wq_clean[i]) && (stp_wq_busy[j] || wq_clean[j]) |->
                       {wq_bank[i*DC_BANK_W+:DC_BANK_W], wq_row[i*DC_ROW_W+:DC_ROW_W]} !=
                       {wq_bank[j*DC_BANK_W+:DC_BANK_W], wq_row[j*DC_ROW_W+:DC_ROW_W]});
    end
  end

  a_wq_request_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stp_wq_req |-> stp_wq_busy[wq_req_idx] &&
                   wq_phase[int'(wq_req_idx)*WQ_PHASE_W+:WQ_PHASE_W] != PHASE_FOLD);

  a_wq_write_request_full :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stp_wq_req && stp_wq_write |-> &wq_mask[int'(wq_req_idx)*DC_ROW_BYTES+:DC_ROW_BYTES]);

  // ---------------------------------------------------------------------------
  // Read wait
  // ---------------------------------------------------------------------------
  // Writes granted in a row while a read of an entry waits for its bank
  logic read_waits;
  logic read_granted;
  logic write_granted;
  int   writes_passed;

  always_comb begin
    read_waits = 1'b0;
    for (int idx = 0; idx < DC_WQ_ENTRIES; idx++) begin
      if (stp_wq_busy[idx] && wq_phase[idx*WQ_PHASE_W+:WQ_PHASE_W] == PHASE_READ &&
          !(&wq_mask[idx*DC_ROW_BYTES+:DC_ROW_BYTES])) begin
        read_waits = 1'b1;
      end
    end
  end

  assign read_granted  = stp_wq_req && !stp_wq_write && data_wq_gnt;
  assign write_granted = stp_wq_req && stp_wq_write && data_wq_gnt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_passed <= 0;
    end else if (read_granted || !read_waits) begin
      writes_passed <= 0;
    end else if (write_granted) begin
      writes_passed <= writes_passed + 1;
    end
  end

  a_wq_read_wait :
  assert property (@(posedge clk) disable iff (!rst_n) read_waits && writes_passed >= 3 |-> !write_granted);

  c_wq_read_passed :
  cover property (@(posedge clk) disable iff (!rst_n) read_waits && writes_passed == 3);

  a_wq_fold_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wq_fold |-> stp_wq_busy[wq_fold_idx] &&
                   wq_phase[int'(wq_fold_idx)*WQ_PHASE_W+:WQ_PHASE_W] == PHASE_FOLD);

endmodule

// The write queue's entry fields are taken from inside the queue.
bind nas_dc_stpipe nas_dc_stpipe_sva u_sva (
    .*,
    .wq_clean   (u_wq.entry_clean),
    .wq_phase   (u_wq.entry_phase),
    .wq_bank    (u_wq.entry_bank),
    .wq_row     (u_wq.entry_row),
    .wq_mask    (u_wq.entry_mask),
    .wq_req_idx (u_wq.req_idx),
    .wq_fold    (u_wq.fold_valid_q),
    .wq_fold_idx(u_wq.fold_idx_q)
);
