// =============================================================================
// nas_dc_mshr_pick.v : round-robin MSHR pick held until taken
// =============================================================================

module nas_dc_mshr_pick (
    clk,
    rst_n,
    want,
    take,
    pick_valid,
    pick_id
);

  `include "nas_dc_params.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;
  input wire [DC_MSHRS-1:0] want;
  input wire take;
  output wire pick_valid;
  output wire [DC_MSHR_W-1:0] pick_id;

  // ===========================================================================
  // Round-robin choice
  // ===========================================================================
  // The search starts at the pointer and wraps, so it takes the lowest wanting
  // entry at or above the pointer, else the lowest wanting entry.
  reg [DC_MSHR_W-1:0] pointer_q;
  reg [DC_MSHR_W-1:0] next_id;
  reg                 wrap_found;
  reg [DC_MSHR_W-1:0] wrap_id;

  always @(*) begin : p_next
    integer i;
    wrap_found = 1'b0;
    wrap_id    = {DC_MSHR_W{1'b0}};
    next_id    = {DC_MSHR_W{1'b0}};
    for (i = DC_MSHRS - 1; i >= 0; i = i - 1) begin
      if (want[i]) begin
        next_id = i[DC_MSHR_W-1:0];
        if (i[DC_MSHR_W-1:0] >= pointer_q) begin
          wrap_found = 1'b1;
          wrap_id    = i[DC_MSHR_W-1:0];
        end
      end
    end
    if (wrap_found) next_id = wrap_id;
  end

  // ===========================================================================
  // Held pick
  // ===========================================================================
  // Once shown, a pick stays until it is taken, because the channel must
  // keep valid and its payload steady.
  reg                 held_q;
  reg [DC_MSHR_W-1:0] held_id_q;

  assign pick_valid = held_q || (|want);
  assign pick_id    = held_q ? held_id_q : next_id;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q    <= 1'b0;
      held_id_q <= {DC_MSHR_W{1'b0}};
      pointer_q <= {DC_MSHR_W{1'b0}};
    end else begin
      held_q    <= pick_valid && !take;
      held_id_q <= pick_id;
      if (pick_valid && take) begin
        pointer_q <= pick_id + 1'b1;
      end
    end
  end

endmodule
