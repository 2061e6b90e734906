// =============================================================================
// nas_lsm.v : load scheduling matrix, age matrix and issue select
// =============================================================================

module nas_lsm (
    clk,
    rst_n,
    disp_thread,
    alloc_lq_wr_d0,
    alloc_lq_idx_d0,
    lq_valid,
    lq_thread,
    lq_issue_ok,
    pred_row_wr_d2,
    pred_row_lq_idx_d2,
    pred_row_d2,
    pred_walk_d2,
    sq_valid,
    sq_completed,
    amo_load_hold,
    amo_sel_block,
    lsm_sel_c0,
    lsm_sel_valid_c0,
    lsm_grant_c1,
    lsm_grant_valid_c1,
    lsm_older
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ===========================================================================
  // Local sizes
  // ===========================================================================
  localparam PIPE_ENTRIES = LQ_ENTRIES / LD_PIPES;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                                clk;
  input  wire                                rst_n;

  input  wire [DISP_SLOTS*TID_W-1:0]         disp_thread;
  input  wire [DISP_SLOTS-1:0]               alloc_lq_wr_d0;
  input  wire [DISP_SLOTS*LQ_IDX_W-1:0]      alloc_lq_idx_d0;
  input  wire [LQ_ENTRIES-1:0]               lq_valid;
  input  wire [LQ_ENTRIES-1:0]               lq_thread;
  input  wire [LQ_ENTRIES-1:0]               lq_issue_ok;
  input  wire [DISP_SLOTS-1:0]               pred_row_wr_d2;
  input  wire [DISP_SLOTS*LQ_IDX_W-1:0]      pred_row_lq_idx_d2;
  input  wire [DISP_SLOTS*SQ_ENTRIES-1:0]    pred_row_d2;
  input  wire [DISP_SLOTS-1:0]               pred_walk_d2;
  input  wire [SQ_ENTRIES-1:0]               sq_valid;
  input  wire [SQ_ENTRIES-1:0]               sq_completed;
  input  wire [LQ_ENTRIES-1:0]               amo_load_hold;
  input  wire [LD_PIPES-1:0]                 amo_sel_block;

  output wire [LD_PIPES*LQ_ENTRIES-1:0]      lsm_sel_c0;
  output wire [LD_PIPES-1:0]                 lsm_sel_valid_c0;
  output wire [LD_PIPES*LQ_ENTRIES-1:0]      lsm_grant_c1;
  output wire [LD_PIPES-1:0]                 lsm_grant_valid_c1;
  output wire [LQ_ENTRIES*LQ_ENTRIES-1:0]    lsm_older;

  // ===========================================================================
  // State
  // ===========================================================================
  reg  [LQ_ENTRIES*SQ_ENTRIES-1:0]           matrix_q;
  reg  [LQ_ENTRIES*LQ_ENTRIES-1:0]           age_q;
  reg  [LQ_ENTRIES-1:0]                      walk_q;
  reg  [LD_PIPES-1:0]                        skip_q;
  reg  [LD_PIPES-1:0]                        last_thread_q;
  reg  [LD_PIPES*LQ_ENTRIES-1:0]             grant_q;
  reg  [LD_PIPES-1:0]                        grant_valid_q;

  // ===========================================================================
  // Column clear
  // ===========================================================================
  // A column stays set only while its store is valid and not completed. The
  // mask applies to the row being written too, so a clear beats a write.
  wire [SQ_ENTRIES-1:0] column_keep;

  assign column_keep = sq_valid & ~sq_completed;

  // ===========================================================================
  // Age rows, written in D1
  // ===========================================================================
  // The allocation is registered and the rows are written at the end of D1,
  // which keeps the age matrix off the dispatch acceptance path. The new
  // entries are valid by then, so the group is left out of the valid loads
  // and slot 1 takes slot 0 from the registered flag. A new entry's column is
  // cleared in every row, and lsm_older masks it in D1.
  reg  [DISP_SLOTS-1:0]          age_wr_d1_q;
  reg  [DISP_SLOTS*LQ_IDX_W-1:0] age_idx_d1_q;
  reg  [DISP_SLOTS*TID_W-1:0]    age_thread_d1_q;
  reg                            slot0_older_d1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_wr_d1_q      <= {DISP_SLOTS{1'b0}};
      age_idx_d1_q     <= {(DISP_SLOTS * LQ_IDX_W) {1'b0}};
      age_thread_d1_q  <= {(DISP_SLOTS * TID_W) {1'b0}};
      slot0_older_d1_q <= 1'b0;
    end else begin
      age_wr_d1_q      <= alloc_lq_wr_d0;
      age_idx_d1_q     <= alloc_lq_idx_d0;
      age_thread_d1_q  <= disp_thread;
      slot0_older_d1_q <= alloc_lq_wr_d0[0] &
          (disp_thread[0+:TID_W] == disp_thread[TID_W+:TID_W]);
    end
  end

  wire [TID_W-1:0]      thread0;
  wire [TID_W-1:0]      thread1;
  wire [LQ_IDX_W-1:0]   alloc_idx0;
  wire [LQ_IDX_W-1:0]   alloc_idx1;
  wire [LQ_ENTRIES-1:0] age_row0;
  wire [LQ_ENTRIES-1:0] age_row1;
  wire [LQ_ENTRIES-1:0] age_clear;
  wire [LQ_ENTRIES-1:0] older_valid;

  assign thread0    = age_thread_d1_q[0+:TID_W];
  assign thread1    = age_thread_d1_q[TID_W+:TID_W];
  assign alloc_idx0 = age_idx_d1_q[0+:LQ_IDX_W];
  assign alloc_idx1 = age_idx_d1_q[LQ_IDX_W+:LQ_IDX_W];

  genvar entry;
  generate
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin : g_age_setup
      localparam [LQ_IDX_W-1:0] IDX = entry;

      assign age_clear[entry] = (age_wr_d1_q[0] & (alloc_idx0 == IDX)) |
          (age_wr_d1_q[1] & (alloc_idx1 == IDX));
      assign age_row0[entry]  = older_valid[entry] & (lq_thread[entry] == thread0);
      assign age_row1[entry]  = (older_valid[entry] & (lq_thread[entry] == thread1)) |
          (slot0_older_d1_q & (alloc_idx0 == IDX));
    end
  endgenerate

  // valid loads other than the group in D1
  assign older_valid = lq_valid & ~age_clear;

  // ===========================================================================
  // Rows
  // ===========================================================================
  wire [LQ_ENTRIES-1:0] ready;

  generate
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin : g_row
      localparam [LQ_IDX_W-1:0]   IDX       = entry;
      localparam [LQ_ENTRIES-1:0] SELF_MASK = {{(LQ_ENTRIES - 1) {1'b0}}, 1'b1} << entry;

      wire [SQ_ENTRIES-1:0] row;
      wire [SQ_ENTRIES-1:0] row_next;
      wire [LQ_ENTRIES-1:0] age;
      wire [LQ_ENTRIES-1:0] age_next;
      wire                  row_wr0;
      wire                  row_wr1;
      wire                  alloc0;
      wire                  alloc1;
      wire                  walk_next;

      assign row     = matrix_q[entry*SQ_ENTRIES+:SQ_ENTRIES];
      assign age     = age_q[entry*LQ_ENTRIES+:LQ_ENTRIES];
      assign row_wr0 = pred_row_wr_d2[0] & (pred_row_lq_idx_d2[0+:LQ_IDX_W] == IDX);
      assign row_wr1 = pred_row_wr_d2[1] & (pred_row_lq_idx_d2[LQ_IDX_W+:LQ_IDX_W] == IDX);
      assign alloc0  = age_wr_d1_q[0] & (alloc_idx0 == IDX);
      assign alloc1  = age_wr_d1_q[1] & (alloc_idx1 == IDX);

      // scheduling row
      assign row_next = (row_wr0 ? pred_row_d2[0+:SQ_ENTRIES] :
                         row_wr1 ? pred_row_d2[SQ_ENTRIES+:SQ_ENTRIES] : row) & column_keep;

      // walk flag, kept beside the row
      assign walk_next = row_wr0 ? pred_walk_d2[0] :
                         row_wr1 ? pred_walk_d2[1] : walk_q[entry];

      // Ready sees this cycle's clears already. A pipe that skips this cycle
      // sees none of its entries ready, from a flop.
      assign ready[entry] = lq_issue_ok[entry] & ~skip_q[entry%LD_PIPES] &
                            ~|(row & column_keep) & ~amo_load_hold[entry];

      // age row, never older than itself
      assign age_next = (alloc0 ? age_row0 :
                         alloc1 ? age_row1 : (age & ~age_clear)) & ~SELF_MASK;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          matrix_q[entry*SQ_ENTRIES+:SQ_ENTRIES] <= {SQ_ENTRIES{1'b0}};
          age_q[entry*LQ_ENTRIES+:LQ_ENTRIES]    <= {LQ_ENTRIES{1'b0}};
          walk_q[entry]                          <= 1'b0;
        end else begin
          matrix_q[entry*SQ_ENTRIES+:SQ_ENTRIES] <= row_next;
          age_q[entry*LQ_ENTRIES+:LQ_ENTRIES]    <= age_next;
          walk_q[entry]                          <= walk_next;
        end
      end

      // bits of entries that are no longer valid, or new in D1, read as zero
      assign lsm_older[entry*LQ_ENTRIES+:LQ_ENTRIES] = age & older_valid;
    end
  endgenerate

  // ===========================================================================
  // Select per pipe
  // ===========================================================================
  // Pipe p serves the 32 entries of parity p. An entry is the oldest ready
  // load of its thread when no ready entry of the pipe is older; the age rows
  // only hold loads of the same thread, so one AND-OR gives both threads at
  // once. Round robin picks the thread when both have one.
  wire [LD_PIPES*LQ_ENTRIES-1:0] sel;
  wire [LD_PIPES-1:0]            sel_valid;
  wire [LD_PIPES-1:0]            pick_thread;

  genvar pipe;
  genvar member;
  generate
    for (pipe = 0; pipe < LD_PIPES; pipe = pipe + 1) begin : g_pipe
      wire [PIPE_ENTRIES-1:0] pipe_ready;
      wire [PIPE_ENTRIES-1:0] pipe_thread;
      wire [PIPE_ENTRIES-1:0] oldest;
      wire                    has0;
      wire                    has1;

      for (member = 0; member < PIPE_ENTRIES; member = member + 1) begin : g_member
        localparam INDEX = member * LD_PIPES + pipe;

        assign pipe_ready[member]  = ready[INDEX] & ~amo_sel_block[pipe];
        assign pipe_thread[member] = lq_thread[INDEX];
      end

      for (member = 0; member < PIPE_ENTRIES; member = member + 1) begin : g_oldest
        localparam INDEX = member * LD_PIPES + pipe;

        wire [PIPE_ENTRIES-1:0] older_in_pipe;

        genvar column;
        for (column = 0; column < PIPE_ENTRIES; column = column + 1) begin : g_column
          assign older_in_pipe[column] = age_q[INDEX*LQ_ENTRIES+column*LD_PIPES+pipe];
        end

        assign oldest[member] = pipe_ready[member] & ~|(pipe_ready & older_in_pipe);
      end

      assign has0 = |(pipe_ready & ~pipe_thread);
      assign has1 = |(pipe_ready & pipe_thread);

      assign sel_valid[pipe]   = has0 | has1;
      assign pick_thread[pipe] = (has0 & has1) ? ~last_thread_q[pipe] : has1;

      for (member = 0; member < PIPE_ENTRIES; member = member + 1) begin : g_sel
        localparam INDEX = member * LD_PIPES + pipe;

        assign sel[pipe*LQ_ENTRIES+INDEX] = oldest[member] &
            (pipe_thread[member] == pick_thread[pipe]);
      end

      // the other parity never goes to this pipe
      for (member = 0; member < PIPE_ENTRIES; member = member + 1) begin : g_other
        localparam INDEX = member * LD_PIPES + (LD_PIPES - 1 - pipe);

        assign sel[pipe*LQ_ENTRIES+INDEX] = 1'b0;
      end
    end
  endgenerate

  // ===========================================================================
  // Walk skip
  // ===========================================================================
  // A load with a second predicted store compares it in the cycle after its
  // FP compare, so its pipe selects nothing in the cycle after its select.
  wire [LD_PIPES-1:0] skip_next;

  generate
    for (pipe = 0; pipe < LD_PIPES; pipe = pipe + 1) begin : g_skip
      assign skip_next[pipe] = |(sel[pipe*LQ_ENTRIES+:LQ_ENTRIES] & walk_q);
    end
  endgenerate

  // ===========================================================================
  // Round robin, grant and skip
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_thread_q <= {LD_PIPES{1'b0}};
      grant_q       <= {(LD_PIPES * LQ_ENTRIES) {1'b0}};
      grant_valid_q <= {LD_PIPES{1'b0}};
      skip_q        <= {LD_PIPES{1'b0}};
    end else begin
      last_thread_q <= (sel_valid & pick_thread) | (~sel_valid & last_thread_q);
      grant_q       <= sel;
      grant_valid_q <= sel_valid;
      skip_q        <= skip_next;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign lsm_sel_c0         = sel;
  assign lsm_sel_valid_c0   = sel_valid;
  assign lsm_grant_c1       = grant_q;
  assign lsm_grant_valid_c1 = grant_valid_q;

endmodule
