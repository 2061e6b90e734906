// =============================================================================
// nas_dc_stpipe.v : drain and probe pipeline with write queue
// =============================================================================

module nas_dc_stpipe (
    clk,
    rst_n,
    dc_run,
    l1dr_req_valid,
    l1dr_req_thread,
    l1dr_req_kind,
    l1dr_req_addr,
    l1dr_req_data,
    l1dr_req_mask,
    l1dr_req_ready,
    l1dr_resp_valid,
    l1dr_resp_status,
    l1dr_resp_mshr,
    stp_cause_s2,
    stp_rd_s0,
    stp_set_s0,
    tag_tags_s1,
    tag_valid_s1,
    tag_unique_s1,
    tag_dirty_s1,
    stp_tag_wr_s1,
    stp_tag_set_s1,
    stp_tag_way_s1,
    stp_tag_tag_s1,
    stp_st_we_s1,
    stp_st_set_s1,
    stp_st_way_s1,
    stp_st_valid_s1,
    stp_st_unique_s1,
    stp_st_line_s1,
    stp_dirty_we_s1,
    stp_dirty_set_s1,
    stp_dirty_way_s1,
    stp_touch_s1,
    stp_touch_set_s1,
    stp_touch_way_s1,
    stp_unlock_s1,
    tag_lock_valid,
    tag_lock_line,
    ldp0_locked_l1,
    ldp0_locked_l2,
    ldp0_locked_line_l1,
    ldp0_locked_line_l2,
    stp_line_s1,
    mshr_match_s1,
    mshr_match_id_s1,
    mshr_match_upg_s1,
    mshr_leaving_s1,
    wb_match_s1,
    stp_alloc_req_s1,
    stp_alloc_grow_s1,
    stp_alloc_way_s1,
    stp_alloc_hold_s1,
    mshr_alloc_gnt_s1,
    mshr_alloc_id_s1,
    mshr_alloc_cause_s1,
    prb_req,
    prb_req_line,
    prb_req_cap,
    prb_gnt_s0,
    prb_done_s2,
    prb_held_s2,
    prb_left_s2,
    prb_dirty_s2,
    stp_line_data_s2,
    mshr_ev_req,
    mshr_ev_id,
    mshr_ev_set,
    mshr_ev_way,
    mshr_ev_line,
    mshr_ev_wb,
    mshr_ev_gnt_s0,
    ev_done_s2,
    ev_id_s2,
    ev_wb_s2,
    ev_present_s2,
    ev_held_s2,
    ev_dirty_s2,
    mshr_fl_req,
    mshr_fl_id,
    mshr_fl_set,
    mshr_fl_way,
    mshr_fl_tag,
    mshr_fl_unique,
    mshr_fl_wtag,
    mshr_fl_gnt_s0,
    stp_fill_s1,
    stp_fill_id_s1,
    stp_upg_lost_s1,
    stp_upg_lost_id_s1,
    ldp_line_l1,
    ldp_half_l1,
    stp_wq_ways_l1,
    stp_wq_req,
    stp_wq_write,
    stp_wq_bank,
    stp_wq_row,
    stp_wq_wdata,
    data_wq_gnt,
    stp_lread_s1,
    stp_lread_set_s1,
    stp_lread_way_s1,
    data_rdata,
    stp_wq_busy
);

  `include "nas_dc_params.vh"

  // pipe owners
  localparam OWNER_W = 2;
  localparam [OWNER_W-1:0] OWNER_DRAIN = 2'd0;
  localparam [OWNER_W-1:0] OWNER_PROBE = 2'd1;
  localparam [OWNER_W-1:0] OWNER_EVICT = 2'd2;
  localparam [OWNER_W-1:0] OWNER_FILL = 2'd3;

  // word position inside the line
  localparam WORD_LSB = 3;
  localparam HALF_BIT = 5;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;
  input wire dc_run;

  // drain port
  input wire l1dr_req_valid;
  input wire [DC_TID_W-1:0] l1dr_req_thread;
  input wire [DC_KIND_W-1:0] l1dr_req_kind;
  input wire [DC_PA_W-1:0] l1dr_req_addr;
  input wire [DC_WORD_W-1:0] l1dr_req_data;
  input wire [DC_MASK_W-1:0] l1dr_req_mask;
  output wire l1dr_req_ready;
  output wire l1dr_resp_valid;
  output wire [DC_STATUS_W-1:0] l1dr_resp_status;
  output wire [DC_MSHR_PORT_W-1:0] l1dr_resp_mshr;
  output wire [DC_CAUSE_W-1:0] stp_cause_s2;

  // tag copy 2 and line state
  output wire stp_rd_s0;
  output reg [DC_SET_W-1:0] stp_set_s0;
  input wire [DC_WAYS*DC_TAG_W-1:0] tag_tags_s1;
  input wire [DC_WAYS-1:0] tag_valid_s1;
  input wire [DC_WAYS-1:0] tag_unique_s1;
  input wire [DC_WAYS-1:0] tag_dirty_s1;
  output wire stp_tag_wr_s1;
  output wire [DC_SET_W-1:0] stp_tag_set_s1;
  output wire [DC_WAY_W-1:0] stp_tag_way_s1;
  output wire [DC_TAG_W-1:0] stp_tag_tag_s1;

  // state port
  output wire stp_st_we_s1;
  output wire [DC_SET_W-1:0] stp_st_set_s1;
  output wire [DC_WAY_W-1:0] stp_st_way_s1;
  output reg stp_st_valid_s1;
  output reg stp_st_unique_s1;
  output wire [DC_LINE_W-1:0] stp_st_line_s1;
  output wire stp_dirty_we_s1;
  output wire [DC_SET_W-1:0] stp_dirty_set_s1;
  output wire [DC_WAY_W-1:0] stp_dirty_way_s1;
  output wire stp_touch_s1;
  output wire [DC_SET_W-1:0] stp_touch_set_s1;
  output wire [DC_WAY_W-1:0] stp_touch_way_s1;
  output wire stp_unlock_s1;

  // lock and locked loads
  input wire tag_lock_valid;
  input wire [DC_LINE_W-1:0] tag_lock_line;
  input wire ldp0_locked_l1;
  input wire ldp0_locked_l2;
  input wire [DC_LINE_W-1:0] ldp0_locked_line_l1;
  input wire [DC_LINE_W-1:0] ldp0_locked_line_l2;

  // MSHR and writeback matches, allocation
  output wire [DC_LINE_W-1:0] stp_line_s1;
  input wire mshr_match_s1;
  input wire [DC_MSHR_W-1:0] mshr_match_id_s1;
  input wire mshr_match_upg_s1;
  input wire [DC_WAYS-1:0] mshr_leaving_s1;
  input wire wb_match_s1;
  output wire stp_alloc_req_s1;
  output wire [DC_GROW_W-1:0] stp_alloc_grow_s1;
  output wire [DC_WAY_W-1:0] stp_alloc_way_s1;
  output wire stp_alloc_hold_s1;
  input wire mshr_alloc_gnt_s1;
  input wire [DC_MSHR_W-1:0] mshr_alloc_id_s1;
  input wire [DC_CAUSE_W-1:0] mshr_alloc_cause_s1;

  // probes
  input wire prb_req;
  input wire [DC_LINE_W-1:0] prb_req_line;
  input wire prb_req_cap;
  output wire prb_gnt_s0;
  output wire prb_done_s2;
  output wire [DC_PERM_W-1:0] prb_held_s2;
  output wire [DC_PERM_W-1:0] prb_left_s2;
  output wire prb_dirty_s2;
  output wire [DC_LINE_BITS-1:0] stp_line_data_s2;

  // evictions
  input wire mshr_ev_req;
  input wire [DC_MSHR_W-1:0] mshr_ev_id;
  input wire [DC_SET_W-1:0] mshr_ev_set;
  input wire [DC_WAY_W-1:0] mshr_ev_way;
  input wire [DC_LINE_W-1:0] mshr_ev_line;
  input wire [DC_WB_W-1:0] mshr_ev_wb;
  output wire mshr_ev_gnt_s0;
  output wire ev_done_s2;
  output wire [DC_MSHR_W-1:0] ev_id_s2;
  output wire [DC_WB_W-1:0] ev_wb_s2;
  output wire ev_present_s2;
  output wire [DC_PERM_W-1:0] ev_held_s2;
  output wire ev_dirty_s2;

  // fills
  input wire mshr_fl_req;
  input wire [DC_MSHR_W-1:0] mshr_fl_id;
  input wire [DC_SET_W-1:0] mshr_fl_set;
  input wire [DC_WAY_W-1:0] mshr_fl_way;
  input wire [DC_TAG_W-1:0] mshr_fl_tag;
  input wire mshr_fl_unique;
  input wire mshr_fl_wtag;
  output wire mshr_fl_gnt_s0;
  output wire stp_fill_s1;
  output wire [DC_MSHR_W-1:0] stp_fill_id_s1;
  output wire stp_upg_lost_s1;
  output wire [DC_MSHR_W-1:0] stp_upg_lost_id_s1;

  // write queue
  input wire [DC_LD_PORTS*DC_LINE_W-1:0] ldp_line_l1;
  input wire [DC_LD_PORTS-1:0] ldp_half_l1;
  output wire [DC_LD_PORTS*DC_WAYS-1:0] stp_wq_ways_l1;
  output wire stp_wq_req;
  output wire stp_wq_write;
  output wire [DC_BANK_W-1:0] stp_wq_bank;
  output wire [DC_ROW_W-1:0] stp_wq_row;
  output wire [DC_ROW_BITS-1:0] stp_wq_wdata;
  input wire data_wq_gnt;

  // line read
  output wire stp_lread_s1;
  output wire [DC_SET_W-1:0] stp_lread_set_s1;
  output wire [DC_WAY_W-1:0] stp_lread_way_s1;
  input wire [DC_BANKS*DC_ROW_BITS-1:0] data_rdata;

  // observation
  output wire [DC_WQ_ENTRIES-1:0] stp_wq_busy;

  // ===========================================================================
  // Stage registers
  // ===========================================================================
  reg                        ready_q;

  reg                        s1_valid_q;
  reg  [        OWNER_W-1:0] s1_owner_q;
  reg  [      DC_LINE_W-1:0] s1_line_q;
  reg  [       DC_WAY_W-1:0] s1_way_q;
  reg  [       DC_TID_W-1:0] s1_thread_q;
  reg  [      DC_KIND_W-1:0] s1_kind_q;
  reg                        s1_window_q;
  reg  [HALF_BIT-WORD_LSB:0] s1_word_q;
  reg  [      DC_WORD_W-1:0] s1_data_q;
  reg  [      DC_MASK_W-1:0] s1_mask_q;
  reg                        s1_cap_q;
  reg  [      DC_MSHR_W-1:0] s1_id_q;
  reg  [        DC_WB_W-1:0] s1_wb_q;
  reg                        s1_unique_q;
  reg                        s1_wtag_q;

  reg                        s2_drain_q;
  reg                        s2_probe_q;
  reg                        s2_evict_q;
  reg  [       DC_TID_W-1:0] s2_thread_q;
  reg                        s2_opened_q;
  reg  [    DC_STATUS_W-1:0] s2_status_q;
  reg  [      DC_MSHR_W-1:0] s2_mshr_q;
  reg  [     DC_CAUSE_W-1:0] s2_cause_q;
  reg  [      DC_PERM_W-1:0] s2_held_q;
  reg  [      DC_PERM_W-1:0] s2_left_q;
  reg                        s2_dirty_q;
  reg                        s2_present_q;
  reg  [      DC_MSHR_W-1:0] s2_id_q;
  reg  [        DC_WB_W-1:0] s2_wb_q;
  reg                        s2_set0_q;

  wire                       s1_drain = s1_valid_q & (s1_owner_q == OWNER_DRAIN);
  wire                       s1_probe = s1_valid_q & (s1_owner_q == OWNER_PROBE);
  wire                       s1_evict = s1_valid_q & (s1_owner_q == OWNER_EVICT);
  wire                       s1_fill = s1_valid_q & (s1_owner_q == OWNER_FILL);
  wire [       DC_SET_W-1:0] s1_set = s1_line_q[DC_SET_W-1:0];
  wire [       DC_TAG_W-1:0] s1_tag = s1_line_q[DC_LINE_W-1:DC_SET_W];

  // ===========================================================================
  // Internal operation slot
  // ===========================================================================
  wire                       op_pending;
  wire                       op_pending_next;
  wire                       op_drop;
  wire [      DC_LINE_W-1:0] op_line;
  wire                       wq_line_busy;

  nas_dc_stpipe_slot u_slot (
      .clk                (clk),
      .rst_n              (rst_n),
      .ready_q            (ready_q),
      .drain_s1           (s1_drain),
      .fill_s1            (s1_fill),
      .wq_line_busy       (wq_line_busy),
      .op_line            (op_line),
      .op_pending         (op_pending),
      .op_pending_next    (op_pending_next),
      .tag_lock_valid     (tag_lock_valid),
      .tag_lock_line      (tag_lock_line),
      .ldp0_locked_l1     (ldp0_locked_l1),
      .ldp0_locked_l2     (ldp0_locked_l2),
      .ldp0_locked_line_l1(ldp0_locked_line_l1),
      .ldp0_locked_line_l2(ldp0_locked_line_l2),
      .prb_req            (prb_req),
      .prb_req_line       (prb_req_line),
      .mshr_ev_req        (mshr_ev_req),
      .mshr_ev_line       (mshr_ev_line),
      .mshr_fl_req        (mshr_fl_req),
      .prb_gnt_s0         (prb_gnt_s0),
      .mshr_ev_gnt_s0     (mshr_ev_gnt_s0),
      .mshr_fl_gnt_s0     (mshr_fl_gnt_s0),
      .op_drop            (op_drop)
  );

  // ===========================================================================
  // S0 owner
  // ===========================================================================
  // Ready is low whenever an operation holds S0, so at most one owner exists.
  wire drain_accept = l1dr_req_valid & l1dr_req_ready;
  wire op_s0 = prb_gnt_s0 | mshr_ev_gnt_s0 | mshr_fl_gnt_s0;
  wire fill_tag_s0 = mshr_fl_gnt_s0 & mshr_fl_wtag;

  // The run flop rises on the same edge as the first ready after reset, so
  // gating with it costs no cycle and keeps ready low while the run is held.
  assign l1dr_req_ready = ready_q & dc_run;
  assign stp_rd_s0 = drain_accept | prb_gnt_s0 | mshr_ev_gnt_s0 | fill_tag_s0;

  always @(*) begin : p_set_s0
    if (prb_gnt_s0) begin
      stp_set_s0 = prb_req_line[DC_SET_W-1:0];
    end else if (mshr_ev_gnt_s0) begin
      stp_set_s0 = mshr_ev_set;
    end else if (mshr_fl_gnt_s0) begin
      stp_set_s0 = mshr_fl_set;
    end else begin
      stp_set_s0 = l1dr_req_addr[DC_LINE_LSB+:DC_SET_W];
    end
  end

  // ===========================================================================
  // Refusal windows
  // ===========================================================================
  // A window of thread t covers the drains of t accepted in the two cycles
  // after its refused drain, that is while the opener sits in S1 or S2.
  wire s1_opens;

  wire window_s0 = (s1_drain & s1_opens & (s1_thread_q == l1dr_req_thread)) |
      (s2_drain_q & s2_opened_q & (s2_thread_q == l1dr_req_thread));

  // ===========================================================================
  // S1 tag compare
  // ===========================================================================
  reg [DC_WAYS-1:0] hit_vec;
  reg [DC_WAY_W-1:0] hit_way;

  always @(*) begin : p_compare
    integer way;
    hit_vec = {DC_WAYS{1'b0}};
    hit_way = {DC_WAY_W{1'b0}};
    for (way = 0; way < DC_WAYS; way = way + 1) begin
      hit_vec[way] = tag_valid_s1[way] & (tag_tags_s1[way*DC_TAG_W+:DC_TAG_W] == s1_tag);
      if (hit_vec[way]) begin
        hit_way = way[DC_WAY_W-1:0];
      end
    end
  end

  wire hit = |hit_vec;
  wire hit_unique = |(hit_vec & tag_unique_s1);
  wire hit_dirty = |(hit_vec & tag_dirty_s1);
  wire hit_leaving = |(hit_vec & mshr_leaving_s1);

  // ===========================================================================
  // S1 drain answer
  // ===========================================================================
  wire is_unlock = (s1_kind_q == DC_KIND_UNLOCK);
  wire may_write = hit_unique & ~hit_leaving;

  wire answer_unlock = s1_drain & is_unlock;
  wire answer_window = s1_drain & ~is_unlock & s1_window_q;
  wire answer_merit = s1_drain & ~is_unlock & ~s1_window_q;
  wire answer_hit = answer_merit & may_write;
  wire answer_leaving = answer_merit & hit & hit_leaving;
  wire answer_wb = answer_merit & ~hit_leaving & ~may_write & wb_match_s1;
  wire answer_match = answer_merit & ~hit_leaving & ~may_write & ~wb_match_s1 & mshr_match_s1;
  wire answer_alloc = answer_merit & ~hit_leaving & ~may_write & ~wb_match_s1 & ~mshr_match_s1;

  assign stp_alloc_req_s1  = answer_alloc;
  assign stp_alloc_grow_s1 = hit ? DC_GROW_STOU : DC_GROW_NTOU;
  assign stp_alloc_way_s1  = hit_way;
  assign stp_alloc_hold_s1 = 1'b1;

  // An unlocking write always finds its line in E or M, because a locked line
  // is neither a victim nor probed. The write is kept behind the hit check.
  wire drain_write = (answer_unlock & hit_unique) | answer_hit;

  reg [DC_STATUS_W-1:0] status_s1;
  reg [DC_MSHR_W-1:0] mshr_s1;
  reg [DC_CAUSE_W-1:0] cause_s1;

  always @(*) begin : p_answer
    status_s1 = DC_ST_REPLAY;
    mshr_s1   = {DC_MSHR_W{1'b0}};
    cause_s1  = DC_CAUSE_NONE;
    if (answer_unlock | answer_hit) begin
      status_s1 = DC_ST_HIT;
    end else if (answer_window) begin
      cause_s1 = DC_CAUSE_WINDOW;
    end else if (answer_leaving) begin
      cause_s1 = DC_CAUSE_LEAVING;
    end else if (answer_wb) begin
      cause_s1 = DC_CAUSE_WB_LINE;
    end else if (answer_match) begin
      status_s1 = DC_ST_MISS;
      mshr_s1   = mshr_match_id_s1;
    end else if (mshr_alloc_gnt_s1) begin
      status_s1 = DC_ST_MISS;
      mshr_s1   = mshr_alloc_id_s1;
    end else begin
      cause_s1 = mshr_alloc_cause_s1;
    end
  end

  assign s1_opens = answer_merit & ~answer_hit;

  // ===========================================================================
  // S1 drain writes
  // ===========================================================================
  wire [DC_BANK_W-1:0] push_bank = {s1_set[0], s1_word_q[HALF_BIT-WORD_LSB]};
  wire [DC_ROW_W-1:0] push_row = {s1_set[DC_SET_W-1:1], hit_way};
  wire [DC_WORD_SEL_W-1:0] push_word = s1_word_q[DC_WORD_SEL_W-1:0];
  wire [DC_ROW_BITS-1:0] push_data = {DC_ROW_WORDS{s1_data_q}};
  wire [DC_ROW_BYTES-1:0]  push_mask = {{(DC_ROW_BYTES - DC_MASK_W) {1'b0}}, s1_mask_q} <<
      {push_word, 3'b000};

  assign stp_dirty_we_s1  = drain_write;
  assign stp_dirty_set_s1 = s1_set;
  assign stp_dirty_way_s1 = hit_way;
  assign stp_unlock_s1    = answer_unlock;

  assign stp_touch_s1     = drain_write | s1_fill;
  assign stp_touch_set_s1 = s1_set;
  assign stp_touch_way_s1 = s1_fill ? s1_way_q : hit_way;

  // ===========================================================================
  // S1 probe, eviction and fill
  // ===========================================================================
  // The eviction's victim is present when its way still holds its tag.
  wire                 victim_present = hit_vec[s1_way_q];
  wire                 victim_unique = tag_unique_s1[s1_way_q];
  wire                 victim_dirty = tag_dirty_s1[s1_way_q];
  wire                 probe_to_n = (s1_cap_q == DC_CAP_TON);

  wire                 probe_we = s1_probe & hit & (probe_to_n | hit_unique);
  wire                 evict_we = s1_evict & victim_present;
  wire                 fill_we = s1_fill;

  reg  [DC_PERM_W-1:0] held_s1;
  reg  [DC_PERM_W-1:0] left_s1;
  reg                  dirty_s1;

  always @(*) begin : p_state_write
    stp_st_valid_s1  = 1'b0;
    stp_st_unique_s1 = 1'b0;
    held_s1          = DC_PERM_N;
    left_s1          = DC_PERM_N;
    dirty_s1         = 1'b0;
    if (s1_probe) begin
      held_s1         = ~hit ? DC_PERM_N : (hit_unique ? DC_PERM_U : DC_PERM_S);
      left_s1         = (hit & ~probe_to_n) ? DC_PERM_S : DC_PERM_N;
      dirty_s1        = hit_dirty;
      stp_st_valid_s1 = ~probe_to_n;
    end else if (s1_evict) begin
      held_s1  = ~victim_present ? DC_PERM_N : (victim_unique ? DC_PERM_U : DC_PERM_S);
      dirty_s1 = victim_present & victim_dirty;
    end else if (s1_fill) begin
      stp_st_valid_s1  = 1'b1;
      stp_st_unique_s1 = s1_unique_q;
    end
  end

  assign stp_st_we_s1 = probe_we | evict_we | fill_we;
  assign stp_st_set_s1 = s1_set;
  assign stp_st_way_s1 = s1_probe ? hit_way : s1_way_q;
  assign stp_st_line_s1 = s1_line_q;

  assign stp_tag_wr_s1 = s1_fill & s1_wtag_q;
  assign stp_tag_set_s1 = s1_set;
  assign stp_tag_way_s1 = s1_way_q;
  assign stp_tag_tag_s1 = s1_tag;

  assign stp_fill_s1 = s1_fill;
  assign stp_fill_id_s1 = s1_id_q;

  // A probe that takes the S copy of a line being upgraded tells the MSHR,
  // whose Grant then carries data.
  assign stp_upg_lost_s1    = s1_probe & probe_to_n & hit & ~hit_unique & mshr_match_s1 &
      mshr_match_upg_s1;
  assign stp_upg_lost_id_s1 = mshr_match_id_s1;

  assign stp_line_s1 = s1_line_q;

  // Both halves are read on every probe and eviction, decided from flops
  // only. The data is used when the line is dirty.
  assign stp_lread_s1 = s1_probe | s1_evict;
  assign stp_lread_set_s1 = s1_set;
  assign stp_lread_way_s1 = s1_probe ? hit_way : s1_way_q;

  // ===========================================================================
  // Write queue
  // ===========================================================================
  wire                               wq_room;
  wire                               wq_push_new;
  wire                               wq_merge;
  wire                               wq_free;
  wire [            DC_WQ_CNT_W-1:0] wq_count;
  wire [DC_WQ_ENTRIES*DC_LINE_W-1:0] wq_entry_line;

  // Every probe, eviction and fill drops the clean row copies, because Grant
  // beats rewrite rows of ways that a probe or an eviction has emptied.
  nas_dc_stpipe_wq u_wq (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_s1       (drain_write),
      .push_bank_s1  (push_bank),
      .push_row_s1   (push_row),
      .push_line_s1  (s1_line_q),
      .push_data_s1  (push_data),
      .push_mask_s1  (push_mask),
      .drop_clean    (op_s0),
      .wq_room       (wq_room),
      .wq_push_new   (wq_push_new),
      .wq_merge      (wq_merge),
      .wq_free       (wq_free),
      .wq_count      (wq_count),
      .wq_entry_line (wq_entry_line),
      .stp_wq_req    (stp_wq_req),
      .stp_wq_write  (stp_wq_write),
      .stp_wq_bank   (stp_wq_bank),
      .stp_wq_row    (stp_wq_row),
      .stp_wq_wdata  (stp_wq_wdata),
      .data_wq_gnt   (data_wq_gnt),
      .data_rdata    (data_rdata),
      .ldp_line_l1   (ldp_line_l1),
      .ldp_half_l1   (ldp_half_l1),
      .stp_wq_ways_l1(stp_wq_ways_l1),
      .stp_wq_busy   (stp_wq_busy)
  );

  // rows of the pending operation's line
  reg wq_line_hit;

  always @(*) begin : p_line_busy
    integer idx;
    wq_line_hit = 1'b0;
    for (idx = 0; idx < DC_WQ_ENTRIES; idx = idx + 1) begin
      if (stp_wq_busy[idx] && (wq_entry_line[idx*DC_LINE_W+:DC_LINE_W] == op_line)) begin
        wq_line_hit = 1'b1;
      end
    end
  end

  assign wq_line_busy = wq_line_hit;

  // ===========================================================================
  // Drain ready
  // ===========================================================================
  // Ready is low in S0 and S1 of a fill, while an operation is pending, and
  // when fewer than two queue entries will be free.
  wire ready_next = wq_room & ~op_pending_next & ~mshr_fl_gnt_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_next;
    end
  end

  // ===========================================================================
  // S0 to S1
  // ===========================================================================
  reg [  OWNER_W-1:0] owner_s0;
  reg [DC_LINE_W-1:0] line_s0;
  reg [ DC_WAY_W-1:0] way_s0;
  reg [DC_MSHR_W-1:0] id_s0;

  always @(*) begin : p_owner_s0
    owner_s0 = OWNER_DRAIN;
    line_s0  = l1dr_req_addr[DC_PA_W-1:DC_LINE_LSB];
    way_s0   = mshr_fl_way;
    id_s0    = mshr_fl_id;
    if (prb_gnt_s0) begin
      owner_s0 = OWNER_PROBE;
      line_s0  = prb_req_line;
    end else if (mshr_ev_gnt_s0) begin
      owner_s0 = OWNER_EVICT;
      line_s0  = mshr_ev_line;
      way_s0   = mshr_ev_way;
      id_s0    = mshr_ev_id;
    end else if (mshr_fl_gnt_s0) begin
      owner_s0 = OWNER_FILL;
      line_s0  = {mshr_fl_tag, mshr_fl_set};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q  <= 1'b0;
      s1_owner_q  <= OWNER_DRAIN;
      s1_window_q <= 1'b0;
      s1_kind_q   <= DC_KIND_STORE;
      s1_thread_q <= {DC_TID_W{1'b0}};
    end else begin
      s1_valid_q  <= drain_accept | op_s0;
      s1_owner_q  <= owner_s0;
      s1_window_q <= window_s0;
      s1_kind_q   <= l1dr_req_kind;
      s1_thread_q <= l1dr_req_thread;
    end
  end

  always @(posedge clk) begin
    s1_line_q   <= line_s0;
    s1_way_q    <= way_s0;
    s1_id_q     <= id_s0;
    s1_word_q   <= l1dr_req_addr[HALF_BIT:WORD_LSB];
    s1_data_q   <= l1dr_req_data;
    s1_mask_q   <= l1dr_req_mask;
    s1_cap_q    <= prb_req_cap;
    s1_wb_q     <= mshr_ev_wb;
    s1_unique_q <= mshr_fl_unique;
    s1_wtag_q   <= mshr_fl_wtag;
  end

  // ===========================================================================
  // S1 to S2
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_drain_q  <= 1'b0;
      s2_probe_q  <= 1'b0;
      s2_evict_q  <= 1'b0;
      s2_opened_q <= 1'b0;
      s2_thread_q <= {DC_TID_W{1'b0}};
      s2_status_q <= DC_ST_HIT;
      s2_mshr_q   <= {DC_MSHR_W{1'b0}};
      s2_cause_q  <= DC_CAUSE_NONE;
    end else begin
      s2_drain_q  <= s1_drain;
      s2_probe_q  <= s1_probe;
      s2_evict_q  <= s1_evict;
      s2_opened_q <= s1_opens;
      s2_thread_q <= s1_thread_q;
      s2_status_q <= status_s1;
      s2_mshr_q   <= mshr_s1;
      s2_cause_q  <= s1_drain ? cause_s1 : DC_CAUSE_NONE;
    end
  end

  always @(posedge clk) begin
    s2_held_q    <= held_s1;
    s2_left_q    <= left_s1;
    s2_dirty_q   <= dirty_s1;
    s2_present_q <= victim_present;
    s2_id_q      <= s1_id_q;
    s2_wb_q      <= s1_wb_q;
    s2_set0_q    <= s1_set[0];
  end

  // ===========================================================================
  // S2 results
  // ===========================================================================
  assign l1dr_resp_valid = s2_drain_q;
  assign l1dr_resp_status = s2_status_q;
  assign l1dr_resp_mshr = {1'b0, s2_mshr_q};
  assign stp_cause_s2 = s2_cause_q;

  assign prb_done_s2 = s2_probe_q;
  assign prb_held_s2 = s2_held_q;
  assign prb_left_s2 = s2_left_q;
  assign prb_dirty_s2 = s2_dirty_q;

  assign ev_done_s2 = s2_evict_q;
  assign ev_id_s2 = s2_id_q;
  assign ev_wb_s2 = s2_wb_q;
  assign ev_present_s2 = s2_present_q;
  assign ev_held_s2 = s2_held_q;
  assign ev_dirty_s2 = s2_dirty_q;

  // beat 0 is bank {set[0], 0}, beat 1 is bank {set[0], 1}
  assign stp_line_data_s2 = s2_set0_q ? data_rdata[2*DC_ROW_BITS+:2*DC_ROW_BITS] :
      data_rdata[0+:2*DC_ROW_BITS];

  // ===========================================================================
  // Unused
  // ===========================================================================
  wire unused_inputs = ^{l1dr_req_addr[WORD_LSB-1:0], wq_push_new, wq_merge, wq_free, wq_count,
                         op_pending, op_drop};

endmodule
