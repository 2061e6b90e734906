// =============================================================================
// nas_dc_wb_sva.sv : bound checker for nas_dc_wb
// =============================================================================

module nas_dc_wb_sva (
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

  // A reserved entry waits for its eviction to take the pipe. This bound is
  // the checker's own and lies far above any legal wait for a slot.
  parameter int RESERVE_MAX = 4096;

  localparam int STATE_W = 2;
  localparam logic [STATE_W-1:0] SH_FREE = 2'd0;
  localparam logic [STATE_W-1:0] SH_RESERVED = 2'd1;
  localparam logic [STATE_W-1:0] SH_READY = 2'd2;
  localparam logic [STATE_W-1:0] SH_SENT = 2'd3;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input logic clk;
  input logic rst_n;
  input logic wb_free;
  input logic [DC_WB_W-1:0] wb_free_id;
  input logic mshr_wb_alloc;
  input logic [DC_LINE_W-1:0] mshr_wb_alloc_line;
  input logic ev_done_s2;
  input logic [DC_WB_W-1:0] ev_wb_s2;
  input logic ev_present_s2;
  input logic [DC_PERM_W-1:0] ev_held_s2;
  input logic ev_dirty_s2;
  input logic [DC_LINE_BITS-1:0] stp_line_data_s2;
  input logic [DC_LD_PORTS*DC_LINE_W-1:0] ldp_line_l1;
  input logic [DC_LD_PORTS-1:0] wb_match_l1;
  input logic [DC_LINE_W-1:0] stp_line_s1;
  input logic wb_match_s1;
  input logic [DC_LINE_W-1:0] prb_head_line;
  input logic wb_prb_wait;
  input logic prb_c_valid;
  input logic [DC_LINE_W-1:0] prb_c_line;
  input logic [DC_PERM_W-1:0] prb_c_held;
  input logic [DC_PERM_W-1:0] prb_c_left;
  input logic prb_c_has_data;
  input logic [DC_LINE_BITS-1:0] prb_c_data;
  input logic prb_c_taken;
  input logic link_c_valid;
  input logic link_c_ready;
  input logic link_c_kind;
  input logic [DC_LINE_W-1:0] link_c_line;
  input logic [DC_PERM_W-1:0] link_c_held;
  input logic [DC_PERM_W-1:0] link_c_left;
  input logic link_c_has_data;
  input logic link_c_beat;
  input logic [DC_BEAT_BITS-1:0] link_c_data;
  input logic [DC_WB_W-1:0] link_c_wb;
  input logic link_d_valid;
  input logic link_d_kind;
  input logic [DC_WB_W-1:0] link_d_wb;
  input logic wb_d_ready;

  // ===========================================================================
  // Reference entries kept by the checker
  // ===========================================================================
  logic   [     STATE_W-1:0] sh_state     [DC_WB_ENTRIES];
  logic   [   DC_LINE_W-1:0] sh_line      [DC_WB_ENTRIES];
  logic   [   DC_PERM_W-1:0] sh_held      [DC_WB_ENTRIES];
  logic                      sh_dirty     [DC_WB_ENTRIES];
  logic   [DC_LINE_BITS-1:0] sh_data      [DC_WB_ENTRIES];
  longint                    sh_since     [DC_WB_ENTRIES];
  longint                    now;

  // ProbeAck arrival, and the message in progress on C
  logic                      prb_seen;
  longint                    prb_since;
  logic                      c_mid;
  logic                      c_held_over;
  logic                      c_mid_kind;
  logic   [   DC_LINE_W-1:0] c_mid_line;
  logic   [     DC_WB_W-1:0] c_mid_wb;

  logic                      c_take;
  logic                      c_last;
  logic                      release_take;
  logic                      ack_take;

  assign c_take       = link_c_valid && link_c_ready;
  assign c_last       = !link_c_has_data || link_c_beat;
  assign release_take = c_take && (link_c_kind == DC_C_RELEASE);
  assign ack_take     = link_d_valid && (link_d_kind == DC_D_RELEASEACK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < DC_WB_ENTRIES; i++) sh_state[i] <= SH_FREE;
      now         <= 0;
      prb_seen    <= 1'b0;
      prb_since   <= 0;
      c_mid       <= 1'b0;
      c_held_over <= 1'b0;
    end else begin
      now <= now + 1;
      if (mshr_wb_alloc) begin
        sh_state[wb_free_id] <= SH_RESERVED;
        sh_line[wb_free_id]  <= mshr_wb_alloc_line;
        sh_since[wb_free_id] <= now;
      end
      if (ev_done_s2) begin
        sh_state[ev_wb_s2] <= ev_present_s2 ? SH_READY : SH_FREE;
        sh_held[ev_wb_s2]  <= ev_held_s2;
        sh_dirty[ev_wb_s2] <= ev_dirty_s2;
        sh_data[ev_wb_s2]  <= stp_line_data_s2;
        sh_since[ev_wb_s2] <= now;
      end
      if (release_take && c_last) sh_state[link_c_wb] <= SH_SENT;
      if (ack_take && sh_state[link_d_wb] == SH_SENT) sh_state[link_d_wb] <= SH_FREE;

      if (prb_c_valid && !prb_seen) prb_since <= now;
      prb_seen    <= prb_c_valid && !prb_c_taken;

      c_held_over <= link_c_valid && !(c_take && c_last);
      if (c_take) begin
        c_mid      <= !c_last;
        c_mid_kind <= link_c_kind;
        c_mid_line <= link_c_line;
        c_mid_wb   <= link_c_wb;
      end
    end
  end

  // Expected matches and free entry
  logic                   exp_free;
  logic                   exp_prb_wait;
  logic                   exp_match_s1;
  logic [DC_LD_PORTS-1:0] exp_match_l1;
  logic                   release_behind;

  always_comb begin
    exp_free       = 1'b0;
    exp_prb_wait   = 1'b0;
    exp_match_s1   = 1'b0;
    exp_match_l1   = '0;
    release_behind = 1'b0;
    for (int i = 0; i < DC_WB_ENTRIES; i++) begin
      if (sh_state[i] == SH_FREE) exp_free = 1'b1;
      if (sh_state[i] == SH_READY && sh_line[i] == prb_head_line) exp_prb_wait = 1'b1;
      if (sh_state[i] != SH_FREE && sh_line[i] == stp_line_s1) exp_match_s1 = 1'b1;
      for (int p = 0; p < DC_LD_PORTS; p++) begin
        if (sh_state[i] != SH_FREE && sh_line[i] == ldp_line_l1[p*DC_LINE_W+:DC_LINE_W]) begin
          exp_match_l1[p] = 1'b1;
        end
      end
      // a Release of the ProbeAck's line that was ready before the ProbeAck
      if (prb_c_valid && sh_state[i] == SH_READY && sh_line[i] == prb_c_line &&
          (!prb_seen || sh_since[i] < prb_since)) begin
        release_behind = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Reservation, fill and line matches
  // ===========================================================================
  a_free_exact :
  assert property (@(posedge clk) disable iff (!rst_n) wb_free == exp_free);

  a_free_id :
  assert property (@(posedge clk) disable iff (!rst_n) wb_free |-> sh_state[wb_free_id] == SH_FREE);

  a_reserve_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mshr_wb_alloc |-> wb_free && sh_state[wb_free_id] == SH_FREE);

  a_fill_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ev_done_s2 |-> sh_state[ev_wb_s2] == SH_RESERVED);

  a_fill_state :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ev_done_s2 && ev_present_s2 |-> (ev_held_s2 == DC_PERM_S || ev_held_s2 == DC_PERM_U) &&
                   (!ev_dirty_s2 || ev_held_s2 == DC_PERM_U));

  for (genvar i = 0; i < DC_WB_ENTRIES; i++) begin : g_entry
    a_no_leak :
    assert property (@(posedge clk) disable iff (!rst_n)
                     sh_state[i] == SH_RESERVED |-> now - sh_since[i] < longint'(RESERVE_MAX));
  end

  // The line inputs hold no value while their source is idle (an empty probe
  // queue, an empty pipe stage), so the match is checked only on a known line.
  a_prb_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      prb_head_line
  ) |-> wb_prb_wait == exp_prb_wait);

  a_match_s1 :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      stp_line_s1
  ) |-> wb_match_s1 == exp_match_s1);

  for (genvar p = 0; p < DC_LD_PORTS; p++) begin : g_port
    a_match_l1 :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        ldp_line_l1[p*DC_LINE_W+:DC_LINE_W]
    ) |-> wb_match_l1[p] == exp_match_l1[p]);
  end

  // ===========================================================================
  // Channel C
  // ===========================================================================
  a_c_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_c_valid && !link_c_ready |=> link_c_valid &&
                   $stable(
      {link_c_kind, link_c_line, link_c_held, link_c_left, link_c_has_data,
                            link_c_beat, link_c_data, link_c_wb}
  ));

  a_c_beat_first :
  assert property (@(posedge clk) disable iff (!rst_n) link_c_valid && !c_mid |-> !link_c_beat);

  a_c_beat_second :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_c_valid && c_mid |-> link_c_beat && link_c_has_data &&
                   link_c_kind == c_mid_kind && link_c_line == c_mid_line &&
                   (link_c_kind == DC_C_PROBEACK || link_c_wb == c_mid_wb));

  a_c_mid_valid :
  assert property (@(posedge clk) disable iff (!rst_n) c_mid |-> link_c_valid);

  // ===========================================================================
  // Release
  // ===========================================================================
  a_release_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_c_valid && link_c_kind == DC_C_RELEASE |-> sh_state[link_c_wb] == SH_READY);

  a_release_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_c_valid && link_c_kind == DC_C_RELEASE |->
                   link_c_has_data == sh_dirty[link_c_wb] && link_c_line == sh_line[link_c_wb] &&
                   link_c_held == sh_held[link_c_wb] && link_c_left == DC_PERM_N);

  a_release_data :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_c_valid && link_c_kind == DC_C_RELEASE && link_c_has_data |->
                   link_c_data == sh_data[link_c_wb][int'(link_c_beat)*DC_BEAT_BITS+:DC_BEAT_BITS]);

  // A ReleaseAck to an entry whose Release is not out is a protocol error
  a_releaseack_sent :
  assert property (@(posedge clk) disable iff (!rst_n) ack_take |-> sh_state[link_d_wb] == SH_SENT);

  a_d_ready :
  assert property (@(posedge clk) disable iff (!rst_n) wb_d_ready);

  // ===========================================================================
  // ProbeAck and order on C
  // ===========================================================================
  a_probeack_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_c_valid && link_c_kind == DC_C_PROBEACK |->
                   prb_c_valid && link_c_line == prb_c_line && link_c_held == prb_c_held &&
                   link_c_left == prb_c_left && link_c_has_data == prb_c_has_data &&
                   (!link_c_has_data ||
                    link_c_data == prb_c_data[int'(link_c_beat)*DC_BEAT_BITS+:DC_BEAT_BITS]));

  a_probeack_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prb_c_taken == (c_take && c_last && link_c_kind == DC_C_PROBEACK));

  // The home sees a Release ahead of a ProbeAck of its line that came later
  a_probeack_after_release :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_c_valid && link_c_kind == DC_C_PROBEACK |-> !release_behind);

  // A new message is a ProbeAck when one waits, unless it must follow a Release
  a_probeack_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_c_valid && !c_mid && !c_held_over && prb_c_valid |->
                   link_c_kind == DC_C_PROBEACK || release_behind);

endmodule

bind nas_dc_wb nas_dc_wb_sva u_sva (.*);
