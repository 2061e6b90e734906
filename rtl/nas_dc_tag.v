// =============================================================================
// nas_dc_tag.v : tag copies, line state, pseudo-LRU and lock
// =============================================================================

module nas_dc_tag (
    clk,
    rst_n,
    ldp_valid_l0,
    ldp_set_l0,
    stp_rd_s0,
    stp_set_s0,
    stp_tag_wr_s1,
    stp_tag_set_s1,
    stp_tag_way_s1,
    stp_tag_tag_s1,
    tag_wr_busy,
    tag_tags_l1,
    tag_tags_s1,
    tag_valid_l1,
    tag_unique_l1,
    tag_dirty_l1,
    tag_plru_l1,
    tag_valid_s1,
    tag_unique_s1,
    tag_dirty_s1,
    tag_plru_s1,
    stp_st_we_s1,
    stp_st_set_s1,
    stp_st_way_s1,
    stp_st_valid_s1,
    stp_st_unique_s1,
    stp_st_line_s1,
    l1inv_valid,
    l1inv_line,
    stp_dirty_we_s1,
    stp_dirty_set_s1,
    stp_dirty_way_s1,
    ldp_touch_l1,
    ldp_touch_set_l1,
    ldp_touch_way_l1,
    stp_touch_s1,
    stp_touch_set_s1,
    stp_touch_way_s1,
    ldp0_lock_set_l2,
    ldp0_lock_set_set_l2,
    ldp0_lock_set_way_l2,
    ldp0_lock_set_line_l2,
    stp_unlock_s1,
    tag_lock_valid,
    tag_lock_set,
    tag_lock_way,
    tag_lock_line
);

  `include "nas_dc_params.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;

  // load port reads
  input wire [DC_LD_PORTS-1:0] ldp_valid_l0;
  input wire [DC_LD_PORTS*DC_SET_W-1:0] ldp_set_l0;

  // S-pipe read and tag write
  input wire stp_rd_s0;
  input wire [DC_SET_W-1:0] stp_set_s0;
  input wire stp_tag_wr_s1;
  input wire [DC_SET_W-1:0] stp_tag_set_s1;
  input wire [DC_WAY_W-1:0] stp_tag_way_s1;
  input wire [DC_TAG_W-1:0] stp_tag_tag_s1;
  output wire tag_wr_busy;

  // tags and state of the load ports' sets
  output wire [DC_LD_PORTS*DC_WAYS*DC_TAG_W-1:0] tag_tags_l1;
  output wire [DC_LD_PORTS*DC_WAYS-1:0] tag_valid_l1;
  output wire [DC_LD_PORTS*DC_WAYS-1:0] tag_unique_l1;
  output wire [DC_LD_PORTS*DC_WAYS-1:0] tag_dirty_l1;
  output wire [DC_LD_PORTS*DC_PLRU_W-1:0] tag_plru_l1;

  // tags and state of the S-pipe set
  output wire [DC_WAYS*DC_TAG_W-1:0] tag_tags_s1;
  output wire [DC_WAYS-1:0] tag_valid_s1;
  output wire [DC_WAYS-1:0] tag_unique_s1;
  output wire [DC_WAYS-1:0] tag_dirty_s1;
  output wire [DC_PLRU_W-1:0] tag_plru_s1;

  // state write and invalidation
  input wire stp_st_we_s1;
  input wire [DC_SET_W-1:0] stp_st_set_s1;
  input wire [DC_WAY_W-1:0] stp_st_way_s1;
  input wire stp_st_valid_s1;
  input wire stp_st_unique_s1;
  input wire [DC_LINE_W-1:0] stp_st_line_s1;
  output wire l1inv_valid;
  output wire [DC_LINE_W-1:0] l1inv_line;

  // dirty set by a drain hit
  input wire stp_dirty_we_s1;
  input wire [DC_SET_W-1:0] stp_dirty_set_s1;
  input wire [DC_WAY_W-1:0] stp_dirty_way_s1;

  // PLRU touches
  input wire [DC_LD_PORTS-1:0] ldp_touch_l1;
  input wire [DC_LD_PORTS*DC_SET_W-1:0] ldp_touch_set_l1;
  input wire [DC_LD_PORTS*DC_WAY_W-1:0] ldp_touch_way_l1;
  input wire stp_touch_s1;
  input wire [DC_SET_W-1:0] stp_touch_set_s1;
  input wire [DC_WAY_W-1:0] stp_touch_way_s1;

  // lock
  input wire ldp0_lock_set_l2;
  input wire [DC_SET_W-1:0] ldp0_lock_set_set_l2;
  input wire [DC_WAY_W-1:0] ldp0_lock_set_way_l2;
  input wire [DC_LINE_W-1:0] ldp0_lock_set_line_l2;
  input wire stp_unlock_s1;
  output wire tag_lock_valid;
  output wire [DC_SET_W-1:0] tag_lock_set;
  output wire [DC_WAY_W-1:0] tag_lock_way;
  output wire [DC_LINE_W-1:0] tag_lock_line;

  localparam STP_COPY = 2;
  localparam LINES = DC_SETS * DC_WAYS;
  localparam PLRU_BITS = DC_SETS * DC_PLRU_W;
  localparam SLOT_SEL_W = 2;
  localparam SLOT_PAD_W = DC_TAG_SLOT_W - DC_TAG_W;

  // ===========================================================================
  // Set registers of the readers
  // ===========================================================================
  // Each reader's set is decoded before the flop, so the state reads below
  // are a plain AND-OR over the sets, with no index decode after the clock.
  localparam [DC_SETS-1:0] FIRST_SET = {{(DC_SETS - 1) {1'b0}}, 1'b1};

  reg [DC_LD_PORTS*DC_SETS-1:0] ldp_set_sel_l1_q;
  reg [            DC_SETS-1:0] stp_set_sel_s1_q;

  genvar port;
  generate
    for (port = 0; port < DC_LD_PORTS; port = port + 1) begin : g_set_l1
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ldp_set_sel_l1_q[port*DC_SETS+:DC_SETS] <= FIRST_SET;
        end else if (ldp_valid_l0[port]) begin
          ldp_set_sel_l1_q[port*DC_SETS+:DC_SETS] <= FIRST_SET << ldp_set_l0[port*DC_SET_W+:DC_SET_W];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stp_set_sel_s1_q <= FIRST_SET;
    end else if (stp_rd_s0) begin
      stp_set_sel_s1_q <= FIRST_SET << stp_set_s0;
    end
  end

  // ===========================================================================
  // Tag macros
  // ===========================================================================
  // Copies 0 and 1 serve the load ports and copy 2 the S-pipe. A macro row
  // holds four ways. The macros have no write mask, so the S-pipe reads the
  // row from copy 2 in S0 and the new tag is merged into it here in S1.
  wire [DC_TAG_COPIES*DC_TAG_RAM_BITS-1:0] rdata_lo;
  wire [DC_TAG_COPIES*DC_TAG_RAM_BITS-1:0] rdata_hi;
  wire [                DC_TAG_COPIES-1:0] read_en;
  wire [       DC_TAG_COPIES*DC_SET_W-1:0] read_set;

  assign read_en  = {stp_rd_s0, ldp_valid_l0};
  assign read_set = {stp_set_s0, ldp_set_l0};

  // read-merge of the written row
  wire [DC_TAG_RAM_BITS-1:0] merge_old;
  wire [DC_TAG_RAM_BITS-1:0] merge_row;
  wire [DC_WAYS_PER_RAM-1:0] unused_merge_pad;

  assign merge_old = stp_tag_way_s1[DC_WAY_W-1] ?
      rdata_hi[STP_COPY*DC_TAG_RAM_BITS+:DC_TAG_RAM_BITS] :
      rdata_lo[STP_COPY*DC_TAG_RAM_BITS+:DC_TAG_RAM_BITS];

  genvar slot;
  generate
    for (slot = 0; slot < DC_WAYS_PER_RAM; slot = slot + 1) begin : g_merge
      localparam [SLOT_SEL_W-1:0] SLOT_ID = slot;

      wire hit_slot;

      assign hit_slot = stp_tag_way_s1[SLOT_SEL_W-1:0] == SLOT_ID;
      assign merge_row[slot*DC_TAG_SLOT_W+:DC_TAG_SLOT_W] = {
        {SLOT_PAD_W{1'b0}}, hit_slot ? stp_tag_tag_s1 : merge_old[slot*DC_TAG_SLOT_W+:DC_TAG_W]
      };
      assign unused_merge_pad[slot] = ^merge_old[slot*DC_TAG_SLOT_W+DC_TAG_W+:SLOT_PAD_W];
    end
  endgenerate

  // the write takes every copy of the addressed half
  wire write_lo;
  wire write_hi;

  assign write_lo = stp_tag_wr_s1 && !stp_tag_way_s1[DC_WAY_W-1];
  assign write_hi = stp_tag_wr_s1 && stp_tag_way_s1[DC_WAY_W-1];

  // The read set goes to the macro through the write mux only, because the
  // load address arrives late in L0.
  genvar copy;
  generate
    for (copy = 0; copy < DC_TAG_COPIES; copy = copy + 1) begin : g_copy
      wire [DC_SET_W-1:0] addr;
      wire                read_ce;

      assign addr    = stp_tag_wr_s1 ? stp_tag_set_s1 : read_set[copy*DC_SET_W+:DC_SET_W];
      assign read_ce = read_en[copy] && !stp_tag_wr_s1;

      nas_dc_tag_ram u_lo (
          .clk  (clk),
          .ce   (write_lo || read_ce),
          .we   (write_lo),
          .addr (addr),
          .wdata(merge_row),
          .rdata(rdata_lo[copy*DC_TAG_RAM_BITS+:DC_TAG_RAM_BITS])
      );

      nas_dc_tag_ram u_hi (
          .clk  (clk),
          .ce   (write_hi || read_ce),
          .we   (write_hi),
          .addr (addr),
          .wdata(merge_row),
          .rdata(rdata_hi[copy*DC_TAG_RAM_BITS+:DC_TAG_RAM_BITS])
      );
    end
  endgenerate

  assign tag_wr_busy = stp_tag_wr_s1;

  // ---------------------------------------------------------------------------
  // Tags out of the slots
  // ---------------------------------------------------------------------------
  wire [DC_TAG_COPIES*DC_WAYS*DC_TAG_W-1:0] copy_tags;
  wire [         DC_TAG_COPIES*DC_WAYS-1:0] unused_slot_pad;

  genvar way;
  generate
    for (copy = 0; copy < DC_TAG_COPIES; copy = copy + 1) begin : g_tags
      for (way = 0; way < DC_WAYS; way = way + 1) begin : g_way
        localparam SLOT = way % DC_WAYS_PER_RAM;
        localparam BIT = copy * DC_TAG_RAM_BITS + SLOT * DC_TAG_SLOT_W;

        wire [DC_TAG_SLOT_W-1:0] slot_bits;

        if (way < DC_WAYS_PER_RAM) begin : g_lo
          assign slot_bits = rdata_lo[BIT+:DC_TAG_SLOT_W];
        end else begin : g_hi
          assign slot_bits = rdata_hi[BIT+:DC_TAG_SLOT_W];
        end

        assign copy_tags[(copy*DC_WAYS+way)*DC_TAG_W+:DC_TAG_W] = slot_bits[DC_TAG_W-1:0];
        assign unused_slot_pad[copy*DC_WAYS+way] = ^slot_bits[DC_TAG_SLOT_W-1:DC_TAG_W];
      end
    end
  endgenerate

  assign tag_tags_l1 = copy_tags[0+:DC_LD_PORTS*DC_WAYS*DC_TAG_W];
  assign tag_tags_s1 = copy_tags[STP_COPY*DC_WAYS*DC_TAG_W+:DC_WAYS*DC_TAG_W];

  // ===========================================================================
  // Line state
  // ===========================================================================
  // One bit per line at index {set, way}. A state write clears dirty, and a
  // drain hit sets it.
  reg  [LINES-1:0] valid_q;
  reg  [LINES-1:0] unique_q;
  reg  [LINES-1:0] dirty_q;

  wire [LINES-1:0] st_sel;
  wire [LINES-1:0] dirty_sel;

  assign st_sel = {{(LINES - 1) {1'b0}}, stp_st_we_s1} << {stp_st_set_s1, stp_st_way_s1};
  assign dirty_sel = {{(LINES - 1) {1'b0}}, stp_dirty_we_s1} << {stp_dirty_set_s1, stp_dirty_way_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= {LINES{1'b0}};
      unique_q <= {LINES{1'b0}};
      dirty_q  <= {LINES{1'b0}};
    end else begin
      valid_q  <= (valid_q & ~st_sel) | (st_sel & {LINES{stp_st_valid_s1}});
      unique_q <= (unique_q & ~st_sel) | (st_sel & {LINES{stp_st_unique_s1}});
      dirty_q  <= (dirty_q | dirty_sel) & ~st_sel;
    end
  end

  // ---------------------------------------------------------------------------
  // Invalidation port
  // ---------------------------------------------------------------------------
  // The way comes from the S-pipe tag compare, so it selects last.
  wire [DC_WAYS-1:0] st_set_valid;

  assign st_set_valid = valid_q[stp_st_set_s1*DC_WAYS+:DC_WAYS];
  assign l1inv_valid  = stp_st_we_s1 && st_set_valid[stp_st_way_s1] && !stp_st_valid_s1;
  assign l1inv_line   = stp_st_line_s1;

  // ===========================================================================
  // Pseudo-LRU
  // ===========================================================================
  // Seven tree nodes per set in heap order: node n has the lower ways under
  // child 2n+1 and the upper ways under child 2n+2. A node bit points at the
  // side of the next victim (0 lower, 1 upper). A touch points every node on
  // the way's path away from that way. Touches of one set in one cycle apply
  // in the order port 0, port 1, S-pipe.
  function [DC_PLRU_W-1:0] plru_touch;
    input [DC_PLRU_W-1:0] bits;
    input [DC_WAY_W-1:0] touch_way;
    begin
      plru_touch    = bits;
      plru_touch[0] = !touch_way[2];
      if (touch_way[2]) begin
        plru_touch[2] = !touch_way[1];
      end else begin
        plru_touch[1] = !touch_way[1];
      end
      case (touch_way[2:1])
        2'd0:    plru_touch[3] = !touch_way[0];
        2'd1:    plru_touch[4] = !touch_way[0];
        2'd2:    plru_touch[5] = !touch_way[0];
        default: plru_touch[6] = !touch_way[0];
      endcase
    end
  endfunction

  // The touches are registered and applied in the next cycle, in the same
  // order. They arrive late, from the bank grant and the S-pipe's hit, and
  // would otherwise have to fan out to every set in what is left of the cycle.
  reg [         DC_LD_PORTS-1:0] ldp_touch_q;
  reg [DC_LD_PORTS*DC_SET_W-1:0] ldp_touch_set_q;
  reg [DC_LD_PORTS*DC_WAY_W-1:0] ldp_touch_way_q;
  reg                            stp_touch_q;
  reg [            DC_SET_W-1:0] stp_touch_set_q;
  reg [            DC_WAY_W-1:0] stp_touch_way_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldp_touch_q <= {DC_LD_PORTS{1'b0}};
      stp_touch_q <= 1'b0;
    end else begin
      ldp_touch_q <= ldp_touch_l1;
      stp_touch_q <= stp_touch_s1;
    end
  end

  always @(posedge clk) begin
    ldp_touch_set_q <= ldp_touch_set_l1;
    ldp_touch_way_q <= ldp_touch_way_l1;
    stp_touch_set_q <= stp_touch_set_s1;
    stp_touch_way_q <= stp_touch_way_s1;
  end

  reg  [PLRU_BITS-1:0] plru_q;
  wire [PLRU_BITS-1:0] plru_next;

  genvar set_idx;
  generate
    for (set_idx = 0; set_idx < DC_SETS; set_idx = set_idx + 1) begin : g_plru
      localparam [DC_SET_W-1:0] SET_ID = set_idx;

      wire                 touch0;
      wire                 touch1;
      wire                 touch_stp;
      wire [DC_PLRU_W-1:0] after0;
      wire [DC_PLRU_W-1:0] after1;

      assign touch0 = ldp_touch_q[0] && (ldp_touch_set_q[0+:DC_SET_W] == SET_ID);
      assign touch1 = ldp_touch_q[1] && (ldp_touch_set_q[DC_SET_W+:DC_SET_W] == SET_ID);
      assign touch_stp = stp_touch_q && (stp_touch_set_q == SET_ID);

      assign after0 = touch0 ? plru_touch(
          plru_q[set_idx*DC_PLRU_W+:DC_PLRU_W], ldp_touch_way_q[0+:DC_WAY_W]
      ) : plru_q[set_idx*DC_PLRU_W+:DC_PLRU_W];
      assign after1 = touch1 ? plru_touch(after0, ldp_touch_way_q[DC_WAY_W+:DC_WAY_W]) : after0;
      assign plru_next[set_idx*DC_PLRU_W+:DC_PLRU_W] = touch_stp ? plru_touch(
          after1, stp_touch_way_q
      ) : after1;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plru_q <= {PLRU_BITS{1'b0}};
    end else begin
      plru_q <= plru_next;
    end
  end

  // ===========================================================================
  // State reads
  // ===========================================================================
  function [DC_WAYS-1:0] set_ways;
    input [LINES-1:0] bits;
    input [DC_SETS-1:0] set_sel;
    integer set_num;
    begin
      set_ways = {DC_WAYS{1'b0}};
      for (set_num = 0; set_num < DC_SETS; set_num = set_num + 1) begin
        set_ways = set_ways | ({DC_WAYS{set_sel[set_num]}} & bits[set_num*DC_WAYS+:DC_WAYS]);
      end
    end
  endfunction

  function [DC_PLRU_W-1:0] set_plru;
    input [PLRU_BITS-1:0] bits;
    input [DC_SETS-1:0] set_sel;
    integer set_num;
    begin
      set_plru = {DC_PLRU_W{1'b0}};
      for (set_num = 0; set_num < DC_SETS; set_num = set_num + 1) begin
        set_plru = set_plru | ({DC_PLRU_W{set_sel[set_num]}} & bits[set_num*DC_PLRU_W+:DC_PLRU_W]);
      end
    end
  endfunction

  generate
    for (port = 0; port < DC_LD_PORTS; port = port + 1) begin : g_state_l1
      wire [DC_SETS-1:0] set_sel;

      assign set_sel                                = ldp_set_sel_l1_q[port*DC_SETS+:DC_SETS];

      assign tag_valid_l1[port*DC_WAYS+:DC_WAYS]    = set_ways(valid_q, set_sel);
      assign tag_unique_l1[port*DC_WAYS+:DC_WAYS]   = set_ways(unique_q, set_sel);
      assign tag_dirty_l1[port*DC_WAYS+:DC_WAYS]    = set_ways(dirty_q, set_sel);
      assign tag_plru_l1[port*DC_PLRU_W+:DC_PLRU_W] = set_plru(plru_q, set_sel);
    end
  endgenerate

  assign tag_valid_s1  = set_ways(valid_q, stp_set_sel_s1_q);
  assign tag_unique_s1 = set_ways(unique_q, stp_set_sel_s1_q);
  assign tag_dirty_s1  = set_ways(dirty_q, stp_set_sel_s1_q);
  assign tag_plru_s1   = set_plru(plru_q, stp_set_sel_s1_q);

  // ===========================================================================
  // Lock
  // ===========================================================================
  // A lock set and an unlock in one cycle leave the lock set, because the
  // locked load found the lock free in its L1 cycle.
  reg                 lock_valid_q;
  reg [ DC_SET_W-1:0] lock_set_q;
  reg [ DC_WAY_W-1:0] lock_way_q;
  reg [DC_LINE_W-1:0] lock_line_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_valid_q <= 1'b0;
      lock_set_q   <= {DC_SET_W{1'b0}};
      lock_way_q   <= {DC_WAY_W{1'b0}};
      lock_line_q  <= {DC_LINE_W{1'b0}};
    end else if (ldp0_lock_set_l2) begin
      lock_valid_q <= 1'b1;
      lock_set_q   <= ldp0_lock_set_set_l2;
      lock_way_q   <= ldp0_lock_set_way_l2;
      lock_line_q  <= ldp0_lock_set_line_l2;
    end else if (stp_unlock_s1) begin
      lock_valid_q <= 1'b0;
    end
  end

  assign tag_lock_valid = lock_valid_q;
  assign tag_lock_set   = lock_set_q;
  assign tag_lock_way   = lock_way_q;
  assign tag_lock_line  = lock_line_q;

endmodule
