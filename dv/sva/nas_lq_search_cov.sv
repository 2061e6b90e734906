// =============================================================================
// nas_lq_search_cov.sv : ordering flags, recheck marks, flush at resolution
// =============================================================================

module nas_lq_search_cov (
    clk,
    rst_n,
    entry_valid,
    entry_issued,
    entry_kill,
    entry_clear,
    entry_fwd_pending,
    entry_fwd_done,
    match_q,
    search_flag,
    search_mark,
    mark_valid,
    flag_store
);

`include "nas_params.vh"

  localparam SEARCH_PORTS = 2;

  input logic                                 clk;
  input logic                                 rst_n;
  input logic [LQ_ENTRIES-1:0]                entry_valid;
  input logic [LQ_ENTRIES-1:0]                entry_issued;
  input logic [LQ_ENTRIES-1:0]                entry_kill;
  input logic [LQ_ENTRIES-1:0]                entry_clear;
  input logic [LQ_ENTRIES-1:0]                entry_fwd_pending;
  input logic [LQ_ENTRIES-1:0]                entry_fwd_done;
  input logic [SEARCH_PORTS*LQ_ENTRIES-1:0]   match_q;
  input logic [SEARCH_PORTS*LQ_ENTRIES-1:0]   search_flag;
  input logic [SEARCH_PORTS*LQ_ENTRIES-1:0]   search_mark;
  input logic [LQ_ENTRIES-1:0]                mark_valid;
  input logic [LQ_ENTRIES-1:0]                flag_store;

  // ===========================================================================
  // Direct flags and marks of each search
  // ===========================================================================
  logic [LQ_ENTRIES-1:0] res_flag;
  logic [LQ_ENTRIES-1:0] pre_flag;
  logic [LQ_ENTRIES-1:0] res_mark;
  logic [LQ_ENTRIES-1:0] pre_mark;
  logic [LQ_ENTRIES-1:0] new_mark;
  logic [LQ_ENTRIES-1:0] direct;

  assign res_flag = search_flag[0+:LQ_ENTRIES];
  assign pre_flag = search_flag[LQ_ENTRIES+:LQ_ENTRIES];
  assign res_mark = search_mark[0+:LQ_ENTRIES];
  assign pre_mark = search_mark[LQ_ENTRIES+:LQ_ENTRIES];
  assign new_mark = res_mark | pre_mark;
  assign direct   = res_flag | pre_flag;

  c_flag_resolution : cover property (@(posedge clk) disable iff (!rst_n) |res_flag);
  c_flag_precommit : cover property (@(posedge clk) disable iff (!rst_n) |pre_flag);
  c_flag_both_searches : cover property (@(posedge clk) disable iff (!rst_n)
      |(res_flag & pre_flag));
  c_mark_resolution : cover property (@(posedge clk) disable iff (!rst_n) |res_mark);
  c_mark_precommit : cover property (@(posedge clk) disable iff (!rst_n) |pre_mark);

  // ===========================================================================
  // Recheck mark outcomes
  // ===========================================================================
  // A mark is judged at the load's deciding compare. In a cycle without a
  // direct flag or a clear of the entry, the flag after it shows whether the
  // mark became a flag or the forward covered it. The deciding compare of a
  // walking load comes three cycles after its select instead of two, which
  // the length of the forward-pending state tells.
  logic [1:0]            pending_cycles_q [LQ_ENTRIES];
  logic [LQ_ENTRIES-1:0] judged;
  logic [LQ_ENTRIES-1:0] judged_new;
  logic [LQ_ENTRIES-1:0] judged_walk;
  logic [LQ_ENTRIES-1:0] judged_q;
  logic [LQ_ENTRIES-1:0] judged_new_q;
  logic [LQ_ENTRIES-1:0] judged_walk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < LQ_ENTRIES; e++) pending_cycles_q[e] <= '0;
    end else begin
      for (int e = 0; e < LQ_ENTRIES; e++) begin
        if (!entry_fwd_pending[e] || entry_fwd_done[e] || entry_clear[e]) begin
          pending_cycles_q[e] <= '0;
        end else if (pending_cycles_q[e] != 2'd3) begin
          pending_cycles_q[e] <= pending_cycles_q[e] + 2'd1;
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      logic plain;
      plain          = entry_fwd_done[e] && !entry_clear[e] && !direct[e] && !flag_store[e];
      judged[e]      = plain && mark_valid[e] && !new_mark[e];
      judged_new[e]  = plain && !mark_valid[e] && new_mark[e];
      judged_walk[e] = judged[e] && (pending_cycles_q[e] >= 2'd2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judged_q      <= '0;
      judged_new_q  <= '0;
      judged_walk_q <= '0;
    end else begin
      judged_q      <= judged;
      judged_new_q  <= judged_new;
      judged_walk_q <= judged_walk;
    end
  end

  c_mark_to_flag : cover property (@(posedge clk) disable iff (!rst_n)
      |(judged_q & flag_store));
  c_mark_covered : cover property (@(posedge clk) disable iff (!rst_n)
      |(judged_q & ~flag_store));
  c_mark_same_cycle_flag : cover property (@(posedge clk) disable iff (!rst_n)
      |(judged_new_q & flag_store));
  c_mark_same_cycle_covered : cover property (@(posedge clk) disable iff (!rst_n)
      |(judged_new_q & ~flag_store));
  c_mark_walk_flag : cover property (@(posedge clk) disable iff (!rst_n)
      |(judged_walk_q & flag_store));
  c_mark_walk_covered : cover property (@(posedge clk) disable iff (!rst_n)
      |(judged_walk_q & ~flag_store));
  c_mark_killed : cover property (@(posedge clk) disable iff (!rst_n)
      |(mark_valid & entry_kill));

  // ===========================================================================
  // Flush in the cycle of a resolution
  // ===========================================================================
  c_flush_kills_res_flag : cover property (@(posedge clk) disable iff (!rst_n)
      |(match_q[0+:LQ_ENTRIES] & entry_valid & entry_issued & entry_kill));
  c_flush_kills_pre_flag : cover property (@(posedge clk) disable iff (!rst_n)
      |(match_q[LQ_ENTRIES+:LQ_ENTRIES] & entry_valid & entry_issued & entry_kill));
  c_flush_beside_res_flag : cover property (@(posedge clk) disable iff (!rst_n)
      (|res_flag) && (|entry_kill));

endmodule

bind nas_lq_search nas_lq_search_cov u_cov (.*);
