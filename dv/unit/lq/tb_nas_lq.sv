// =============================================================================
// tb_nas_lq.sv : load queue unit smoke test
// =============================================================================

module tb_nas_lq;

`include "nas_params.vh"
`include "nas_defs.vh"

  // ===========================================================================
  // Clock, reset and DUT ports
  // ===========================================================================
  logic                                clk;
  logic                                rst_n;

  logic [DISP_SLOTS*TID_W-1:0]         disp_thread;
  logic [DISP_SLOTS*KIND_W-1:0]        disp_kind;
  logic [DISP_SLOTS*SIZE_W-1:0]        disp_size;
  logic [DISP_SLOTS-1:0]               disp_signed;
  logic [DISP_SLOTS*ROB_TAG_W-1:0]     disp_rob_tag;
  logic [DISP_SLOTS-1:0]               alloc_lq_wr_d0;
  logic [DISP_SLOTS*LQ_IDX_W-1:0]      alloc_lq_idx_d0;
  logic [DISP_SLOTS*TAG_W-1:0]         alloc_load_tag_d0;
  logic [DISP_SLOTS*TAG_W-1:0]         alloc_store_tag_d0;
  logic [DISP_SLOTS*PRED_IDX_W-1:0]    pred_hash_d0;
  logic [DISP_SLOTS-1:0]               alloc_lq_commit;
  logic [DISP_SLOTS*LQ_IDX_W-1:0]      alloc_lq_commit_idx;
  logic [NAS_THREADS*TAG_W-1:0]        alloc_sq_head_tag;
  logic                                alloc_flush_f1;
  logic [TID_W-1:0]                    alloc_flush_thread_f1;
  logic [ROB_TAG_W-1:0]                alloc_flush_rob_tag_f1;
  logic [DISP_SLOTS-1:0]               pred_row_wr_d2;
  logic [DISP_SLOTS*LQ_IDX_W-1:0]      pred_row_lq_idx_d2;
  logic [DISP_SLOTS*SQ_ENTRIES-1:0]    pred_fp_d2;
  logic [DISP_SLOTS*SQ_ENTRIES-1:0]    pred_fp1_d2;
  logic [LD_PIPES*LQ_ENTRIES-1:0]      lsm_sel_c0;
  logic [LD_PIPES-1:0]                 lsm_sel_valid_c0;
  logic [LD_PIPES*LQ_ENTRIES-1:0]      lsm_grant_c1;
  logic [LD_PIPES-1:0]                 lsm_grant_valid_c1;
  logic [LQ_ENTRIES*LQ_ENTRIES-1:0]    lsm_older;
  logic [LD_PIPES-1:0]                 ldp_ag_wr_a2;
  logic [LD_PIPES*LQ_IDX_W-1:0]        ldp_ag_idx_a2;
  logic [LD_PIPES*PA_W-1:0]            ldp_ag_addr_a2;
  logic [LD_PIPES*MASK_W-1:0]          ldp_ag_mask_a2;
  logic [LD_PIPES-1:0]                 ldp_ag_trap_a2;
  logic [LD_PIPES*CAUSE_W-1:0]         ldp_ag_cause_a2;
  logic [LD_PIPES-1:0]                 ldp_fwd_valid_c2;
  logic [LD_PIPES*LQ_IDX_W-1:0]        ldp_fwd_idx_c2;
  logic [LD_PIPES-1:0]                 ldp_fwd_hit_c2;
  logic [LD_PIPES*TAG_W-1:0]           ldp_fwd_tag_c2;
  logic [LD_PIPES-1:0]                 ldp_res_valid_c3;
  logic [LD_PIPES*LQ_IDX_W-1:0]        ldp_res_idx_c3;
  logic [LD_PIPES*RES_KIND_W-1:0]      ldp_res_kind_c3;
  logic [LD_PIPES*MSHR_W-1:0]          ldp_res_mshr_c3;
  logic [LD_PIPES*TAG_W-1:0]           ldp_res_wait_tag_c3;
  logic [LD_PIPES-1:0]                 ldp_wait_hint_valid_c4;
  logic [LD_PIPES*LQ_IDX_W-1:0]        ldp_wait_hint_idx_c4;
  logic [LD_PIPES*TID_W-1:0]           ldp_wait_hint_thread_c4;
  logic [LD_PIPES*DIST_W-1:0]          ldp_wait_hint_dist_c4;
  logic                                l1fill_valid;
  logic [MSHR_W-1:0]                   l1fill_mshr;
  logic                                l1inv_valid;
  logic [LINE_ADDR_W-1:0]              l1inv_line;
  logic                                l1dr_req_valid;
  logic                                l1dr_req_ready;
  logic [TID_W-1:0]                    l1dr_req_thread;
  logic [PA_W-1:0]                     l1dr_req_addr;
  logic                                sq_rsearch_valid;
  logic [TID_W-1:0]                    sq_rsearch_thread;
  logic [TAG_W-1:0]                    sq_rsearch_tag;
  logic [WORD_ADDR_W-1:0]              sq_rsearch_addr;
  logic [MASK_W-1:0]                   sq_rsearch_mask;
  logic                                sq_psearch_valid;
  logic [TID_W-1:0]                    sq_psearch_thread;
  logic [TAG_W-1:0]                    sq_psearch_tag;
  logic [WORD_ADDR_W-1:0]              sq_psearch_addr;
  logic [MASK_W-1:0]                   sq_psearch_mask;
  logic                                pred_train_ready;
  logic [NAS_THREADS-1:0]              pred_train_pending;
  logic [NAS_THREADS-1:0]              ordf_ready;

  wire  [LQ_ENTRIES-1:0]               lq_valid;
  wire  [LQ_ENTRIES*TID_W-1:0]         lq_thread;
  wire  [LQ_ENTRIES*ROB_TAG_W-1:0]     lq_rob_tag;
  wire  [LQ_ENTRIES*SIZE_W-1:0]        lq_size;
  wire  [LQ_ENTRIES-1:0]               lq_flush_kill;
  wire  [LQ_ENTRIES-1:0]               lq_bound;
  wire  [LQ_ENTRIES-1:0]               lq_issue_ok;
  wire  [LD_PIPES-1:0]                 lq_rd_valid_c1;
  wire  [LD_PIPES*LQ_IDX_W-1:0]        lq_rd_idx_c1;
  wire  [LD_PIPES*TID_W-1:0]           lq_rd_thread_c1;
  wire  [LD_PIPES*ROB_TAG_W-1:0]       lq_rd_rob_tag_c1;
  wire  [LD_PIPES*PA_W-1:0]            lq_rd_addr_c1;
  wire  [LD_PIPES*MASK_W-1:0]          lq_rd_mask_c1;
  wire  [LD_PIPES*SIZE_W-1:0]          lq_rd_size_c1;
  wire  [LD_PIPES-1:0]                 lq_rd_signed_c1;
  wire  [LD_PIPES*TAG_W-1:0]           lq_rd_store_tail_c1;
  wire  [LD_PIPES*SQ_ENTRIES-1:0]      lq_rd_fp_c1;
  wire  [LD_PIPES*SQ_ENTRIES-1:0]      lq_rd_fp1_c1;
  wire  [LD_PIPES-1:0]                 lq_rd_trap_c1;
  wire  [LD_PIPES*CAUSE_W-1:0]         lq_rd_cause_c1;
  wire                                 lq_psearch_done;
  wire  [TID_W-1:0]                    lq_psearch_done_thread;
  wire  [TAG_W-1:0]                    lq_psearch_done_tag;
  wire                                 lq_train_valid;
  wire  [TID_W-1:0]                    lq_train_thread;
  wire  [PRED_IDX_W-1:0]               lq_train_pred_idx;
  wire  [DIST_W-1:0]                   lq_train_dist;
  wire  [NAS_THREADS-1:0]              lq_train_hold;
  wire  [LD_PIPES-1:0]                 lq_wait_hint_valid;
  wire  [LD_PIPES*TID_W-1:0]           lq_wait_hint_thread;
  wire  [LD_PIPES*PRED_IDX_W-1:0]      lq_wait_hint_pred_idx;
  wire  [LD_PIPES*DIST_W-1:0]          lq_wait_hint_dist;
  wire  [NAS_THREADS-1:0]              ordf_valid;
  wire  [NAS_THREADS*ROB_TAG_W-1:0]    ordf_rob_tag;
  wire  [NAS_THREADS-1:0]              lq_ordf_event;
  wire                                 lq_coh_replay_event;

  nas_lq dut (.*);

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Scheduling matrix stand-in
  // ===========================================================================
  // Ages follow allocation order. The grant is the select registered.
  int unsigned alloc_seq [LQ_ENTRIES];
  int unsigned seq_next;

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      for (int j = 0; j < LQ_ENTRIES; j++) begin
        lsm_older[i*LQ_ENTRIES+j] = lq_valid[i] && lq_valid[j] && (lq_thread[i] == lq_thread[j]) &&
                                    (alloc_seq[j] < alloc_seq[i]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsm_grant_c1       <= '0;
      lsm_grant_valid_c1 <= '0;
    end else begin
      for (int p = 0; p < LD_PIPES; p++) begin
        lsm_grant_c1[p*LQ_ENTRIES+:LQ_ENTRIES] <=
            lsm_sel_valid_c0[p] ? lsm_sel_c0[p*LQ_ENTRIES+:LQ_ENTRIES] : '0;
      end
      lsm_grant_valid_c1 <= lsm_sel_valid_c0;
    end
  end

  // ===========================================================================
  // Checks and events
  // ===========================================================================
  int checks = 0;
  int errors = 0;
  int ordf_events [NAS_THREADS];
  int coh_events;

  task automatic check(input logic cond, input string what);
    checks++;
    if (!cond) begin
      errors++;
      $display("ERROR t=%0t: %s", $time, what);
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ordf_events <= '{default: 0};
      coh_events  <= 0;
    end else begin
      for (int t = 0; t < NAS_THREADS; t++) begin
        if (lq_ordf_event[t]) ordf_events[t] <= ordf_events[t] + 1;
      end
      if (lq_coh_replay_event) coh_events <= coh_events + 1;
    end
  end

  // ===========================================================================
  // Drive helpers
  // ===========================================================================
  task automatic idle_inputs();
    disp_thread         = '0;
    disp_kind           = '0;
    disp_size           = '0;
    disp_signed         = '0;
    disp_rob_tag        = '0;
    alloc_lq_wr_d0      = '0;
    alloc_lq_idx_d0     = '0;
    alloc_load_tag_d0   = '0;
    alloc_store_tag_d0  = '0;
    pred_hash_d0        = '0;
    alloc_lq_commit     = '0;
    alloc_lq_commit_idx = '0;
    alloc_flush_f1      = 1'b0;
    alloc_flush_thread_f1  = '0;
    alloc_flush_rob_tag_f1 = '0;
    pred_row_wr_d2      = '0;
    pred_row_lq_idx_d2  = '0;
    pred_fp_d2          = '0;
    pred_fp1_d2         = '0;
    lsm_sel_c0          = '0;
    lsm_sel_valid_c0    = '0;
    ldp_ag_wr_a2        = '0;
    ldp_ag_idx_a2       = '0;
    ldp_ag_addr_a2      = '0;
    ldp_ag_mask_a2      = '0;
    ldp_ag_trap_a2      = '0;
    ldp_ag_cause_a2     = '0;
    ldp_fwd_valid_c2    = '0;
    ldp_fwd_idx_c2      = '0;
    ldp_fwd_hit_c2      = '0;
    ldp_fwd_tag_c2      = '0;
    ldp_res_valid_c3    = '0;
    ldp_res_idx_c3      = '0;
    ldp_res_kind_c3     = '0;
    ldp_res_mshr_c3     = '0;
    ldp_res_wait_tag_c3 = '0;
    ldp_wait_hint_valid_c4  = '0;
    ldp_wait_hint_idx_c4    = '0;
    ldp_wait_hint_thread_c4 = '0;
    ldp_wait_hint_dist_c4   = '0;
    l1fill_valid        = 1'b0;
    l1fill_mshr         = '0;
    l1inv_valid         = 1'b0;
    l1inv_line          = '0;
    l1dr_req_valid      = 1'b0;
    l1dr_req_ready      = 1'b0;
    l1dr_req_thread     = '0;
    l1dr_req_addr       = '0;
    sq_rsearch_valid    = 1'b0;
    sq_rsearch_thread   = '0;
    sq_rsearch_tag      = '0;
    sq_rsearch_addr     = '0;
    sq_rsearch_mask     = '0;
    sq_psearch_valid    = 1'b0;
    sq_psearch_thread   = '0;
    sq_psearch_tag      = '0;
    sq_psearch_addr     = '0;
    sq_psearch_mask     = '0;
  endtask

  // end the current cycle, then clear the one-cycle inputs
  task automatic tick(input int cycles = 1);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      idle_inputs();
    end
  endtask

  // let combinational outputs settle before a check in the same cycle
  task automatic settle();
    #1;
  endtask

  task automatic alloc(input int slot, input int entry, input int thread, input int rob_tag,
                       input int store_tail, input logic [SIZE_W-1:0] size, input logic sign,
                       input int hash);
    alloc_lq_wr_d0[slot]                             = 1'b1;
    alloc_lq_idx_d0[slot*LQ_IDX_W+:LQ_IDX_W]         = LQ_IDX_W'(entry);
    disp_thread[slot*TID_W+:TID_W]                   = TID_W'(thread);
    disp_kind[slot*KIND_W+:KIND_W]                   = KIND_LOAD;
    disp_rob_tag[slot*ROB_TAG_W+:ROB_TAG_W]          = ROB_TAG_W'(rob_tag);
    alloc_store_tag_d0[slot*TAG_W+:TAG_W]            = TAG_W'(store_tail);
    disp_size[slot*SIZE_W+:SIZE_W]                   = SIZE_W'(size);
    disp_signed[slot]                                = sign;
    pred_hash_d0[slot*PRED_IDX_W+:PRED_IDX_W]        = PRED_IDX_W'(hash);
    alloc_seq[entry]                                 = seq_next;
    seq_next++;
  endtask

  task automatic row(input int slot, input int entry, input int fp_bit, input int fp1_bit = -1);
    pred_row_wr_d2[slot]                             = 1'b1;
    pred_row_lq_idx_d2[slot*LQ_IDX_W+:LQ_IDX_W]      = LQ_IDX_W'(entry);
    pred_fp_d2[slot*SQ_ENTRIES+:SQ_ENTRIES]          = '0;
    pred_fp1_d2[slot*SQ_ENTRIES+:SQ_ENTRIES]         = '0;
    if (fp_bit >= 0) pred_fp_d2[slot*SQ_ENTRIES+fp_bit] = 1'b1;
    if (fp1_bit >= 0) pred_fp1_d2[slot*SQ_ENTRIES+fp1_bit] = 1'b1;
  endtask

  task automatic ag(input int pipe, input int entry, input logic [PA_W-1:0] addr,
                    input logic [MASK_W-1:0] mask, input logic trap = 1'b0);
    ldp_ag_wr_a2[pipe]                               = 1'b1;
    ldp_ag_idx_a2[pipe*LQ_IDX_W+:LQ_IDX_W]           = LQ_IDX_W'(entry);
    ldp_ag_addr_a2[pipe*PA_W+:PA_W]                  = addr;
    ldp_ag_mask_a2[pipe*MASK_W+:MASK_W]              = trap ? '0 : mask;
    ldp_ag_trap_a2[pipe]                             = trap;
    ldp_ag_cause_a2[pipe*CAUSE_W+:CAUSE_W]           = trap ? CAUSE_LD_MISALIGN : '0;
  endtask

  task automatic sel(input int entry);
    lsm_sel_valid_c0[entry%LD_PIPES]                 = 1'b1;
    lsm_sel_c0[(entry%LD_PIPES)*LQ_ENTRIES+entry]    = 1'b1;
  endtask

  task automatic fwd(input int entry, input logic hit, input int tag);
    ldp_fwd_valid_c2[entry%LD_PIPES]                 = 1'b1;
    ldp_fwd_idx_c2[(entry%LD_PIPES)*LQ_IDX_W+:LQ_IDX_W] = LQ_IDX_W'(entry);
    ldp_fwd_hit_c2[entry%LD_PIPES]                   = hit;
    ldp_fwd_tag_c2[(entry%LD_PIPES)*TAG_W+:TAG_W]    = TAG_W'(tag);
  endtask

  task automatic res(input int entry, input logic [RES_KIND_W-1:0] kind, input int mshr = 0,
                     input int wait_tag = 0);
    ldp_res_valid_c3[entry%LD_PIPES]                 = 1'b1;
    ldp_res_idx_c3[(entry%LD_PIPES)*LQ_IDX_W+:LQ_IDX_W] = LQ_IDX_W'(entry);
    ldp_res_kind_c3[(entry%LD_PIPES)*RES_KIND_W+:RES_KIND_W] = kind;
    ldp_res_mshr_c3[(entry%LD_PIPES)*MSHR_W+:MSHR_W] = MSHR_W'(mshr);
    ldp_res_wait_tag_c3[(entry%LD_PIPES)*TAG_W+:TAG_W] = TAG_W'(wait_tag);
  endtask

  task automatic rsearch(input int thread, input int tag, input logic [PA_W-1:0] addr,
                         input logic [MASK_W-1:0] mask);
    sq_rsearch_valid  = 1'b1;
    sq_rsearch_thread = TID_W'(thread);
    sq_rsearch_tag    = TAG_W'(tag);
    sq_rsearch_addr   = addr[PA_W-1:WORD_OFS_W];
    sq_rsearch_mask   = mask;
  endtask

  task automatic psearch(input int thread, input int tag, input logic [PA_W-1:0] addr,
                         input logic [MASK_W-1:0] mask);
    sq_psearch_valid  = 1'b1;
    sq_psearch_thread = TID_W'(thread);
    sq_psearch_tag    = TAG_W'(tag);
    sq_psearch_addr   = addr[PA_W-1:WORD_OFS_W];
    sq_psearch_mask   = mask;
  endtask

  task automatic hint(input int pipe, input int entry, input int thread, input int distance);
    ldp_wait_hint_valid_c4[pipe]                     = 1'b1;
    ldp_wait_hint_idx_c4[pipe*LQ_IDX_W+:LQ_IDX_W]    = LQ_IDX_W'(entry);
    ldp_wait_hint_thread_c4[pipe*TID_W+:TID_W]       = TID_W'(thread);
    ldp_wait_hint_dist_c4[pipe*DIST_W+:DIST_W]       = DIST_W'(distance);
  endtask

  task automatic flush(input int thread, input int rob_tag);
    alloc_flush_f1         = 1'b1;
    alloc_flush_thread_f1  = TID_W'(thread);
    alloc_flush_rob_tag_f1 = ROB_TAG_W'(rob_tag);
  endtask

  task automatic commit(input int slot, input int entry);
    alloc_lq_commit[slot]                            = 1'b1;
    alloc_lq_commit_idx[slot*LQ_IDX_W+:LQ_IDX_W]     = LQ_IDX_W'(entry);
  endtask

  function automatic logic [ROB_TAG_W-1:0] ordf_tag(input int thread);
    return ordf_rob_tag[thread*ROB_TAG_W+:ROB_TAG_W];
  endfunction

  // a load with its row and address written, ready to issue
  task automatic make_load(input int entry, input int thread, input int rob_tag,
                           input int store_tail, input logic [PA_W-1:0] addr,
                           input logic [MASK_W-1:0] mask, input int hash = 0,
                           input int fp_bit = -1);
    alloc(0, entry, thread, rob_tag, store_tail, SIZE_DOUBLE, 1'b0, hash);
    tick();
    row(0, entry, fp_bit);
    ag(entry % LD_PIPES, entry, addr, mask);
    tick();
  endtask

  // one full pass C0 to C3
  task automatic run_load(input int entry, input logic hit, input int fwd_tag,
                          input logic [RES_KIND_W-1:0] kind, input int mshr = 0,
                          input int wait_tag = 0);
    sel(entry);
    tick();
    tick();
    fwd(entry, hit, fwd_tag);
    tick();
    res(entry, kind, mshr, wait_tag);
    tick();
  endtask

  // watch a thread's request for a number of cycles
  task automatic expect_no_request(input int thread, input int cycles, input string what);
    logic seen;
    seen = 1'b0;
    repeat (cycles) begin
      settle();
      if (ordf_valid[thread]) seen = 1'b1;
      tick();
    end
    check(!seen, what);
  endtask

  // ===========================================================================
  // Directed sequence
  // ===========================================================================
  localparam integer TRAIN_DEPTH = 4;

  localparam logic [PA_W-1:0] ADDR_A = 56'h0000_1000;
  localparam logic [PA_W-1:0] ADDR_B = 56'h0000_2004;
  localparam logic [PA_W-1:0] ADDR_C = 56'h0000_3000;
  localparam logic [PA_W-1:0] ADDR_D = 56'h0000_4010;
  localparam logic [PA_W-1:0] ADDR_E = 56'h0000_5008;
  localparam logic [PA_W-1:0] ADDR_F = 56'h0000_6020;

  initial begin
    int distance;

    seq_next    = 1;
    for (int e = 0; e < LQ_ENTRIES; e++) alloc_seq[e] = 0;
    rst_n             = 1'b0;
    alloc_sq_head_tag = '0;
    pred_train_ready  = 1'b1;
    pred_train_pending = '0;
    ordf_ready        = '0;
    idle_inputs();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    tick();

    // -------------------------------------------------------------------------
    // Reset state
    // -------------------------------------------------------------------------
    check(lq_valid == '0 && lq_issue_ok == '0, "queue empty after reset");
    check(ordf_valid == '0 && !lq_train_valid && !lq_psearch_done, "outputs idle after reset");

    // -------------------------------------------------------------------------
    // Allocation, row write and address
    // -------------------------------------------------------------------------
    alloc(0, 2, 0, 10, 10, SIZE_DOUBLE, 1'b0, 'h155);
    alloc(1, 3, 0, 11, 10, SIZE_WORD, 1'b1, 'h2aa);
    tick();
    check(lq_valid[2] && lq_valid[3], "two entries allocated");
    check(lq_rob_tag[2*ROB_TAG_W+:ROB_TAG_W] == 10 && lq_rob_tag[3*ROB_TAG_W+:ROB_TAG_W] == 11,
          "ROB tags written");
    check(lq_size[3*SIZE_W+:SIZE_W] == SIZE_WORD && lq_thread[2] == 1'b0, "size and thread");
    check(!lq_issue_ok[2] && !lq_issue_ok[3], "not ready before row and address");

    row(0, 2, 7, 30);
    row(1, 3, -1);
    tick();
    check(!lq_issue_ok[2], "not ready without address");
    ag(0, 2, ADDR_A, 8'hff);
    ag(1, 3, ADDR_B, 8'hf0);
    settle();
    check(!lq_issue_ok[2], "not ready in the address write cycle");
    tick();
    check(lq_issue_ok[2] && lq_issue_ok[3], "ready with row and address");

    // -------------------------------------------------------------------------
    // Select, read port, forward outcome and bind
    // -------------------------------------------------------------------------
    sel(2);
    tick();
    check(!lq_issue_ok[2], "issued at the end of C0");
    settle();
    check(lq_rd_valid_c1[0] && lq_rd_idx_c1[0+:LQ_IDX_W] == 2, "C1 read of entry 2");
    check(lq_rd_addr_c1[0+:PA_W] == ADDR_A && lq_rd_mask_c1[0+:MASK_W] == 8'hff,
          "C1 address and mask");
    check(lq_rd_fp_c1[0+:SQ_ENTRIES] == (48'h1 << 7) && lq_rd_store_tail_c1[0+:TAG_W] == 10,
          "C1 FP and store tail");
    check(lq_rd_fp1_c1[0+:SQ_ENTRIES] == (48'h1 << 30), "C1 FP1 beside the FP");
    check(lq_rd_rob_tag_c1[0+:ROB_TAG_W] == 10 && lq_rd_size_c1[0+:SIZE_W] == SIZE_DOUBLE &&
          !lq_rd_trap_c1[0] && !lq_rd_signed_c1[0], "C1 ROB tag, size, trap");
    tick();
    check(!lq_rd_valid_c1[0], "read port idle after C1");
    fwd(2, 1'b1, 8);
    tick();
    res(2, RES_BOUND);
    tick();
    check(lq_bound[2] && dut.entry_fwd_valid[2] &&
          dut.entry_fwd_tag[2*TAG_W+:TAG_W] == 8, "bound with saved forwarding tag 8");

    sel(3);
    tick();
    settle();
    check(lq_rd_valid_c1[1] && lq_rd_idx_c1[LQ_IDX_W+:LQ_IDX_W] == 3 &&
          lq_rd_signed_c1[1] && lq_rd_fp_c1[SQ_ENTRIES+:SQ_ENTRIES] == '0 &&
          lq_rd_fp1_c1[SQ_ENTRIES+:SQ_ENTRIES] == '0, "C1 read on pipe 1");
    tick();
    fwd(3, 1'b0, 0);
    tick();
    res(3, RES_BOUND);
    tick();

    // -------------------------------------------------------------------------
    // Searches that do not flag
    // -------------------------------------------------------------------------
    // older than the forwarding store, other thread, other word, no overlap,
    // the forwarding store itself, store not older than the load
    rsearch(0, 7, ADDR_A, 8'h01);
    psearch(1, 9, ADDR_A, 8'h01);
    tick();
    rsearch(0, 9, ADDR_A + 8, 8'h01);
    psearch(0, 8, ADDR_A, 8'h01);
    tick();
    rsearch(0, 9, ADDR_B, 8'h0f);
    psearch(0, 10, ADDR_B, 8'hf0);
    tick();
    settle();
    check(!lq_psearch_done, "no report before the fixed latency");
    tick();
    settle();
    check(!lq_psearch_done, "no report four cycles after the search");
    tick();
    settle();
    check(lq_psearch_done && lq_psearch_done_tag == 9 && lq_psearch_done_thread == 1,
          "pre-commit report five cycles after the search");
    tick();
    settle();
    check(lq_psearch_done && lq_psearch_done_tag == 8 && lq_psearch_done_thread == 0,
          "second report");
    tick();
    settle();
    check(lq_psearch_done && lq_psearch_done_tag == 10, "third report");
    tick();
    settle();
    check(!lq_psearch_done, "one report per search");
    expect_no_request(0, 5, "searches that must not flag");
    check(dut.flag_valid == '0, "no flags set");

    // -------------------------------------------------------------------------
    // Searches that flag, oldest select and training
    // -------------------------------------------------------------------------
    rsearch(0, 6, ADDR_B, 8'h30);
    tick();
    tick();
    settle();
    check(!ordf_valid[0], "request not yet registered");
    tick();
    settle();
    check(ordf_valid[0] && ordf_tag(0) == 11, "request for entry 3 three cycles after search");
    check(lq_train_valid && lq_train_thread == 0 && lq_train_pred_idx == 'h2aa &&
          lq_train_dist == 3 && lq_train_hold == 2'b01,
          "training of entry 3 presented and dispatch held as its request is raised");

    // the training of entry 2 waits in the queue and holds dispatch
    tick();
    pred_train_ready = 1'b0;
    psearch(0, 9, ADDR_A, 8'h80);
    tick(3);
    settle();
    check(ordf_valid[0] && ordf_tag(0) == 10, "request moved to the older entry 2");
    check(lq_train_valid && lq_train_pred_idx == 'h155 && lq_train_dist == 0 &&
          lq_train_hold == 2'b01, "training of entry 2 presented as its request is raised");
    tick(PSEARCH_DONE_LAT - 3);
    settle();
    check(lq_psearch_done && lq_psearch_done_tag == 9, "report of the flagging search");
    check(ordf_valid[0] && ordf_tag(0) == 10, "request still names entry 2");
    check(!ordf_valid[1], "no request for thread 1");

    ordf_ready[0]    = 1'b1;
    settle();
    check(lq_ordf_event[0], "transfer event");
    tick();
    ordf_ready = '0;
    settle();
    check(!ordf_valid[0], "quiet after transfer");
    check(lq_train_valid && lq_train_thread == 0 && lq_train_pred_idx == 'h155 &&
          lq_train_dist == 0, "training request for entry 2 at distance 0");
    tick();
    check(lq_train_valid && lq_train_pred_idx == 'h155, "training request held");
    pred_train_ready = 1'b1;
    tick();
    check(!lq_train_valid && lq_train_hold == 2'b00, "training request taken");
    pred_train_pending = 2'b01;
    settle();
    check(lq_train_hold == 2'b01, "hold follows the predictor while it trains");
    pred_train_pending = 2'b00;
    expect_no_request(0, 3, "no request before the answering flush");

    // flush from entry 2: both loads go, nothing is requested
    flush(0, 10);
    settle();
    check(lq_flush_kill[2] && lq_flush_kill[3], "flush kills entries 2 and 3");
    check(!ordf_valid[0] && !lq_issue_ok[2], "killed entries are not requested or ready");
    tick();
    check(!lq_valid[2] && !lq_valid[3], "killed entries freed");
    expect_no_request(0, 3, "no request after the flush");
    check(ordf_events[0] == 1, "one transfer counted");

    // -------------------------------------------------------------------------
    // Recheck marks
    // -------------------------------------------------------------------------
    // search in C0: marked, then forwarded from the marking store
    make_load(4, 1, 20, 15, ADDR_C, 8'h0f, 'h011);
    sel(4);
    rsearch(1, 12, ADDR_C, 8'h01);
    tick();
    tick();
    check(dut.mark_valid[4] && !dut.flag_valid[4], "search in C0 leaves a mark");
    fwd(4, 1'b1, 12);
    tick();
    check(!dut.mark_valid[4] && !dut.flag_valid[4], "mark cleared by forward from its store");
    res(4, RES_BOUND);
    tick();

    // search in C1, resolved in the same cycle as the forward from an older store
    make_load(6, 1, 21, 15, ADDR_C, 8'h0f, 'h022);
    sel(6);
    tick();
    rsearch(1, 12, ADDR_C, 8'h02);
    tick();
    fwd(6, 1'b1, 11);
    settle();
    check(dut.search_mark[6] && !dut.mark_valid[6], "mark arrives with the forward outcome");
    tick();
    check(dut.flag_valid[6] && dut.flag_store[6] &&
          dut.u_search.g_entry[6].flag_tag_q == 12, "mark of store 12 flags a forward from 11");
    res(6, RES_BOUND);
    tick();

    // search in C2 against the saved tag of a younger store
    make_load(8, 1, 22, 15, ADDR_C, 8'h0f, 'h033);
    sel(8);
    tick();
    tick();
    fwd(8, 1'b1, 13);
    rsearch(1, 12, ADDR_C, 8'h04);
    tick();
    res(8, RES_BOUND);
    tick();
    tick();
    check(!dut.flag_valid[8], "search in C2 resolved against the younger forward");

    // the request names entry 6, and moves off when it is flushed
    settle();
    check(ordf_valid[1] && ordf_tag(1) == 21, "thread 1 request for entry 6");
    flush(1, 21);
    settle();
    check(!ordf_valid[1], "request drops in the flush cycle");
    tick();
    expect_no_request(1, 3, "no request for flushed loads");
    check(lq_valid[4] && !lq_valid[6] && !lq_valid[8], "flush kept the older entry");
    commit(0, 4);
    tick();
    check(!lq_valid[4], "commit frees entry 4");

    // -------------------------------------------------------------------------
    // Forwarding walk: marks judged at the FP1 compare
    // -------------------------------------------------------------------------
    // A walking load reports nothing in c2 and its forward outcome with its
    // result in c3. The search of its FP1 store (tag 90) in any cycle from c0
    // to the FP1 compare is covered by the forward from that store.
    for (int k = 0; k < 4; k++) begin
      make_load(50 + 2 * k, 1, 140 + k, 100, ADDR_C, 8'h0f, 'h050 + k);
      sel(50 + 2 * k);
      for (int c = 0; c < 4; c++) begin
        if (c == k) rsearch(1, 90, ADDR_C, 8'h01);
        if (c == 3) begin
          fwd(50 + 2 * k, 1'b1, 90);
          res(50 + 2 * k, RES_BOUND);
        end
        tick();
      end
      tick(3);
      check(dut.entry_bound[50+2*k] && dut.entry_fwd_valid[50+2*k] && !dut.flag_valid[50+2*k],
            $sformatf("search in c%0d covered by the forward from FP1", k));
    end

    // a younger store searched in c1 flags it
    make_load(58, 1, 150, 100, ADDR_C + 8, 8'h0f, 'h058);
    sel(58);
    tick();
    rsearch(1, 95, ADDR_C + 8, 8'h01);
    tick(2);
    fwd(58, 1'b1, 90);
    res(58, RES_BOUND);
    tick(3);
    settle();
    check(dut.flag_store[58] && dut.u_search.g_entry[58].flag_tag_q == 95 &&
          ordf_valid[1] && ordf_tag(1) == 150, "younger store flags the FP1 forward");
    flush(1, 150);
    tick();

    // A mark left in c0 becomes a flag at the FP1 compare in S+3, and the
    // request is raised with the pre-commit report in S+5.
    make_load(60, 1, 160, 100, ADDR_C + 16, 8'h0f, 'h060);
    sel(60);
    psearch(1, 96, ADDR_C + 16, 8'h01);
    tick(3);
    fwd(60, 1'b0, 0);
    res(60, RES_BOUND);
    tick();
    settle();
    check(!ordf_valid[1] && !lq_psearch_done, "no request or report in S+4");
    tick();
    settle();
    check(ordf_valid[1] && ordf_tag(1) == 160 && lq_psearch_done && lq_psearch_done_tag == 96,
          "request and report of a walking load's mark in S+5");
    flush(1, 140);
    tick();

    // -------------------------------------------------------------------------
    // Waits and wake-ups
    // -------------------------------------------------------------------------
    make_load(10, 0, 40, 30, ADDR_D, 8'hff, 'h044);
    run_load(10, 1'b0, 0, RES_MISS, 5);
    check(!lq_issue_ok[10] && dut.entry_miss_wait[10], "miss waits for its fill");
    l1fill_valid = 1'b1;
    l1fill_mshr  = 3;
    tick();
    check(!lq_issue_ok[10], "other fill does not wake");
    l1fill_valid = 1'b1;
    l1fill_mshr  = 5;
    tick();
    check(lq_issue_ok[10], "fill wakes the load");

    sel(10);
    tick(2);
    fwd(10, 1'b0, 0);
    tick();
    res(10, RES_MISS, 7);
    l1fill_valid = 1'b1;
    l1fill_mshr  = 7;
    tick();
    check(lq_issue_ok[10], "miss and fill in one cycle leave the load ready");

    run_load(10, 1'b0, 0, RES_REPLAY);
    for (int c = 0; c < REPLAY_DELAY; c++) begin
      check(!lq_issue_ok[10], "replay delay");
      tick();
    end
    check(lq_issue_ok[10], "ready after the replay delay");

    // a forward that is dropped when the load waits for a drain
    run_load(10, 1'b1, 28, RES_WAIT_DRAIN, 0, 29);
    check(!dut.entry_fwd_valid[10], "saved tag cleared with issued");
    alloc_sq_head_tag[0+:TAG_W] = 27;
    tick(2);
    check(!lq_issue_ok[10], "waits while the head is older than the tag");
    alloc_sq_head_tag[0+:TAG_W] = 29;
    tick();
    check(lq_issue_ok[10], "ready once the head reaches the tag");

    run_load(10, 1'b0, 0, RES_BOUND);
    rsearch(0, 28, ADDR_D, 8'h01);
    tick(3);
    settle();
    check(ordf_valid[0] && ordf_tag(0) == 40, "store 28 flags the load with no saved tag");
    distance = 30 - 1 - 28;
    check(lq_train_valid && lq_train_dist == DIST_W'(distance) && lq_train_pred_idx == 'h044,
          "training distance 1");
    ordf_ready[0] = 1'b1;
    tick();
    ordf_ready = '0;
    settle();
    check(!ordf_valid[0], "quiet after transfer");
    tick();
    flush(0, 40);
    tick();

    // -------------------------------------------------------------------------
    // Same-cycle select and search, trap loads
    // -------------------------------------------------------------------------
    make_load(12, 0, 50, 40, ADDR_D, 8'h0f);
    alloc(0, 14, 0, 51, 40, SIZE_WORD, 1'b0, 0);
    tick();
    row(0, 14, -1);
    ag(0, 14, ADDR_D + 1, 8'h00, 1'b1);
    tick();
    check(lq_issue_ok[14], "trap load is ready to issue");
    sel(14);
    tick();
    settle();
    check(lq_rd_valid_c1[0] && lq_rd_trap_c1[0] && lq_rd_cause_c1[0+:CAUSE_W] == CAUSE_LD_MISALIGN,
          "trap read on C1");
    tick();
    fwd(14, 1'b0, 0);
    tick();
    res(14, RES_TRAP);
    tick();
    check(lq_bound[14], "trap binds");
    rsearch(0, 35, ADDR_D, 8'hff);
    tick(4);
    check(!dut.flag_valid[14], "trap load is never flagged");

    // -------------------------------------------------------------------------
    // Coherence: invalidation
    // -------------------------------------------------------------------------
    // entry 16 is older with no address, entry 18 younger and bound
    alloc(0, 16, 0, 60, 45, SIZE_DOUBLE, 1'b0, 0);
    alloc(1, 18, 0, 61, 45, SIZE_DOUBLE, 1'b0, 'h0aa);
    tick();
    row(0, 16, -1);
    row(1, 18, -1);
    ag(0, 18, ADDR_E, 8'hff);
    tick();
    run_load(18, 1'b0, 0, RES_BOUND);
    l1inv_valid = 1'b1;
    l1inv_line  = ADDR_F[PA_W-1:LINE_OFS_W];
    tick(4);
    check(!dut.flag_valid[18], "invalidation of another line");
    l1inv_valid = 1'b1;
    l1inv_line  = ADDR_E[PA_W-1:LINE_OFS_W];
    tick(2);
    check(dut.flag_valid[18] && !dut.flag_store[18], "invalidation flags the younger load");
    settle();
    check(!ordf_valid[0], "request one cycle later");
    tick();
    settle();
    check(ordf_valid[0] && ordf_tag(0) == 61, "coherence request");
    ordf_ready[0] = 1'b1;
    settle();
    check(lq_coh_replay_event, "coherence replay event");
    tick();
    ordf_ready = '0;
    settle();
    check(!lq_train_valid, "no training for a coherence replay");
    flush(0, 61);
    tick();

    // older load bound: no replay
    ag(0, 16, ADDR_E, 8'hff);
    tick();
    run_load(16, 1'b0, 0, RES_BOUND);
    alloc(0, 20, 0, 62, 45, SIZE_DOUBLE, 1'b0, 0);
    tick();
    row(0, 20, -1);
    ag(0, 20, ADDR_E, 8'hff);
    tick();
    run_load(20, 1'b0, 0, RES_BOUND);
    l1inv_valid = 1'b1;
    l1inv_line  = ADDR_E[PA_W-1:LINE_OFS_W];
    tick(3);
    check(!dut.flag_valid[20], "no replay when the older load is bound");
    flush(0, 60);
    tick();

    // -------------------------------------------------------------------------
    // Coherence: drain of the other thread
    // -------------------------------------------------------------------------
    alloc(0, 22, 1, 70, 50, SIZE_DOUBLE, 1'b0, 0);
    alloc(1, 24, 1, 71, 50, SIZE_DOUBLE, 1'b0, 0);
    tick();
    row(0, 22, -1);
    row(1, 24, -1);
    ag(0, 22, ADDR_F + 8, 8'hff);
    ag(1, 24, ADDR_F, 8'hff);
    tick();
    run_load(24, 1'b0, 0, RES_BOUND);
    // same thread, then refused, then the other thread
    l1dr_req_valid  = 1'b1;
    l1dr_req_ready  = 1'b1;
    l1dr_req_thread = 1'b1;
    l1dr_req_addr   = ADDR_F;
    tick();
    l1dr_req_valid  = 1'b1;
    l1dr_req_ready  = 1'b0;
    l1dr_req_thread = 1'b0;
    l1dr_req_addr   = ADDR_F;
    tick(3);
    check(!dut.flag_valid[24], "own drain or refused drain does not flag");
    l1dr_req_valid  = 1'b1;
    l1dr_req_ready  = 1'b1;
    l1dr_req_thread = 1'b0;
    l1dr_req_addr   = ADDR_F;
    tick(3);
    settle();
    check(dut.flag_valid[24] && ordf_valid[1] && ordf_tag(1) == 71,
          "other thread's drain flags the younger load");
    ordf_ready[1] = 1'b1;
    tick();
    ordf_ready = '0;
    // the answering flush may be older than the named load
    flush(1, 70);
    settle();
    check(lq_flush_kill[22] && lq_flush_kill[24], "thread 1 flushed");
    tick(2);

    // -------------------------------------------------------------------------
    // Flush between threads, and a request raised again in the flush cycle
    // -------------------------------------------------------------------------
    make_load(26, 0, 80, 60, ADDR_A, 8'hff);
    make_load(28, 0, 81, 60, ADDR_A, 8'hff);
    make_load(30, 1, 80, 60, ADDR_A, 8'hff);
    run_load(26, 1'b0, 0, RES_BOUND);
    run_load(28, 1'b0, 0, RES_BOUND);
    run_load(30, 1'b0, 0, RES_BOUND);
    rsearch(0, 55, ADDR_A + 8, 8'hff);
    tick();
    rsearch(0, 56, ADDR_A, 8'h01);
    tick(3);
    settle();
    check(ordf_valid[0] && ordf_tag(0) == 80 && !ordf_valid[1], "thread 0 request for entry 26");
    check(!dut.flag_valid[30], "the search did not touch thread 1");
    ordf_ready[0] = 1'b1;
    tick();
    ordf_ready = '0;
    flush(0, 81);
    settle();
    check(!ordf_valid[0], "a younger flush does not answer the transfer");
    check(lq_flush_kill[28] && !lq_flush_kill[26] && !lq_flush_kill[30], "flush by thread and age");
    tick();
    flush(0, 80);
    settle();
    check(lq_flush_kill[26] && !ordf_valid[0], "the answering flush removes the load");
    flush(0, 80);
    tick();
    check(!lq_valid[26] && lq_valid[30], "thread 1 entry survives");
    commit(0, 30);
    tick();

    // -------------------------------------------------------------------------
    // Training queue full
    // -------------------------------------------------------------------------
    pred_train_ready = 1'b0;
    for (int k = 0; k < TRAIN_DEPTH + 1; k++) begin
      make_load(32 + 2 * k, 0, 100 + k, 70, ADDR_B, 8'hff, 'h100 + k);
      run_load(32 + 2 * k, 1'b0, 0, RES_BOUND);
      rsearch(0, 60 + k, ADDR_B, 8'h01);
      tick(3);
      settle();
      check(ordf_valid[0] && ordf_tag(0) == ROB_TAG_W'(100 + k), "request for the queue test");
      ordf_ready[0] = 1'b1;
      tick();
      ordf_ready = '0;
      flush(0, 100 + k);
      tick();
    end
    check(lq_train_valid && dut.u_ordf.train_count_q == 3'(TRAIN_DEPTH),
          "queue full, last push dropped");
    pred_train_ready = 1'b1;
    for (int k = 0; k < TRAIN_DEPTH; k++) begin
      settle();
      check(lq_train_valid && lq_train_pred_idx == PRED_IDX_W'('h100 + k) &&
            lq_train_dist == DIST_W'(9 - k), "queue order");
      tick();
    end
    check(!lq_train_valid, "queue drained");

    // -------------------------------------------------------------------------
    // Both threads flagged by stores and an invalidation, one transfer cycle
    // -------------------------------------------------------------------------
    alloc(0, 42, 0, 120, 80, SIZE_DOUBLE, 1'b0, 'h1);
    alloc(1, 43, 1, 120, 80, SIZE_DOUBLE, 1'b0, 'h2);
    tick();
    alloc(0, 44, 0, 121, 80, SIZE_DOUBLE, 1'b0, 'h3);
    alloc(1, 45, 1, 121, 80, SIZE_DOUBLE, 1'b0, 'h4);
    row(0, 42, -1);
    row(1, 43, -1);
    tick();
    row(0, 44, -1);
    row(1, 45, -1);
    ag(0, 44, ADDR_C, 8'hff);
    ag(1, 45, ADDR_C, 8'hff);
    tick();
    sel(44);
    sel(45);
    tick(2);
    fwd(44, 1'b0, 0);
    fwd(45, 1'b0, 0);
    tick();
    res(44, RES_BOUND);
    res(45, RES_BOUND);
    tick();
    rsearch(0, 70, ADDR_C, 8'h01);
    psearch(1, 71, ADDR_C, 8'h02);
    l1inv_valid = 1'b1;
    l1inv_line  = ADDR_C[PA_W-1:LINE_OFS_W];
    tick(3);
    settle();
    check(ordf_valid == 2'b11 && ordf_tag(0) == 121 && ordf_tag(1) == 121,
          "requests of both threads");
    check(lq_train_valid && lq_train_thread == 0 && lq_train_pred_idx == 'h3 && lq_train_dist == 9,
          "thread 0 training first");
    check(lq_train_hold == 2'b11, "both threads held as their requests are raised");
    check(dut.flag_store[44] && dut.flag_store[45] && dut.flag_coh[44] && dut.flag_coh[45],
          "store and coherence flags on both loads");
    ordf_ready = 2'b11;
    settle();
    check(lq_ordf_event == 2'b11 && lq_coh_replay_event, "two transfers in one cycle");
    tick();
    ordf_ready = '0;
    settle();
    check(lq_coh_replay_event, "second coherence event one cycle later");
    check(lq_train_valid && lq_train_thread == 1 && lq_train_pred_idx == 'h4 && lq_train_dist == 8,
          "thread 1 training second");
    check(lq_train_hold == 2'b10, "thread 0 released after its training is taken");
    tick();
    settle();
    check(!lq_coh_replay_event, "backlog empty");
    flush(0, 120);
    tick();
    flush(1, 120);
    tick();
    check(!lq_train_valid, "training queue empty");

    // -------------------------------------------------------------------------
    // Training from the youngest flagging store
    // -------------------------------------------------------------------------
    // A younger store flagging the load again pushes a second training, an
    // older one does not.
    pred_train_ready = 1'b0;
    make_load(50, 0, 200, 110, ADDR_B + 8, 8'hff, 'h1aa);
    run_load(50, 1'b0, 0, RES_BOUND);
    rsearch(0, 100, ADDR_B + 8, 8'h01);
    tick(3);
    settle();
    check(ordf_valid[0] && ordf_tag(0) == 200 && lq_train_valid && lq_train_dist == 9,
          "first flag trains distance 9");
    rsearch(0, 104, ADDR_B + 8, 8'h02);
    tick(3);
    check(dut.u_search.g_entry[50].flag_tag_q == 104 && dut.u_ordf.train_count_q == 2,
          "younger store takes the training tag and trains again");
    rsearch(0, 102, ADDR_B + 8, 8'h04);
    tick(3);
    check(dut.u_search.g_entry[50].flag_tag_q == 104 && dut.u_ordf.train_count_q == 2,
          "older store leaves the training tag");
    pred_train_ready = 1'b1;
    settle();
    check(lq_train_valid && lq_train_dist == 9 && lq_train_pred_idx == 'h1aa, "queue head 9");
    tick();
    settle();
    check(lq_train_valid && lq_train_dist == 5 && lq_train_pred_idx == 'h1aa, "then distance 5");
    flush(0, 200);
    tick(2);
    check(!lq_train_valid && lq_train_hold == 2'b00, "queue empty again");

    // -------------------------------------------------------------------------
    // Wait hints
    // -------------------------------------------------------------------------
    // Loads that reported a drain wait offer hints in the next cycle. Each is
    // passed on with its entry's predictor index, pipe 1 only when pipe 0 has
    // no hint of the same thread, and none reaches the training queue or the
    // dispatch hold.
    make_load(52, 0, 60, 120, ADDR_C, 8'hff, 'h0a1);
    make_load(53, 0, 61, 120, ADDR_D, 8'hff, 'h0b2);
    make_load(55, 1, 140, 30, ADDR_E, 8'hff, 'h0c3);
    for (int round = 0; round < 2; round++) begin
      int other;
      other = (round == 0) ? 53 : 55;
      sel(52);
      sel(other);
      tick(2);
      fwd(52, 1'b0, 0);
      fwd(other, 1'b0, 0);
      tick();
      res(52, RES_WAIT_DRAIN, 0, 119);
      res(other, RES_WAIT_DRAIN, 0, (round == 0) ? 119 : 29);
      tick();
      hint(0, 52, 0, 7);
      hint(1, other, (round == 0) ? 0 : 1, 12);
      settle();
      if (round == 0) begin
        check(lq_wait_hint_valid == 2'b01 && lq_wait_hint_pred_idx[0+:PRED_IDX_W] == 'h0a1 &&
              lq_wait_hint_dist[0+:DIST_W] == 7 && lq_wait_hint_thread[0+:TID_W] == 0,
              "two hints of one thread: pipe 0 passed on alone");
      end else begin
        check(lq_wait_hint_valid == 2'b11 &&
              lq_wait_hint_pred_idx[PRED_IDX_W+:PRED_IDX_W] == 'h0c3 &&
              lq_wait_hint_dist[DIST_W+:DIST_W] == 12 && lq_wait_hint_thread[TID_W+:TID_W] == 1,
              "hints of both threads passed on together");
      end
      check(!lq_train_valid && lq_train_hold == 2'b00, "no training queued or held for a hint");
      tick();
      settle();
      check(lq_wait_hint_valid == '0 && !lq_train_valid && lq_train_hold == 2'b00,
            "hint gone, queue and hold still empty");
      alloc_sq_head_tag[0+:TAG_W]     = TAG_W'(119);
      alloc_sq_head_tag[TAG_W+:TAG_W] = TAG_W'(29);
      tick();
      settle();
      check(lq_issue_ok[52] && lq_issue_ok[other], "hinted loads ready once the head reaches the tag");
    end
    alloc_sq_head_tag = '0;
    flush(0, 60);
    tick();
    flush(1, 140);
    tick(2);
    check(!lq_valid[52] && !lq_valid[53] && !lq_valid[55], "hint loads flushed");

    // -------------------------------------------------------------------------
    // Kill in C1 and in the ready cycle
    // -------------------------------------------------------------------------
    make_load(46, 1, 130, 90, ADDR_A, 8'hff);
    make_load(48, 1, 131, 90, ADDR_A, 8'hff);
    flush(1, 131);
    settle();
    check(lq_issue_ok[46] && !lq_issue_ok[48] && lq_flush_kill[48], "ready entry killed");
    tick();
    sel(46);
    tick();
    flush(1, 130);
    settle();
    check(lq_flush_kill[46] && !lq_rd_valid_c1[0], "read port low for an entry killed in C1");
    tick();
    check(lq_valid[46] == 1'b0 && lq_valid[48] == 1'b0, "both freed");

    // -------------------------------------------------------------------------
    // End
    // -------------------------------------------------------------------------
    flush(0, 50);
    tick(2);
    check(lq_valid == '0, "queue empty at the end");
    check(ordf_events[0] == 10 && ordf_events[1] == 2, "transfer events");
    check(coh_events == 4, "coherence replay events");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $display("nas_lq: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (5000) @(posedge clk);
    $fatal(1, "watchdog: no end after 5000 cycles");
  end

endmodule
