// =============================================================================
// nas_amo_exec.v : SC and AMO sequencer at the ROB head
// =============================================================================

module nas_amo_exec (
    clk,
    rst_n,
    head_valid,
    head_rob_tag,
    sq_valid,
    sq_thread,
    sq_rob_tag,
    sq_done,
    drained,
    sq_flush_kill,
    sq_word_addr,
    sq_data,
    sq_mask,
    entry_atomic,
    entry_sc,
    entry_op,
    entry_performed,
    resv_valid,
    resv_addr,
    port_held,
    dr_ready,
    dr_resp_valid,
    dr_resp_status,
    dr_resp_mshr,
    ld_resp_valid,
    ld_resp_status,
    ld_resp_data,
    ld_resp_mshr,
    l1fill_valid,
    l1fill_mshr,
    rep_ready,
    exec_sel_block,
    exec_ld_req_valid,
    exec_ld_req_addr,
    exec_ld_req_thread,
    exec_drain_gate,
    exec_dr_valid,
    exec_dr_thread,
    exec_dr_kind,
    exec_dr_addr,
    exec_dr_data,
    exec_dr_mask,
    exec_rep_valid,
    exec_rep_thread,
    exec_rep_rob_tag,
    exec_rep_data,
    exec_sc_clear,
    exec_release,
    exec_perform,
    exec_entry,
    exec_thread,
    exec_active
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                                clk;
  input  wire                                rst_n;

  // ROB head
  input  wire [NAS_THREADS-1:0]              head_valid;
  input  wire [NAS_THREADS*ROB_TAG_W-1:0]    head_rob_tag;

  // SQ entries
  input  wire [SQ_ENTRIES-1:0]               sq_valid;
  input  wire [SQ_ENTRIES*TID_W-1:0]         sq_thread;
  input  wire [SQ_ENTRIES*ROB_TAG_W-1:0]     sq_rob_tag;
  input  wire [SQ_ENTRIES-1:0]               sq_done;
  input  wire [NAS_THREADS-1:0]              drained;
  input  wire [SQ_ENTRIES-1:0]               sq_flush_kill;
  input  wire [SQ_ENTRIES*WORD_ADDR_W-1:0]   sq_word_addr;
  input  wire [SQ_ENTRIES*DATA_W-1:0]        sq_data;
  input  wire [SQ_ENTRIES*MASK_W-1:0]        sq_mask;

  // atomic state of the SQ entries
  input  wire [SQ_ENTRIES-1:0]               entry_atomic;
  input  wire [SQ_ENTRIES-1:0]               entry_sc;
  input  wire [SQ_ENTRIES*AMO_OP_W-1:0]      entry_op;
  input  wire [SQ_ENTRIES-1:0]               entry_performed;

  // reservations
  input  wire [NAS_THREADS-1:0]              resv_valid;
  input  wire [NAS_THREADS*WORD_ADDR_W-1:0]  resv_addr;

  // drain port, own responses only
  input  wire                                port_held;
  input  wire                                dr_ready;
  input  wire                                dr_resp_valid;
  input  wire [L1_STATUS_W-1:0]              dr_resp_status;
  input  wire [MSHR_W-1:0]                   dr_resp_mshr;

  // locked load response on port 0, own responses only
  input  wire                                ld_resp_valid;
  input  wire [L1_STATUS_W-1:0]              ld_resp_status;
  input  wire [DATA_W-1:0]                   ld_resp_data;
  input  wire [MSHR_W-1:0]                   ld_resp_mshr;
  input  wire                                l1fill_valid;
  input  wire [MSHR_W-1:0]                   l1fill_mshr;

  // completion report
  input  wire                                rep_ready;

  // load port 0
  output wire                                exec_sel_block;
  output wire                                exec_ld_req_valid;
  output wire [PA_W-1:0]                     exec_ld_req_addr;
  output wire [TID_W-1:0]                    exec_ld_req_thread;

  // drain port
  output wire                                exec_drain_gate;
  output wire                                exec_dr_valid;
  output wire [TID_W-1:0]                    exec_dr_thread;
  output wire [DRAIN_KIND_W-1:0]             exec_dr_kind;
  output wire [PA_W-1:0]                     exec_dr_addr;
  output wire [DATA_W-1:0]                   exec_dr_data;
  output wire [MASK_W-1:0]                   exec_dr_mask;

  // completion
  output wire                                exec_rep_valid;
  output wire [TID_W-1:0]                    exec_rep_thread;
  output wire [ROB_TAG_W-1:0]                exec_rep_rob_tag;
  output wire [DATA_W-1:0]                   exec_rep_data;

  // events
  output wire [NAS_THREADS-1:0]              exec_sc_clear;
  output wire                                exec_release;
  output wire                                exec_perform;
  output wire [SQ_ENTRIES-1:0]               exec_entry;
  output wire [TID_W-1:0]                    exec_thread;
  output wire                                exec_active;

  localparam [DATA_W-1:0] SC_FAILED = {{(DATA_W - 1) {1'b0}}, 1'b1};

  // ===========================================================================
  // Candidates at the ROB head
  // ===========================================================================
  // An SC or AMO whose ROB tag is at the head of its thread and whose
  // pre-commit search has reported. The head compare is registered.
  wire [SQ_ENTRIES-1:0]                      cand;
  reg  [SQ_ENTRIES-1:0]                      cand_q;

  genvar e;
  generate
    for (e = 0; e < SQ_ENTRIES; e = e + 1) begin : g_cand
      wire [TID_W-1:0] thread = sq_thread[e*TID_W+:TID_W];

      assign cand[e] = sq_valid[e] && entry_atomic[e] && !entry_performed[e] && sq_done[e] &&
                       !sq_flush_kill[e] && head_valid[thread] &&
                       (sq_rob_tag[e*ROB_TAG_W+:ROB_TAG_W] ==
                        head_rob_tag[thread*ROB_TAG_W+:ROB_TAG_W]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_q <= {SQ_ENTRIES{1'b0}};
    end else begin
      cand_q <= cand;
    end
  end

  // ===========================================================================
  // Candidates per thread
  // ===========================================================================
  // At the head every older store is committed, so the older stores have
  // drained once no committed store of the thread is left in the SQ.
  wire [NAS_THREADS*SQ_ENTRIES-1:0]          thread_cand;

  genvar thread;
  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_thread
      localparam [TID_W-1:0] THREAD_ID = thread;

      wire [SQ_ENTRIES-1:0] mine;

      for (e = 0; e < SQ_ENTRIES; e = e + 1) begin : g_mine
        assign mine[e] = (sq_thread[e*TID_W+:TID_W] == THREAD_ID);
      end

      assign thread_cand[thread*SQ_ENTRIES+:SQ_ENTRIES] =
          cand_q & sq_valid & ~sq_flush_kill & ~entry_performed & mine &
          {SQ_ENTRIES{drained[thread]}};
    end
  endgenerate

  // ===========================================================================
  // Thread pick
  // ===========================================================================
  reg  [EXEC_STATE_W-1:0]                    state_q;
  reg                                        last_thread_q;

  wire                                       has0;
  wire                                       has1;
  wire                                       start;
  wire [TID_W-1:0]                           start_thread;
  wire [SQ_ENTRIES-1:0]                      start_sel;

  assign has0         = |thread_cand[0+:SQ_ENTRIES];
  assign has1         = |thread_cand[SQ_ENTRIES+:SQ_ENTRIES];
  assign start        = (state_q == EXEC_IDLE) && (has0 || has1);
  assign start_thread = (has0 && has1) ? !last_thread_q : has1;
  assign start_sel    = thread_cand[start_thread*SQ_ENTRIES+:SQ_ENTRIES];

  // ===========================================================================
  // Entry read
  // ===========================================================================
  reg  [ROB_TAG_W-1:0]                       read_rob_tag;
  reg  [WORD_ADDR_W-1:0]                     read_addr;
  reg  [DATA_W-1:0]                          read_data;
  reg  [MASK_W-1:0]                          read_mask;
  reg  [AMO_OP_W-1:0]                        read_op;
  reg                                        read_sc;

  always @(*) begin : p_read
    integer i;
    read_rob_tag = {ROB_TAG_W{1'b0}};
    read_addr    = {WORD_ADDR_W{1'b0}};
    read_data    = {DATA_W{1'b0}};
    read_mask    = {MASK_W{1'b0}};
    read_op      = {AMO_OP_W{1'b0}};
    read_sc      = 1'b0;
    for (i = 0; i < SQ_ENTRIES; i = i + 1) begin
      read_rob_tag = read_rob_tag | ({ROB_TAG_W{start_sel[i]}} &
                                     sq_rob_tag[i*ROB_TAG_W+:ROB_TAG_W]);
      read_addr    = read_addr | ({WORD_ADDR_W{start_sel[i]}} &
                                  sq_word_addr[i*WORD_ADDR_W+:WORD_ADDR_W]);
      read_data    = read_data | ({DATA_W{start_sel[i]}} & sq_data[i*DATA_W+:DATA_W]);
      read_mask    = read_mask | ({MASK_W{start_sel[i]}} & sq_mask[i*MASK_W+:MASK_W]);
      read_op      = read_op | ({AMO_OP_W{start_sel[i]}} & entry_op[i*AMO_OP_W+:AMO_OP_W]);
      read_sc      = read_sc | (start_sel[i] & entry_sc[i]);
    end
  end

  // ===========================================================================
  // Operation registers
  // ===========================================================================
  reg  [SQ_ENTRIES-1:0]                      sel_q;
  reg  [TID_W-1:0]                           thread_q;
  reg  [ROB_TAG_W-1:0]                       rob_tag_q;
  reg                                        sc_q;
  reg  [AMO_OP_W-1:0]                        op_q;
  reg  [WORD_ADDR_W-1:0]                     addr_q;
  reg  [DATA_W-1:0]                          data_q;
  reg  [MASK_W-1:0]                          mask_q;
  reg                                        word_q;
  reg                                        high_q;
  reg  [DATA_W-1:0]                          old_q;
  reg  [DATA_W-1:0]                          result_q;
  reg  [DATA_W-1:0]                          rep_data_q;
  reg  [MSHR_W-1:0]                          mshr_q;
  reg  [REPLAY_CNT_W-1:0]                    replay_q;
  reg                                        sc_shown_q;

  // ===========================================================================
  // Reservation check
  // ===========================================================================
  wire                                       resv_ok;
  wire                                       start_resv_ok;

  assign resv_ok = resv_valid[thread_q] &&
                   (resv_addr[thread_q*WORD_ADDR_W+:WORD_ADDR_W] == addr_q);
  assign start_resv_ok = resv_valid[start_thread] &&
                         (resv_addr[start_thread*WORD_ADDR_W+:WORD_ADDR_W] == read_addr);

  // ===========================================================================
  // ALU
  // ===========================================================================
  wire [DATA_W-1:0]                          alu_lanes;
  wire [DATA_W-1:0]                          alu_old;

  // The size is decoded from the mask at the start, because decoding mask_q
  // here put its fanout in front of the 64-bit add.
  nas_amo_alu u_alu (
      .op       (op_q),
      .word     (word_q),
      .high     (high_q),
      .old_word (old_q),
      .lanes    (data_q),
      .new_lanes(alu_lanes),
      .old_value(alu_old)
  );

  // ===========================================================================
  // Port requests
  // ===========================================================================
  wire                                       dr_accept;
  wire                                       ld_hit;
  wire                                       ld_miss;
  wire                                       dr_ack;
  wire                                       dr_miss;
  wire                                       fill_now;
  wire                                       fill_wait;

  assign exec_sel_block     = (state_q == EXEC_AMO_QUIET) && !port_held;
  assign exec_ld_req_valid  = (state_q == EXEC_AMO_REQ);
  assign exec_ld_req_addr   = {addr_q, {WORD_OFS_W{1'b0}}};
  assign exec_ld_req_thread = thread_q;

  // SQ drains are held back from the quiet state until the unlocking drain
  // is accepted, so no drain is accepted in the cycle of the locked request
  // or after it. A drain accepted then would be missed by the locked read.
  assign exec_drain_gate = (state_q == EXEC_AMO_QUIET) || (state_q == EXEC_AMO_REQ) ||
                           (state_q == EXEC_AMO_WAIT) || (state_q == EXEC_AMO_RESP) ||
                           (state_q == EXEC_AMO_ALU) || (state_q == EXEC_AMO_UNLOCK) ||
                           ((state_q == EXEC_SC_SEND) && (resv_ok || sc_shown_q));

  // An SC is first shown only in a cycle in which its reservation holds, and
  // is then held like any drain. A clear while it waits can only come from an
  // invalidation, which makes the L1 answer it with a miss.
  assign exec_dr_valid  = ((state_q == EXEC_SC_SEND) && (sc_shown_q || (resv_ok && !port_held))) ||
                          (state_q == EXEC_AMO_UNLOCK);
  assign exec_dr_thread = thread_q;
  assign exec_dr_kind   = sc_q ? DRAIN_SC : DRAIN_UNLOCK;
  assign exec_dr_addr   = {addr_q, {WORD_OFS_W{1'b0}}};
  assign exec_dr_data   = sc_q ? data_q : result_q;
  assign exec_dr_mask   = mask_q;

  assign dr_accept = exec_dr_valid && dr_ready;
  assign ld_hit    = ld_resp_valid && (ld_resp_status == LD_RESP_HIT);
  assign ld_miss   = ld_resp_valid && (ld_resp_status == LD_RESP_MISS);
  assign dr_ack    = dr_resp_valid && (dr_resp_status == DR_RESP_ACK);
  assign dr_miss   = dr_resp_valid && (dr_resp_status == DR_RESP_MISS);
  assign fill_now  = l1fill_valid && (l1fill_mshr == (ld_resp_valid ? ld_resp_mshr :
                                                                      dr_resp_mshr));
  assign fill_wait = l1fill_valid && (l1fill_mshr == mshr_q);

  // ===========================================================================
  // Sequence
  // ===========================================================================
  reg  [EXEC_STATE_W-1:0]                    state_next;
  reg                                        outcome;
  reg  [DATA_W-1:0]                          outcome_data;

  always @(*) begin
    state_next   = state_q;
    outcome      = 1'b0;
    outcome_data = {DATA_W{1'b0}};
    case (state_q)
      EXEC_IDLE: begin
        if (start && read_sc) begin
          if (start_resv_ok) begin
            state_next = EXEC_SC_SEND;
          end else begin
            state_next   = EXEC_REPORT;
            outcome      = 1'b1;
            outcome_data = SC_FAILED;
          end
        end else if (start) begin
          state_next = EXEC_AMO_QUIET;
        end
      end
      EXEC_SC_SEND: begin
        if (!resv_ok && !sc_shown_q) begin
          state_next   = EXEC_REPORT;
          outcome      = 1'b1;
          outcome_data = SC_FAILED;
        end else if (dr_accept) begin
          state_next = EXEC_SC_WAIT;
        end
      end
      EXEC_SC_WAIT: begin
        if (dr_ack) begin
          state_next = EXEC_REPORT;
          outcome    = 1'b1;
        end else if (dr_resp_valid && !resv_ok) begin
          state_next   = EXEC_REPORT;
          outcome      = 1'b1;
          outcome_data = SC_FAILED;
        end else if (dr_miss && !fill_now) begin
          state_next = EXEC_SC_FILL;
        end else if (dr_resp_valid) begin
          state_next = EXEC_SC_SEND;
        end
      end
      EXEC_SC_FILL: begin
        if (!resv_ok) begin
          state_next   = EXEC_REPORT;
          outcome      = 1'b1;
          outcome_data = SC_FAILED;
        end else if (fill_wait) begin
          state_next = EXEC_SC_SEND;
        end
      end
      EXEC_AMO_QUIET: begin
        if (!port_held) begin
          state_next = EXEC_AMO_REQ;
        end
      end
      EXEC_AMO_REQ: begin
        state_next = EXEC_AMO_WAIT;
      end
      EXEC_AMO_WAIT: begin
        state_next = EXEC_AMO_RESP;
      end
      EXEC_AMO_RESP: begin
        if (ld_hit) begin
          state_next = EXEC_AMO_ALU;
        end else if (ld_miss && !fill_now) begin
          state_next = EXEC_AMO_FILL;
        end else if (ld_miss) begin
          state_next = EXEC_AMO_QUIET;
        end else begin
          state_next = EXEC_AMO_REPLAY;
        end
      end
      EXEC_AMO_FILL: begin
        if (fill_wait) begin
          state_next = EXEC_AMO_QUIET;
        end
      end
      EXEC_AMO_REPLAY: begin
        if (replay_q == {REPLAY_CNT_W{1'b0}}) begin
          state_next = EXEC_AMO_QUIET;
        end
      end
      EXEC_AMO_ALU: begin
        state_next = EXEC_AMO_UNLOCK;
      end
      EXEC_AMO_UNLOCK: begin
        if (dr_accept) begin
          state_next = EXEC_AMO_ACK;
        end
      end
      EXEC_AMO_ACK: begin
        if (dr_resp_valid) begin
          state_next   = EXEC_REPORT;
          outcome      = 1'b1;
          outcome_data = old_q;
        end
      end
      EXEC_REPORT: begin
        if (rep_ready) begin
          state_next = EXEC_IDLE;
        end
      end
      default: begin
        state_next = EXEC_IDLE;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= EXEC_IDLE;
      last_thread_q <= 1'b0;
      sel_q         <= {SQ_ENTRIES{1'b0}};
      thread_q      <= {TID_W{1'b0}};
      sc_q          <= 1'b0;
      mshr_q        <= {MSHR_W{1'b0}};
      replay_q      <= {REPLAY_CNT_W{1'b0}};
      sc_shown_q    <= 1'b0;
    end else begin
      state_q    <= state_next;
      sc_shown_q <= (state_q == EXEC_SC_SEND) && exec_dr_valid && !dr_ready;
      if (start) begin
        last_thread_q <= start_thread;
        sel_q         <= start_sel;
        thread_q      <= start_thread;
        sc_q          <= read_sc;
      end else if (state_next == EXEC_IDLE) begin
        sel_q <= {SQ_ENTRIES{1'b0}};
      end
      if (dr_miss) begin
        mshr_q <= dr_resp_mshr;
      end else if (ld_miss) begin
        mshr_q <= ld_resp_mshr;
      end
      if ((state_q == EXEC_AMO_RESP) && !ld_hit && !ld_miss) begin
        replay_q <= REPLAY_DELAY[REPLAY_CNT_W-1:0];
      end else if (replay_q != {REPLAY_CNT_W{1'b0}}) begin
        replay_q <= replay_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      rob_tag_q <= read_rob_tag;
      op_q      <= read_op;
      addr_q    <= read_addr;
      data_q    <= read_data;
      mask_q    <= read_mask;
      word_q    <= (read_mask != {MASK_W{1'b1}});
      high_q    <= read_mask[MASK_W/2];
    end
    if ((state_q == EXEC_AMO_RESP) && ld_hit) begin
      old_q <= ld_resp_data;
    end
    if (state_q == EXEC_AMO_ALU) begin
      result_q <= alu_lanes;
      old_q    <= alu_old;
    end
    if (outcome) begin
      rep_data_q <= outcome_data;
    end
  end

  // ===========================================================================
  // Report and events
  // ===========================================================================
  // An SC ends its hold when it is reported, an AMO when its unlocking drain
  // is accepted.
  assign exec_rep_valid   = (state_q == EXEC_REPORT);
  assign exec_rep_thread  = thread_q;
  assign exec_rep_rob_tag = rob_tag_q;
  assign exec_rep_data    = rep_data_q;

  assign exec_sc_clear = (outcome && (start ? read_sc : sc_q)) ?
                         ({{(NAS_THREADS - 1) {1'b0}}, 1'b1} << exec_thread) : {NAS_THREADS{1'b0}};
  assign exec_release  = ((state_q == EXEC_AMO_UNLOCK) && dr_accept) ||
                         ((state_q == EXEC_REPORT) && rep_ready && sc_q);
  assign exec_perform  = outcome;
  assign exec_entry    = start ? start_sel : sel_q;
  assign exec_thread   = start ? start_thread : thread_q;
  assign exec_active   = (state_q != EXEC_IDLE);

endmodule
