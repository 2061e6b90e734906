// =============================================================================
// nas_amo.v : atomics and fences, L1 load, drain and completion ports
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
    alloc_lq_wr_d0,
    alloc_lq_idx_d0,
    alloc_sq_wr_d0,
    alloc_sq_idx_d0,
    alloc_store_tag_d0,
    alloc_sq_head_tag,
    alloc_flush_f1,
    alloc_flush_thread_f1,
    alloc_flush_rob_tag_f1,
    cmt_valid,
    cmt_thread,
    cmt_rob_tag,
    head_valid,
    head_rob_tag,
    l1inv_valid,
    l1inv_line,
    l1fill_valid,
    l1fill_mshr,
    lq_valid,
    lq_thread,
    lq_rob_tag,
    lq_flush_kill,
    lq_bound,
    lq_rd_valid_c1,
    lq_rd_idx_c1,
    ldp_fp_c2,
    ldp_res_valid_c3,
    ldp_res_idx_c3,
    ldp_res_kind_c3,
    ldp_ld_req_valid,
    ldp_ld_req_addr,
    ldp_ld_req_thread,
    ldp_ld_req_lock,
    l1ld_resp_valid,
    l1ld_resp0_status,
    l1ld_resp0_data,
    l1ld_resp0_mshr,
    sq_valid,
    sq_thread,
    sq_rob_tag,
    sq_committed,
    sq_done,
    sq_flush_kill,
    sq_word_addr,
    sq_data,
    sq_mask,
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
    l1ld_req_valid,
    l1ld_req_addr,
    l1ld_req_thread,
    l1ld_req_lock,
    amo_ld_resp_valid,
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
    amo_disp_ready,
    amo_load_hold,
    amo_sel_block,
    amo_lq_lr,
    amo_fp_atomic_c2,
    amo_sq_atomic,
    amo_sq_performed,
    amo_sq_release,
    amo_sq_drain_tag,
    amo_thread_atomic
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                                clk;
  input  wire                                rst_n;

  // dispatch and allocation
  input  wire [DISP_SLOTS*TID_W-1:0]         disp_thread;
  input  wire [DISP_SLOTS*KIND_W-1:0]        disp_kind;
  input  wire [DISP_SLOTS*ROB_TAG_W-1:0]     disp_rob_tag;
  input  wire [DISP_SLOTS*AMO_OP_W-1:0]      disp_amo_op;
  input  wire [DISP_SLOTS-1:0]               disp_aq;
  input  wire [DISP_SLOTS-1:0]               disp_rl;
  input  wire [DISP_SLOTS*FENCE_W-1:0]       disp_fence_pred;
  input  wire [DISP_SLOTS*FENCE_W-1:0]       disp_fence_succ;
  input  wire [DISP_SLOTS-1:0]               alloc_accept_d0;
  input  wire [DISP_SLOTS-1:0]               alloc_lq_wr_d0;
  input  wire [DISP_SLOTS*LQ_IDX_W-1:0]      alloc_lq_idx_d0;
  input  wire [DISP_SLOTS-1:0]               alloc_sq_wr_d0;
  input  wire [DISP_SLOTS*SQ_IDX_W-1:0]      alloc_sq_idx_d0;
  input  wire [DISP_SLOTS*TAG_W-1:0]         alloc_store_tag_d0;
  input  wire [NAS_THREADS*TAG_W-1:0]        alloc_sq_head_tag;

  // registered flush and commit
  input  wire                                alloc_flush_f1;
  input  wire [TID_W-1:0]                    alloc_flush_thread_f1;
  input  wire [ROB_TAG_W-1:0]                alloc_flush_rob_tag_f1;
  input  wire [DISP_SLOTS-1:0]               cmt_valid;
  input  wire [DISP_SLOTS*TID_W-1:0]         cmt_thread;
  input  wire [DISP_SLOTS*ROB_TAG_W-1:0]     cmt_rob_tag;

  // ROB head, invalidation and fill
  input  wire [NAS_THREADS-1:0]              head_valid;
  input  wire [NAS_THREADS*ROB_TAG_W-1:0]    head_rob_tag;
  input  wire                                l1inv_valid;
  input  wire [LINE_ADDR_W-1:0]              l1inv_line;
  input  wire                                l1fill_valid;
  input  wire [MSHR_W-1:0]                   l1fill_mshr;

  // load queue and load pipes
  input  wire [LQ_ENTRIES-1:0]               lq_valid;
  input  wire [LQ_ENTRIES*TID_W-1:0]         lq_thread;
  input  wire [LQ_ENTRIES*ROB_TAG_W-1:0]     lq_rob_tag;
  input  wire [LQ_ENTRIES-1:0]               lq_flush_kill;
  input  wire [LQ_ENTRIES-1:0]               lq_bound;
  input  wire [LD_PIPES-1:0]                 lq_rd_valid_c1;
  input  wire [LD_PIPES*LQ_IDX_W-1:0]        lq_rd_idx_c1;
  input  wire [LD_PIPES*SQ_ENTRIES-1:0]      ldp_fp_c2;
  input  wire [LD_PIPES-1:0]                 ldp_res_valid_c3;
  input  wire [LD_PIPES*LQ_IDX_W-1:0]        ldp_res_idx_c3;
  input  wire [LD_PIPES*RES_KIND_W-1:0]      ldp_res_kind_c3;
  input  wire [LD_PIPES-1:0]                 ldp_ld_req_valid;
  input  wire [LD_PIPES*PA_W-1:0]            ldp_ld_req_addr;
  input  wire [LD_PIPES*TID_W-1:0]           ldp_ld_req_thread;
  input  wire [LD_PIPES-1:0]                 ldp_ld_req_lock;
  input  wire [LD_PIPES-1:0]                 l1ld_resp_valid;
  input  wire [L1_STATUS_W-1:0]              l1ld_resp0_status;
  input  wire [DATA_W-1:0]                   l1ld_resp0_data;
  input  wire [MSHR_W-1:0]                   l1ld_resp0_mshr;

  // store queue
  input  wire [SQ_ENTRIES-1:0]               sq_valid;
  input  wire [SQ_ENTRIES*TID_W-1:0]         sq_thread;
  input  wire [SQ_ENTRIES*ROB_TAG_W-1:0]     sq_rob_tag;
  input  wire [SQ_ENTRIES-1:0]               sq_committed;
  input  wire [SQ_ENTRIES-1:0]               sq_done;
  input  wire [SQ_ENTRIES-1:0]               sq_flush_kill;
  input  wire [SQ_ENTRIES*WORD_ADDR_W-1:0]   sq_word_addr;
  input  wire [SQ_ENTRIES*DATA_W-1:0]        sq_data;
  input  wire [SQ_ENTRIES*MASK_W-1:0]        sq_mask;

  // SQ drain offer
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

  // L1 drain port inputs
  input  wire                                l1dr_req_ready;
  input  wire                                l1dr_resp_valid;
  input  wire [L1_STATUS_W-1:0]              l1dr_resp_status;
  input  wire [MSHR_W-1:0]                   l1dr_resp_mshr;

  // L1 load ports
  output wire [LD_PIPES-1:0]                 l1ld_req_valid;
  output wire [LD_PIPES*PA_W-1:0]            l1ld_req_addr;
  output wire [LD_PIPES*TID_W-1:0]           l1ld_req_thread;
  output wire [LD_PIPES-1:0]                 l1ld_req_lock;
  output wire [LD_PIPES-1:0]                 amo_ld_resp_valid;

  // L1 drain port outputs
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

  // hooks into the other units
  output wire [NAS_THREADS-1:0]              amo_disp_ready;
  output wire [LQ_ENTRIES-1:0]               amo_load_hold;
  output wire [LD_PIPES-1:0]                 amo_sel_block;
  output wire [LQ_ENTRIES-1:0]               amo_lq_lr;
  output wire [LD_PIPES-1:0]                 amo_fp_atomic_c2;
  output wire [SQ_ENTRIES-1:0]               amo_sq_atomic;
  output wire [SQ_ENTRIES-1:0]               amo_sq_performed;
  output wire [SQ_ENTRIES-1:0]               amo_sq_release;
  output wire [NAS_THREADS*TAG_W-1:0]        amo_sq_drain_tag;
  output reg  [NAS_THREADS-1:0]              amo_thread_atomic;

  // rl needs no logic: an atomic runs only at the head once older stores
  // have drained, which orders every older op before it.
  wire                                       unused_rl = ^disp_rl;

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
  // SC and AMO entries
  // ===========================================================================
  wire [SQ_ENTRIES-1:0]                      entry_atomic;
  wire [SQ_ENTRIES-1:0]                      entry_sc;
  wire [SQ_ENTRIES*AMO_OP_W-1:0]             entry_op;
  wire [SQ_ENTRIES-1:0]                      entry_hold;
  wire [SQ_ENTRIES-1:0]                      entry_performed;

  wire                                       exec_release;
  wire                                       exec_perform;
  wire [SQ_ENTRIES-1:0]                      exec_entry;
  wire [TID_W-1:0]                           exec_thread;

  genvar e;
  generate
    for (e = 0; e < SQ_ENTRIES; e = e + 1) begin : g_sq
      localparam [SQ_IDX_W-1:0] INDEX = e;

      reg                                    atomic_q;
      reg                                    sc_q;
      reg  [AMO_OP_W-1:0]                    op_q;
      reg                                    hold_q;
      reg                                    performed_q;

      wire                                   alloc0;
      wire                                   alloc1;
      wire [KIND_W-1:0]                      kind;
      wire                                   aq;

      assign alloc0 = alloc_sq_wr_d0[0] && (alloc_sq_idx_d0[0+:SQ_IDX_W] == INDEX);
      assign alloc1 = alloc_sq_wr_d0[1] && (alloc_sq_idx_d0[SQ_IDX_W+:SQ_IDX_W] == INDEX);
      assign kind   = alloc1 ? disp_kind[KIND_W+:KIND_W] : disp_kind[0+:KIND_W];
      assign aq     = alloc1 ? disp_aq[1] : disp_aq[0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          atomic_q    <= 1'b0;
          sc_q        <= 1'b0;
          op_q        <= {AMO_OP_W{1'b0}};
          hold_q      <= 1'b0;
          performed_q <= 1'b0;
        end else if (alloc0 || alloc1) begin
          atomic_q    <= (kind == KIND_SC) || (kind == KIND_AMO);
          sc_q        <= (kind == KIND_SC);
          op_q        <= alloc1 ? disp_amo_op[AMO_OP_W+:AMO_OP_W] : disp_amo_op[0+:AMO_OP_W];
          hold_q      <= (kind == KIND_AMO) || ((kind == KIND_SC) && aq);
          performed_q <= 1'b0;
        end else begin
          if ((exec_release && exec_entry[e]) || sq_flush_kill[e]) begin
            hold_q <= 1'b0;
          end
          if (exec_perform && exec_entry[e]) begin
            performed_q <= 1'b1;
          end
        end
      end

      assign entry_atomic[e]                    = atomic_q;
      assign entry_sc[e]                        = sc_q;
      assign entry_op[e*AMO_OP_W+:AMO_OP_W]     = op_q;
      assign entry_hold[e]                      = hold_q;
      assign entry_performed[e]                 = performed_q;
    end
  endgenerate

  assign amo_sq_atomic    = entry_atomic;
  assign amo_sq_performed = entry_performed;

  // ===========================================================================
  // Filter count release
  // ===========================================================================
  // An SC or AMO leaves the searched-store filter when its write is in the L1
  // (the unlocking drain accepted) or the SC has its outcome. Its entry is
  // freed only after its commit, and younger loads must not wait that long
  // for a store that has already drained.
  wire                                       exec_sc;
  wire                                       count_release;
  reg  [SQ_ENTRIES-1:0]                      release_q;

  assign exec_sc       = |(exec_entry & entry_sc);
  assign count_release = exec_sc ? exec_perform : exec_release;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= {SQ_ENTRIES{1'b0}};
    end else begin
      release_q <= count_release ? exec_entry : {SQ_ENTRIES{1'b0}};
    end
  end

  assign amo_sq_release = release_q;

  // ===========================================================================
  // Older stores drained
  // ===========================================================================
  wire [NAS_THREADS-1:0]                     drained;
  wire [NAS_THREADS-1:0]                     sq_finish;
  wire [NAS_THREADS-1:0]                     head_done;

  genvar thread;
  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_thread
      localparam [TID_W-1:0] THREAD_ID = thread;

      wire [SQ_ENTRIES-1:0] mine;

      for (e = 0; e < SQ_ENTRIES; e = e + 1) begin : g_mine
        assign mine[e] = (sq_thread[e*TID_W+:TID_W] == THREAD_ID);
      end

      assign drained[thread]   = ~|(sq_valid & sq_committed & mine);
      assign sq_finish[thread] = exec_release && (exec_thread == THREAD_ID) &&
                                 (|(exec_entry & entry_hold));

      // A performed SC or AMO is the oldest entry of its thread and has
      // drained, although its entry waits for commit, so the drain tag of
      // the thread steps over it.
      assign head_done[thread] = |(sq_valid & entry_performed & mine);
      assign amo_sq_drain_tag[thread*TAG_W+:TAG_W] = alloc_sq_head_tag[thread*TAG_W+:TAG_W] +
          {{(TAG_W - 1) {1'b0}}, head_done[thread]};

      // An SC or AMO of the thread in the SQ. A load that forwards from a way
      // of the index table is not exempt from the filter while one is there,
      // because an SC without aq is searched and counted before it runs and
      // is never a way.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          amo_thread_atomic[thread] <= 1'b0;
        end else begin
          amo_thread_atomic[thread] <= |(sq_valid & entry_atomic & mine);
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Forwarding from atomics
  // ===========================================================================
  genvar pipe;
  generate
    for (pipe = 0; pipe < LD_PIPES; pipe = pipe + 1) begin : g_fp
      assign amo_fp_atomic_c2[pipe] = |(ldp_fp_c2[pipe*SQ_ENTRIES+:SQ_ENTRIES] & entry_atomic);
    end
  endgenerate

  // ===========================================================================
  // Reservations
  // ===========================================================================
  wire [LQ_ENTRIES-1:0]                      hold_lr;
  wire [NAS_THREADS-1:0]                     exec_sc_clear;
  wire [NAS_THREADS-1:0]                     resv_valid;
  wire [NAS_THREADS*WORD_ADDR_W-1:0]         resv_addr;
  reg  [NAS_THREADS-1:0]                     resv_set;
  reg  [NAS_THREADS*WORD_ADDR_W-1:0]         resv_set_addr;

  // An LR sets the reservation of its thread with its L1 request.
  always @(*) begin : p_resv_set
    integer p;
    resv_set      = {NAS_THREADS{1'b0}};
    resv_set_addr = {(NAS_THREADS * WORD_ADDR_W) {1'b0}};
    for (p = 0; p < LD_PIPES; p = p + 1) begin
      if (ldp_ld_req_valid[p] && lq_rd_valid_c1[p] &&
          hold_lr[lq_rd_idx_c1[p*LQ_IDX_W+:LQ_IDX_W]]) begin
        resv_set[ldp_ld_req_thread[p*TID_W+:TID_W]] = 1'b1;
        resv_set_addr[ldp_ld_req_thread[p*TID_W+:TID_W]*WORD_ADDR_W+:WORD_ADDR_W] =
            ldp_ld_req_addr[p*PA_W+WORD_OFS_W+:WORD_ADDR_W];
      end
    end
  end

  nas_amo_resv u_resv (
      .clk         (clk),
      .rst_n       (rst_n),
      .set_valid   (resv_set),
      .set_addr    (resv_set_addr),
      .sc_clear    (exec_sc_clear),
      .inv_valid   (l1inv_valid),
      .inv_line    (l1inv_line),
      .drain_valid (l1dr_req_valid && l1dr_req_ready),
      .drain_thread(l1dr_req_thread),
      .drain_addr  (l1dr_req_addr[PA_W-1:WORD_OFS_W]),
      .resv_valid  (resv_valid),
      .resv_addr   (resv_addr)
  );

  // ===========================================================================
  // SC and AMO sequencer
  // ===========================================================================
  reg                                        held_sq_q;
  reg                                        own_flight1_q;
  reg                                        own_flight2_q;
  reg                                        lock_flight1_q;
  reg                                        lock_flight2_q;

  wire                                       exec_sel_block;
  wire                                       exec_ld_req_valid;
  wire [PA_W-1:0]                            exec_ld_req_addr;
  wire [TID_W-1:0]                           exec_ld_req_thread;
  wire                                       exec_drain_gate;
  wire                                       exec_dr_valid;
  wire [TID_W-1:0]                           exec_dr_thread;
  wire [DRAIN_KIND_W-1:0]                    exec_dr_kind;
  wire [PA_W-1:0]                            exec_dr_addr;
  wire [DATA_W-1:0]                          exec_dr_data;
  wire [MASK_W-1:0]                          exec_dr_mask;
  wire                                       exec_rep_valid;
  wire [TID_W-1:0]                           exec_rep_thread;
  wire [ROB_TAG_W-1:0]                       exec_rep_rob_tag;
  wire [DATA_W-1:0]                          exec_rep_data;
  wire                                       exec_rep_ready;
  wire                                       exec_active;

  nas_amo_exec u_exec (
      .clk               (clk),
      .rst_n             (rst_n),
      .head_valid        (head_valid),
      .head_rob_tag      (head_rob_tag),
      .sq_valid          (sq_valid),
      .sq_thread         (sq_thread),
      .sq_rob_tag        (sq_rob_tag),
      .sq_done           (sq_done),
      .drained           (drained),
      .sq_flush_kill     (sq_flush_kill),
      .sq_word_addr      (sq_word_addr),
      .sq_data           (sq_data),
      .sq_mask           (sq_mask),
      .entry_atomic      (entry_atomic),
      .entry_sc          (entry_sc),
      .entry_op          (entry_op),
      .entry_performed   (entry_performed),
      .resv_valid        (resv_valid),
      .resv_addr         (resv_addr),
      .port_held         (held_sq_q),
      .dr_ready          (run_q && l1dr_req_ready),
      .dr_resp_valid     (run_q && l1dr_resp_valid && own_flight2_q),
      .dr_resp_status    (l1dr_resp_status),
      .dr_resp_mshr      (l1dr_resp_mshr),
      .ld_resp_valid     (l1ld_resp_valid[0] && lock_flight2_q),
      .ld_resp_status    (l1ld_resp0_status),
      .ld_resp_data      (l1ld_resp0_data),
      .ld_resp_mshr      (l1ld_resp0_mshr),
      .l1fill_valid      (l1fill_valid),
      .l1fill_mshr       (l1fill_mshr),
      .rep_ready         (exec_rep_ready),
      .exec_sel_block    (exec_sel_block),
      .exec_ld_req_valid (exec_ld_req_valid),
      .exec_ld_req_addr  (exec_ld_req_addr),
      .exec_ld_req_thread(exec_ld_req_thread),
      .exec_drain_gate   (exec_drain_gate),
      .exec_dr_valid     (exec_dr_valid),
      .exec_dr_thread    (exec_dr_thread),
      .exec_dr_kind      (exec_dr_kind),
      .exec_dr_addr      (exec_dr_addr),
      .exec_dr_data      (exec_dr_data),
      .exec_dr_mask      (exec_dr_mask),
      .exec_rep_valid    (exec_rep_valid),
      .exec_rep_thread   (exec_rep_thread),
      .exec_rep_rob_tag  (exec_rep_rob_tag),
      .exec_rep_data     (exec_rep_data),
      .exec_sc_clear     (exec_sc_clear),
      .exec_release      (exec_release),
      .exec_perform      (exec_perform),
      .exec_entry        (exec_entry),
      .exec_thread       (exec_thread),
      .exec_active       (exec_active)
  );

  // ===========================================================================
  // L1 load ports
  // ===========================================================================
  // The locked load takes pipe 0's request slot in a cycle after the matrix
  // selected nothing for pipe 0, and its response is kept from the pipe.
  assign amo_sel_block = {{(LD_PIPES - 1) {1'b0}}, exec_sel_block};

  generate
    for (pipe = 0; pipe < LD_PIPES; pipe = pipe + 1) begin : g_ld_port
      if (pipe == 0) begin : g_lock
        assign l1ld_req_valid[pipe]  = ldp_ld_req_valid[pipe] || exec_ld_req_valid;
        assign l1ld_req_addr[pipe*PA_W+:PA_W] = exec_ld_req_valid ? exec_ld_req_addr :
                                                                    ldp_ld_req_addr[pipe*PA_W+:PA_W];
        assign l1ld_req_thread[pipe*TID_W+:TID_W] = exec_ld_req_valid ? exec_ld_req_thread :
            ldp_ld_req_thread[pipe*TID_W+:TID_W];
        assign l1ld_req_lock[pipe]   = ldp_ld_req_lock[pipe] || exec_ld_req_valid;
        assign amo_ld_resp_valid[pipe] = l1ld_resp_valid[pipe] && !lock_flight2_q;
      end else begin : g_pass
        assign l1ld_req_valid[pipe]  = ldp_ld_req_valid[pipe];
        assign l1ld_req_addr[pipe*PA_W+:PA_W] = ldp_ld_req_addr[pipe*PA_W+:PA_W];
        assign l1ld_req_thread[pipe*TID_W+:TID_W] = ldp_ld_req_thread[pipe*TID_W+:TID_W];
        assign l1ld_req_lock[pipe]   = ldp_ld_req_lock[pipe];
        assign amo_ld_resp_valid[pipe] = l1ld_resp_valid[pipe];
      end
    end
  endgenerate

  // ===========================================================================
  // Drain port
  // ===========================================================================
  // A request the L1 has not accepted is shown again in the next cycle. The
  // SQ's request waits while the sequencer gates the port, unless it was
  // already shown.
  wire                                       show_amo;
  wire                                       show_sq;

  assign show_amo = run_q && exec_dr_valid;
  assign show_sq  = run_q && sq_dr_valid && (held_sq_q || (!exec_drain_gate && !exec_dr_valid));

  assign l1dr_req_valid  = show_sq || show_amo;
  assign l1dr_req_thread = show_amo ? exec_dr_thread : sq_dr_thread;
  assign l1dr_req_kind   = show_amo ? exec_dr_kind : sq_dr_kind;
  assign l1dr_req_addr   = show_amo ? exec_dr_addr : sq_dr_addr;
  assign l1dr_req_data   = show_amo ? exec_dr_data : sq_dr_data;
  assign l1dr_req_mask   = show_amo ? exec_dr_mask : sq_dr_mask;

  assign amo_dr_ready       = run_q && l1dr_req_ready && show_sq;
  assign amo_dr_resp_valid  = run_q && l1dr_resp_valid && !own_flight2_q;
  assign amo_dr_resp_status = l1dr_resp_status;
  assign amo_dr_resp_mshr   = l1dr_resp_mshr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_sq_q      <= 1'b0;
      own_flight1_q  <= 1'b0;
      own_flight2_q  <= 1'b0;
      lock_flight1_q <= 1'b0;
      lock_flight2_q <= 1'b0;
    end else begin
      held_sq_q      <= show_sq && !l1dr_req_ready;
      own_flight1_q  <= show_amo && l1dr_req_ready;
      own_flight2_q  <= own_flight1_q;
      lock_flight1_q <= exec_ld_req_valid;
      lock_flight2_q <= lock_flight1_q;
    end
  end

  // ===========================================================================
  // Fences
  // ===========================================================================
  wire                                       fence_rep_valid;
  wire [TID_W-1:0]                           fence_rep_thread;
  wire [ROB_TAG_W-1:0]                       fence_rep_rob_tag;
  wire                                       fence_rep_ready;
  wire [LQ_ENTRIES-1:0]                      fence_hold;

  nas_amo_fence u_fence (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .disp_thread           (disp_thread),
      .disp_kind             (disp_kind),
      .disp_rob_tag          (disp_rob_tag),
      .disp_fence_pred       (disp_fence_pred),
      .disp_fence_succ       (disp_fence_succ),
      .alloc_accept_d0       (alloc_accept_d0),
      .alloc_lq_wr_d0        (alloc_lq_wr_d0),
      .alloc_lq_idx_d0       (alloc_lq_idx_d0),
      .alloc_store_tag_d0    (alloc_store_tag_d0),
      .alloc_sq_head_tag     (amo_sq_drain_tag),
      .alloc_flush_f1        (alloc_flush_f1),
      .alloc_flush_thread_f1 (alloc_flush_thread_f1),
      .alloc_flush_rob_tag_f1(alloc_flush_rob_tag_f1),
      .cmt_valid             (cmt_valid),
      .cmt_thread            (cmt_thread),
      .cmt_rob_tag           (cmt_rob_tag),
      .lq_valid              (lq_valid),
      .lq_thread             (lq_thread),
      .lq_bound              (lq_bound),
      .rep_ready             (fence_rep_ready),
      .rep_valid             (fence_rep_valid),
      .rep_thread            (fence_rep_thread),
      .rep_rob_tag           (fence_rep_rob_tag),
      .fence_hold            (fence_hold),
      .fence_disp_ready      (amo_disp_ready)
  );

  // ===========================================================================
  // Load holds
  // ===========================================================================
  nas_amo_hold u_hold (
      .clk                  (clk),
      .rst_n                (rst_n),
      .disp_thread          (disp_thread),
      .disp_kind            (disp_kind),
      .disp_aq              (disp_aq),
      .alloc_accept_d0      (alloc_accept_d0),
      .alloc_lq_wr_d0       (alloc_lq_wr_d0),
      .alloc_lq_idx_d0      (alloc_lq_idx_d0),
      .alloc_flush_f1       (alloc_flush_f1),
      .alloc_flush_thread_f1(alloc_flush_thread_f1),
      .head_valid           (head_valid),
      .head_rob_tag         (head_rob_tag),
      .drained              (drained),
      .lq_valid             (lq_valid),
      .lq_thread            (lq_thread),
      .lq_rob_tag           (lq_rob_tag),
      .lq_flush_kill        (lq_flush_kill),
      .ldp_res_valid_c3     (ldp_res_valid_c3),
      .ldp_res_idx_c3       (ldp_res_idx_c3),
      .ldp_res_kind_c3      (ldp_res_kind_c3),
      .sq_hold_kill         (entry_hold & sq_flush_kill),
      .sq_finish            (sq_finish),
      .fence_hold           (fence_hold),
      .hold_lr              (hold_lr),
      .amo_load_hold        (amo_load_hold)
  );

  assign amo_lq_lr = hold_lr;

  // ===========================================================================
  // Completion port
  // ===========================================================================
  // An SC or AMO result goes first, since it is at the ROB head. The SQ and
  // the FENCE reports take turns.
  reg                                        sq_turn_q;

  wire                                       sq_take;
  wire                                       fence_take;
  wire                                       exec_take;

  assign exec_rep_ready    = run_q && exec_rep_valid;
  assign amo_sq_cmpl_ready = run_q && !exec_rep_valid && (!fence_rep_valid || sq_turn_q);
  assign fence_rep_ready   = run_q && !exec_rep_valid && (!sq_cmpl_valid || !sq_turn_q);

  assign sq_take    = sq_cmpl_valid && amo_sq_cmpl_ready;
  assign fence_take = fence_rep_valid && fence_rep_ready;
  assign exec_take  = exec_rep_valid && exec_rep_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_turn_q <= 1'b0;
    end else if (run_q && !exec_rep_valid && sq_cmpl_valid && fence_rep_valid) begin
      sq_turn_q <= !sq_turn_q;
    end
  end

  assign cmpl_valid   = sq_take || fence_take || exec_take;
  assign cmpl_thread  = exec_take ? exec_rep_thread : sq_take ? sq_cmpl_thread : fence_rep_thread;
  assign cmpl_rob_tag = exec_take ? exec_rep_rob_tag :
                        sq_take ? sq_cmpl_rob_tag : fence_rep_rob_tag;
  assign cmpl_trap    = sq_take && sq_cmpl_trap;
  assign cmpl_cause   = sq_take ? sq_cmpl_cause : {CAUSE_W{1'b0}};
  assign cmpl_data    = exec_take ? exec_rep_data : {DATA_W{1'b0}};

endmodule
