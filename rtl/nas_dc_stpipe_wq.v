// =============================================================================
// nas_dc_stpipe_wq.v : drain write queue with row merge
// =============================================================================

module nas_dc_stpipe_wq (
    clk,
    rst_n,
    push_s1,
    push_bank_s1,
    push_row_s1,
    push_line_s1,
    push_data_s1,
    push_mask_s1,
    drop_clean,
    wq_room,
    wq_push_new,
    wq_merge,
    wq_free,
    wq_count,
    wq_entry_line,
    stp_wq_req,
    stp_wq_write,
    stp_wq_bank,
    stp_wq_row,
    stp_wq_wdata,
    data_wq_gnt,
    data_rdata,
    ldp_line_l1,
    ldp_half_l1,
    stp_wq_ways_l1,
    stp_wq_busy
);

  `include "nas_dc_params.vh"

  localparam WQ_IDX_W = 2;

  // writes granted ahead of a waiting read before the read goes first
  localparam SKIP_W = 2;
  localparam READ_SKIP_MAX = 3;

  // phases of a busy entry
  localparam PHASE_W = 2;
  localparam [PHASE_W-1:0] PHASE_READ = 2'd0;
  localparam [PHASE_W-1:0] PHASE_FOLD = 2'd1;
  localparam [PHASE_W-1:0] PHASE_WRITE = 2'd2;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;

  // push from S1
  input wire push_s1;
  input wire [DC_BANK_W-1:0] push_bank_s1;
  input wire [DC_ROW_W-1:0] push_row_s1;
  input wire [DC_LINE_W-1:0] push_line_s1;
  input wire [DC_ROW_BITS-1:0] push_data_s1;
  input wire [DC_ROW_BYTES-1:0] push_mask_s1;
  input wire drop_clean;

  // occupancy
  output wire wq_room;
  output wire wq_push_new;
  output wire wq_merge;
  output wire wq_free;
  output wire [DC_WQ_CNT_W-1:0] wq_count;
  output wire [DC_WQ_ENTRIES*DC_LINE_W-1:0] wq_entry_line;

  // bank request
  output wire stp_wq_req;
  output wire stp_wq_write;
  output wire [DC_BANK_W-1:0] stp_wq_bank;
  output wire [DC_ROW_W-1:0] stp_wq_row;
  output wire [DC_ROW_BITS-1:0] stp_wq_wdata;
  input wire data_wq_gnt;
  input wire [DC_BANKS*DC_ROW_BITS-1:0] data_rdata;

  // load row match
  input wire [DC_LD_PORTS*DC_LINE_W-1:0] ldp_line_l1;
  input wire [DC_LD_PORTS-1:0] ldp_half_l1;
  output wire [DC_LD_PORTS*DC_WAYS-1:0] stp_wq_ways_l1;

  // observation
  output wire [DC_WQ_ENTRIES-1:0] stp_wq_busy;

  // ===========================================================================
  // Entries
  // ===========================================================================
  // A busy entry holds bytes not yet in the bank. After its write the entry
  // stays as a clean copy of the row, so that the next store to the row
  // needs a write only. A clean entry counts as free. An entry never shares
  // its row with another one.
  wire [             DC_WQ_ENTRIES-1:0] entry_busy;
  wire [             DC_WQ_ENTRIES-1:0] entry_clean;
  wire [     DC_WQ_ENTRIES*PHASE_W-1:0] entry_phase;
  wire [   DC_WQ_ENTRIES*DC_BANK_W-1:0] entry_bank;
  wire [    DC_WQ_ENTRIES*DC_ROW_W-1:0] entry_row;
  wire [   DC_WQ_ENTRIES*DC_LINE_W-1:0] entry_line;
  wire [ DC_WQ_ENTRIES*DC_ROW_BITS-1:0] entry_data;
  wire [DC_WQ_ENTRIES*DC_ROW_BYTES-1:0] entry_mask;
  reg  [                  WQ_IDX_W-1:0] turn_q;

  wire [             DC_WQ_ENTRIES-1:0] held = entry_busy | entry_clean;

  assign stp_wq_busy   = entry_busy;
  assign wq_entry_line = entry_line;

  // ===========================================================================
  // Bank request
  // ===========================================================================
  // Writes go first because each one frees an entry, but a read that has
  // been passed over READ_SKIP_MAX times goes next. Within a kind, entries
  // take turns from a rotating pointer. An entry whose mask covers the row
  // skips its read.
  reg [DC_WQ_ENTRIES-1:0] write_ready;
  reg [DC_WQ_ENTRIES-1:0] read_ready;

  always @(*) begin : p_ready
    integer idx;
    reg full;
    for (idx = 0; idx < DC_WQ_ENTRIES; idx = idx + 1) begin
      full = &entry_mask[idx*DC_ROW_BYTES+:DC_ROW_BYTES];
      write_ready[idx] = entry_busy[idx] & ((entry_phase[idx*PHASE_W+:PHASE_W] == PHASE_WRITE) |
          ((entry_phase[idx*PHASE_W+:PHASE_W] == PHASE_READ) & full));
      read_ready[idx] = entry_busy[idx] & (entry_phase[idx*PHASE_W+:PHASE_W] == PHASE_READ) & ~full;
    end
  end

  reg [SKIP_W-1:0] read_skip_q;

  wire read_first = (read_skip_q == READ_SKIP_MAX[SKIP_W-1:0]) | ~(|write_ready);
  wire [DC_WQ_ENTRIES-1:0] wants = read_first ? read_ready : write_ready;

  reg [WQ_IDX_W-1:0] req_idx;
  reg req_found;

  always @(*) begin : p_req_pick
    integer step;
    reg [WQ_IDX_W-1:0] idx;
    req_idx   = turn_q;
    req_found = 1'b0;
    for (step = 0; step < DC_WQ_ENTRIES; step = step + 1) begin
      idx = turn_q + step[WQ_IDX_W-1:0];
      if (!req_found && wants[idx]) begin
        req_idx   = idx;
        req_found = 1'b1;
      end
    end
  end

  wire req_write = ~read_first;

  assign stp_wq_req   = req_found;
  assign stp_wq_write = req_write;
  assign stp_wq_bank  = entry_bank[req_idx*DC_BANK_W+:DC_BANK_W];
  assign stp_wq_row   = entry_row[req_idx*DC_ROW_W+:DC_ROW_W];
  assign stp_wq_wdata = entry_data[req_idx*DC_ROW_BITS+:DC_ROW_BITS];

  wire read_gnt = req_found & ~req_write & data_wq_gnt;
  wire write_gnt = req_found & req_write & data_wq_gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q      <= {WQ_IDX_W{1'b0}};
      read_skip_q <= {SKIP_W{1'b0}};
    end else begin
      if (req_found & data_wq_gnt) begin
        turn_q <= req_idx + {{(WQ_IDX_W - 1) {1'b0}}, 1'b1};
      end
      if (read_gnt | ~(|read_ready)) begin
        read_skip_q <= {SKIP_W{1'b0}};
      end else if (write_gnt) begin
        read_skip_q <= read_skip_q + {{(SKIP_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // ===========================================================================
  // Fold of the read row
  // ===========================================================================
  // The row read in the last cycle is on its bank's output now.
  reg                     fold_valid_q;
  reg  [    WQ_IDX_W-1:0] fold_idx_q;

  wire [   DC_BANK_W-1:0] fold_bank = entry_bank[fold_idx_q*DC_BANK_W+:DC_BANK_W];
  wire [DC_ROW_BYTES-1:0] fold_mask = entry_mask[fold_idx_q*DC_ROW_BYTES+:DC_ROW_BYTES];
  reg  [ DC_ROW_BITS-1:0] fold_bits;
  reg  [ DC_ROW_BITS-1:0] folded;

  always @(*) begin : p_fold
    integer byte_idx;
    for (byte_idx = 0; byte_idx < DC_ROW_BYTES; byte_idx = byte_idx + 1) begin
      fold_bits[byte_idx*8+:8] = {8{fold_mask[byte_idx]}};
    end
    folded = (data_rdata[fold_bank*DC_ROW_BITS+:DC_ROW_BITS] & ~fold_bits) |
        (entry_data[fold_idx_q*DC_ROW_BITS+:DC_ROW_BITS] & fold_bits);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_valid_q <= 1'b0;
      fold_idx_q   <= {WQ_IDX_W{1'b0}};
    end else begin
      fold_valid_q <= read_gnt;
      fold_idx_q   <= req_idx;
    end
  end

  // ===========================================================================
  // Merge or push
  // ===========================================================================
  // A store joins the entry that holds its row, busy or clean. Otherwise it
  // takes a free entry, else a clean one.
  reg [DC_WQ_ENTRIES-1:0] row_match;
  reg [DC_WQ_ENTRIES-1:0] slot_pick;

  always @(*) begin : p_slot
    integer idx;
    reg found;
    for (idx = 0; idx < DC_WQ_ENTRIES; idx = idx + 1) begin
      row_match[idx] = held[idx] & (entry_bank[idx*DC_BANK_W+:DC_BANK_W] == push_bank_s1) &
          (entry_row[idx*DC_ROW_W+:DC_ROW_W] == push_row_s1);
    end
    slot_pick = {DC_WQ_ENTRIES{1'b0}};
    found     = 1'b0;
    for (idx = 0; idx < DC_WQ_ENTRIES; idx = idx + 1) begin
      if (!found && !held[idx]) begin
        slot_pick[idx] = 1'b1;
        found          = 1'b1;
      end
    end
    for (idx = 0; idx < DC_WQ_ENTRIES; idx = idx + 1) begin
      if (!found && entry_clean[idx]) begin
        slot_pick[idx] = 1'b1;
        found          = 1'b1;
      end
    end
  end

  assign wq_merge    = push_s1 & (|row_match);
  assign wq_push_new = push_s1 & ~(|row_match);
  assign wq_free     = write_gnt;

  reg [DC_ROW_BITS-1:0] push_bits;

  always @(*) begin : p_push_bits
    integer byte_idx;
    for (byte_idx = 0; byte_idx < DC_ROW_BYTES; byte_idx = byte_idx + 1) begin
      push_bits[byte_idx*8+:8] = {8{push_mask_s1[byte_idx]}};
    end
  end

  // ===========================================================================
  // Entry update
  // ===========================================================================
  genvar entry;
  generate
    for (entry = 0; entry < DC_WQ_ENTRIES; entry = entry + 1) begin : g_entry
      localparam [WQ_IDX_W-1:0] ENTRY_ID = entry;

      reg                    busy_q;
      reg                    clean_q;
      reg [     PHASE_W-1:0] phase_q;
      reg [   DC_BANK_W-1:0] bank_q;
      reg [    DC_ROW_W-1:0] row_q;
      reg [   DC_LINE_W-1:0] line_q;
      reg [ DC_ROW_BITS-1:0] data_q;
      reg [DC_ROW_BYTES-1:0] mask_q;

      assign entry_busy[entry]                            = busy_q;
      assign entry_clean[entry]                           = clean_q;
      assign entry_phase[entry*PHASE_W+:PHASE_W]          = phase_q;
      assign entry_bank[entry*DC_BANK_W+:DC_BANK_W]       = bank_q;
      assign entry_row[entry*DC_ROW_W+:DC_ROW_W]          = row_q;
      assign entry_line[entry*DC_LINE_W+:DC_LINE_W]       = line_q;
      assign entry_data[entry*DC_ROW_BITS+:DC_ROW_BITS]   = data_q;
      assign entry_mask[entry*DC_ROW_BYTES+:DC_ROW_BYTES] = mask_q;

      wire picked = (req_idx == ENTRY_ID);
      wire take_push = wq_push_new & slot_pick[entry];
      wire take_merge = push_s1 & row_match[entry];
      wire take_read = read_gnt & picked;
      wire take_write = write_gnt & picked;
      wire take_fold = fold_valid_q & (fold_idx_q == ENTRY_ID);

      wire [DC_ROW_BITS-1:0] base_data = take_fold ? folded : data_q;
      wire [DC_ROW_BYTES-1:0] base_mask = take_fold ? {DC_ROW_BYTES{1'b1}} : mask_q;

      // A merge into a clean entry, or into one whose write goes out now,
      // leaves a full row that needs a write only.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          busy_q  <= 1'b0;
          clean_q <= 1'b0;
          phase_q <= PHASE_READ;
        end else begin
          if (take_push) begin
            busy_q  <= 1'b1;
            clean_q <= 1'b0;
            phase_q <= PHASE_READ;
          end else if (take_merge) begin
            busy_q  <= 1'b1;
            clean_q <= 1'b0;
            if (clean_q | take_write) begin
              phase_q <= PHASE_WRITE;
            end else if (take_read) begin
              phase_q <= PHASE_FOLD;
            end else if (take_fold) begin
              phase_q <= PHASE_WRITE;
            end
          end else begin
            if (take_write) begin
              busy_q  <= 1'b0;
              clean_q <= ~drop_clean;
            end else if (drop_clean) begin
              clean_q <= 1'b0;
            end
            if (take_read) begin
              phase_q <= PHASE_FOLD;
            end else if (take_fold) begin
              phase_q <= PHASE_WRITE;
            end
          end
        end
      end

      always @(posedge clk) begin
        if (take_push) begin
          bank_q <= push_bank_s1;
          row_q  <= push_row_s1;
          line_q <= push_line_s1;
          data_q <= push_data_s1;
          mask_q <= push_mask_s1;
        end else if (take_merge) begin
          data_q <= (base_data & ~push_bits) | (push_data_s1 & push_bits);
          mask_q <= base_mask | push_mask_s1;
        end else if (take_fold) begin
          data_q <= folded;
          mask_q <= {DC_ROW_BYTES{1'b1}};
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  // Ready needs room for the drain in S1 now and the one accepted next cycle,
  // counting every store as a new entry.
  reg [DC_WQ_ENTRIES-1:0] busy_next;
  reg [  DC_WQ_CNT_W-1:0] busy_count;
  reg [  DC_WQ_CNT_W-1:0] busy_count_next;

  always @(*) begin : p_count
    integer idx;
    busy_next = entry_busy;
    for (idx = 0; idx < DC_WQ_ENTRIES; idx = idx + 1) begin
      if (write_gnt && (req_idx == idx[WQ_IDX_W-1:0])) busy_next[idx] = 1'b0;
      if ((wq_push_new && slot_pick[idx]) || (push_s1 && row_match[idx])) busy_next[idx] = 1'b1;
    end
    busy_count      = {DC_WQ_CNT_W{1'b0}};
    busy_count_next = {DC_WQ_CNT_W{1'b0}};
    for (idx = 0; idx < DC_WQ_ENTRIES; idx = idx + 1) begin
      busy_count      = busy_count + {{(DC_WQ_CNT_W - 1) {1'b0}}, entry_busy[idx]};
      busy_count_next = busy_count_next + {{(DC_WQ_CNT_W - 1) {1'b0}}, busy_next[idx]};
    end
  end

  assign wq_count = busy_count;
  assign wq_room  = (busy_count_next <= DC_WQ_ENTRIES - 2);

  // ===========================================================================
  // Rows held, per load port
  // ===========================================================================
  // A load's row is {set[5:1], way} in bank {set[0], half}, so the entry's
  // row gives the way directly. Clean entries match the bank and are left out.
  genvar port;
  generate
    for (port = 0; port < DC_LD_PORTS; port = port + 1) begin : g_port
      wire [ DC_SET_W-1:0] set = ldp_line_l1[port*DC_LINE_W+:DC_SET_W];
      wire [DC_BANK_W-1:0] bank = {set[0], ldp_half_l1[port]};

      reg  [  DC_WAYS-1:0] ways;

      always @(*) begin : p_load_ways
        integer idx;
        ways = {DC_WAYS{1'b0}};
        for (idx = 0; idx < DC_WQ_ENTRIES; idx = idx + 1) begin
          if (entry_busy[idx] && (entry_bank[idx*DC_BANK_W+:DC_BANK_W] == bank) &&
              (entry_row[idx*DC_ROW_W+DC_WAY_W+:DC_ROW_W-DC_WAY_W] == set[DC_SET_W-1:1])) begin
            ways[entry_row[idx*DC_ROW_W+:DC_WAY_W]] = 1'b1;
          end
        end
      end

      assign stp_wq_ways_l1[port*DC_WAYS+:DC_WAYS] = ways;

      wire unused_line = ^ldp_line_l1[port*DC_LINE_W+DC_SET_W+:DC_LINE_W-DC_SET_W];
    end
  endgenerate

endmodule
