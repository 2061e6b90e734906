// =============================================================================
// tb_nas_amo.sv : atomics unit smoke test
// =============================================================================

module tb_nas_amo;

`include "nas_params.vh"
`include "nas_defs.vh"

  localparam integer CYCLES    = 40000;
  localparam integer DRAIN_LEN = 50;
  localparam integer RESET_LEN = 5;

  // ===========================================================================
  // DUT nets
  // ===========================================================================
  logic                              clk;
  logic                              rst_n;
  logic [DISP_SLOTS*TID_W-1:0]       disp_thread;
  logic [DISP_SLOTS*KIND_W-1:0]      disp_kind;
  logic [DISP_SLOTS*ROB_TAG_W-1:0]   disp_rob_tag;
  logic [DISP_SLOTS*AMO_OP_W-1:0]    disp_amo_op;
  logic [DISP_SLOTS-1:0]             disp_aq;
  logic [DISP_SLOTS-1:0]             disp_rl;
  logic [DISP_SLOTS*FENCE_W-1:0]     disp_fence_pred;
  logic [DISP_SLOTS*FENCE_W-1:0]     disp_fence_succ;
  logic [DISP_SLOTS-1:0]             alloc_accept_d0;
  logic                              alloc_flush_f1;
  logic [TID_W-1:0]                  alloc_flush_thread_f1;
  logic [ROB_TAG_W-1:0]              alloc_flush_rob_tag_f1;
  logic [NAS_THREADS-1:0]            head_valid;
  logic [NAS_THREADS*ROB_TAG_W-1:0]  head_rob_tag;
  logic                              l1inv_valid;
  logic [LINE_ADDR_W-1:0]            l1inv_line;
  logic                              sq_dr_valid;
  logic [TID_W-1:0]                  sq_dr_thread;
  logic [DRAIN_KIND_W-1:0]           sq_dr_kind;
  logic [PA_W-1:0]                   sq_dr_addr;
  logic [DATA_W-1:0]                 sq_dr_data;
  logic [MASK_W-1:0]                 sq_dr_mask;
  logic                              sq_cmpl_valid;
  logic [TID_W-1:0]                  sq_cmpl_thread;
  logic [ROB_TAG_W-1:0]              sq_cmpl_rob_tag;
  logic                              sq_cmpl_trap;
  logic [CAUSE_W-1:0]                sq_cmpl_cause;
  logic                              l1dr_req_ready;
  logic                              l1dr_resp_valid;
  logic [L1_STATUS_W-1:0]            l1dr_resp_status;
  logic [MSHR_W-1:0]                 l1dr_resp_mshr;

  wire                               l1dr_req_valid;
  wire  [TID_W-1:0]                  l1dr_req_thread;
  wire  [DRAIN_KIND_W-1:0]           l1dr_req_kind;
  wire  [PA_W-1:0]                   l1dr_req_addr;
  wire  [DATA_W-1:0]                 l1dr_req_data;
  wire  [MASK_W-1:0]                 l1dr_req_mask;
  wire                               amo_dr_ready;
  wire                               amo_dr_resp_valid;
  wire  [L1_STATUS_W-1:0]            amo_dr_resp_status;
  wire  [MSHR_W-1:0]                 amo_dr_resp_mshr;
  wire                               amo_sq_cmpl_ready;
  wire                               cmpl_valid;
  wire  [TID_W-1:0]                  cmpl_thread;
  wire  [ROB_TAG_W-1:0]              cmpl_rob_tag;
  wire                               cmpl_trap;
  wire  [CAUSE_W-1:0]                cmpl_cause;
  wire  [DATA_W-1:0]                 cmpl_data;
  wire  [NAS_THREADS-1:0]            amo_disp_ready;

  nas_amo dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .disp_thread           (disp_thread),
      .disp_kind             (disp_kind),
      .disp_rob_tag          (disp_rob_tag),
      .disp_amo_op           (disp_amo_op),
      .disp_aq               (disp_aq),
      .disp_rl               (disp_rl),
      .disp_fence_pred       (disp_fence_pred),
      .disp_fence_succ       (disp_fence_succ),
      .alloc_accept_d0       (alloc_accept_d0),
      .alloc_flush_f1        (alloc_flush_f1),
      .alloc_flush_thread_f1 (alloc_flush_thread_f1),
      .alloc_flush_rob_tag_f1(alloc_flush_rob_tag_f1),
      .head_valid            (head_valid),
      .head_rob_tag          (head_rob_tag),
      .l1inv_valid           (l1inv_valid),
      .l1inv_line            (l1inv_line),
      .sq_dr_valid           (sq_dr_valid),
      .sq_dr_thread          (sq_dr_thread),
      .sq_dr_kind            (sq_dr_kind),
      .sq_dr_addr            (sq_dr_addr),
      .sq_dr_data            (sq_dr_data),
      .sq_dr_mask            (sq_dr_mask),
      .sq_cmpl_valid         (sq_cmpl_valid),
      .sq_cmpl_thread        (sq_cmpl_thread),
      .sq_cmpl_rob_tag       (sq_cmpl_rob_tag),
      .sq_cmpl_trap          (sq_cmpl_trap),
      .sq_cmpl_cause         (sq_cmpl_cause),
      .l1dr_req_ready        (l1dr_req_ready),
      .l1dr_resp_valid       (l1dr_resp_valid),
      .l1dr_resp_status      (l1dr_resp_status),
      .l1dr_resp_mshr        (l1dr_resp_mshr),
      .l1dr_req_valid        (l1dr_req_valid),
      .l1dr_req_thread       (l1dr_req_thread),
      .l1dr_req_kind         (l1dr_req_kind),
      .l1dr_req_addr         (l1dr_req_addr),
      .l1dr_req_data         (l1dr_req_data),
      .l1dr_req_mask         (l1dr_req_mask),
      .amo_dr_ready          (amo_dr_ready),
      .amo_dr_resp_valid     (amo_dr_resp_valid),
      .amo_dr_resp_status    (amo_dr_resp_status),
      .amo_dr_resp_mshr      (amo_dr_resp_mshr),
      .amo_sq_cmpl_ready     (amo_sq_cmpl_ready),
      .cmpl_valid            (cmpl_valid),
      .cmpl_thread           (cmpl_thread),
      .cmpl_rob_tag          (cmpl_rob_tag),
      .cmpl_trap             (cmpl_trap),
      .cmpl_cause            (cmpl_cause),
      .cmpl_data             (cmpl_data),
      .amo_disp_ready        (amo_disp_ready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  typedef struct {
    bit [TID_W-1:0]     thr;
    bit [ROB_TAG_W-1:0] rob;
    bit                 store;
    bit                 trap;
    bit [CAUSE_W-1:0]   cause;
  } op_t;

  op_t                expected[$];
  op_t                stores[NAS_THREADS][$];
  op_t                offer;
  bit                 offer_v;
  bit [ROB_TAG_W-1:0] next_rob[NAS_THREADS];
  bit                 flush_next;
  bit [TID_W-1:0]     flush_next_thr;
  bit [ROB_TAG_W-1:0] flush_next_rob;
  bit                 dr_accept_d1, dr_accept_d2;

  int errors;
  int cnt_atomic, cnt_store, cnt_flushed, cnt_both, cnt_not_ready, cnt_drains, cnt_drain_wait;
  bit stop_dispatch;

  task automatic check(string what, bit ok);
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR %0t: %s", $time, what);
    end
  endtask

  function automatic bit killed_ref(bit [TID_W-1:0] thr, bit [ROB_TAG_W-1:0] rob);
    int d;
    d = (int'(rob) - int'(alloc_flush_rob_tag_f1) + 256) % 256;
    return alloc_flush_f1 && thr == alloc_flush_thread_f1 && d < 128;
  endfunction

  // ===========================================================================
  // Stimulus for one cycle
  // ===========================================================================
  task automatic drive_cycle();
    bit [KIND_W-1:0] kind;
    bit [TID_W-1:0]  thr;
    int              n;

    // registered flush chosen in the previous cycle
    alloc_flush_f1        = flush_next;
    alloc_flush_thread_f1 = flush_next_thr;
    alloc_flush_rob_tag_f1 = flush_next_rob;

    // dispatch and acceptance; ready of a flushed thread is low in f1
    for (int s = 0; s < DISP_SLOTS; s++) begin
      thr  = TID_W'($urandom);
      case ($urandom_range(9))
        0, 1: kind = KIND_LOAD;
        2, 3, 4: kind = KIND_STORE;
        5: kind = KIND_LR;
        6: kind = KIND_SC;
        7: kind = KIND_AMO;
        default: kind = KIND_FENCE;
      endcase
      disp_thread[s*TID_W+:TID_W]      = thr;
      disp_kind[s*KIND_W+:KIND_W]      = kind;
      disp_rob_tag[s*ROB_TAG_W+:ROB_TAG_W] = next_rob[thr];
      alloc_accept_d0[s] = !stop_dispatch && ($urandom_range(99) < 80) && amo_disp_ready[thr] &&
                           !(alloc_flush_f1 && alloc_flush_thread_f1 == thr);
      if (alloc_accept_d0[s]) next_rob[thr]++;
    end
    if (amo_disp_ready != '1) cnt_not_ready++;
    disp_amo_op     = (DISP_SLOTS * AMO_OP_W)'($urandom);
    disp_aq         = DISP_SLOTS'($urandom);
    disp_rl         = DISP_SLOTS'($urandom);
    disp_fence_pred = (DISP_SLOTS * FENCE_W)'($urandom);
    disp_fence_succ = (DISP_SLOTS * FENCE_W)'($urandom);
    head_valid      = NAS_THREADS'($urandom);
    head_rob_tag    = (NAS_THREADS * ROB_TAG_W)'($urandom);
    l1inv_valid     = 1'($urandom);
    l1inv_line      = LINE_ADDR_W'({$urandom, $urandom});

    // SQ completion offer, withdrawn in the flush cycle when it is killed
    if (!offer_v) begin
      thr = TID_W'($urandom);
      if (stores[thr].size() > 0 && $urandom_range(99) < 70) begin
        offer   = stores[thr].pop_front();
        offer_v = 1'b1;
      end
    end
    sq_cmpl_valid   = offer_v && !killed_ref(offer.thr, offer.rob);
    sq_cmpl_thread  = offer.thr;
    sq_cmpl_rob_tag = offer.rob;
    sq_cmpl_trap    = offer.trap;
    sq_cmpl_cause   = offer.cause;

    // drain requests follow valid/ready
    if (!sq_dr_valid || l1dr_req_ready) begin
      sq_dr_valid  = ($urandom_range(99) < 60);
      sq_dr_thread = TID_W'($urandom);
      sq_dr_kind   = DRAIN_STORE;
      sq_dr_addr   = PA_W'({$urandom, $urandom}) & ~PA_W'(7);
      sq_dr_data   = {$urandom, $urandom};
      sq_dr_mask   = MASK_W'($urandom);
    end
    l1dr_req_ready   = ($urandom_range(99) < 70);
    l1dr_resp_valid  = dr_accept_d2;
    l1dr_resp_status = L1_STATUS_W'($urandom_range(2));
    l1dr_resp_mshr   = MSHR_W'($urandom);

    // flush for the next cycle, aimed near the newest tags
    flush_next     = !stop_dispatch && ($urandom_range(99) < 6);
    flush_next_thr = TID_W'($urandom);
    n              = $urandom_range(6);
    flush_next_rob = next_rob[flush_next_thr] - ROB_TAG_W'(n);
  endtask

  // ===========================================================================
  // Checks for one cycle
  // ===========================================================================
  task automatic check_cycle();
    int hit;
    op_t op;

    // drain pass-through
    check("drain valid", l1dr_req_valid == sq_dr_valid);
    check("drain ready", amo_dr_ready == l1dr_req_ready);
    if (l1dr_req_valid) begin
      check("drain payload", l1dr_req_thread == sq_dr_thread && l1dr_req_kind == sq_dr_kind &&
                             l1dr_req_addr == sq_dr_addr && l1dr_req_data == sq_dr_data &&
                             l1dr_req_mask == sq_dr_mask);
      if (l1dr_req_ready) cnt_drains++;
      else cnt_drain_wait++;
    end
    check("drain response", amo_dr_resp_valid == l1dr_resp_valid);
    if (l1dr_resp_valid)
      check("drain response fields", amo_dr_resp_status == l1dr_resp_status &&
                                     amo_dr_resp_mshr == l1dr_resp_mshr);

    // completion against the scoreboard
    if (sq_cmpl_valid && cmpl_valid && dut.queue_grant) cnt_both++;
    if (cmpl_valid) begin
      hit = -1;
      foreach (expected[i]) begin
        if (hit < 0 && expected[i].thr == cmpl_thread && expected[i].rob == cmpl_rob_tag) hit = i;
      end
      check($sformatf("unexpected completion thread %0d rob %0d", cmpl_thread, cmpl_rob_tag),
            hit >= 0);
      check("completion data", cmpl_data == '0);
      if (hit >= 0) begin
        op = expected[hit];
        expected.delete(hit);
        check("completion trap", cmpl_trap == op.trap);
        if (op.trap) check("completion cause", cmpl_cause == op.cause);
        if (op.store) cnt_store++;
        else cnt_atomic++;
      end
    end
    if (offer_v && sq_cmpl_valid && amo_sq_cmpl_ready) offer_v = 1'b0;
    if (offer_v && killed_ref(offer.thr, offer.rob)) offer_v = 1'b0;

    // flushed ops leave the scoreboard and the store lists
    for (int i = expected.size() - 1; i >= 0; i--) begin
      if (killed_ref(expected[i].thr, expected[i].rob)) begin
        expected.delete(i);
        cnt_flushed++;
      end
    end
    for (int t = 0; t < NAS_THREADS; t++) begin
      for (int i = stores[t].size() - 1; i >= 0; i--) begin
        if (killed_ref(stores[t][i].thr, stores[t][i].rob)) stores[t].delete(i);
      end
    end
    if (alloc_flush_f1) next_rob[alloc_flush_thread_f1] = alloc_flush_rob_tag_f1;

    // ops accepted this cycle
    for (int s = 0; s < DISP_SLOTS; s++) begin
      if (alloc_accept_d0[s]) begin
        op.thr   = disp_thread[s*TID_W+:TID_W];
        op.rob   = disp_rob_tag[s*ROB_TAG_W+:ROB_TAG_W];
        op.store = disp_kind[s*KIND_W+:KIND_W] == KIND_STORE;
        if (op.store) begin
          op.trap  = ($urandom_range(99) < 10);
          op.cause = op.trap ? CAUSE_ST_MISALIGN : '0;
          stores[op.thr].push_back(op);
          expected.push_back(op);
        end else if (disp_kind[s*KIND_W+:KIND_W] != KIND_LOAD) begin
          op.trap  = 1'b1;
          op.cause = CAUSE_ILLEGAL;
          expected.push_back(op);
        end
      end
    end

    dr_accept_d2 = dr_accept_d1;
    dr_accept_d1 = l1dr_req_valid && l1dr_req_ready;
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    errors = 0;
    offer = '{default: '0};
    offer_v = 1'b0;
    flush_next = 1'b0;
    flush_next_thr = '0;
    flush_next_rob = '0;
    stop_dispatch = 1'b0;
    dr_accept_d1 = 1'b0;
    dr_accept_d2 = 1'b0;
    for (int t = 0; t < NAS_THREADS; t++) next_rob[t] = ROB_TAG_W'($urandom);
    rst_n = 1'b0;
    alloc_accept_d0 = '0;
    alloc_flush_f1 = 1'b0;
    sq_dr_valid = 1'b0;
    sq_cmpl_valid = 1'b0;
    l1dr_req_ready = 1'b0;
    l1dr_resp_valid = 1'b0;
    disp_thread = '0;
    disp_kind = '0;
    disp_rob_tag = '0;
    repeat (RESET_LEN) begin
      @(posedge clk);
      #1;
      sq_dr_valid = 1'($urandom);
      l1dr_req_ready = 1'($urandom);
      #1;
      check("drain in reset", !l1dr_req_valid && !amo_dr_ready);
      check("completion in reset", !cmpl_valid && !amo_sq_cmpl_ready && amo_disp_ready == '0);
    end
    sq_dr_valid = 1'b0;
    #1 rst_n = 1'b1;
    @(posedge clk);
    #1;
    for (int cyc = 0; cyc < CYCLES + DRAIN_LEN; cyc++) begin
      stop_dispatch = (cyc >= CYCLES);
      drive_cycle();
      #1;
      check_cycle();
      @(posedge clk);
      #1;
    end

    check("pending at end", expected.size() == 0 && !offer_v);
    $display("atomics reported %0d, stores reported %0d, flushed %0d, both offered %0d",
             cnt_atomic, cnt_store, cnt_flushed, cnt_both);
    $display("cycles with dispatch held %0d, drains %0d, drain waits %0d", cnt_not_ready,
             cnt_drains, cnt_drain_wait);
    check("case not reached", cnt_atomic > 0 && cnt_store > 0 && cnt_flushed > 0 &&
          cnt_both > 0 && cnt_not_ready > 0 && cnt_drains > 0 && cnt_drain_wait > 0);
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED %0d cycles", CYCLES);
    $finish;
  end

endmodule
