// =============================================================================
// nas_dc_stpipe_slot.v : internal operation slot arbiter of the drain pipe
// =============================================================================

module nas_dc_stpipe_slot (
    clk,
    rst_n,
    ready_q,
    drain_s1,
    fill_s1,
    wq_line_busy,
    op_line,
    op_pending,
    op_pending_next,
    tag_lock_valid,
    tag_lock_line,
    ldp0_locked_l1,
    ldp0_locked_l2,
    ldp0_locked_line_l1,
    ldp0_locked_line_l2,
    prb_req,
    prb_req_line,
    mshr_ev_req,
    mshr_ev_line,
    mshr_fl_req,
    prb_gnt_s0,
    mshr_ev_gnt_s0,
    mshr_fl_gnt_s0,
    op_drop
);

  `include "nas_dc_params.vh"

  // operation one-hot positions, in round-robin order
  localparam OPS = 3;
  localparam OP_FILL = 0;
  localparam OP_EVICT = 1;
  localparam OP_PROBE = 2;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;

  // pipe state
  input wire ready_q;
  input wire drain_s1;
  input wire fill_s1;
  input wire wq_line_busy;
  output wire [DC_LINE_W-1:0] op_line;
  output wire op_pending;
  output wire op_pending_next;

  // lock and locked loads
  input wire tag_lock_valid;
  input wire [DC_LINE_W-1:0] tag_lock_line;
  input wire ldp0_locked_l1;
  input wire ldp0_locked_l2;
  input wire [DC_LINE_W-1:0] ldp0_locked_line_l1;
  input wire [DC_LINE_W-1:0] ldp0_locked_line_l2;

  // requests and grants
  input wire prb_req;
  input wire [DC_LINE_W-1:0] prb_req_line;
  input wire mshr_ev_req;
  input wire [DC_LINE_W-1:0] mshr_ev_line;
  input wire mshr_fl_req;
  output wire prb_gnt_s0;
  output wire mshr_ev_gnt_s0;
  output wire mshr_fl_gnt_s0;
  output wire op_drop;

  // ===========================================================================
  // Pending operation
  // ===========================================================================
  reg  [OPS-1:0] pend_q;
  reg  [OPS-1:0] turn_q;

  wire [OPS-1:0] request;

  assign request[OP_FILL] = mshr_fl_req;
  assign request[OP_EVICT] = mshr_ev_req;
  assign request[OP_PROBE] = prb_req;

  assign op_pending = |pend_q;
  assign op_line = pend_q[OP_PROBE] ? prb_req_line : mshr_ev_line;

  // ===========================================================================
  // Slot and the locked-line check
  // ===========================================================================
  // A probe or eviction of a line that is locked, or that a locked load has
  // in L1 or L2, gives up its pending place so that ready rises and the
  // unlocking drain can pass. The requester asks again.
  wire line_locked = (tag_lock_valid & (tag_lock_line == op_line)) |
      (ldp0_locked_l1 & (ldp0_locked_line_l1 == op_line)) |
      (ldp0_locked_l2 & (ldp0_locked_line_l2 == op_line));

  wire line_slot = (pend_q[OP_PROBE] | pend_q[OP_EVICT]) & ~ready_q & ~drain_s1 & ~wq_line_busy;
  wire line_go = line_slot & ~line_locked;
  wire withdrawn = |(pend_q & ~request);

  assign mshr_fl_gnt_s0 = pend_q[OP_FILL] & mshr_fl_req & ~ready_q;
  assign mshr_ev_gnt_s0 = pend_q[OP_EVICT] & mshr_ev_req & line_go;
  assign prb_gnt_s0     = pend_q[OP_PROBE] & prb_req & line_go;

  wire issue = mshr_fl_gnt_s0 | mshr_ev_gnt_s0 | prb_gnt_s0;
  assign op_drop = (line_slot & line_locked) | withdrawn;

  // ===========================================================================
  // Round-robin take
  // ===========================================================================
  // No operation is taken in the S1 of a fill, so that drains get a cycle of
  // ready between two back-to-back fills.
  wire           take_ok = ~op_pending & ~fill_s1;
  wire [OPS-1:0] from_turn = request & ~(turn_q -{{(OPS - 1) {1'b0}}, 1'b1});
  wire [OPS-1:0] pick_pool = (|from_turn) ? from_turn : request;
  wire [OPS-1:0] pick = pick_pool & (~pick_pool + {{(OPS - 1) {1'b0}}, 1'b1});

  wire           take = take_ok & (|request);

  assign op_pending_next = take | (op_pending & ~issue & ~op_drop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= {OPS{1'b0}};
      turn_q <= {{(OPS - 1) {1'b0}}, 1'b1};
    end else begin
      if (take) begin
        pend_q <= pick;
        turn_q <= {pick[OPS-2:0], pick[OPS-1]};
      end else if (issue | op_drop) begin
        pend_q <= {OPS{1'b0}};
      end
    end
  end

endmodule
