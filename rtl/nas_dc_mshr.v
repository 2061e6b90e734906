// =============================================================================
// nas_dc_mshr.v : miss status holding registers, Acquire, Grant and fill
// =============================================================================

module nas_dc_mshr (
    clk,
    rst_n,
    ldp_line_l1,
    stp_line_s1,
    mshr_match_l1,
    mshr_match_id_l1,
    mshr_match_s1,
    mshr_match_id_s1,
    mshr_match_upg_s1,
    mshr_leaving_l1,
    mshr_leaving_s1,
    ldp_alloc_req_l1,
    ldp_alloc_grow_l1,
    ldp_alloc_way_l1,
    ldp_alloc_hold_l1,
    tag_tags_l1,
    tag_valid_l1,
    tag_plru_l1,
    stp_alloc_req_s1,
    stp_alloc_grow_s1,
    stp_alloc_way_s1,
    stp_alloc_hold_s1,
    tag_tags_s1,
    tag_valid_s1,
    tag_plru_s1,
    mshr_alloc_gnt_l1,
    mshr_alloc_id_l1,
    mshr_alloc_cause_l1,
    mshr_alloc_gnt_s1,
    mshr_alloc_id_s1,
    mshr_alloc_cause_s1,
    tag_lock_valid,
    tag_lock_set,
    tag_lock_way,
    ldp0_lockhit_l1,
    ldp0_lockhit_set_l1,
    ldp0_lockhit_way_l1,
    ldp0_lockhit_l2,
    ldp0_lockhit_set_l2,
    ldp0_lockhit_way_l2,
    wb_free,
    wb_free_id,
    mshr_wb_alloc,
    mshr_wb_alloc_line,
    mshr_ev_req,
    mshr_ev_id,
    mshr_ev_set,
    mshr_ev_way,
    mshr_ev_line,
    mshr_ev_wb,
    mshr_ev_gnt_s0,
    ev_done_s2,
    ev_id_s2,
    ev_present_s2,
    link_a_valid,
    link_a_ready,
    link_a_line,
    link_a_grow,
    link_a_mshr,
    link_d_valid,
    link_d_kind,
    link_d_mshr,
    link_d_unique,
    link_d_sink,
    link_d_has_data,
    link_d_beat,
    mshr_d_ready,
    data_hold_bank,
    mshr_fwr,
    mshr_fwr_bank,
    mshr_fwr_row,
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
    l1fill_valid,
    l1fill_mshr,
    mshr_hold_fill,
    mshr_hold_line,
    link_e_valid,
    link_e_ready,
    link_e_sink,
    mshr_busy
);

  `include "nas_dc_params.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;

  // line matching
  input wire [DC_LD_PORTS*DC_LINE_W-1:0] ldp_line_l1;
  input wire [DC_LINE_W-1:0] stp_line_s1;
  output wire [DC_LD_PORTS-1:0] mshr_match_l1;
  output wire [DC_LD_PORTS*DC_MSHR_W-1:0] mshr_match_id_l1;
  output wire mshr_match_s1;
  output wire [DC_MSHR_W-1:0] mshr_match_id_s1;
  output wire mshr_match_upg_s1;
  output wire [DC_LD_PORTS*DC_WAYS-1:0] mshr_leaving_l1;
  output wire [DC_WAYS-1:0] mshr_leaving_s1;

  // allocation requests and the requesters' sets
  input wire [DC_LD_PORTS-1:0] ldp_alloc_req_l1;
  input wire [DC_LD_PORTS*DC_GROW_W-1:0] ldp_alloc_grow_l1;
  input wire [DC_LD_PORTS*DC_WAY_W-1:0] ldp_alloc_way_l1;
  input wire [DC_LD_PORTS-1:0] ldp_alloc_hold_l1;
  input wire [DC_LD_PORTS*DC_WAYS*DC_TAG_W-1:0] tag_tags_l1;
  input wire [DC_LD_PORTS*DC_WAYS-1:0] tag_valid_l1;
  input wire [DC_LD_PORTS*DC_PLRU_W-1:0] tag_plru_l1;
  input wire stp_alloc_req_s1;
  input wire [DC_GROW_W-1:0] stp_alloc_grow_s1;
  input wire [DC_WAY_W-1:0] stp_alloc_way_s1;
  input wire stp_alloc_hold_s1;
  input wire [DC_WAYS*DC_TAG_W-1:0] tag_tags_s1;
  input wire [DC_WAYS-1:0] tag_valid_s1;
  input wire [DC_PLRU_W-1:0] tag_plru_s1;

  // allocation answers
  output wire [DC_LD_PORTS-1:0] mshr_alloc_gnt_l1;
  output wire [DC_LD_PORTS*DC_MSHR_W-1:0] mshr_alloc_id_l1;
  output wire [DC_LD_PORTS*DC_CAUSE_W-1:0] mshr_alloc_cause_l1;
  output wire mshr_alloc_gnt_s1;
  output wire [DC_MSHR_W-1:0] mshr_alloc_id_s1;
  output wire [DC_CAUSE_W-1:0] mshr_alloc_cause_s1;

  // victim exclusions
  input wire tag_lock_valid;
  input wire [DC_SET_W-1:0] tag_lock_set;
  input wire [DC_WAY_W-1:0] tag_lock_way;
  input wire ldp0_lockhit_l1;
  input wire [DC_SET_W-1:0] ldp0_lockhit_set_l1;
  input wire [DC_WAY_W-1:0] ldp0_lockhit_way_l1;
  input wire ldp0_lockhit_l2;
  input wire [DC_SET_W-1:0] ldp0_lockhit_set_l2;
  input wire [DC_WAY_W-1:0] ldp0_lockhit_way_l2;

  // writeback buffer reservation
  input wire wb_free;
  input wire [DC_WB_W-1:0] wb_free_id;
  output wire mshr_wb_alloc;
  output wire [DC_LINE_W-1:0] mshr_wb_alloc_line;

  // eviction slot
  output wire mshr_ev_req;
  output wire [DC_MSHR_W-1:0] mshr_ev_id;
  output wire [DC_SET_W-1:0] mshr_ev_set;
  output wire [DC_WAY_W-1:0] mshr_ev_way;
  output wire [DC_LINE_W-1:0] mshr_ev_line;
  output wire [DC_WB_W-1:0] mshr_ev_wb;
  input wire mshr_ev_gnt_s0;
  input wire ev_done_s2;
  input wire [DC_MSHR_W-1:0] ev_id_s2;
  input wire ev_present_s2;

  // link A
  output wire link_a_valid;
  input wire link_a_ready;
  output wire [DC_LINE_W-1:0] link_a_line;
  output wire [DC_GROW_W-1:0] link_a_grow;
  output wire [DC_MSHR_W-1:0] link_a_mshr;

  // link D and beat writes
  input wire link_d_valid;
  input wire link_d_kind;
  input wire [DC_MSHR_W-1:0] link_d_mshr;
  input wire link_d_unique;
  input wire [DC_SINK_W-1:0] link_d_sink;
  input wire link_d_has_data;
  input wire link_d_beat;
  output wire mshr_d_ready;
  input wire [DC_BANKS-1:0] data_hold_bank;
  output wire mshr_fwr;
  output wire [DC_BANK_W-1:0] mshr_fwr_bank;
  output wire [DC_ROW_W-1:0] mshr_fwr_row;

  // fill slot
  output wire mshr_fl_req;
  output wire [DC_MSHR_W-1:0] mshr_fl_id;
  output wire [DC_SET_W-1:0] mshr_fl_set;
  output wire [DC_WAY_W-1:0] mshr_fl_way;
  output wire [DC_TAG_W-1:0] mshr_fl_tag;
  output wire mshr_fl_unique;
  output wire mshr_fl_wtag;
  input wire mshr_fl_gnt_s0;
  input wire stp_fill_s1;
  input wire [DC_MSHR_W-1:0] stp_fill_id_s1;
  input wire stp_upg_lost_s1;
  input wire [DC_MSHR_W-1:0] stp_upg_lost_id_s1;

  // fill port and probe hold
  output wire l1fill_valid;
  output wire [DC_MSHR_PORT_W-1:0] l1fill_mshr;
  output wire mshr_hold_fill;
  output wire [DC_LINE_W-1:0] mshr_hold_line;

  // link E
  output wire link_e_valid;
  input wire link_e_ready;
  output wire [DC_SINK_W-1:0] link_e_sink;

  // observation
  output wire [DC_MSHRS-1:0] mshr_busy;

  // ===========================================================================
  // Requesters
  // ===========================================================================
  // Requester r is load port r for r below DC_LD_PORTS, and the S-pipe last.
  localparam REQS = DC_LD_PORTS + 1;
  localparam REQ_W = 2;
  localparam [REQ_W-1:0] REQ_STP = 2'd2;
  localparam [DC_MSHRS-1:0] FIRST_ENTRY = {{(DC_MSHRS - 1) {1'b0}}, 1'b1};

  wire [       REQS*DC_LINE_W-1:0] req_line;
  wire [                 REQS-1:0] req_alloc;
  wire [       REQS*DC_GROW_W-1:0] req_grow;
  wire [        REQS*DC_WAY_W-1:0] req_way;
  wire [                 REQS-1:0] req_hold;
  wire [REQS*DC_WAYS*DC_TAG_W-1:0] req_tags;
  wire [         REQS*DC_WAYS-1:0] req_way_valid;
  wire [       REQS*DC_PLRU_W-1:0] req_plru;

  assign req_line      = {stp_line_s1, ldp_line_l1};
  assign req_alloc     = {stp_alloc_req_s1, ldp_alloc_req_l1};
  assign req_grow      = {stp_alloc_grow_s1, ldp_alloc_grow_l1};
  assign req_way       = {stp_alloc_way_s1, ldp_alloc_way_l1};
  assign req_hold      = {stp_alloc_hold_s1, ldp_alloc_hold_l1};
  assign req_tags      = {tag_tags_s1, tag_tags_l1};
  assign req_way_valid = {tag_valid_s1, tag_valid_l1};
  assign req_plru      = {tag_plru_s1, tag_plru_l1};

  // ===========================================================================
  // Entries
  // ===========================================================================
  wire [          DC_MSHRS-1:0] alloc_we;
  wire [         DC_LINE_W-1:0] alloc_line;
  wire [         DC_GROW_W-1:0] alloc_grow;
  wire [          DC_WAY_W-1:0] alloc_way;
  wire                          alloc_hold;
  wire                          alloc_victim;
  wire [          DC_TAG_W-1:0] alloc_victim_tag;

  wire [          DC_MSHRS-1:0] evict_gnt;
  wire [          DC_MSHRS-1:0] evict_done;
  wire [          DC_MSHRS-1:0] acquire_take;
  wire [          DC_MSHRS-1:0] beat_take;
  wire                          beat_last;
  wire [          DC_MSHRS-1:0] fill_gnt;
  wire [          DC_MSHRS-1:0] fill_done;
  wire [          DC_MSHRS-1:0] upgrade_lost;
  wire [          DC_MSHRS-1:0] ack_take;

  wire [          DC_MSHRS-1:0] entry_busy;
  wire [DC_MSHRS*DC_LINE_W-1:0] entry_line;
  wire [DC_MSHRS*DC_GROW_W-1:0] entry_grow;
  wire [ DC_MSHRS*DC_WAY_W-1:0] entry_way;
  wire [          DC_MSHRS-1:0] entry_hold;
  wire [ DC_MSHRS*DC_TAG_W-1:0] entry_victim_tag;
  wire [  DC_MSHRS*DC_WB_W-1:0] entry_wb;
  wire [          DC_MSHRS-1:0] entry_unique;
  wire [DC_MSHRS*DC_SINK_W-1:0] entry_sink;
  wire [          DC_MSHRS-1:0] entry_wtag;
  wire [          DC_MSHRS-1:0] entry_needs_data;
  wire [          DC_MSHRS-1:0] entry_leaving;
  wire [          DC_MSHRS-1:0] entry_evict_req;
  wire [          DC_MSHRS-1:0] entry_acquire_req;
  wire [          DC_MSHRS-1:0] entry_grant_wait;
  wire [          DC_MSHRS-1:0] entry_fill_req;
  wire [          DC_MSHRS-1:0] entry_fill_wait;
  wire [          DC_MSHRS-1:0] entry_ack_req;

  genvar entry;
  generate
    for (entry = 0; entry < DC_MSHRS; entry = entry + 1) begin : g_entry
      nas_dc_mshr_entry u_entry (
          .clk             (clk),
          .rst_n           (rst_n),
          .alloc_we        (alloc_we[entry]),
          .alloc_line      (alloc_line),
          .alloc_grow      (alloc_grow),
          .alloc_way       (alloc_way),
          .alloc_hold      (alloc_hold),
          .alloc_victim    (alloc_victim),
          .alloc_victim_tag(alloc_victim_tag),
          .alloc_wb        (wb_free_id),
          .evict_gnt       (evict_gnt[entry]),
          .evict_done      (evict_done[entry]),
          .acquire_take    (acquire_take[entry]),
          .beat_take       (beat_take[entry]),
          .beat_last       (beat_last),
          .grant_unique    (link_d_unique),
          .grant_sink      (link_d_sink),
          .grant_data      (link_d_has_data),
          .fill_gnt        (fill_gnt[entry]),
          .fill_done       (fill_done[entry]),
          .upgrade_lost    (upgrade_lost[entry]),
          .ack_take        (ack_take[entry]),
          .busy            (entry_busy[entry]),
          .line            (entry_line[entry*DC_LINE_W+:DC_LINE_W]),
          .grow            (entry_grow[entry*DC_GROW_W+:DC_GROW_W]),
          .way             (entry_way[entry*DC_WAY_W+:DC_WAY_W]),
          .hold            (entry_hold[entry]),
          .victim_tag      (entry_victim_tag[entry*DC_TAG_W+:DC_TAG_W]),
          .wb              (entry_wb[entry*DC_WB_W+:DC_WB_W]),
          .granted_unique  (entry_unique[entry]),
          .sink            (entry_sink[entry*DC_SINK_W+:DC_SINK_W]),
          .wtag            (entry_wtag[entry]),
          .needs_data      (entry_needs_data[entry]),
          .leaving         (entry_leaving[entry]),
          .evict_req       (entry_evict_req[entry]),
          .acquire_req     (entry_acquire_req[entry]),
          .grant_wait      (entry_grant_wait[entry]),
          .fill_req        (entry_fill_req[entry]),
          .fill_wait       (entry_fill_wait[entry]),
          .ack_req         (entry_ack_req[entry])
      );
    end
  endgenerate

  assign mshr_busy = entry_busy;

  // ===========================================================================
  // Line match and set views per requester
  // ===========================================================================
  // An entry matches until its fill has written the tag, and it reserves its
  // way until it is freed.
  reg [          REQS-1:0] req_match;
  reg [REQS*DC_MSHR_W-1:0] req_match_id;
  reg [  REQS*DC_WAYS-1:0] req_leaving;
  reg [  REQS*DC_WAYS-1:0] req_reserved;

  always @(*) begin : p_match
    integer                r;
    integer                i;
    reg     [DC_SET_W-1:0] set;
    reg     [DC_SET_W-1:0] entry_set;
    reg     [ DC_WAYS-1:0] way_bit;
    req_match    = {REQS{1'b0}};
    req_match_id = {REQS * DC_MSHR_W{1'b0}};
    req_leaving  = {REQS * DC_WAYS{1'b0}};
    req_reserved = {REQS * DC_WAYS{1'b0}};
    for (r = 0; r < REQS; r = r + 1) begin
      set = req_line[r*DC_LINE_W+:DC_SET_W];
      for (i = 0; i < DC_MSHRS; i = i + 1) begin
        entry_set = entry_line[i*DC_LINE_W+:DC_SET_W];
        way_bit   = {{(DC_WAYS - 1) {1'b0}}, 1'b1} << entry_way[i*DC_WAY_W+:DC_WAY_W];
        if (entry_busy[i] && !entry_ack_req[i] &&
            (entry_line[i*DC_LINE_W+:DC_LINE_W] == req_line[r*DC_LINE_W+:DC_LINE_W])) begin
          req_match[r] = 1'b1;
          req_match_id[r*DC_MSHR_W+:DC_MSHR_W] = req_match_id[r*DC_MSHR_W+:DC_MSHR_W] |
                                                 i[DC_MSHR_W-1:0];
        end
        if (entry_busy[i] && (entry_set == set)) begin
          req_reserved[r*DC_WAYS+:DC_WAYS] = req_reserved[r*DC_WAYS+:DC_WAYS] | way_bit;
          if (entry_leaving[i]) begin
            req_leaving[r*DC_WAYS+:DC_WAYS] = req_leaving[r*DC_WAYS+:DC_WAYS] | way_bit;
          end
        end
      end
    end
  end

  wire [DC_GROW_W-1:0] match_s1_grow;

  assign match_s1_grow     = entry_grow[mshr_match_id_s1*DC_GROW_W+:DC_GROW_W];
  assign mshr_match_l1     = req_match[DC_LD_PORTS-1:0];
  assign mshr_match_id_l1  = req_match_id[DC_LD_PORTS*DC_MSHR_W-1:0];
  assign mshr_match_s1     = req_match[REQ_STP];
  assign mshr_match_id_s1  = req_match_id[REQ_STP*DC_MSHR_W+:DC_MSHR_W];
  assign mshr_match_upg_s1 = req_match[REQ_STP] && (match_s1_grow == DC_GROW_STOU);
  assign mshr_leaving_l1   = req_leaving[DC_LD_PORTS*DC_WAYS-1:0];
  assign mshr_leaving_s1   = req_leaving[REQ_STP*DC_WAYS+:DC_WAYS];

  // ===========================================================================
  // Victim choice per requester
  // ===========================================================================
  // Excluded: ways an entry reserves, the locked way and the way of port 0's
  // locked load hit in L1 or L2.
  wire [         REQS-1:0] victim_found;
  wire [REQS*DC_WAY_W-1:0] victim_way;
  wire [         REQS-1:0] victim_valid;
  wire [REQS*DC_TAG_W-1:0] victim_tag;

  genvar req;
  generate
    for (req = 0; req < REQS; req = req + 1) begin : g_req
      wire [DC_SET_W-1:0] set;
      wire [ DC_WAYS-1:0] lock_ways;
      wire [ DC_WAYS-1:0] lockhit_l1_ways;
      wire [ DC_WAYS-1:0] lockhit_l2_ways;
      wire [ DC_WAYS-1:0] excluded;

      assign set = req_line[req*DC_LINE_W+:DC_SET_W];

      assign lock_ways = (tag_lock_valid && (tag_lock_set == set)) ?
          ({{(DC_WAYS - 1) {1'b0}}, 1'b1} << tag_lock_way) : {DC_WAYS{1'b0}};
      assign lockhit_l1_ways = (ldp0_lockhit_l1 && (ldp0_lockhit_set_l1 == set)) ?
          ({{(DC_WAYS - 1) {1'b0}}, 1'b1} << ldp0_lockhit_way_l1) : {DC_WAYS{1'b0}};
      assign lockhit_l2_ways = (ldp0_lockhit_l2 && (ldp0_lockhit_set_l2 == set)) ?
          ({{(DC_WAYS - 1) {1'b0}}, 1'b1} << ldp0_lockhit_way_l2) : {DC_WAYS{1'b0}};

      assign excluded = req_reserved[req*DC_WAYS+:DC_WAYS] | lock_ways | lockhit_l1_ways |
                        lockhit_l2_ways;

      nas_dc_mshr_victim u_victim (
          .way_valid   (req_way_valid[req*DC_WAYS+:DC_WAYS]),
          .way_tags    (req_tags[req*DC_WAYS*DC_TAG_W+:DC_WAYS*DC_TAG_W]),
          .plru        (req_plru[req*DC_PLRU_W+:DC_PLRU_W]),
          .excluded    (excluded),
          .found       (victim_found[req]),
          .victim_way  (victim_way[req*DC_WAY_W+:DC_WAY_W]),
          .victim_valid(victim_valid[req]),
          .victim_tag  (victim_tag[req*DC_TAG_W+:DC_TAG_W])
      );
    end
  endgenerate

  // ===========================================================================
  // Free entry
  // ===========================================================================
  reg                 free_any;
  reg [DC_MSHR_W-1:0] free_id;

  always @(*) begin : p_free
    integer i;
    free_any = 1'b0;
    free_id  = {DC_MSHR_W{1'b0}};
    for (i = DC_MSHRS - 1; i >= 0; i = i - 1) begin
      if (!entry_busy[i]) begin
        free_any = 1'b1;
        free_id  = i[DC_MSHR_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Allocation turn
  // ===========================================================================
  // The turn goes to the first requester from the pointer, and the pointer
  // moves past it whether or not it allocates, so a requester that keeps
  // failing cannot hold the others off.
  reg  [REQ_W-1:0] turn_pointer_q;
  reg  [REQ_W-1:0] turn;
  wire             turn_any;

  assign turn_any = |req_alloc;

  always @(*) begin
    case (turn_pointer_q)
      2'd0: begin
        turn = req_alloc[0] ? 2'd0 : (req_alloc[1] ? 2'd1 : 2'd2);
      end
      2'd1: begin
        turn = req_alloc[1] ? 2'd1 : (req_alloc[2] ? 2'd2 : 2'd0);
      end
      default: begin
        turn = req_alloc[2] ? 2'd2 : (req_alloc[0] ? 2'd0 : 2'd1);
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_pointer_q <= {REQ_W{1'b0}};
    end else if (turn_any) begin
      turn_pointer_q <= (turn == REQ_STP) ? {REQ_W{1'b0}} : turn + 1'b1;
    end
  end

  // ===========================================================================
  // Checks and causes
  // ===========================================================================
  // An upgrade keeps the requester's own way and needs no victim.
  reg [           REQS-1:0] req_upgrade;
  reg [           REQS-1:0] req_ok;
  reg [REQS*DC_CAUSE_W-1:0] req_cause;

  always @(*) begin : p_cause
    integer                  r;
    reg     [DC_CAUSE_W-1:0] cause;
    req_upgrade = {REQS{1'b0}};
    req_ok      = {REQS{1'b0}};
    req_cause   = {REQS * DC_CAUSE_W{1'b0}};
    for (r = 0; r < REQS; r = r + 1) begin
      req_upgrade[r] = (req_grow[r*DC_GROW_W+:DC_GROW_W] == DC_GROW_STOU);
      if (!free_any) begin
        cause = DC_CAUSE_MSHR_FULL;
      end else if (!req_upgrade[r] && !victim_found[r]) begin
        cause = DC_CAUSE_NO_VICTIM;
      end else if (!req_upgrade[r] && victim_valid[r] && !wb_free) begin
        cause = DC_CAUSE_WB_FULL;
      end else begin
        cause = DC_CAUSE_NONE;
      end
      req_ok[r] = (cause == DC_CAUSE_NONE);
      if (!req_alloc[r]) begin
        cause = DC_CAUSE_NONE;
      end else if (turn != r[REQ_W-1:0]) begin
        cause = DC_CAUSE_ALLOC;
      end
      req_cause[r*DC_CAUSE_W+:DC_CAUSE_W] = cause;
    end
  end

  // ===========================================================================
  // Allocation
  // ===========================================================================
  wire [REQS-1:0] req_gnt;
  wire            alloc_any;

  genvar grant;
  generate
    for (grant = 0; grant < REQS; grant = grant + 1) begin : g_grant
      assign req_gnt[grant] = req_alloc[grant] && (turn == grant) && req_ok[grant];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Fields of the requester on turn
  // ---------------------------------------------------------------------------
  // The turn has three values, so the fields are picked by a one-hot select
  // rather than indexed by the two-bit number.
  wire [REQS-1:0] turn_sel;

  genvar sel;
  generate
    for (sel = 0; sel < REQS; sel = sel + 1) begin : g_turn_sel
      assign turn_sel[sel] = (turn == sel);
    end
  endgenerate

  reg                 turn_upgrade;
  reg [ DC_WAY_W-1:0] turn_own_way;
  reg [ DC_WAY_W-1:0] turn_victim_way;
  reg [DC_LINE_W-1:0] turn_line;
  reg [DC_GROW_W-1:0] turn_grow;
  reg                 turn_hold;
  reg                 turn_victim_valid;
  reg [ DC_TAG_W-1:0] turn_victim_tag;

  always @(*) begin : p_turn_fields
    integer r;
    turn_upgrade      = 1'b0;
    turn_own_way      = {DC_WAY_W{1'b0}};
    turn_victim_way   = {DC_WAY_W{1'b0}};
    turn_line         = {DC_LINE_W{1'b0}};
    turn_grow         = {DC_GROW_W{1'b0}};
    turn_hold         = 1'b0;
    turn_victim_valid = 1'b0;
    turn_victim_tag   = {DC_TAG_W{1'b0}};
    for (r = 0; r < REQS; r = r + 1) begin
      turn_upgrade = turn_upgrade | (turn_sel[r] & req_upgrade[r]);
      turn_own_way = turn_own_way | ({DC_WAY_W{turn_sel[r]}} & req_way[r*DC_WAY_W+:DC_WAY_W]);
      turn_victim_way   = turn_victim_way |
          ({DC_WAY_W{turn_sel[r]}} & victim_way[r*DC_WAY_W+:DC_WAY_W]);
      turn_line = turn_line | ({DC_LINE_W{turn_sel[r]}} & req_line[r*DC_LINE_W+:DC_LINE_W]);
      turn_grow = turn_grow | ({DC_GROW_W{turn_sel[r]}} & req_grow[r*DC_GROW_W+:DC_GROW_W]);
      turn_hold = turn_hold | (turn_sel[r] & req_hold[r]);
      turn_victim_valid = turn_victim_valid | (turn_sel[r] & victim_valid[r]);
      turn_victim_tag   = turn_victim_tag |
          ({DC_TAG_W{turn_sel[r]}} & victim_tag[r*DC_TAG_W+:DC_TAG_W]);
    end
  end

  assign alloc_any           = |req_gnt;

  assign alloc_we            = {DC_MSHRS{alloc_any}} & (FIRST_ENTRY << free_id);
  assign alloc_line          = turn_line;
  assign alloc_grow          = turn_grow;
  assign alloc_way           = turn_upgrade ? turn_own_way : turn_victim_way;
  assign alloc_hold          = turn_hold;
  assign alloc_victim        = !turn_upgrade && turn_victim_valid;
  assign alloc_victim_tag    = turn_victim_tag;

  assign mshr_alloc_gnt_l1   = req_gnt[DC_LD_PORTS-1:0];
  assign mshr_alloc_id_l1    = {DC_LD_PORTS{free_id}};
  assign mshr_alloc_cause_l1 = req_cause[DC_LD_PORTS*DC_CAUSE_W-1:0];
  assign mshr_alloc_gnt_s1   = req_gnt[REQ_STP];
  assign mshr_alloc_id_s1    = free_id;
  assign mshr_alloc_cause_s1 = req_cause[REQ_STP*DC_CAUSE_W+:DC_CAUSE_W];

  assign mshr_wb_alloc       = alloc_any && alloc_victim;
  assign mshr_wb_alloc_line  = {alloc_victim_tag, alloc_line[DC_SET_W-1:0]};

  // ===========================================================================
  // Eviction slot
  // ===========================================================================
  wire                 evict_valid;
  wire [DC_MSHR_W-1:0] evict_id;
  wire                 evict_take;

  assign evict_take = mshr_ev_gnt_s0 && evict_valid;

  nas_dc_mshr_pick u_evict_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .want      (entry_evict_req),
      .take      (evict_take),
      .pick_valid(evict_valid),
      .pick_id   (evict_id)
  );

  assign evict_gnt    = {DC_MSHRS{evict_take}} & (FIRST_ENTRY << evict_id);
  assign evict_done   = {DC_MSHRS{ev_done_s2}} & (FIRST_ENTRY << ev_id_s2);

  assign mshr_ev_req  = evict_valid;
  assign mshr_ev_id   = evict_id;
  assign mshr_ev_set  = entry_line[evict_id*DC_LINE_W+:DC_SET_W];
  assign mshr_ev_way  = entry_way[evict_id*DC_WAY_W+:DC_WAY_W];
  assign mshr_ev_line = {entry_victim_tag[evict_id*DC_TAG_W+:DC_TAG_W], mshr_ev_set};
  assign mshr_ev_wb   = entry_wb[evict_id*DC_WB_W+:DC_WB_W];

  // the writeback unit alone acts on a victim that has gone
  wire unused_ev_present;
  assign unused_ev_present = ev_present_s2;

  // ===========================================================================
  // Acquire on A
  // ===========================================================================
  wire                 acquire_valid;
  wire [DC_MSHR_W-1:0] acquire_id;
  wire                 acquire_sent;

  assign acquire_sent = link_a_valid && link_a_ready;

  nas_dc_mshr_pick u_acquire_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .want      (entry_acquire_req),
      .take      (acquire_sent),
      .pick_valid(acquire_valid),
      .pick_id   (acquire_id)
  );

  assign acquire_take = {DC_MSHRS{acquire_sent}} & (FIRST_ENTRY << acquire_id);

  assign link_a_valid = acquire_valid;
  assign link_a_line  = entry_line[acquire_id*DC_LINE_W+:DC_LINE_W];
  assign link_a_grow  = entry_grow[acquire_id*DC_GROW_W+:DC_GROW_W];
  assign link_a_mshr  = acquire_id;

  // ===========================================================================
  // Grant receipt on D
  // ===========================================================================
  // A beat waits only while the S-pipe line read holds its bank. A Grant to
  // an entry that does not wait for one, or a Grant without data that the
  // entry cannot take, is a protocol error and changes nothing.
  wire [ DC_SET_W-1:0] grant_set;
  wire [ DC_WAY_W-1:0] grant_way;
  wire [DC_BANK_W-1:0] grant_bank;
  wire                 grant_stou;
  wire                 grant_dataless_ok;
  wire                 grant_beat;
  wire                 grant_take;

  assign grant_set = entry_line[link_d_mshr*DC_LINE_W+:DC_SET_W];
  assign grant_way = entry_way[link_d_mshr*DC_WAY_W+:DC_WAY_W];
  assign grant_bank = {grant_set[0], link_d_beat};
  assign grant_stou = (entry_grow[link_d_mshr*DC_GROW_W+:DC_GROW_W] == DC_GROW_STOU);
  assign grant_dataless_ok = grant_stou && !entry_needs_data[link_d_mshr];

  // An idle entry's fields follow the allocation inputs, so ready looks at
  // the bank only for a busy entry.
  assign mshr_d_ready = !(link_d_has_data && entry_busy[link_d_mshr] && data_hold_bank[grant_bank]);

  assign grant_beat = link_d_valid && (link_d_kind == DC_D_GRANT) && mshr_d_ready;
  assign grant_take = grant_beat && entry_grant_wait[link_d_mshr] &&
      (link_d_has_data || grant_dataless_ok);
  assign beat_last = !link_d_has_data || link_d_beat;
  assign beat_take = {DC_MSHRS{grant_take}} & (FIRST_ENTRY << link_d_mshr);

  assign mshr_fwr = grant_take && link_d_has_data;
  assign mshr_fwr_bank = grant_bank;
  assign mshr_fwr_row = {grant_set[DC_SET_W-1:1], grant_way};

  // ===========================================================================
  // Fill slot
  // ===========================================================================
  wire                 fill_valid;
  wire [DC_MSHR_W-1:0] fill_id;
  wire                 fill_take;

  assign fill_take = mshr_fl_gnt_s0 && fill_valid;

  nas_dc_mshr_pick u_fill_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .want      (entry_fill_req),
      .take      (fill_take),
      .pick_valid(fill_valid),
      .pick_id   (fill_id)
  );

  assign fill_gnt       = {DC_MSHRS{fill_take}} & (FIRST_ENTRY << fill_id);
  assign fill_done      = {DC_MSHRS{stp_fill_s1}} & (FIRST_ENTRY << stp_fill_id_s1);
  assign upgrade_lost   = {DC_MSHRS{stp_upg_lost_s1}} & (FIRST_ENTRY << stp_upg_lost_id_s1);

  assign mshr_fl_req    = fill_valid;
  assign mshr_fl_id     = fill_id;
  assign mshr_fl_set    = entry_line[fill_id*DC_LINE_W+:DC_SET_W];
  assign mshr_fl_way    = entry_way[fill_id*DC_WAY_W+:DC_WAY_W];
  assign mshr_fl_tag    = entry_line[fill_id*DC_LINE_W+DC_SET_W+:DC_TAG_W];
  assign mshr_fl_unique = entry_unique[fill_id];
  assign mshr_fl_wtag   = entry_wtag[fill_id];

  // ===========================================================================
  // Fill port and probe hold
  // ===========================================================================
  reg                  l1fill_valid_q;
  reg  [DC_MSHR_W-1:0] l1fill_id_q;
  reg                  hold_fill_q;
  reg  [DC_LINE_W-1:0] hold_line_q;
  wire                 fill_written;

  assign fill_written = stp_fill_s1 && entry_fill_wait[stp_fill_id_s1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1fill_valid_q <= 1'b0;
      l1fill_id_q    <= {DC_MSHR_W{1'b0}};
      hold_fill_q    <= 1'b0;
    end else begin
      l1fill_valid_q <= fill_written;
      l1fill_id_q    <= stp_fill_id_s1;
      hold_fill_q    <= fill_written && entry_hold[stp_fill_id_s1];
    end
  end

  always @(posedge clk) begin
    hold_line_q <= entry_line[stp_fill_id_s1*DC_LINE_W+:DC_LINE_W];
  end

  assign l1fill_valid   = l1fill_valid_q;
  assign l1fill_mshr    = {{(DC_MSHR_PORT_W - DC_MSHR_W) {1'b0}}, l1fill_id_q};
  assign mshr_hold_fill = hold_fill_q;
  assign mshr_hold_line = hold_line_q;

  // ===========================================================================
  // GrantAck on E
  // ===========================================================================
  wire                 ack_valid;
  wire [DC_MSHR_W-1:0] ack_id;
  wire                 ack_sent;

  assign ack_sent = link_e_valid && link_e_ready;

  nas_dc_mshr_pick u_ack_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .want      (entry_ack_req),
      .take      (ack_sent),
      .pick_valid(ack_valid),
      .pick_id   (ack_id)
  );

  assign ack_take     = {DC_MSHRS{ack_sent}} & (FIRST_ENTRY << ack_id);

  assign link_e_valid = ack_valid;
  assign link_e_sink  = entry_sink[ack_id*DC_SINK_W+:DC_SINK_W];

endmodule
