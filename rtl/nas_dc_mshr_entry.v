// =============================================================================
// nas_dc_mshr_entry.v : one miss status holding register
// =============================================================================

module nas_dc_mshr_entry (
    clk,
    rst_n,
    alloc_we,
    alloc_line,
    alloc_grow,
    alloc_way,
    alloc_hold,
    alloc_victim,
    alloc_victim_tag,
    alloc_wb,
    evict_gnt,
    evict_done,
    acquire_take,
    beat_take,
    beat_last,
    grant_unique,
    grant_sink,
    grant_data,
    fill_gnt,
    fill_done,
    upgrade_lost,
    ack_take,
    busy,
    line,
    grow,
    way,
    hold,
    victim_tag,
    wb,
    granted_unique,
    sink,
    wtag,
    needs_data,
    leaving,
    evict_req,
    acquire_req,
    grant_wait,
    fill_req,
    fill_wait,
    ack_req
);

  `include "nas_dc_params.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;

  // allocation
  input wire alloc_we;
  input wire [DC_LINE_W-1:0] alloc_line;
  input wire [DC_GROW_W-1:0] alloc_grow;
  input wire [DC_WAY_W-1:0] alloc_way;
  input wire alloc_hold;
  input wire alloc_victim;
  input wire [DC_TAG_W-1:0] alloc_victim_tag;
  input wire [DC_WB_W-1:0] alloc_wb;

  // events naming this entry
  input wire evict_gnt;
  input wire evict_done;
  input wire acquire_take;
  input wire beat_take;
  input wire beat_last;
  input wire grant_unique;
  input wire [DC_SINK_W-1:0] grant_sink;
  input wire grant_data;
  input wire fill_gnt;
  input wire fill_done;
  input wire upgrade_lost;
  input wire ack_take;

  // fields
  output wire busy;
  output wire [DC_LINE_W-1:0] line;
  output wire [DC_GROW_W-1:0] grow;
  output wire [DC_WAY_W-1:0] way;
  output wire hold;
  output wire [DC_TAG_W-1:0] victim_tag;
  output wire [DC_WB_W-1:0] wb;
  output wire granted_unique;
  output wire [DC_SINK_W-1:0] sink;
  output wire wtag;
  output wire needs_data;

  // phase flags
  output wire leaving;
  output wire evict_req;
  output wire acquire_req;
  output wire grant_wait;
  output wire fill_req;
  output wire fill_wait;
  output wire ack_req;

  // ===========================================================================
  // Phases
  // ===========================================================================
  localparam PHASE_W = 3;
  localparam [PHASE_W-1:0] PH_IDLE = 3'd0;
  localparam [PHASE_W-1:0] PH_EVICT = 3'd1;
  localparam [PHASE_W-1:0] PH_EVICT_WAIT = 3'd2;
  localparam [PHASE_W-1:0] PH_ACQUIRE = 3'd3;
  localparam [PHASE_W-1:0] PH_GRANT = 3'd4;
  localparam [PHASE_W-1:0] PH_FILL = 3'd5;
  localparam [PHASE_W-1:0] PH_FILL_WAIT = 3'd6;
  localparam [PHASE_W-1:0] PH_ACK = 3'd7;

  reg [PHASE_W-1:0] phase_q;
  reg [PHASE_W-1:0] phase_next;

  always @(*) begin
    phase_next = phase_q;
    case (phase_q)
      PH_IDLE: begin
        if (alloc_we) begin
          phase_next = alloc_victim ? PH_EVICT : PH_ACQUIRE;
        end
      end
      PH_EVICT: begin
        if (evict_gnt) phase_next = PH_EVICT_WAIT;
      end
      PH_EVICT_WAIT: begin
        if (evict_done) phase_next = PH_ACQUIRE;
      end
      PH_ACQUIRE: begin
        if (acquire_take) phase_next = PH_GRANT;
      end
      PH_GRANT: begin
        if (beat_take && beat_last) phase_next = PH_FILL;
      end
      PH_FILL: begin
        if (fill_gnt) phase_next = PH_FILL_WAIT;
      end
      PH_FILL_WAIT: begin
        if (fill_done) phase_next = PH_ACK;
      end
      default: begin
        if (ack_take) phase_next = PH_IDLE;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
    end else begin
      phase_q <= phase_next;
    end
  end

  // Registered copies of three phase decodes. The idle copy enables the
  // field loads, so their hundred-odd flops do not load the busy net that the
  // matchers and the allocator read. The eviction and fill requests start the
  // slot picks, whose chosen fields feed the S-pipe's locked-line check.
  reg idle_q;
  reg evict_req_q;
  reg fill_req_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q      <= 1'b1;
      evict_req_q <= 1'b0;
      fill_req_q  <= 1'b0;
    end else begin
      idle_q      <= (phase_next == PH_IDLE);
      evict_req_q <= (phase_next == PH_EVICT);
      fill_req_q  <= (phase_next == PH_FILL);
    end
  end

  assign busy        = (phase_q != PH_IDLE);
  assign leaving     = (phase_q == PH_EVICT) || (phase_q == PH_EVICT_WAIT);
  assign evict_req   = evict_req_q;
  assign acquire_req = (phase_q == PH_ACQUIRE);
  assign grant_wait  = (phase_q == PH_GRANT);
  assign fill_req    = fill_req_q;
  assign fill_wait   = (phase_q == PH_FILL_WAIT);
  assign ack_req     = (phase_q == PH_ACK);

  // ===========================================================================
  // Request fields
  // ===========================================================================
  reg [DC_LINE_W-1:0] line_q;
  reg [DC_GROW_W-1:0] grow_q;
  reg [ DC_WAY_W-1:0] way_q;
  reg                 hold_q;
  reg [ DC_TAG_W-1:0] victim_tag_q;
  reg [  DC_WB_W-1:0] wb_q;

  // The fields follow the allocation inputs while the entry is idle, so the
  // allocation enable drives only the phase. No reader looks at an idle entry.
  always @(posedge clk) begin
    if (idle_q) begin
      line_q       <= alloc_line;
      grow_q       <= alloc_grow;
      way_q        <= alloc_way;
      hold_q       <= alloc_hold;
      victim_tag_q <= alloc_victim_tag;
      wb_q         <= alloc_wb;
    end
  end

  assign line       = line_q;
  assign grow       = grow_q;
  assign way        = way_q;
  assign hold       = hold_q;
  assign victim_tag = victim_tag_q;
  assign wb         = wb_q;

  // ===========================================================================
  // Grant fields
  // ===========================================================================
  reg                 unique_q;
  reg [DC_SINK_W-1:0] sink_q;
  reg                 wtag_q;

  always @(posedge clk) begin
    if (beat_take) begin
      unique_q <= grant_unique;
      sink_q   <= grant_sink;
      wtag_q   <= grant_data;
    end
  end

  assign granted_unique = unique_q;
  assign sink           = sink_q;
  assign wtag           = wtag_q;

  // ===========================================================================
  // S copy lost to a probe
  // ===========================================================================
  reg needs_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      needs_data_q <= 1'b0;
    end else if (idle_q) begin
      needs_data_q <= 1'b0;
    end else if (upgrade_lost) begin
      needs_data_q <= 1'b1;
    end
  end

  assign needs_data = needs_data_q;

endmodule
