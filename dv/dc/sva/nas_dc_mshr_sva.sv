// =============================================================================
// nas_dc_mshr_sva.sv : bound checker for nas_dc_mshr
// =============================================================================

module nas_dc_mshr_sva (
    clk,
    rst_n,
    mshr_alloc_gnt_l1,
    mshr_alloc_id_l1,
    mshr_alloc_gnt_s1,
    mshr_alloc_id_s1,
    alloc_we,
    alloc_line,
    alloc_grow,
    alloc_way,
    alloc_victim,
    tag_lock_valid,
    tag_lock_set,
    tag_lock_way,
    ldp0_lockhit_l1,
    ldp0_lockhit_set_l1,
    ldp0_lockhit_way_l1,
    ldp0_lockhit_l2,
    ldp0_lockhit_set_l2,
    ldp0_lockhit_way_l2,
    mshr_busy,
    entry_line,
    entry_way,
    mshr_ev_req,
    mshr_ev_id,
    mshr_ev_set,
    mshr_ev_way,
    mshr_ev_line,
    mshr_ev_wb,
    mshr_ev_gnt_s0,
    ev_done_s2,
    ev_id_s2,
    link_a_valid,
    link_a_ready,
    link_a_line,
    link_a_grow,
    link_a_mshr,
    link_d_valid,
    link_d_kind,
    link_d_mshr,
    link_d_has_data,
    link_d_beat,
    mshr_d_ready,
    data_hold_bank,
    mshr_fwr,
    mshr_fwr_bank,
    mshr_fl_req,
    mshr_fl_id,
    mshr_fl_set,
    mshr_fl_way,
    mshr_fl_tag,
    mshr_fl_unique,
    mshr_fl_wtag,
    mshr_fl_gnt_s0,
    stp_upg_lost_s1,
    stp_upg_lost_id_s1,
    l1fill_valid,
    l1fill_mshr,
    link_e_valid,
    link_e_ready,
    link_e_sink,
    ack_id
);

  `include "nas_dc_params.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input logic clk;
  input logic rst_n;

  // allocation
  input logic [DC_LD_PORTS-1:0] mshr_alloc_gnt_l1;
  input logic [DC_LD_PORTS*DC_MSHR_W-1:0] mshr_alloc_id_l1;
  input logic mshr_alloc_gnt_s1;
  input logic [DC_MSHR_W-1:0] mshr_alloc_id_s1;
  input logic [DC_MSHRS-1:0] alloc_we;
  input logic [DC_LINE_W-1:0] alloc_line;
  input logic [DC_GROW_W-1:0] alloc_grow;
  input logic [DC_WAY_W-1:0] alloc_way;
  input logic alloc_victim;

  // lock and locked loads
  input logic tag_lock_valid;
  input logic [DC_SET_W-1:0] tag_lock_set;
  input logic [DC_WAY_W-1:0] tag_lock_way;
  input logic ldp0_lockhit_l1;
  input logic [DC_SET_W-1:0] ldp0_lockhit_set_l1;
  input logic [DC_WAY_W-1:0] ldp0_lockhit_way_l1;
  input logic ldp0_lockhit_l2;
  input logic [DC_SET_W-1:0] ldp0_lockhit_set_l2;
  input logic [DC_WAY_W-1:0] ldp0_lockhit_way_l2;

  // entries
  input logic [DC_MSHRS-1:0] mshr_busy;
  input logic [DC_MSHRS*DC_LINE_W-1:0] entry_line;
  input logic [DC_MSHRS*DC_WAY_W-1:0] entry_way;

  // eviction slot
  input logic mshr_ev_req;
  input logic [DC_MSHR_W-1:0] mshr_ev_id;
  input logic [DC_SET_W-1:0] mshr_ev_set;
  input logic [DC_WAY_W-1:0] mshr_ev_way;
  input logic [DC_LINE_W-1:0] mshr_ev_line;
  input logic [DC_WB_W-1:0] mshr_ev_wb;
  input logic mshr_ev_gnt_s0;
  input logic ev_done_s2;
  input logic [DC_MSHR_W-1:0] ev_id_s2;

  // link A
  input logic link_a_valid;
  input logic link_a_ready;
  input logic [DC_LINE_W-1:0] link_a_line;
  input logic [DC_GROW_W-1:0] link_a_grow;
  input logic [DC_MSHR_W-1:0] link_a_mshr;

  // link D and beat writes
  input logic link_d_valid;
  input logic link_d_kind;
  input logic [DC_MSHR_W-1:0] link_d_mshr;
  input logic link_d_has_data;
  input logic link_d_beat;
  input logic mshr_d_ready;
  input logic [DC_BANKS-1:0] data_hold_bank;
  input logic mshr_fwr;
  input logic [DC_BANK_W-1:0] mshr_fwr_bank;

  // fill slot
  input logic mshr_fl_req;
  input logic [DC_MSHR_W-1:0] mshr_fl_id;
  input logic [DC_SET_W-1:0] mshr_fl_set;
  input logic [DC_WAY_W-1:0] mshr_fl_way;
  input logic [DC_TAG_W-1:0] mshr_fl_tag;
  input logic mshr_fl_unique;
  input logic mshr_fl_wtag;
  input logic mshr_fl_gnt_s0;
  input logic stp_upg_lost_s1;
  input logic [DC_MSHR_W-1:0] stp_upg_lost_id_s1;

  // fill port and link E
  input logic l1fill_valid;
  input logic [DC_MSHR_PORT_W-1:0] l1fill_mshr;
  input logic link_e_valid;
  input logic link_e_ready;
  input logic [DC_SINK_W-1:0] link_e_sink;
  input logic [DC_MSHR_W-1:0] ack_id;

  // ===========================================================================
  // Transfers
  // ===========================================================================
  logic alloc_any;
  logic a_sent;
  logic e_sent;
  logic d_beat;
  logic d_last;

  assign alloc_any = |alloc_we;
  assign a_sent    = link_a_valid && link_a_ready;
  assign e_sent    = link_e_valid && link_e_ready;
  assign d_beat    = link_d_valid && (link_d_kind == DC_D_GRANT) && mshr_d_ready;
  assign d_last    = d_beat && (!link_d_has_data || link_d_beat);

  // ===========================================================================
  // Reference state per MSHR use
  // ===========================================================================
  // Kept from the ports and the allocation alone, so the checks below do not
  // restate the entry's own phase.
  logic [DC_MSHRS-1:0] evict_open;
  logic [DC_MSHRS-1:0] acquired;
  logic [DC_MSHRS-1:0] granted;
  logic [DC_MSHRS-1:0] lost_copy;
  logic [DC_MSHRS-1:0] beat_next;
  logic [DC_MSHRS-1:0] fill_seen;
  logic [DC_MSHRS-1:0] upgrade;
  logic [DC_MSHRS-1:0] set_low;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_open <= '0;
      acquired   <= '0;
      granted    <= '0;
      lost_copy  <= '0;
      beat_next  <= '0;
      fill_seen  <= '0;
      upgrade    <= '0;
      set_low    <= '0;
    end else begin
      for (int i = 0; i < DC_MSHRS; i++) begin
        if (alloc_we[i]) begin
          evict_open[i] <= alloc_victim;
          acquired[i]   <= 1'b0;
          granted[i]    <= 1'b0;
          lost_copy[i]  <= 1'b0;
          beat_next[i]  <= 1'b0;
          fill_seen[i]  <= 1'b0;
          upgrade[i]    <= (alloc_grow == DC_GROW_STOU);
          set_low[i]    <= alloc_line[0];
        end
        if (ev_done_s2 && (ev_id_s2 == DC_MSHR_W'(i))) evict_open[i] <= 1'b0;
        if (a_sent && (link_a_mshr == DC_MSHR_W'(i))) acquired[i] <= 1'b1;
        if (stp_upg_lost_s1 && (stp_upg_lost_id_s1 == DC_MSHR_W'(i))) lost_copy[i] <= 1'b1;
        if (d_beat && link_d_has_data && (link_d_mshr == DC_MSHR_W'(i))) begin
          beat_next[i] <= !link_d_beat;
        end
        if (d_last && (link_d_mshr == DC_MSHR_W'(i))) granted[i] <= 1'b1;
        if (e_sent && (ack_id == DC_MSHR_W'(i))) granted[i] <= 1'b0;
        if (l1fill_valid && (l1fill_mshr == DC_MSHR_PORT_W'(i))) fill_seen[i] <= 1'b1;
      end
    end
  end

  // An MSHR stops matching once its fill is signalled. Its GrantAck may still
  // wait, and in that time a store or locked load can upgrade the line it
  // filled in S, which allocates a second MSHR for the same line and way.
  logic [DC_MSHRS-1:0] filled;

  always_comb begin
    for (int i = 0; i < DC_MSHRS; i++) begin
      filled[i] = fill_seen[i] || (l1fill_valid && (l1fill_mshr == DC_MSHR_PORT_W'(i)));
    end
  end

  // ===========================================================================
  // Conditions on the MSHR named by a port
  // ===========================================================================
  logic [DC_MSHR_W-1:0] alloc_id;
  logic                 alloc_was_free;
  logic                 alloc_line_new;
  logic                 alloc_locked_way;
  logic                 a_after_evict;
  logic                 a_first;
  logic                 d_expected;
  logic                 d_dataless_ok;
  logic                 d_beat_in_order;
  logic                 d_held_bank;
  logic                 fill_first;
  logic                 e_after_grant;

  always_comb begin
    alloc_id = mshr_alloc_gnt_s1 ? mshr_alloc_id_s1 :
               mshr_alloc_gnt_l1[1] ? mshr_alloc_id_l1[DC_MSHR_W+:DC_MSHR_W] :
               mshr_alloc_id_l1[0+:DC_MSHR_W];
    alloc_was_free = !mshr_busy[alloc_id] && alloc_we[alloc_id];
    alloc_line_new = 1'b1;
    for (int i = 0; i < DC_MSHRS; i++) begin
      if (mshr_busy[i] && (entry_line[i*DC_LINE_W+:DC_LINE_W] == alloc_line) &&
          !(filled[i] && (alloc_grow == DC_GROW_STOU) &&
            (entry_way[i*DC_WAY_W+:DC_WAY_W] == alloc_way))) begin
        alloc_line_new = 1'b0;
      end
    end
    alloc_locked_way =
        (tag_lock_valid && (tag_lock_set == alloc_line[DC_SET_W-1:0]) &&
         (tag_lock_way == alloc_way)) ||
        (ldp0_lockhit_l1 && (ldp0_lockhit_set_l1 == alloc_line[DC_SET_W-1:0]) &&
         (ldp0_lockhit_way_l1 == alloc_way)) ||
        (ldp0_lockhit_l2 && (ldp0_lockhit_set_l2 == alloc_line[DC_SET_W-1:0]) &&
         (ldp0_lockhit_way_l2 == alloc_way));
    a_after_evict = mshr_busy[link_a_mshr] && !evict_open[link_a_mshr];
    a_first = !acquired[link_a_mshr];
    d_expected = mshr_busy[link_d_mshr] && acquired[link_d_mshr] && !granted[link_d_mshr];
    d_dataless_ok = upgrade[link_d_mshr] && !lost_copy[link_d_mshr];
    d_beat_in_order = (link_d_beat == beat_next[link_d_mshr]);
    d_held_bank = link_d_has_data && data_hold_bank[{set_low[link_d_mshr], link_d_beat}];
    fill_first = (l1fill_mshr[DC_MSHR_PORT_W-1:DC_MSHR_W] == '0) &&
                 mshr_busy[l1fill_mshr[DC_MSHR_W-1:0]] && !fill_seen[l1fill_mshr[DC_MSHR_W-1:0]];
    e_after_grant = granted[ack_id];
  end

  // ===========================================================================
  // Allocation
  // ===========================================================================
  a_one_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      {mshr_alloc_gnt_s1, mshr_alloc_gnt_l1}
  ) <= 1);

  a_alloc_written :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (|{mshr_alloc_gnt_s1, mshr_alloc_gnt_l1}) == alloc_any && $onehot0(
      alloc_we
  ));

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_any |-> alloc_was_free);

  a_alloc_new_line :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_any |-> alloc_line_new);

  a_victim_not_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_any && (alloc_grow != DC_GROW_STOU) |-> !alloc_locked_way);

  // ===========================================================================
  // Lines and ways held
  // ===========================================================================
  for (genvar i = 0; i < DC_MSHRS; i++) begin : g_pair_low
    for (genvar j = i + 1; j < DC_MSHRS; j++) begin : g_pair_high
      a_line_once :
      assert property (@(posedge clk) disable iff (!rst_n)
                       mshr_busy[i] && mshr_busy[j] && !filled[i] && !filled[j] |->
                       entry_line[i*DC_LINE_W+:DC_LINE_W] != entry_line[j*DC_LINE_W+:DC_LINE_W]);

      a_way_once :
      assert property (@(posedge clk) disable iff (!rst_n)
                       mshr_busy[i] && mshr_busy[j] &&
                       (entry_line[i*DC_LINE_W+:DC_SET_W] == entry_line[j*DC_LINE_W+:DC_SET_W]) &&
                       (entry_way[i*DC_WAY_W+:DC_WAY_W] == entry_way[j*DC_WAY_W+:DC_WAY_W]) |->
                       (filled[i] || filled[j]) &&
                       (entry_line[i*DC_LINE_W+:DC_LINE_W] == entry_line[j*DC_LINE_W+:DC_LINE_W]));
    end
  end

  // ===========================================================================
  // Slot requests to the S-pipe
  // ===========================================================================
  a_evict_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mshr_ev_req && !mshr_ev_gnt_s0 |=>
                   mshr_ev_req && $stable(
      {mshr_ev_id, mshr_ev_set, mshr_ev_way, mshr_ev_line, mshr_ev_wb}
  ));

  a_fill_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mshr_fl_req && !mshr_fl_gnt_s0 |=>
                   mshr_fl_req && $stable(
      {mshr_fl_id, mshr_fl_set, mshr_fl_way, mshr_fl_tag, mshr_fl_unique, mshr_fl_wtag}
  ));

  a_evict_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_ev_gnt_s0 |-> mshr_ev_req);

  a_fill_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_fl_gnt_s0 |-> mshr_fl_req);

  // ===========================================================================
  // Acquire on A
  // ===========================================================================
  a_acquire_after_evict :
  assert property (@(posedge clk) disable iff (!rst_n) link_a_valid |-> a_after_evict);

  a_acquire_once :
  assert property (@(posedge clk) disable iff (!rst_n) a_sent |-> a_first);

  a_a_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_a_valid && !link_a_ready |=>
                   link_a_valid && $stable(
      {link_a_line, link_a_grow, link_a_mshr}
  ));

  // ===========================================================================
  // Grant on D
  // ===========================================================================
  a_grant_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_d_valid && (link_d_kind == DC_D_GRANT) |-> d_expected);

  a_grant_dataless :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_d_valid && (link_d_kind == DC_D_GRANT) && !link_d_has_data |->
                   d_dataless_ok);

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   d_beat && link_d_has_data |-> d_beat_in_order);

  a_d_ready_held_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_d_valid && (link_d_kind == DC_D_GRANT) && !mshr_d_ready |-> d_held_bank);

  a_fwr_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_fwr |-> !data_hold_bank[mshr_fwr_bank]);

  // ===========================================================================
  // Fill port and GrantAck
  // ===========================================================================
  a_fill_once :
  assert property (@(posedge clk) disable iff (!rst_n) l1fill_valid |-> fill_first);

  a_ack_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) e_sent |-> e_after_grant);

  a_e_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_e_valid && !link_e_ready |=> link_e_valid && $stable(
      link_e_sink
  ));

endmodule

bind nas_dc_mshr nas_dc_mshr_sva u_mshr_sva (.*);
