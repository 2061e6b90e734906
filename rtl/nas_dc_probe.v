// =============================================================================
// nas_dc_probe.v : probe queue, probe waits and ProbeAck
// =============================================================================

module nas_dc_probe (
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
    stp_line_data_s2,
    prb_c_valid,
    prb_c_line,
    prb_c_held,
    prb_c_left,
    prb_c_has_data,
    prb_c_data,
    prb_c_taken
);

  `include "nas_dc_params.vh"

  // ===========================================================================
  // Local sizes and states
  // ===========================================================================
  localparam QUEUE_PTR_W = 1;
  localparam QUEUE_CNT_W = 2;
  localparam HOLD_ENTRIES = DC_MSHRS;
  localparam HOLD_IDX_W = DC_MSHR_W;
  localparam [DC_HOLD_CNT_W-1:0] HOLD_LOAD = DC_PROBE_HOLD - 1;
  localparam [QUEUE_CNT_W-1:0] QUEUE_FULL = DC_PRBQ_ENTRIES;

  localparam FLIGHT_W = 2;
  localparam [FLIGHT_W-1:0] FLIGHT_IDLE = 2'd0;
  localparam [FLIGHT_W-1:0] FLIGHT_PIPE = 2'd1;
  localparam [FLIGHT_W-1:0] FLIGHT_ACK = 2'd2;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;
  input wire dc_run;

  // channel B
  input wire link_b_valid;
  output wire link_b_ready;
  input wire [DC_LINE_W-1:0] link_b_line;
  input wire link_b_cap;

  // lock and writeback buffer
  input wire tag_lock_valid;
  input wire [DC_LINE_W-1:0] tag_lock_line;
  output wire [DC_LINE_W-1:0] prb_head_line;
  input wire wb_prb_wait;

  // fills that hold probes
  input wire mshr_hold_fill;
  input wire [DC_LINE_W-1:0] mshr_hold_line;

  // pipe slot
  output wire prb_req;
  output wire [DC_LINE_W-1:0] prb_req_line;
  output wire prb_req_cap;
  input wire prb_gnt_s0;

  // pipe result
  input wire prb_done_s2;
  input wire [DC_PERM_W-1:0] prb_held_s2;
  input wire [DC_PERM_W-1:0] prb_left_s2;
  input wire prb_dirty_s2;
  input wire [DC_LINE_BITS-1:0] stp_line_data_s2;

  // ProbeAck to the C arbiter
  output wire prb_c_valid;
  output wire [DC_LINE_W-1:0] prb_c_line;
  output wire [DC_PERM_W-1:0] prb_c_held;
  output wire [DC_PERM_W-1:0] prb_c_left;
  output wire prb_c_has_data;
  output wire [DC_LINE_BITS-1:0] prb_c_data;
  input wire prb_c_taken;

  // ===========================================================================
  // Probe queue
  // ===========================================================================
  reg  [  DC_LINE_W-1:0] queue_line_q   [0:DC_PRBQ_ENTRIES-1];
  reg                    queue_cap_q    [0:DC_PRBQ_ENTRIES-1];
  reg  [QUEUE_PTR_W-1:0] queue_head_q;
  reg  [QUEUE_PTR_W-1:0] queue_tail_q;
  reg  [QUEUE_CNT_W-1:0] queue_count_q;

  reg  [   FLIGHT_W-1:0] flight_state_q;

  wire                   queue_push;
  wire                   queue_pop;
  wire                   head_valid;
  wire                   head_ask;
  wire [  DC_LINE_W-1:0] head_line;

  assign link_b_ready  = dc_run & (queue_count_q != QUEUE_FULL);
  assign queue_push    = link_b_valid & link_b_ready;
  assign head_valid    = queue_count_q != {QUEUE_CNT_W{1'b0}};
  assign head_line     = queue_line_q[queue_head_q];
  assign prb_head_line = head_line;

  // The head may take the pipe only when the previous probe has left on C.
  assign head_ask      = head_valid & (flight_state_q == FLIGHT_IDLE);
  assign queue_pop     = head_ask & prb_gnt_s0;

  always @(posedge clk) begin
    if (queue_push) begin
      queue_line_q[queue_tail_q] <= link_b_line;
      queue_cap_q[queue_tail_q]  <= link_b_cap;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q  <= {QUEUE_PTR_W{1'b0}};
      queue_tail_q  <= {QUEUE_PTR_W{1'b0}};
      queue_count_q <= {QUEUE_CNT_W{1'b0}};
    end else begin
      if (queue_push) begin
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (queue_pop) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      if (queue_push & ~queue_pop) begin
        queue_count_q <= queue_count_q + 1'b1;
      end else if (~queue_push & queue_pop) begin
        queue_count_q <= queue_count_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Hold table
  // ===========================================================================
  // A hold that arrives with every entry still counting takes the entry at the
  // overflow pointer. The remaining time of the entry it replaces moves to a
  // hold of all lines, so no probe of that line goes early.
  reg [    DC_LINE_W-1:0] hold_line_q [0:HOLD_ENTRIES-1];
  reg [DC_HOLD_CNT_W-1:0] hold_count_q[0:HOLD_ENTRIES-1];
  reg [DC_HOLD_CNT_W-1:0] hold_all_q;
  reg [   HOLD_IDX_W-1:0] hold_over_q;

  reg [ HOLD_ENTRIES-1:0] hold_live;
  reg [ HOLD_ENTRIES-1:0] hold_same;
  reg [ HOLD_ENTRIES-1:0] hold_head;
  reg                     same_found;
  reg [   HOLD_IDX_W-1:0] same_idx;
  reg                     free_found;
  reg [   HOLD_IDX_W-1:0] free_idx;

  always @(*) begin : p_hold_match
    integer i;
    for (i = 0; i < HOLD_ENTRIES; i = i + 1) begin
      hold_live[i] = hold_count_q[i] != {DC_HOLD_CNT_W{1'b0}};
      hold_same[i] = hold_live[i] & (hold_line_q[i] == mshr_hold_line);
      hold_head[i] = hold_live[i] & (hold_line_q[i] == head_line);
    end
  end

  always @(*) begin : p_hold_pick
    integer i;
    same_found = 1'b0;
    same_idx   = {HOLD_IDX_W{1'b0}};
    free_found = 1'b0;
    free_idx   = {HOLD_IDX_W{1'b0}};
    for (i = HOLD_ENTRIES - 1; i >= 0; i = i - 1) begin
      if (hold_same[i]) begin
        same_found = 1'b1;
        same_idx   = i[HOLD_IDX_W-1:0];
      end
      if (!hold_live[i]) begin
        free_found = 1'b1;
        free_idx   = i[HOLD_IDX_W-1:0];
      end
    end
  end

  wire                     hold_over;
  wire [   HOLD_IDX_W-1:0] hold_idx;
  wire [DC_HOLD_CNT_W-1:0] over_left;
  wire                     all_live;
  wire [DC_HOLD_CNT_W-1:0] all_next;

  assign hold_over = mshr_hold_fill & ~same_found & ~free_found;
  assign hold_idx  = same_found ? same_idx : free_found ? free_idx : hold_over_q;
  assign over_left = hold_count_q[hold_over_q] - 1'b1;
  assign all_live  = hold_all_q != {DC_HOLD_CNT_W{1'b0}};
  assign all_next  = all_live ? hold_all_q - 1'b1 : {DC_HOLD_CNT_W{1'b0}};

  always @(posedge clk) begin
    if (mshr_hold_fill) begin
      hold_line_q[hold_idx] <= mshr_hold_line;
    end
  end

  always @(posedge clk or negedge rst_n) begin : p_hold_count
    integer i;
    if (!rst_n) begin
      for (i = 0; i < HOLD_ENTRIES; i = i + 1) begin
        hold_count_q[i] <= {DC_HOLD_CNT_W{1'b0}};
      end
      hold_all_q  <= {DC_HOLD_CNT_W{1'b0}};
      hold_over_q <= {HOLD_IDX_W{1'b0}};
    end else begin
      for (i = 0; i < HOLD_ENTRIES; i = i + 1) begin
        if (mshr_hold_fill && (hold_idx == i[HOLD_IDX_W-1:0])) begin
          hold_count_q[i] <= HOLD_LOAD;
        end else if (hold_live[i]) begin
          hold_count_q[i] <= hold_count_q[i] - 1'b1;
        end
      end
      if (hold_over && (over_left > all_next)) begin
        hold_all_q <= over_left;
      end else begin
        hold_all_q <= all_next;
      end
      if (hold_over) begin
        hold_over_q <= hold_over_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Head waits and slot request
  // ===========================================================================
  // A fill of the head line in this cycle holds it before the table has it.
  wire head_locked;
  wire head_held;
  wire head_wait;

  assign head_locked  = tag_lock_valid & (tag_lock_line == head_line);
  assign head_held    = (|hold_head) | all_live | (mshr_hold_fill & (mshr_hold_line == head_line));
  assign head_wait    = head_locked | wb_prb_wait | head_held;

  assign prb_req      = head_ask & ~head_wait;
  assign prb_req_line = head_line;
  assign prb_req_cap  = queue_cap_q[queue_head_q];

  // ===========================================================================
  // Probe in flight and ProbeAck
  // ===========================================================================
  reg  [   DC_LINE_W-1:0] flight_line_q;
  reg  [   DC_PERM_W-1:0] ack_held_q;
  reg  [   DC_PERM_W-1:0] ack_left_q;
  reg                     ack_data_q;
  reg  [DC_LINE_BITS-1:0] ack_line_data_q;

  wire                    flight_done;
  wire                    flight_sent;

  assign flight_done = prb_done_s2 & (flight_state_q == FLIGHT_PIPE);
  assign flight_sent = prb_c_taken & (flight_state_q == FLIGHT_ACK);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_state_q <= FLIGHT_IDLE;
    end else begin
      case (flight_state_q)
        FLIGHT_IDLE: if (queue_pop) flight_state_q <= FLIGHT_PIPE;
        FLIGHT_PIPE: if (flight_done) flight_state_q <= FLIGHT_ACK;
        FLIGHT_ACK:  if (flight_sent) flight_state_q <= FLIGHT_IDLE;
        default:     flight_state_q <= FLIGHT_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (queue_pop) begin
      flight_line_q <= head_line;
    end
    if (flight_done) begin
      ack_held_q <= prb_held_s2;
      ack_left_q <= prb_left_s2;
      ack_data_q <= prb_dirty_s2;
    end
    if (flight_done & prb_dirty_s2) begin
      ack_line_data_q <= stp_line_data_s2;
    end
  end

  assign prb_c_valid    = flight_state_q == FLIGHT_ACK;
  assign prb_c_line     = flight_line_q;
  assign prb_c_held     = ack_held_q;
  assign prb_c_left     = ack_left_q;
  assign prb_c_has_data = ack_data_q;
  assign prb_c_data     = ack_line_data_q;

endmodule
