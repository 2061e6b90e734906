// =============================================================================
// nas_dc_ldpipe.v : L1 data cache load port pipeline
// =============================================================================

module nas_dc_ldpipe (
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
    tag_lock_set,
    tag_lock_way,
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
    ldp_locked_line_l1,
    ldp_locked_line_l2,
    ldp_lockhit_l1,
    ldp_lockhit_set_l1,
    ldp_lockhit_way_l1,
    ldp_lockhit_l2,
    ldp_lockhit_set_l2,
    ldp_lockhit_way_l2,
    ldp_cause_l2
);

  parameter PORT = 0;

  `include "nas_dc_params.vh"

  localparam WORD_LSB = 3;
  localparam HALF_BIT = 5;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;
  input wire dc_run;

  // load port
  input wire req_valid;
  input wire [DC_PA_W-1:0] req_addr;
  input wire req_lock;
  output wire resp_valid;
  output wire [DC_STATUS_W-1:0] resp_status;
  output wire [DC_WORD_W-1:0] resp_data;
  output wire [DC_MSHR_PORT_W-1:0] resp_mshr;

  // tag copy and line state
  input wire tag_wr_busy;
  input wire [DC_WAYS*DC_TAG_W-1:0] tag_tags_l1;
  input wire [DC_WAYS-1:0] tag_valid_l1;
  input wire [DC_WAYS-1:0] tag_unique_l1;

  // line matchers
  output wire [DC_LINE_W-1:0] ldp_line_l1;
  output wire ldp_half_l1;
  input wire mshr_match_l1;
  input wire [DC_MSHR_W-1:0] mshr_match_id_l1;
  input wire [DC_WAYS-1:0] mshr_leaving_l1;
  input wire wb_match_l1;
  input wire [DC_WAYS-1:0] stp_wq_ways_l1;

  // lock and state port
  input wire tag_lock_valid;
  input wire [DC_SET_W-1:0] tag_lock_set;
  input wire [DC_WAY_W-1:0] tag_lock_way;
  input wire stp_st_we_s1;
  input wire [DC_SET_W-1:0] stp_st_set_s1;
  input wire [DC_WAY_W-1:0] stp_st_way_s1;

  // data banks
  output wire ldp_bank_req_l1;
  output wire [DC_BANK_W-1:0] ldp_bank_l1;
  output wire [DC_ROW_W-1:0] ldp_row_l1;
  input wire data_ld_gnt_l1;
  input wire [DC_BANKS*DC_ROW_BITS-1:0] data_rdata;

  // MSHR allocation
  output wire ldp_alloc_req_l1;
  output wire [DC_GROW_W-1:0] ldp_alloc_grow_l1;
  output wire [DC_WAY_W-1:0] ldp_alloc_way_l1;
  output wire ldp_alloc_hold_l1;
  input wire mshr_alloc_gnt_l1;
  input wire [DC_MSHR_W-1:0] mshr_alloc_id_l1;
  input wire [DC_CAUSE_W-1:0] mshr_alloc_cause_l1;

  // PLRU touch
  output wire ldp_touch_l1;
  output wire [DC_SET_W-1:0] ldp_touch_set_l1;
  output wire [DC_WAY_W-1:0] ldp_touch_way_l1;

  // lock set and locked loads in flight
  output wire ldp_lock_set_l2;
  output wire [DC_SET_W-1:0] ldp_lock_set_set_l2;
  output wire [DC_WAY_W-1:0] ldp_lock_set_way_l2;
  output wire [DC_LINE_W-1:0] ldp_lock_set_line_l2;
  output wire ldp_locked_l1;
  output wire ldp_locked_l2;
  output wire [DC_LINE_W-1:0] ldp_locked_line_l1;
  output wire [DC_LINE_W-1:0] ldp_locked_line_l2;
  output wire ldp_lockhit_l1;
  output wire [DC_SET_W-1:0] ldp_lockhit_set_l1;
  output wire [DC_WAY_W-1:0] ldp_lockhit_way_l1;
  output wire ldp_lockhit_l2;
  output wire [DC_SET_W-1:0] ldp_lockhit_set_l2;
  output wire [DC_WAY_W-1:0] ldp_lockhit_way_l2;

  // observation
  output wire [DC_CAUSE_W-1:0] ldp_cause_l2;

  // ===========================================================================
  // L0: request registers
  // ===========================================================================
  // Only port 0 carries the locked load, so port 1 registers its lock as 0.
  wire                      lock_l0;
  reg                       valid_l1;
  reg                       lock_l1;
  reg                       lost_l1;
  reg  [DC_PA_W-1:WORD_LSB] addr_l1;

  assign lock_l0 = (PORT == 0) ? req_lock : 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l1 <= 1'b0;
      lock_l1  <= 1'b0;
      lost_l1  <= 1'b0;
    end else begin
      valid_l1 <= req_valid && dc_run;
      lock_l1  <= req_valid && dc_run && lock_l0;
      lost_l1  <= tag_wr_busy;
    end
  end

  always @(posedge clk) begin
    if (req_valid) begin
      addr_l1 <= req_addr[DC_PA_W-1:WORD_LSB];
    end
  end

  wire unused_req_offset;
  assign unused_req_offset = ^req_addr[WORD_LSB-1:0];

  // ===========================================================================
  // L1: tag compare and answer
  // ===========================================================================
  wire [    DC_LINE_W-1:0] line_l1;
  wire [     DC_TAG_W-1:0] tag_l1;
  wire [     DC_SET_W-1:0] set_l1;
  wire [    DC_BANK_W-1:0] bank_l1;
  wire [DC_WORD_SEL_W-1:0] word_l1;

  assign line_l1 = addr_l1[DC_PA_W-1:DC_LINE_LSB];
  assign tag_l1  = addr_l1[DC_PA_W-1:DC_TAG_LSB];
  assign set_l1  = addr_l1[DC_TAG_LSB-1:DC_LINE_LSB];
  assign bank_l1 = addr_l1[DC_LINE_LSB:HALF_BIT];
  assign word_l1 = addr_l1[HALF_BIT-1:WORD_LSB];

  // ---------------------------------------------------------------------------
  // Way compare
  // ---------------------------------------------------------------------------
  reg [ DC_WAYS-1:0] way_hit_l1;
  reg [DC_WAY_W-1:0] hit_way_l1;

  always @(*) begin : p_way_compare
    integer way;
    for (way = 0; way < DC_WAYS; way = way + 1) begin
      way_hit_l1[way] = tag_valid_l1[way] && (tag_tags_l1[way*DC_TAG_W+:DC_TAG_W] == tag_l1);
    end
  end

  // The way number is an OR of the one-hot hit, so the bank row waits for no
  // priority chain after the compare.
  always @(*) begin : p_way_encode
    integer way;
    integer bit_idx;
    for (bit_idx = 0; bit_idx < DC_WAY_W; bit_idx = bit_idx + 1) begin
      hit_way_l1[bit_idx] = 1'b0;
      for (way = 0; way < DC_WAYS; way = way + 1) begin
        if (((way >> bit_idx) & 1) == 1) begin
          hit_way_l1[bit_idx] = hit_way_l1[bit_idx] | way_hit_l1[way];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hit qualifiers
  // ---------------------------------------------------------------------------
  // Per-way terms come from state and matcher inputs in parallel with the
  // compare, and each is reduced through the one-hot hit.
  wire               hit_l1;
  wire               hit_unique_l1;
  wire               hit_leaving_l1;
  wire               hit_wq_l1;
  wire [DC_WAYS-1:0] way_readable_l1;
  wire               lock_busy_l1;
  wire               met_l1;
  wire               plain_go_l1;
  wire               locked_go_l1;
  wire               lock_pending_l2;

  assign hit_l1 = |way_hit_l1;
  assign hit_unique_l1 = |(way_hit_l1 & tag_unique_l1);
  assign hit_leaving_l1 = |(way_hit_l1 & mshr_leaving_l1);
  assign hit_wq_l1 = |(way_hit_l1 & stp_wq_ways_l1);

  // Any held lock refuses a locked load, because the lock register holds one
  // line. A locked hit in L2 sets it at the end of this cycle.
  assign lock_busy_l1 = tag_lock_valid || lock_pending_l2;

  assign plain_go_l1 = valid_l1 && !lost_l1 && !lock_l1;
  assign locked_go_l1 = valid_l1 && !lost_l1 && lock_l1 && !lock_busy_l1;

  // ways a would-be hit may read: not in the write queue, and for a locked
  // load held unique and not leaving
  assign way_readable_l1 = ~stp_wq_ways_l1 &
                           (lock_l1 ? (tag_unique_l1 & ~mshr_leaving_l1) : {DC_WAYS{1'b1}});

  assign met_l1 = stp_st_we_s1 && (stp_st_set_s1 == set_l1) && way_hit_l1[stp_st_way_s1];

  wire unused_lock_pos;
  assign unused_lock_pos = ^{tag_lock_set, tag_lock_way};

  // ---------------------------------------------------------------------------
  // Bank request
  // ---------------------------------------------------------------------------
  wire bank_req_l1;

  assign bank_req_l1      = (plain_go_l1 || locked_go_l1) && (|(way_hit_l1 & way_readable_l1));

  assign ldp_bank_req_l1  = bank_req_l1;
  assign ldp_bank_l1      = bank_l1;
  assign ldp_row_l1       = {set_l1[DC_SET_W-1:1], hit_way_l1};

  assign ldp_touch_l1     = bank_req_l1 && data_ld_gnt_l1;
  assign ldp_touch_set_l1 = set_l1;
  assign ldp_touch_way_l1 = hit_way_l1;

  // ---------------------------------------------------------------------------
  // MSHR allocation request
  // ---------------------------------------------------------------------------
  // A miss allocates when no MSHR holds the line and the writeback buffer
  // does not. A locked load that finds the line in S upgrades it in its way.
  wire miss_alloc_l1;
  wire upgrade_alloc_l1;
  wire alloc_req_l1;

  assign miss_alloc_l1 = valid_l1 && !lost_l1 && !hit_l1 && !mshr_match_l1 && !wb_match_l1;
  assign upgrade_alloc_l1 = locked_go_l1 && hit_l1 && !hit_unique_l1 && !hit_leaving_l1 &&
                            !mshr_match_l1;
  assign alloc_req_l1 = miss_alloc_l1 || upgrade_alloc_l1;

  assign ldp_alloc_req_l1 = alloc_req_l1;
  assign ldp_alloc_grow_l1 = !lock_l1 ? DC_GROW_NTOS : (hit_l1 ? DC_GROW_STOU : DC_GROW_NTOU);
  assign ldp_alloc_way_l1 = hit_way_l1;
  assign ldp_alloc_hold_l1 = lock_l1;

  // ---------------------------------------------------------------------------
  // Answer
  // ---------------------------------------------------------------------------
  reg [DC_STATUS_W-1:0] status_l1;
  reg [ DC_CAUSE_W-1:0] cause_l1;
  reg [  DC_MSHR_W-1:0] mshr_l1;

  always @(*) begin : p_answer
    status_l1 = DC_ST_REPLAY;
    cause_l1  = DC_CAUSE_NONE;
    mshr_l1   = mshr_match_id_l1;
    if (lost_l1) begin
      cause_l1 = DC_CAUSE_TAG_WRITE;
    end else if (hit_l1 && lock_l1 && lock_busy_l1) begin
      cause_l1 = DC_CAUSE_LOCK_BUSY;
    end else if (hit_l1 && lock_l1 && hit_leaving_l1) begin
      cause_l1 = DC_CAUSE_LEAVING;
    end else if (hit_l1 && lock_l1 && !hit_unique_l1) begin
      if (mshr_match_l1) begin
        status_l1 = DC_ST_MISS;
      end else if (mshr_alloc_gnt_l1) begin
        status_l1 = DC_ST_MISS;
        mshr_l1   = mshr_alloc_id_l1;
      end else begin
        cause_l1 = mshr_alloc_cause_l1;
      end
    end else if (hit_l1) begin
      if (hit_wq_l1) begin
        cause_l1 = DC_CAUSE_WQ_ROW;
      end else if (!data_ld_gnt_l1) begin
        cause_l1 = DC_CAUSE_BANK;
      end else begin
        status_l1 = DC_ST_HIT;
      end
    end else if (mshr_match_l1) begin
      status_l1 = DC_ST_MISS;
    end else if (wb_match_l1) begin
      cause_l1 = DC_CAUSE_WB_LINE;
    end else if (mshr_alloc_gnt_l1) begin
      status_l1 = DC_ST_MISS;
      mshr_l1   = mshr_alloc_id_l1;
    end else begin
      cause_l1 = mshr_alloc_cause_l1;
    end
  end

  assign ldp_line_l1 = line_l1;
  assign ldp_half_l1 = addr_l1[HALF_BIT];

  // ===========================================================================
  // L2: response
  // ===========================================================================
  reg                     valid_l2;
  reg [  DC_STATUS_W-1:0] status_l2;
  reg [   DC_CAUSE_W-1:0] cause_l2;
  reg [    DC_MSHR_W-1:0] mshr_l2;
  reg [    DC_BANK_W-1:0] bank_l2;
  reg [DC_WORD_SEL_W-1:0] word_l2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l2  <= 1'b0;
      status_l2 <= DC_ST_HIT;
      cause_l2  <= DC_CAUSE_NONE;
      mshr_l2   <= {DC_MSHR_W{1'b0}};
    end else begin
      valid_l2  <= valid_l1;
      status_l2 <= status_l1;
      cause_l2  <= valid_l1 ? cause_l1 : DC_CAUSE_NONE;
      mshr_l2   <= mshr_l1;
    end
  end

  always @(posedge clk) begin
    if (valid_l1) begin
      bank_l2 <= bank_l1;
      word_l2 <= word_l1;
    end
  end

  // ---------------------------------------------------------------------------
  // Word select
  // ---------------------------------------------------------------------------
  wire [DC_ROW_BITS-1:0] row_data_l2;

  assign row_data_l2 = data_rdata[bank_l2*DC_ROW_BITS+:DC_ROW_BITS];
  assign resp_data   = row_data_l2[word_l2*DC_WORD_W+:DC_WORD_W];

  // ---------------------------------------------------------------------------
  // Locked load
  // ---------------------------------------------------------------------------
  wire lock_lost_l2;

  generate
    if (PORT == 0) begin : g_lock
      reg                  locked_l2;
      reg                  lockhit_q_l2;
      reg                  met_q_l2;
      reg  [DC_LINE_W-1:0] line_l2;
      reg  [ DC_WAY_W-1:0] way_l2;
      wire [ DC_SET_W-1:0] set_l2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          locked_l2    <= 1'b0;
          lockhit_q_l2 <= 1'b0;
          met_q_l2     <= 1'b0;
        end else begin
          locked_l2    <= valid_l1 && lock_l1;
          lockhit_q_l2 <= valid_l1 && lock_l1 && (status_l1 == DC_ST_HIT);
          met_q_l2     <= met_l1;
        end
      end

      always @(posedge clk) begin
        if (valid_l1 && lock_l1) begin
          line_l2 <= line_l1;
          way_l2  <= hit_way_l1;
        end
      end

      assign set_l2 = line_l2[DC_SET_W-1:0];
      assign lock_pending_l2 = lockhit_q_l2;

      // Only a state write met in L1 can void the hit. A write in L2 would
      // need a probe or eviction of the line with S0 in L1, which the S-pipe
      // refuses while the locked load is there, and a fill writes only an
      // invalid way or its own line held in S.
      assign lock_lost_l2 = lockhit_q_l2 && met_q_l2;

      assign ldp_lock_set_l2 = lockhit_q_l2 && !met_q_l2;
      assign ldp_lock_set_set_l2 = set_l2;
      assign ldp_lock_set_way_l2 = way_l2;
      assign ldp_lock_set_line_l2 = line_l2;

      assign ldp_locked_l1 = valid_l1 && lock_l1;
      assign ldp_locked_l2 = locked_l2;
      assign ldp_locked_line_l1 = line_l1;
      assign ldp_locked_line_l2 = line_l2;

      // victim exclusion takes any locked hit, whatever the answer
      assign ldp_lockhit_l1 = valid_l1 && lock_l1 && !lost_l1 && hit_l1;
      assign ldp_lockhit_set_l1 = set_l1;
      assign ldp_lockhit_way_l1 = hit_way_l1;
      assign ldp_lockhit_l2 = lockhit_q_l2;
      assign ldp_lockhit_set_l2 = set_l2;
      assign ldp_lockhit_way_l2 = way_l2;
    end else begin : g_no_lock
      wire unused_lock_inputs;

      assign unused_lock_inputs = ^{req_lock, tag_unique_l1, stp_st_we_s1, stp_st_set_s1,
                                    stp_st_way_s1, met_l1};

      assign lock_pending_l2 = 1'b0;
      assign lock_lost_l2 = 1'b0;
      assign ldp_lock_set_l2 = 1'b0;
      assign ldp_lock_set_set_l2 = {DC_SET_W{1'b0}};
      assign ldp_lock_set_way_l2 = {DC_WAY_W{1'b0}};
      assign ldp_lock_set_line_l2 = {DC_LINE_W{1'b0}};
      assign ldp_locked_l1 = 1'b0;
      assign ldp_locked_l2 = 1'b0;
      assign ldp_locked_line_l1 = {DC_LINE_W{1'b0}};
      assign ldp_locked_line_l2 = {DC_LINE_W{1'b0}};
      assign ldp_lockhit_l1 = 1'b0;
      assign ldp_lockhit_set_l1 = {DC_SET_W{1'b0}};
      assign ldp_lockhit_way_l1 = {DC_WAY_W{1'b0}};
      assign ldp_lockhit_l2 = 1'b0;
      assign ldp_lockhit_set_l2 = {DC_SET_W{1'b0}};
      assign ldp_lockhit_way_l2 = {DC_WAY_W{1'b0}};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  assign resp_valid   = valid_l2;
  assign resp_status  = lock_lost_l2 ? DC_ST_REPLAY : status_l2;
  assign resp_mshr    = {1'b0, mshr_l2};
  assign ldp_cause_l2 = lock_lost_l2 ? DC_CAUSE_LOCK_HIT : cause_l2;

endmodule
