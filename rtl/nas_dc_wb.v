// =============================================================================
// nas_dc_wb.v : writeback buffer, Release and C arbiter
// =============================================================================

module nas_dc_wb (
    clk,
    rst_n,
    wb_free,
    wb_free_id,
    mshr_wb_alloc,
    mshr_wb_alloc_line,
    ev_done_s2,
    ev_wb_s2,
    ev_present_s2,
    ev_held_s2,
    ev_dirty_s2,
    stp_line_data_s2,
    ldp_line_l1,
    wb_match_l1,
    stp_line_s1,
    wb_match_s1,
    prb_head_line,
    wb_prb_wait,
    prb_c_valid,
    prb_c_line,
    prb_c_held,
    prb_c_left,
    prb_c_has_data,
    prb_c_data,
    prb_c_taken,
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
    link_d_kind,
    link_d_wb,
    wb_d_ready
);

  `include "nas_dc_params.vh"

  // ===========================================================================
  // Entry states
  // ===========================================================================
  // The age order of ready Releases is one bit, so the buffer has two entries.
  localparam ENTRY_W = 2;
  localparam [ENTRY_W-1:0] ENTRY_FREE = 2'd0;
  localparam [ENTRY_W-1:0] ENTRY_RESERVED = 2'd1;
  localparam [ENTRY_W-1:0] ENTRY_READY = 2'd2;
  localparam [ENTRY_W-1:0] ENTRY_ACKWAIT = 2'd3;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;

  // reservation at MSHR allocation
  output wire wb_free;
  output wire [DC_WB_W-1:0] wb_free_id;
  input wire mshr_wb_alloc;
  input wire [DC_LINE_W-1:0] mshr_wb_alloc_line;

  // eviction result
  input wire ev_done_s2;
  input wire [DC_WB_W-1:0] ev_wb_s2;
  input wire ev_present_s2;
  input wire [DC_PERM_W-1:0] ev_held_s2;
  input wire ev_dirty_s2;
  input wire [DC_LINE_BITS-1:0] stp_line_data_s2;

  // line matches
  input wire [DC_LD_PORTS*DC_LINE_W-1:0] ldp_line_l1;
  output wire [DC_LD_PORTS-1:0] wb_match_l1;
  input wire [DC_LINE_W-1:0] stp_line_s1;
  output wire wb_match_s1;
  input wire [DC_LINE_W-1:0] prb_head_line;
  output wire wb_prb_wait;

  // ProbeAck from the probe unit
  input wire prb_c_valid;
  input wire [DC_LINE_W-1:0] prb_c_line;
  input wire [DC_PERM_W-1:0] prb_c_held;
  input wire [DC_PERM_W-1:0] prb_c_left;
  input wire prb_c_has_data;
  input wire [DC_LINE_BITS-1:0] prb_c_data;
  output wire prb_c_taken;

  // channel C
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

  // channel D, ReleaseAck
  input wire link_d_valid;
  input wire link_d_kind;
  input wire [DC_WB_W-1:0] link_d_wb;
  output wire wb_d_ready;

  // ===========================================================================
  // Entries
  // ===========================================================================
  reg [      ENTRY_W-1:0] entry_state_q[0:DC_WB_ENTRIES-1];
  reg [    DC_LINE_W-1:0] entry_line_q [0:DC_WB_ENTRIES-1];
  reg [    DC_PERM_W-1:0] entry_held_q [0:DC_WB_ENTRIES-1];
  reg                     entry_dirty_q[0:DC_WB_ENTRIES-1];
  reg [ DC_LINE_BITS-1:0] entry_data_q [0:DC_WB_ENTRIES-1];

  reg [DC_WB_ENTRIES-1:0] entry_busy;
  reg [DC_WB_ENTRIES-1:0] entry_ready;
  reg [DC_WB_ENTRIES-1:0] match_ld0;
  reg [DC_WB_ENTRIES-1:0] match_ld1;
  reg [DC_WB_ENTRIES-1:0] match_s1;
  reg [DC_WB_ENTRIES-1:0] match_head;
  reg [DC_WB_ENTRIES-1:0] match_ack;

  reg [DC_WB_ENTRIES-1:0] release_done;
  reg [DC_WB_ENTRIES-1:0] entry_take;
  reg [DC_WB_ENTRIES-1:0] entry_fill;
  reg [DC_WB_ENTRIES-1:0] entry_drop;
  reg [DC_WB_ENTRIES-1:0] entry_acked;

  always @(*) begin : p_match
    integer i;
    for (i = 0; i < DC_WB_ENTRIES; i = i + 1) begin
      entry_busy[i]  = entry_state_q[i] != ENTRY_FREE;
      entry_ready[i] = entry_state_q[i] == ENTRY_READY;
      match_ld0[i]   = entry_busy[i] & (entry_line_q[i] == ldp_line_l1[0+:DC_LINE_W]);
      match_ld1[i]   = entry_busy[i] & (entry_line_q[i] == ldp_line_l1[DC_LINE_W+:DC_LINE_W]);
      match_s1[i]    = entry_busy[i] & (entry_line_q[i] == stp_line_s1);
      match_head[i]  = entry_ready[i] & (entry_line_q[i] == prb_head_line);
      match_ack[i]   = entry_ready[i] & (entry_line_q[i] == prb_c_line);
    end
  end

  // A reserved entry holds a victim that is still valid in the cache, so a
  // probe of it goes through the pipe and the eviction finds what it left.
  assign wb_match_l1 = {|match_ld1, |match_ld0};
  assign wb_match_s1 = |match_s1;
  assign wb_prb_wait = |match_head;

  assign wb_free     = ~&entry_busy;
  assign wb_free_id  = entry_busy[0] ? 1'b1 : 1'b0;
  assign wb_d_ready  = 1'b1;

  // ===========================================================================
  // C arbiter
  // ===========================================================================
  // A ProbeAck goes first at a message boundary, except behind a Release of
  // its own line that was ready before the ProbeAck came. Such a probe entered
  // the pipe after the eviction, reports the line gone, and must follow the
  // Release on C.
  reg                      msg_busy_q;
  reg                      msg_release_q;
  reg  [      DC_WB_W-1:0] msg_wb_q;
  reg                      msg_beat_q;
  reg  [      DC_WB_W-1:0] release_older_q;
  reg                      prb_seen_q;
  reg  [DC_WB_ENTRIES-1:0] release_ahead_q;

  wire                     prb_new;
  wire [DC_WB_ENTRIES-1:0] ahead_now;
  wire                     prb_behind;
  wire                     release_any;
  wire [      DC_WB_W-1:0] release_pick;
  wire                     pick_release;

  assign prb_new      = prb_c_valid & ~prb_seen_q;
  assign ahead_now    = match_ack & (release_ahead_q | {DC_WB_ENTRIES{prb_new}});
  assign prb_behind   = |ahead_now;
  assign release_any  = |entry_ready;
  assign release_pick = (&entry_ready) ? release_older_q : (entry_ready[1] ? 1'b1 : 1'b0);
  assign pick_release = release_any & (~prb_c_valid | prb_behind);

  wire                    cur_release;
  wire [     DC_WB_W-1:0] cur_wb;
  wire                    cur_has_data;
  wire [DC_LINE_BITS-1:0] cur_data;
  wire [DC_BEAT_BITS-1:0] cur_beat_data;

  assign cur_release = msg_busy_q ? msg_release_q : pick_release;
  assign cur_wb = msg_busy_q ? msg_wb_q : release_pick;
  assign cur_has_data = cur_release ? entry_dirty_q[cur_wb] : prb_c_has_data;
  assign cur_data = cur_release ? entry_data_q[cur_wb] : prb_c_data;
  assign cur_beat_data = msg_beat_q ? cur_data[DC_BEAT_BITS+:DC_BEAT_BITS] : cur_data[0+:DC_BEAT_BITS];

  wire c_xfer;
  wire c_last;
  wire c_done;

  assign c_xfer          = link_c_valid & link_c_ready;
  assign c_last          = ~cur_has_data | msg_beat_q;
  assign c_done          = c_xfer & c_last;

  assign link_c_valid    = msg_busy_q | prb_c_valid | release_any;
  assign link_c_kind     = cur_release ? DC_C_RELEASE : DC_C_PROBEACK;
  assign link_c_line     = cur_release ? entry_line_q[cur_wb] : prb_c_line;
  assign link_c_held     = cur_release ? entry_held_q[cur_wb] : prb_c_held;
  assign link_c_left     = cur_release ? DC_PERM_N : prb_c_left;
  assign link_c_has_data = cur_has_data;
  assign link_c_beat     = msg_beat_q;
  assign link_c_data     = cur_beat_data;
  assign link_c_wb       = cur_release ? cur_wb : {DC_WB_W{1'b0}};

  assign prb_c_taken     = c_done & ~cur_release;

  // The choice stays until the last beat, so valid and payload hold while the
  // home keeps ready low.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_busy_q    <= 1'b0;
      msg_release_q <= 1'b0;
      msg_wb_q      <= {DC_WB_W{1'b0}};
      msg_beat_q    <= 1'b0;
    end else if (c_done) begin
      msg_busy_q <= 1'b0;
      msg_beat_q <= 1'b0;
    end else if (link_c_valid) begin
      msg_busy_q    <= 1'b1;
      msg_release_q <= cur_release;
      msg_wb_q      <= cur_wb;
      msg_beat_q    <= msg_beat_q | c_xfer;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_seen_q      <= 1'b0;
      release_ahead_q <= {DC_WB_ENTRIES{1'b0}};
    end else begin
      prb_seen_q      <= prb_c_valid & ~prb_c_taken;
      release_ahead_q <= ahead_now & ~release_done;
    end
  end

  // ===========================================================================
  // Entry updates
  // ===========================================================================
  wire ack_valid;

  assign ack_valid = link_d_valid & (link_d_kind == DC_D_RELEASEACK);

  always @(*) begin : p_events
    integer i;
    for (i = 0; i < DC_WB_ENTRIES; i = i + 1) begin
      release_done[i] = c_done & cur_release & (cur_wb == i[DC_WB_W-1:0]);
      entry_take[i] = mshr_wb_alloc & wb_free & (wb_free_id == i[DC_WB_W-1:0]);
      entry_fill[i]   = ev_done_s2 & (ev_wb_s2 == i[DC_WB_W-1:0]) &
          (entry_state_q[i] == ENTRY_RESERVED);
      entry_drop[i] = entry_fill[i] & ~ev_present_s2;
      entry_acked[i]  = ack_valid & (link_d_wb == i[DC_WB_W-1:0]) &
          (entry_state_q[i] == ENTRY_ACKWAIT);
    end
  end

  always @(posedge clk or negedge rst_n) begin : p_entry_state
    integer i;
    if (!rst_n) begin
      for (i = 0; i < DC_WB_ENTRIES; i = i + 1) begin
        entry_state_q[i] <= ENTRY_FREE;
      end
    end else begin
      for (i = 0; i < DC_WB_ENTRIES; i = i + 1) begin
        if (entry_take[i]) begin
          entry_state_q[i] <= ENTRY_RESERVED;
        end else if (entry_drop[i]) begin
          entry_state_q[i] <= ENTRY_FREE;
        end else if (entry_fill[i]) begin
          entry_state_q[i] <= ENTRY_READY;
        end else if (release_done[i]) begin
          entry_state_q[i] <= ENTRY_ACKWAIT;
        end else if (entry_acked[i]) begin
          entry_state_q[i] <= ENTRY_FREE;
        end
      end
    end
  end

  // The entry filled second is the younger when the other is still ready.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_older_q <= {DC_WB_W{1'b0}};
    end else if (entry_fill[0] & ev_present_s2) begin
      release_older_q <= entry_ready[1] ? 1'b1 : 1'b0;
    end else if (entry_fill[1] & ev_present_s2) begin
      release_older_q <= entry_ready[0] ? 1'b0 : 1'b1;
    end
  end

  always @(posedge clk) begin : p_entry_payload
    integer i;
    for (i = 0; i < DC_WB_ENTRIES; i = i + 1) begin
      if (entry_take[i]) begin
        entry_line_q[i] <= mshr_wb_alloc_line;
      end
      if (entry_fill[i]) begin
        entry_held_q[i]  <= ev_held_s2;
        entry_dirty_q[i] <= ev_dirty_s2;
      end
      if (entry_fill[i] & ev_present_s2 & ev_dirty_s2) begin
        entry_data_q[i] <= stp_line_data_s2;
      end
    end
  end

endmodule
