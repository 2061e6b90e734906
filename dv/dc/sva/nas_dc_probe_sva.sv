// =============================================================================
// nas_dc_probe_sva.sv : bound checker for nas_dc_probe
// =============================================================================

module nas_dc_probe_sva (
    clk,
    rst_n,
    dc_run,
    link_b_valid,
    link_b_ready,
    link_b_line,
    link_b_cap,
    tag_lock_valid,
    tag_lock_line,
    prb_head_line,
    wb_prb_wait,
    mshr_hold_fill,
    mshr_hold_line,
    prb_req,
    prb_req_line,
    prb_req_cap,
    prb_gnt_s0,
    prb_done_s2,
    prb_held_s2,
    prb_left_s2,
    prb_dirty_s2,
    prb_c_valid,
    prb_c_line,
    prb_c_held,
    prb_c_left,
    prb_c_has_data,
    prb_c_data,
    prb_c_taken,
    queue_count_q
);

  `include "nas_dc_params.vh"

  // Probes accepted and not yet answered: the queue and the one in flight
  localparam int OPEN_MAX = DC_PRBQ_ENTRIES + 1;
  localparam int OPEN_W = 2;
  localparam int QUEUE_CNT_W = 2;
  localparam int HOLD_SLOTS = DC_PROBE_HOLD;
  localparam int HOLD_PTR_W = $clog2(HOLD_SLOTS);

  // ===========================================================================
  // Ports
  // ===========================================================================
  input logic clk;
  input logic rst_n;
  input logic dc_run;
  input logic link_b_valid;
  input logic link_b_ready;
  input logic [DC_LINE_W-1:0] link_b_line;
  input logic link_b_cap;
  input logic tag_lock_valid;
  input logic [DC_LINE_W-1:0] tag_lock_line;
  input logic [DC_LINE_W-1:0] prb_head_line;
  input logic wb_prb_wait;
  input logic mshr_hold_fill;
  input logic [DC_LINE_W-1:0] mshr_hold_line;
  input logic prb_req;
  input logic [DC_LINE_W-1:0] prb_req_line;
  input logic prb_req_cap;
  input logic prb_gnt_s0;
  input logic prb_done_s2;
  input logic [DC_PERM_W-1:0] prb_held_s2;
  input logic [DC_PERM_W-1:0] prb_left_s2;
  input logic prb_dirty_s2;
  input logic prb_c_valid;
  input logic [DC_LINE_W-1:0] prb_c_line;
  input logic [DC_PERM_W-1:0] prb_c_held;
  input logic [DC_PERM_W-1:0] prb_c_left;
  input logic prb_c_has_data;
  input logic [DC_LINE_BITS-1:0] prb_c_data;
  input logic prb_c_taken;
  input logic [QUEUE_CNT_W-1:0] queue_count_q;

  // ===========================================================================
  // Reference state kept by the checker
  // ===========================================================================
  // Probes in arrival order, from B acceptance to the ProbeAck's last beat,
  // and the phase of the oldest one once it has its slot.
  logic [DC_LINE_W-1:0] open_line    [OPEN_MAX];
  logic                 open_cap     [OPEN_MAX];
  logic [   OPEN_W-1:0] open_head;
  logic [   OPEN_W-1:0] open_count;
  logic                 granted;
  logic                 resulted;
  logic                 result_dirty;
  logic                 b_take;

  assign b_take = link_b_valid && link_b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_head    <= '0;
      open_count   <= '0;
      granted      <= 1'b0;
      resulted     <= 1'b0;
      result_dirty <= 1'b0;
    end else begin
      if (b_take) begin
        open_line[(int'(open_head)+int'(open_count))%OPEN_MAX] <= link_b_line;
        open_cap[(int'(open_head)+int'(open_count))%OPEN_MAX]  <= link_b_cap;
      end
      if (prb_c_taken) begin
        open_head <= OPEN_W'((int'(open_head) + 1) % OPEN_MAX);
        granted   <= 1'b0;
        resulted  <= 1'b0;
      end
      open_count <= open_count + OPEN_W'(b_take) - OPEN_W'(prb_c_taken);
      if (prb_gnt_s0) granted <= 1'b1;
      if (prb_done_s2) begin
        resulted     <= 1'b1;
        result_dirty <= prb_dirty_s2;
      end
    end
  end

  // Fills that hold probes, one slot a cycle at most, so the last
  // DC_PROBE_HOLD fills cover every hold that can still run.
  logic   [ DC_LINE_W-1:0] hold_line    [HOLD_SLOTS];
  longint                  hold_time    [HOLD_SLOTS];
  logic                    hold_valid   [HOLD_SLOTS];
  logic   [HOLD_PTR_W-1:0] hold_ptr;
  longint                  now;
  logic                    hold_running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < HOLD_SLOTS; i++) hold_valid[i] <= 1'b0;
      hold_ptr <= '0;
      now      <= 0;
    end else begin
      now <= now + 1;
      if (mshr_hold_fill) begin
        hold_valid[hold_ptr] <= 1'b1;
        hold_line[hold_ptr]  <= mshr_hold_line;
        hold_time[hold_ptr]  <= now;
        hold_ptr             <= hold_ptr + 1'b1;
      end
    end
  end

  always_comb begin
    hold_running = mshr_hold_fill && (mshr_hold_line == prb_req_line);
    for (int i = 0; i < HOLD_SLOTS; i++) begin
      if (hold_valid[i] && (hold_line[i] == prb_req_line) && (now - hold_time[i] < DC_PROBE_HOLD)) begin
        hold_running = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Probe queue
  // ===========================================================================
  a_b_room :
  assert property (@(posedge clk) disable iff (!rst_n) b_take |-> queue_count_q < DC_PRBQ_ENTRIES);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q <= DC_PRBQ_ENTRIES);

  a_b_ready_run :
  assert property (@(posedge clk) disable iff (!rst_n) !dc_run |-> !link_b_ready);

  a_open_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(open_count) <= OPEN_MAX);

  a_head_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prb_req |-> int'(open_count) > int'(granted) &&
                   prb_req_line == open_line[(int'(open_head)+int'(granted))%OPEN_MAX] &&
                   prb_req_cap == open_cap[(int'(open_head)+int'(granted))%OPEN_MAX]);

  a_head_line :
  assert property (@(posedge clk) disable iff (!rst_n) prb_req |-> prb_head_line == prb_req_line);

  // ===========================================================================
  // Waits before the pipe
  // ===========================================================================
  a_req_not_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prb_req |-> !(tag_lock_valid && tag_lock_line == prb_req_line));

  a_req_no_release_wait :
  assert property (@(posedge clk) disable iff (!rst_n) prb_req |-> !wb_prb_wait);

  a_req_no_hold :
  assert property (@(posedge clk) disable iff (!rst_n) prb_req |-> !hold_running);

  a_req_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) prb_req |-> !granted);

  // ===========================================================================
  // Probe in flight
  // ===========================================================================
  a_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) prb_gnt_s0 |-> prb_req);

  a_gnt_asked :
  assert property (@(posedge clk) disable iff (!rst_n) prb_gnt_s0 |-> !granted && open_count != 0);

  a_gnt_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prb_gnt_s0 |-> !(tag_lock_valid && tag_lock_line == open_line[open_head]));

  a_flight_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   granted && !resulted |-> !(tag_lock_valid && tag_lock_line == open_line[open_head]));

  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) prb_done_s2 |-> granted && !resulted);

  a_done_report :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prb_done_s2 |-> (prb_left_s2 != DC_PERM_U) && (prb_held_s2 != 2'd3) &&
                   (!prb_dirty_s2 || prb_held_s2 == DC_PERM_U));

  // ===========================================================================
  // ProbeAck
  // ===========================================================================
  a_ack_one_per_probe :
  assert property (@(posedge clk) disable iff (!rst_n) prb_c_valid |-> resulted);

  a_ack_after_result :
  assert property (@(posedge clk) disable iff (!rst_n) resulted |-> prb_c_valid);

  a_ack_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prb_c_valid |-> open_count != 0 && prb_c_line == open_line[open_head]);

  a_ack_taken_valid :
  assert property (@(posedge clk) disable iff (!rst_n) prb_c_taken |-> prb_c_valid);

  a_ack_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prb_c_valid && !prb_c_taken |=> prb_c_valid &&
                   $stable(
      {prb_c_line, prb_c_held, prb_c_left, prb_c_has_data, prb_c_data}
  ));

  a_ack_data_dirty :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prb_c_valid |-> prb_c_has_data == result_dirty);

  // toN leaves nothing, toS leaves S of S or U and nothing of N
  a_ack_report :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prb_c_valid |-> (open_cap[open_head] == DC_CAP_TON) ?
                   (prb_c_left == DC_PERM_N) :
                   (prb_c_left == ((prb_c_held == DC_PERM_N) ? DC_PERM_N : DC_PERM_S)));

endmodule

bind nas_dc_probe nas_dc_probe_sva u_sva (.*);
