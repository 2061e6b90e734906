// =============================================================================
// nas_amo.v : atomics and fences, drain and completion ports
// =============================================================================

module nas_amo (
    clk,
    rst_n,
    disp_thread,
    disp_kind,
    disp_rob_tag,
    disp_amo_op,
    disp_aq,
    disp_rl,
    disp_fence_pred,
    disp_fence_succ,
    alloc_accept_d0,
    alloc_flush_f1,
    alloc_flush_thread_f1,
    alloc_flush_rob_tag_f1,
    head_valid,
    head_rob_tag,
    l1inv_valid,
    l1inv_line,
    sq_dr_valid,
    sq_dr_thread,
    sq_dr_kind,
    sq_dr_addr,
    sq_dr_data,
    sq_dr_mask,
    sq_cmpl_valid,
    sq_cmpl_thread,
    sq_cmpl_rob_tag,
    sq_cmpl_trap,
    sq_cmpl_cause,
    l1dr_req_ready,
    l1dr_resp_valid,
    l1dr_resp_status,
    l1dr_resp_mshr,
    l1dr_req_valid,
    l1dr_req_thread,
    l1dr_req_kind,
    l1dr_req_addr,
    l1dr_req_data,
    l1dr_req_mask,
    amo_dr_ready,
    amo_dr_resp_valid,
    amo_dr_resp_status,
    amo_dr_resp_mshr,
    amo_sq_cmpl_ready,
    cmpl_valid,
    cmpl_thread,
    cmpl_rob_tag,
    cmpl_trap,
    cmpl_cause,
    cmpl_data,
    amo_disp_ready
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                                clk;
  input  wire                                rst_n;

  // dispatch
  input  wire [DISP_SLOTS*TID_W-1:0]         disp_thread;
  input  wire [DISP_SLOTS*KIND_W-1:0]        disp_kind;
  input  wire [DISP_SLOTS*ROB_TAG_W-1:0]     disp_rob_tag;
  input  wire [DISP_SLOTS*AMO_OP_W-1:0]      disp_amo_op;
  input  wire [DISP_SLOTS-1:0]               disp_aq;
  input  wire [DISP_SLOTS-1:0]               disp_rl;
  input  wire [DISP_SLOTS*FENCE_W-1:0]       disp_fence_pred;
  input  wire [DISP_SLOTS*FENCE_W-1:0]       disp_fence_succ;
  input  wire [DISP_SLOTS-1:0]               alloc_accept_d0;

  // registered flush
  input  wire                                alloc_flush_f1;
  input  wire [TID_W-1:0]                    alloc_flush_thread_f1;
  input  wire [ROB_TAG_W-1:0]                alloc_flush_rob_tag_f1;

  // ROB head and L1 invalidation
  input  wire [NAS_THREADS-1:0]              head_valid;
  input  wire [NAS_THREADS*ROB_TAG_W-1:0]    head_rob_tag;
  input  wire                                l1inv_valid;
  input  wire [LINE_ADDR_W-1:0]              l1inv_line;

  // SQ drain
  input  wire                                sq_dr_valid;
  input  wire [TID_W-1:0]                    sq_dr_thread;
  input  wire [DRAIN_KIND_W-1:0]             sq_dr_kind;
  input  wire [PA_W-1:0]                     sq_dr_addr;
  input  wire [DATA_W-1:0]                   sq_dr_data;
  input  wire [MASK_W-1:0]                   sq_dr_mask;

  // SQ completion offer
  input  wire                                sq_cmpl_valid;
  input  wire [TID_W-1:0]                    sq_cmpl_thread;
  input  wire [ROB_TAG_W-1:0]                sq_cmpl_rob_tag;
  input  wire                                sq_cmpl_trap;
  input  wire [CAUSE_W-1:0]                  sq_cmpl_cause;

  // L1 drain port
  input  wire                                l1dr_req_ready;
  input  wire                                l1dr_resp_valid;
  input  wire [L1_STATUS_W-1:0]              l1dr_resp_status;
  input  wire [MSHR_W-1:0]                   l1dr_resp_mshr;
  output wire                                l1dr_req_valid;
  output wire [TID_W-1:0]                    l1dr_req_thread;
  output wire [DRAIN_KIND_W-1:0]             l1dr_req_kind;
  output wire [PA_W-1:0]                     l1dr_req_addr;
  output wire [DATA_W-1:0]                   l1dr_req_data;
  output wire [MASK_W-1:0]                   l1dr_req_mask;

  // drain handshake and responses to the SQ
  output wire                                amo_dr_ready;
  output wire                                amo_dr_resp_valid;
  output wire [L1_STATUS_W-1:0]              amo_dr_resp_status;
  output wire [MSHR_W-1:0]                   amo_dr_resp_mshr;

  // completion
  output wire                                amo_sq_cmpl_ready;
  output wire                                cmpl_valid;
  output wire [TID_W-1:0]                    cmpl_thread;
  output wire [ROB_TAG_W-1:0]                cmpl_rob_tag;
  output wire                                cmpl_trap;
  output wire [CAUSE_W-1:0]                  cmpl_cause;
  output wire [DATA_W-1:0]                   cmpl_data;

  // dispatch ready
  output wire [NAS_THREADS-1:0]              amo_disp_ready;

  // ===========================================================================
  // Queue of ops reported as illegal
  // ===========================================================================
  localparam integer QUEUE_DEPTH = 4;
  localparam integer QUEUE_PTR_W = 2;
  localparam integer QUEUE_CNT_W = 3;

  // Room for one more dispatch group is kept, because nas_alloc gates the
  // same cycle's acceptance with amo_disp_ready.
  localparam integer QUEUE_ROOM  = QUEUE_DEPTH - DISP_SLOTS;
  localparam [QUEUE_CNT_W-1:0] QUEUE_READY_MAX = QUEUE_ROOM[QUEUE_CNT_W-1:0];

  // ROB tag a is older than b
  function automatic rob_older;
    input [ROB_TAG_W-1:0] a;
    input [ROB_TAG_W-1:0] b;
    reg   [ROB_TAG_W-1:0] diff;
    begin
      diff      = a - b;
      rob_older = diff[ROB_TAG_W-1];
    end
  endfunction

  // ===========================================================================
  // Out of reset
  // ===========================================================================
  reg                                        run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Drain pass-through
  // ===========================================================================
  assign l1dr_req_valid  = run_q && sq_dr_valid;
  assign l1dr_req_thread = sq_dr_thread;
  assign l1dr_req_kind   = sq_dr_kind;
  assign l1dr_req_addr   = sq_dr_addr;
  assign l1dr_req_data   = sq_dr_data;
  assign l1dr_req_mask   = sq_dr_mask;

  assign amo_dr_ready       = run_q && l1dr_req_ready;
  assign amo_dr_resp_valid  = run_q && l1dr_resp_valid;
  assign amo_dr_resp_status = l1dr_resp_status;
  assign amo_dr_resp_mshr   = l1dr_resp_mshr;

  // ===========================================================================
  // Dispatch decode
  // ===========================================================================
  wire [DISP_SLOTS-1:0]                      push;
  wire [QUEUE_CNT_W-1:0]                     push_count;

  genvar slot;
  generate
    for (slot = 0; slot < DISP_SLOTS; slot = slot + 1) begin : g_push
      wire [KIND_W-1:0] kind = disp_kind[slot*KIND_W+:KIND_W];

      assign push[slot] = alloc_accept_d0[slot] &&
                          ((kind == KIND_LR) || (kind == KIND_SC) ||
                           (kind == KIND_AMO) || (kind == KIND_FENCE));
    end
  endgenerate

  assign push_count = {{(QUEUE_CNT_W - 1) {1'b0}}, push[0]} +
                      {{(QUEUE_CNT_W - 1) {1'b0}}, push[1]};

  // ===========================================================================
  // Queue state
  // ===========================================================================
  reg  [QUEUE_DEPTH-1:0]                     queue_live_q;
  reg  [QUEUE_DEPTH*TID_W-1:0]               queue_thread_q;
  reg  [QUEUE_DEPTH*ROB_TAG_W-1:0]           queue_rob_tag_q;
  reg  [QUEUE_PTR_W:0]                       queue_head_q;
  reg  [QUEUE_PTR_W:0]                       queue_tail_q;

  wire [QUEUE_CNT_W-1:0]                     queue_count;
  wire [QUEUE_PTR_W-1:0]                     head_index;
  wire [QUEUE_PTR_W-1:0]                     push_index0;
  wire [QUEUE_PTR_W-1:0]                     push_index1;
  wire [QUEUE_DEPTH-1:0]                     queue_kill;

  assign queue_count = queue_tail_q - queue_head_q;
  assign head_index  = queue_head_q[QUEUE_PTR_W-1:0];
  assign push_index0 = queue_tail_q[QUEUE_PTR_W-1:0];
  assign push_index1 = queue_tail_q[QUEUE_PTR_W-1:0] + {{(QUEUE_PTR_W - 1) {1'b0}}, push[0]};

  genvar entry;
  generate
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin : g_kill
      assign queue_kill[entry] = alloc_flush_f1 &&
                                 (queue_thread_q[entry*TID_W+:TID_W] == alloc_flush_thread_f1) &&
                                 !rob_older(queue_rob_tag_q[entry*ROB_TAG_W+:ROB_TAG_W],
                                            alloc_flush_rob_tag_f1);
    end
  endgenerate

  // A killed op stays in its slot as a dead entry and is popped without a
  // report when it reaches the head, so the queue never closes gaps.
  wire                                       head_occupied;
  wire                                       head_live;
  wire                                       head_drop;

  assign head_occupied = (queue_count != {QUEUE_CNT_W{1'b0}});
  assign head_live     = head_occupied && queue_live_q[head_index] && !queue_kill[head_index];
  assign head_drop     = head_occupied && !head_live;

  // ===========================================================================
  // Completion arbitration
  // ===========================================================================
  reg                                        sq_turn_q;

  wire                                       sq_take;
  wire                                       queue_grant;
  wire                                       queue_pop;

  assign amo_sq_cmpl_ready = run_q && (!head_live || sq_turn_q);
  assign sq_take           = sq_cmpl_valid && amo_sq_cmpl_ready;
  assign queue_grant       = run_q && head_live && (!sq_cmpl_valid || !sq_turn_q);
  assign queue_pop         = queue_grant || head_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_turn_q <= 1'b0;
    end else if (run_q && sq_cmpl_valid && head_live) begin
      sq_turn_q <= !sq_turn_q;
    end
  end

  assign cmpl_valid   = sq_take || queue_grant;
  assign cmpl_thread  = sq_take ? sq_cmpl_thread : queue_thread_q[head_index*TID_W+:TID_W];
  assign cmpl_rob_tag = sq_take ? sq_cmpl_rob_tag :
                                  queue_rob_tag_q[head_index*ROB_TAG_W+:ROB_TAG_W];
  assign cmpl_trap    = sq_take ? sq_cmpl_trap : 1'b1;
  assign cmpl_cause   = sq_take ? sq_cmpl_cause : CAUSE_ILLEGAL;
  assign cmpl_data    = {DATA_W{1'b0}};

  // ===========================================================================
  // Queue update
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q <= {(QUEUE_PTR_W + 1) {1'b0}};
      queue_tail_q <= {(QUEUE_PTR_W + 1) {1'b0}};
    end else begin
      queue_head_q <= queue_head_q + {{QUEUE_PTR_W{1'b0}}, queue_pop};
      queue_tail_q <= queue_tail_q + push_count;
    end
  end

  generate
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin : g_entry
      localparam [QUEUE_PTR_W-1:0] INDEX = entry;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          queue_live_q[entry]                             <= 1'b0;
          queue_thread_q[entry*TID_W+:TID_W]              <= {TID_W{1'b0}};
          queue_rob_tag_q[entry*ROB_TAG_W+:ROB_TAG_W]     <= {ROB_TAG_W{1'b0}};
        end else if (push[0] && (push_index0 == INDEX)) begin
          queue_live_q[entry]                             <= 1'b1;
          queue_thread_q[entry*TID_W+:TID_W]              <= disp_thread[0+:TID_W];
          queue_rob_tag_q[entry*ROB_TAG_W+:ROB_TAG_W]     <= disp_rob_tag[0+:ROB_TAG_W];
        end else if (push[1] && (push_index1 == INDEX)) begin
          queue_live_q[entry]                             <= 1'b1;
          queue_thread_q[entry*TID_W+:TID_W]              <= disp_thread[TID_W+:TID_W];
          queue_rob_tag_q[entry*ROB_TAG_W+:ROB_TAG_W]     <= disp_rob_tag[ROB_TAG_W+:ROB_TAG_W];
        end else if ((queue_pop && (head_index == INDEX)) || queue_kill[entry]) begin
          queue_live_q[entry] <= 1'b0;
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Dispatch ready
  // ===========================================================================
  wire [QUEUE_CNT_W-1:0]                     queue_count_next;
  reg                                        disp_ready_q;

  assign queue_count_next = queue_count + push_count - {{(QUEUE_CNT_W - 1) {1'b0}}, queue_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_ready_q <= 1'b0;
    end else begin
      disp_ready_q <= (queue_count_next <= QUEUE_READY_MAX);
    end
  end

  assign amo_disp_ready = {NAS_THREADS{disp_ready_q}};

endmodule
