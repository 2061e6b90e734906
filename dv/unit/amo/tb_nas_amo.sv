// =============================================================================
// tb_nas_amo.sv : atomics unit smoke test with LR, SC, AMO and FENCE
// =============================================================================

module tb_nas_amo;

`include "nas_params.vh"
`include "nas_defs.vh"

  localparam integer CYCLES     = 30000;
  localparam integer RESET_LEN  = 4;
  localparam integer GRANULES   = 6;
  localparam integer WATCHDOG   = 600;
  localparam integer LATE_HOLD  = 3;
  localparam integer MAX_OPS    = 24;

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
  logic [DISP_SLOTS-1:0]             alloc_lq_wr_d0;
  logic [DISP_SLOTS*LQ_IDX_W-1:0]    alloc_lq_idx_d0;
  logic [DISP_SLOTS-1:0]             alloc_sq_wr_d0;
  logic [DISP_SLOTS*SQ_IDX_W-1:0]    alloc_sq_idx_d0;
  logic [DISP_SLOTS*TAG_W-1:0]       alloc_store_tag_d0;
  logic [NAS_THREADS*TAG_W-1:0]      alloc_sq_head_tag;
  logic                              alloc_flush_f1;
  logic [TID_W-1:0]                  alloc_flush_thread_f1;
  logic [ROB_TAG_W-1:0]              alloc_flush_rob_tag_f1;
  logic [DISP_SLOTS-1:0]             cmt_valid;
  logic [DISP_SLOTS*TID_W-1:0]       cmt_thread;
  logic [DISP_SLOTS*ROB_TAG_W-1:0]   cmt_rob_tag;
  logic [NAS_THREADS-1:0]            head_valid;
  logic [NAS_THREADS*ROB_TAG_W-1:0]  head_rob_tag;
  logic                              l1inv_valid;
  logic [LINE_ADDR_W-1:0]            l1inv_line;
  logic                              l1fill_valid;
  logic [MSHR_W-1:0]                 l1fill_mshr;
  logic [LQ_ENTRIES-1:0]             lq_valid;
  logic [LQ_ENTRIES*TID_W-1:0]       lq_thread;
  logic [LQ_ENTRIES*ROB_TAG_W-1:0]   lq_rob_tag;
  logic [LQ_ENTRIES-1:0]             lq_flush_kill;
  logic [LQ_ENTRIES-1:0]             lq_bound;
  logic [LD_PIPES-1:0]               lq_rd_valid_c1;
  logic [LD_PIPES*LQ_IDX_W-1:0]      lq_rd_idx_c1;
  logic [LD_PIPES*SQ_ENTRIES-1:0]    ldp_fp_c2;
  logic [LD_PIPES-1:0]               ldp_res_valid_c3;
  logic [LD_PIPES*LQ_IDX_W-1:0]      ldp_res_idx_c3;
  logic [LD_PIPES*RES_KIND_W-1:0]    ldp_res_kind_c3;
  logic [LD_PIPES-1:0]               ldp_ld_req_valid;
  logic [LD_PIPES*PA_W-1:0]          ldp_ld_req_addr;
  logic [LD_PIPES*TID_W-1:0]         ldp_ld_req_thread;
  logic [LD_PIPES-1:0]               ldp_ld_req_lock;
  logic [LD_PIPES-1:0]               l1ld_resp_valid;
  logic [L1_STATUS_W-1:0]            l1ld_resp0_status;
  logic [DATA_W-1:0]                 l1ld_resp0_data;
  logic [MSHR_W-1:0]                 l1ld_resp0_mshr;
  logic [SQ_ENTRIES-1:0]             sq_valid;
  logic [SQ_ENTRIES*TID_W-1:0]       sq_thread;
  logic [SQ_ENTRIES*ROB_TAG_W-1:0]   sq_rob_tag;
  logic [SQ_ENTRIES-1:0]             sq_committed;
  logic [SQ_ENTRIES-1:0]             sq_done;
  logic [SQ_ENTRIES-1:0]             sq_flush_kill;
  logic [SQ_ENTRIES*WORD_ADDR_W-1:0] sq_word_addr;
  logic [SQ_ENTRIES*DATA_W-1:0]      sq_data;
  logic [SQ_ENTRIES*MASK_W-1:0]      sq_mask;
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

  wire  [LD_PIPES-1:0]               l1ld_req_valid;
  wire  [LD_PIPES*PA_W-1:0]          l1ld_req_addr;
  wire  [LD_PIPES*TID_W-1:0]         l1ld_req_thread;
  wire  [LD_PIPES-1:0]               l1ld_req_lock;
  wire  [LD_PIPES-1:0]               amo_ld_resp_valid;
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
  wire  [LQ_ENTRIES-1:0]             amo_load_hold;
  wire  [LD_PIPES-1:0]               amo_sel_block;
  wire  [LQ_ENTRIES-1:0]             amo_lq_lr;
  wire  [LD_PIPES-1:0]               amo_fp_atomic_c2;
  wire  [SQ_ENTRIES-1:0]             amo_sq_atomic;
  wire  [SQ_ENTRIES-1:0]             amo_sq_performed;
  wire  [SQ_ENTRIES-1:0]             amo_sq_release;
  wire  [NAS_THREADS*TAG_W-1:0]      amo_sq_drain_tag;
  wire  [NAS_THREADS-1:0]            amo_thread_atomic;

  nas_amo dut (.*);

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Program model
  // ===========================================================================
  typedef struct {
    int          kind;
    bit [7:0]    rob;
    int          lq;
    int          sq;
    bit [6:0]    store_tag;
    int          granule;
    bit          word;
    bit          high;
    bit [3:0]    amo_op;
    bit          aq;
    bit [63:0]   operand;
    bit [3:0]    pred;
    bit [3:0]    succ;
    longint      born;
    bit          done;         // bound load, reported FENCE, SC or AMO
    bit          ended;        // the hold of an AMO, SC.aq or LR.aq is over
    bit          started;
    bit          committed;
    bit          drained;
    bit          released;     // filter count of an SC or AMO released
    bit [63:0]   result;
  } op_t;

  op_t       prog   [NAS_THREADS][$];
  bit [7:0]  next_rob   [NAS_THREADS];
  bit [6:0]  store_tail [NAS_THREADS];
  int        last_lr    [NAS_THREADS];
  int        lq_free [$];
  int        sq_free [$];
  int        lq_late [LQ_ENTRIES];
  longint    cycle;
  int        errors;
  int        idle_cycles;

  // memory, line presence and the L1's reference reservations
  bit [63:0] mem     [GRANULES];
  bit        present [GRANULES / 2];
  bit        resv_v  [NAS_THREADS];
  int        resv_g  [NAS_THREADS];
  bit        resv_v_start [NAS_THREADS];
  int        resv_g_start [NAS_THREADS];
  bit        sc_held;
  bit        sc_first_ok;
  bit        sc_inv_seen;

  // in-flight L1 work
  typedef struct {
    longint    at;
    int        kind;       // 0 SQ store, 1 SC, 2 unlock
    int        thread;
    int        granule;
    bit [1:0]  status;
    bit [3:0]  mshr;
  } dresp_t;
  dresp_t    dresp_q [$];

  typedef struct {
    longint    at;
    bit        locked;
    int        pipe;
    int        granule;
    bit [1:0]  status;
    bit [63:0] data;
    bit [3:0]  mshr;
  } lresp_t;
  lresp_t    lresp_q [$];

  typedef struct {
    longint    at;
    bit [3:0]  mshr;
    int        line;
  } fill_t;
  fill_t     fill_q [$];
  bit [3:0]  next_mshr;

  // LR and load results in flight
  typedef struct {
    longint    at;
    int        lq;
    int        thread;
  } bind_t;
  bind_t     bind_q [$];

  // line lock
  bit        lock_held;
  int        lock_granule;
  bit [63:0] lock_old;

  // the SQ's own drain offer and completion offer
  bit        offer_v;
  int        offer_sq;
  bit        cmpl_offer_v;
  bit [TID_W-1:0]     cmpl_offer_thread;
  bit [ROB_TAG_W-1:0] cmpl_offer_rob;
  int        inv_line_now;

  // counts
  int cnt_sc_ok, cnt_sc_fail_start, cnt_sc_fail_later, cnt_sc_miss, cnt_sc_retry;
  int cnt_amo, cnt_amo_miss, cnt_amo_replay, cnt_lr, cnt_lr_aq, cnt_fence, cnt_held;
  int cnt_store_drain, cnt_flush, cnt_sq_report, cnt_inv, cnt_withdraw;
  int cnt_amo_op [9];
  int cnt_release;

  // filter release due for an AMO one cycle after its unlocking drain
  longint    release_at;
  int        release_sq;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  function automatic bit [WORD_ADDR_W-1:0] word_of(input int g);
    return WORD_ADDR_W'(53'h0a_bcde_f000) + WORD_ADDR_W'(g);
  endfunction

  function automatic int granule_of(input bit [WORD_ADDR_W-1:0] w);
    return int'(w - word_of(0));
  endfunction

  function automatic int line_of(input int g);
    return g / 2;
  endfunction

  function automatic bit is_hold_op(input op_t o);
    return o.kind == KIND_AMO || ((o.kind == KIND_SC || o.kind == KIND_LR) && o.aq);
  endfunction

  function automatic bit [MASK_W-1:0] mask_of(input op_t o);
    if (!o.word) return 8'hff;
    return o.high ? 8'hf0 : 8'h0f;
  endfunction

  function automatic bit [63:0] lanes_of(input op_t o);
    return o.word ? {o.operand[31:0], o.operand[31:0]} : o.operand;
  endfunction

  // new memory word after the AMO, written per size
  function automatic bit [63:0] amo_apply(input op_t o, input bit [63:0] old);
    bit [63:0] a;
    bit [63:0] b;
    bit [63:0] r;
    bit [31:0] a32;
    bit [31:0] b32;
    bit [31:0] r32;
    if (o.word) begin
      a32 = o.high ? old[63:32] : old[31:0];
      b32 = o.operand[31:0];
      case (o.amo_op)
        1: r32 = a32 + b32;
        2: r32 = a32 & b32;
        3: r32 = a32 | b32;
        4: r32 = a32 ^ b32;
        5: r32 = ($signed(a32) < $signed(b32)) ? a32 : b32;
        6: r32 = ($signed(a32) > $signed(b32)) ? a32 : b32;
        7: r32 = (a32 < b32) ? a32 : b32;
        8: r32 = (a32 > b32) ? a32 : b32;
        default: r32 = b32;
      endcase
      return o.high ? {r32, old[31:0]} : {old[63:32], r32};
    end
    a = old;
    b = o.operand;
    case (o.amo_op)
      1: r = a + b;
      2: r = a & b;
      3: r = a | b;
      4: r = a ^ b;
      5: r = ($signed(a) < $signed(b)) ? a : b;
      6: r = ($signed(a) > $signed(b)) ? a : b;
      7: r = (a < b) ? a : b;
      8: r = (a > b) ? a : b;
      default: r = b;
    endcase
    return r;
  endfunction

  function automatic bit [63:0] amo_old(input op_t o, input bit [63:0] old);
    bit [31:0] half;
    if (!o.word) return old;
    half = o.high ? old[63:32] : old[31:0];
    return {{32{half[31]}}, half};
  endfunction

  function automatic bit [63:0] merge(input bit [63:0] old, input bit [63:0] lanes,
                                      input bit [7:0] m);
    bit [63:0] r;
    r = old;
    for (int b = 0; b < 8; b++) if (m[b]) r[8*b+:8] = lanes[8*b+:8];
    return r;
  endfunction

  function automatic int find_rob(input int t, input bit [7:0] rob);
    for (int k = 0; k < prog[t].size(); k++) if (prog[t][k].rob == rob) return k;
    return -1;
  endfunction

  function automatic int find_sq(input int e);
    for (int t = 0; t < NAS_THREADS; t++)
      for (int k = 0; k < prog[t].size(); k++) if (prog[t][k].sq == e) return t * 1000 + k;
    return -1;
  endfunction

  function automatic int head_index(input int t);
    for (int k = 0; k < prog[t].size(); k++) if (!prog[t][k].committed) return k;
    return -1;
  endfunction

  // the load at position k must be held by an older hold op of its thread
  function automatic bit hold_needed(input int t, input int k);
    for (int j = 0; j < k; j++) if (is_hold_op(prog[t][j]) && !prog[t][j].ended) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit older_stores_drained(input int t, input int k);
    for (int j = 0; j < k; j++) begin
      if ((prog[t][j].kind == KIND_STORE || prog[t][j].kind == KIND_SC ||
           prog[t][j].kind == KIND_AMO) && !prog[t][j].drained) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Input defaults
  // ===========================================================================
  task automatic clear_inputs();
    disp_thread = '0; disp_kind = '0; disp_rob_tag = '0; disp_amo_op = '0; disp_aq = '0;
    disp_rl = '0; disp_fence_pred = '0; disp_fence_succ = '0;
    alloc_accept_d0 = '0; alloc_lq_wr_d0 = '0; alloc_lq_idx_d0 = '0; alloc_sq_wr_d0 = '0;
    alloc_sq_idx_d0 = '0; alloc_store_tag_d0 = '0;
    alloc_flush_f1 = 1'b0; alloc_flush_thread_f1 = '0; alloc_flush_rob_tag_f1 = '0;
    cmt_valid = '0; cmt_thread = '0; cmt_rob_tag = '0;
    l1inv_valid = 1'b0; l1inv_line = '0; l1fill_valid = 1'b0; l1fill_mshr = '0;
    lq_flush_kill = '0; lq_rd_valid_c1 = '0; lq_rd_idx_c1 = '0; ldp_fp_c2 = '0;
    ldp_res_valid_c3 = '0; ldp_res_idx_c3 = '0; ldp_res_kind_c3 = '0;
    ldp_ld_req_valid = '0; ldp_ld_req_addr = '0; ldp_ld_req_thread = '0; ldp_ld_req_lock = '0;
    l1ld_resp_valid = '0; l1ld_resp0_status = '0; l1ld_resp0_data = '0; l1ld_resp0_mshr = '0;
    sq_flush_kill = '0; sq_dr_valid = 1'b0; sq_dr_kind = DRAIN_STORE;
    sq_cmpl_valid = 1'b0; sq_cmpl_trap = 1'b0; sq_cmpl_cause = '0;
    l1dr_req_ready = 1'b0; l1dr_resp_valid = 1'b0; l1dr_resp_status = '0; l1dr_resp_mshr = '0;
  endtask

  // ===========================================================================
  // Queue state towards the DUT
  // ===========================================================================
  task automatic drive_state();
    lq_valid = '0;
    sq_valid = '0;
    sq_committed = '0;
    for (int t = 0; t < NAS_THREADS; t++) begin
      bit found;
      found = 1'b0;
      head_valid[t] = 1'b0;
      for (int k = 0; k < prog[t].size(); k++) begin
        op_t o;
        o = prog[t][k];
        if (!o.committed && !found) begin
          found = 1'b1;
          head_valid[t] = 1'b1;
          head_rob_tag[t*ROB_TAG_W+:ROB_TAG_W] = o.rob;
        end
        if (o.lq >= 0 && !o.committed) begin
          lq_valid[o.lq] = 1'b1;
          lq_thread[o.lq*TID_W+:TID_W] = t;
          lq_rob_tag[o.lq*ROB_TAG_W+:ROB_TAG_W] = o.rob;
          lq_bound[o.lq] = o.done;
        end
        if (o.sq >= 0 && !o.drained) begin
          sq_valid[o.sq] = 1'b1;
          sq_thread[o.sq*TID_W+:TID_W] = t;
          sq_rob_tag[o.sq*ROB_TAG_W+:ROB_TAG_W] = o.rob;
          sq_committed[o.sq] = o.committed;
          sq_done[o.sq] = (cycle >= o.born + 3);
          sq_word_addr[o.sq*WORD_ADDR_W+:WORD_ADDR_W] = word_of(o.granule);
          sq_data[o.sq*DATA_W+:DATA_W] = lanes_of(o);
          sq_mask[o.sq*MASK_W+:MASK_W] = mask_of(o);
        end
      end
      alloc_sq_head_tag[t*TAG_W+:TAG_W] = store_tail[t];
      for (int k = 0; k < prog[t].size(); k++) begin
        if (prog[t][k].sq >= 0 && !prog[t][k].drained) begin
          alloc_sq_head_tag[t*TAG_W+:TAG_W] = prog[t][k].store_tag;
          break;
        end
      end
    end
  endtask

  // ===========================================================================
  // Dispatch, one op per thread and slot
  // ===========================================================================
  task automatic drive_dispatch(input bit flush_now, input int flush_t);
    for (int t = 0; t < NAS_THREADS; t++) begin
      op_t o;
      int  r;
      if (flush_now && flush_t == t) continue;
      if (!amo_disp_ready[t] || prog[t].size() >= MAX_OPS || $urandom_range(99) >= 35) continue;
      o = '{default: 0};
      o.lq = -1;
      o.sq = -1;
      r = $urandom_range(99);
      o.kind = (r < 30) ? KIND_LOAD : (r < 45) ? KIND_STORE : (r < 60) ? KIND_LR :
               (r < 75) ? KIND_SC : (r < 92) ? KIND_AMO : KIND_FENCE;
      o.rob       = next_rob[t];
      o.store_tag = store_tail[t];
      o.granule   = $urandom_range(GRANULES - 1);
      // an SC mostly follows the LR of its thread
      if (o.kind == KIND_LR) last_lr[t] = o.granule;
      if (o.kind == KIND_SC && $urandom_range(99) < 80) o.granule = last_lr[t];
      o.word      = 1'($urandom);
      o.high      = o.word & 1'($urandom);
      o.amo_op    = 4'($urandom_range(8));
      o.aq        = 1'($urandom);
      o.operand   = ($urandom_range(3) == 0) ? 64'hffff_ffff_8000_0000 : {$urandom, $urandom};
      o.pred      = 4'($urandom);
      o.succ      = 4'($urandom);
      o.born      = cycle;
      if ((o.kind == KIND_LOAD || o.kind == KIND_LR)) begin
        if (lq_free.size() == 0) continue;
        o.lq = lq_free.pop_front();
        alloc_lq_wr_d0[t] = 1'b1;
        alloc_lq_idx_d0[t*LQ_IDX_W+:LQ_IDX_W] = o.lq;
        lq_late[o.lq] = 0;
      end
      if (o.kind == KIND_STORE || o.kind == KIND_SC || o.kind == KIND_AMO) begin
        if (sq_free.size() == 0) begin
          if (o.lq >= 0) lq_free.push_back(o.lq);
          alloc_lq_wr_d0[t] = 1'b0;
          continue;
        end
        o.sq = sq_free.pop_front();
        alloc_sq_wr_d0[t] = 1'b1;
        alloc_sq_idx_d0[t*SQ_IDX_W+:SQ_IDX_W] = o.sq;
        store_tail[t]++;
      end
      if (o.kind == KIND_FENCE) cnt_fence++;
      alloc_accept_d0[t] = 1'b1;
      disp_thread[t*TID_W+:TID_W] = t;
      disp_kind[t*KIND_W+:KIND_W] = o.kind;
      disp_rob_tag[t*ROB_TAG_W+:ROB_TAG_W] = o.rob;
      disp_amo_op[t*AMO_OP_W+:AMO_OP_W] = o.amo_op;
      disp_aq[t] = o.aq;
      disp_rl[t] = 1'($urandom);
      disp_fence_pred[t*FENCE_W+:FENCE_W] = o.pred;
      disp_fence_succ[t*FENCE_W+:FENCE_W] = o.succ;
      alloc_store_tag_d0[t*TAG_W+:TAG_W] = o.store_tag;
      next_rob[t]++;
      prog[t].push_back(o);
    end
  endtask

  // ===========================================================================
  // Loads and LRs: the pipe takes those the unit does not hold
  // ===========================================================================
  bit pipe0_free;

  function automatic bit killed_now(input bit flush_now, input int flush_t, input bit [7:0] tag,
                                    input int t, input op_t o);
    return flush_now && flush_t == t && !o.committed && ((o.rob - tag) & 8'h80) == 0;
  endfunction

  task automatic drive_loads(input bit flush_now, input int flush_t, input bit [7:0] flush_tag);
    bit used [LD_PIPES];
    for (int p = 0; p < LD_PIPES; p++) used[p] = 1'b0;

    // results of loads issued two cycles ago
    for (int n = bind_q.size() - 1; n >= 0; n--) begin
      if (bind_q[n].at == cycle) begin
        int t;
        int p;
        t = bind_q[n].thread;
        p = bind_q[n].lq % LD_PIPES;
        for (int k = 0; k < prog[t].size(); k++) begin
          if (prog[t][k].lq == bind_q[n].lq && !prog[t][k].committed && !prog[t][k].done &&
              !killed_now(flush_now, flush_t, flush_tag, t, prog[t][k])) begin
            ldp_res_valid_c3[p] = 1'b1;
            ldp_res_idx_c3[p*LQ_IDX_W+:LQ_IDX_W] = bind_q[n].lq;
            ldp_res_kind_c3[p*RES_KIND_W+:RES_KIND_W] = RES_BOUND;
            prog[t][k].done = 1'b1;
            if (prog[t][k].kind == KIND_LR && prog[t][k].aq) prog[t][k].ended = 1'b1;
          end
        end
        bind_q.delete(n);
      end
    end

    // issue of loads that are not held
    for (int t = 0; t < NAS_THREADS; t++) begin
      for (int k = 0; k < prog[t].size(); k++) begin
        op_t o;
        int  p;
        bit  pending;
        o = prog[t][k];
        if (o.lq < 0 || o.done || o.committed || amo_load_hold[o.lq] || cycle < o.born + 3) continue;
        if (killed_now(flush_now, flush_t, flush_tag, t, o)) continue;
        pending = 1'b0;
        foreach (bind_q[n]) if (bind_q[n].lq == o.lq) pending = 1'b1;
        if (pending) continue;
        p = o.lq % LD_PIPES;
        if (used[p] || (p == 0 && !pipe0_free) || $urandom_range(99) >= 50) continue;
        used[p] = 1'b1;
        lq_rd_valid_c1[p] = 1'b1;
        lq_rd_idx_c1[p*LQ_IDX_W+:LQ_IDX_W] = o.lq;
        ldp_ld_req_valid[p] = 1'b1;
        ldp_ld_req_addr[p*PA_W+:PA_W] = {word_of(o.granule), 3'b000};
        ldp_ld_req_thread[p*TID_W+:TID_W] = t;
        lresp_q.push_back('{cycle + 2, 1'b0, p, o.granule, LD_RESP_HIT, mem[o.granule], 4'h0});
        bind_q.push_back('{cycle + 2, o.lq, t});
        if (o.kind == KIND_LR) begin
          // an LR runs only at the head once older stores drained
          if (k != head_index(t) || !older_stores_drained(t, k)) fail("LR released before the head");
          resv_v[t] = 1'b1;
          resv_g[t] = o.granule;
          cnt_lr++;
          if (o.aq) cnt_lr_aq++;
        end
      end
    end
  endtask

  // ===========================================================================
  // L1 responses and fills due this cycle
  // ===========================================================================
  task automatic drive_l1();
    for (int n = lresp_q.size() - 1; n >= 0; n--) begin
      if (lresp_q[n].at == cycle) begin
        l1ld_resp_valid[lresp_q[n].pipe] = 1'b1;
        if (lresp_q[n].pipe == 0) begin
          l1ld_resp0_status = lresp_q[n].status;
          l1ld_resp0_data   = mem[lresp_q[n].granule];
          l1ld_resp0_mshr   = lresp_q[n].mshr;
        end
        if (lresp_q[n].locked && lresp_q[n].status == LD_RESP_HIT) begin
          lock_held    = 1'b1;
          lock_granule = lresp_q[n].granule;
          lock_old     = mem[lresp_q[n].granule];
        end
        lresp_q.delete(n);
      end
    end
    for (int n = dresp_q.size() - 1; n >= 0; n--) begin
      if (dresp_q[n].at == cycle) begin
        l1dr_resp_valid  = 1'b1;
        l1dr_resp_status = dresp_q[n].status;
        l1dr_resp_mshr   = dresp_q[n].mshr;
        dresp_q.delete(n);
      end
    end
    for (int n = fill_q.size() - 1; n >= 0; n--) begin
      if (fill_q[n].at == cycle && !l1fill_valid) begin
        l1fill_valid = 1'b1;
        l1fill_mshr  = fill_q[n].mshr;
        present[fill_q[n].line] = 1'b1;
        fill_q.delete(n);
      end
    end

    // invalidations, deferred for a locked line
    inv_line_now = -1;
    if ($urandom_range(99) < 4) begin
      int line;
      line = $urandom_range(GRANULES / 2 - 1);
      if (!(lock_held && line_of(lock_granule) == line)) begin
        l1inv_valid = 1'b1;
        l1inv_line  = word_of(2 * line) >> 3;
        present[line] = 1'b0;
        inv_line_now = line;
        cnt_inv++;
      end
    end
    l1dr_req_ready = ($urandom_range(99) < 70);
  endtask

  // ===========================================================================
  // The SQ's drain engine and completion offer
  // ===========================================================================
  task automatic drive_sq(input bit flush_now, input int flush_t, input bit [7:0] flush_tag);
    // oldest committed store of a thread, or a performed SC or AMO left without a drain
    if (!offer_v) begin
      for (int n = 0; n < NAS_THREADS; n++) begin
        int t;
        t = (cycle + n) % NAS_THREADS;
        for (int k = 0; k < prog[t].size(); k++) begin
          op_t o;
          o = prog[t][k];
          if (o.sq < 0 || o.drained) continue;
          if (!o.committed) break;
          if (o.kind != KIND_STORE) begin
            if (amo_sq_performed[o.sq]) begin
              prog[t][k].drained = 1'b1;
              sq_free.push_back(o.sq);
            end
            break;
          end
          offer_v  = 1'b1;
          offer_sq = o.sq;
          break;
        end
        if (offer_v) break;
      end
    end
    if (offer_v) begin
      int pos;
      op_t o;
      pos = find_sq(offer_sq);
      o = prog[pos / 1000][pos % 1000];
      sq_dr_valid  = 1'b1;
      sq_dr_thread = pos / 1000;
      sq_dr_addr   = {word_of(o.granule), 3'b000};
      sq_dr_data   = lanes_of(o);
      sq_dr_mask   = mask_of(o);
    end
    // a store report offered by the SQ is held until taken
    if (!cmpl_offer_v && $urandom_range(99) < 10) begin
      cmpl_offer_v      = 1'b1;
      cmpl_offer_thread = TID_W'($urandom);
      cmpl_offer_rob    = ROB_TAG_W'($urandom);
    end
    sq_cmpl_valid   = cmpl_offer_v && !(flush_now && flush_t == cmpl_offer_thread &&
                                        ((cmpl_offer_rob - flush_tag) & 8'h80) == 0);
    sq_cmpl_thread  = cmpl_offer_thread;
    sq_cmpl_rob_tag = cmpl_offer_rob;
  endtask

  // ===========================================================================
  // ROB: commit of the oldest op of each thread, flushes
  // ===========================================================================
  task automatic drive_commit(input bit flush_now, input int flush_t);
    for (int t = 0; t < NAS_THREADS; t++) begin
      op_t o;
      bit  ok;
      int  k;
      if (flush_now && flush_t == t) continue;
      k = -1;
      for (int j = 0; j < prog[t].size(); j++) begin
        if (!prog[t][j].committed) begin
          k = j;
          break;
        end
      end
      if (k < 0 || $urandom_range(99) >= 60) continue;
      o = prog[t][k];
      ok = (o.kind == KIND_STORE) ? (cycle >= o.born + 3) : o.done;
      if (!ok) continue;
      cmt_valid[t] = 1'b1;
      cmt_thread[t*TID_W+:TID_W] = t;
      cmt_rob_tag[t*ROB_TAG_W+:ROB_TAG_W] = o.rob;
      prog[t][k].committed = 1'b1;
      idle_cycles = 0;
    end
  endtask

  // flush of a thread below an SC or AMO at its head, never of a started one
  task automatic choose_flush(output bit flush_now, output int flush_t, output bit [7:0] tag);
    flush_now = 1'b0;
    flush_t   = $urandom_range(NAS_THREADS - 1);
    tag       = '0;
    if ($urandom_range(999) < 6) begin
      int live [$];
      for (int k = 0; k < prog[flush_t].size(); k++) begin
        op_t o;
        o = prog[flush_t][k];
        if (o.committed || o.started) continue;
        if (live.size() == 0 && (o.kind == KIND_SC || o.kind == KIND_AMO)) continue;
        live.push_back(k);
      end
      // nothing older than a waiting SC or AMO at the head is flushed
      if (live.size() > 0) begin
        int k;
        k = live[$urandom_range(live.size() - 1)];
        if (k > 0 || (prog[flush_t][k].kind != KIND_SC && prog[flush_t][k].kind != KIND_AMO)) begin
          flush_now = 1'b1;
          tag = prog[flush_t][k].rob;
        end
      end
    end
  endtask

  // ===========================================================================
  // Checks of the outputs of this cycle
  // ===========================================================================
  task automatic check_outputs(input bit flush_now, input int flush_t, input bit [7:0] flush_tag);
    // Filter release of an SC or AMO: an AMO's one cycle after its unlocking
    // drain is accepted, an SC's at its outcome, no later than its completion
    if (amo_sq_release != '0) begin
      int u;
      int k;
      u = -1;
      k = -1;
      if (!$onehot(amo_sq_release)) fail("filter release names more than one entry");
      for (int t = 0; t < NAS_THREADS; t++) begin
        for (int j = 0; j < prog[t].size(); j++) begin
          if (prog[t][j].sq >= 0 && !prog[t][j].committed && amo_sq_release[prog[t][j].sq]) begin
            u = t;
            k = j;
          end
        end
      end
      if (k < 0 || !(prog[u][k].kind == KIND_SC || prog[u][k].kind == KIND_AMO)) begin
        fail("filter release of no SC or AMO");
      end else begin
        if (prog[u][k].released) fail("second filter release of an SC or AMO");
        if (prog[u][k].kind == KIND_AMO && !(release_at == cycle && release_sq == prog[u][k].sq))
          fail("AMO filter release not in the cycle after its unlocking drain");
        prog[u][k].released = 1'b1;
        cnt_release++;
      end
    end else if (release_at == cycle) begin
      fail("no filter release in the cycle after an unlocking drain");
    end

    // drain port
    if (l1dr_req_valid && l1dr_req_ready) begin
      int g;
      int t;
      g = granule_of(l1dr_req_addr[PA_W-1:WORD_OFS_W]);
      t = l1dr_req_thread;
      if (lock_held && l1dr_req_kind != DRAIN_UNLOCK) fail("drain accepted during the lock");
      case (l1dr_req_kind)
        DRAIN_STORE: begin
          if (!offer_v) fail("store drain without an SQ offer");
          if (!amo_dr_ready) fail("SQ drain accepted without ready");
          mem[g] = merge(mem[g], l1dr_req_data, l1dr_req_mask);
          dresp_q.push_back('{cycle + 2, 0, t, g, DR_RESP_ACK, 4'h0});
          for (int k = 0; k < prog[t].size(); k++) begin
            if (prog[t][k].sq == offer_sq) begin
              prog[t][k].drained = 1'b1;
              sq_free.push_back(offer_sq);
            end
          end
          offer_v = 1'b0;
          cnt_store_drain++;
        end
        DRAIN_SC: begin
          bit [1:0] st;
          bit [3:0] ms;
          // the reservation as it stood when the SC was first shown: a clear
          // since then makes the L1 refuse the SC
          if (!sc_first_ok) begin
            fail("SC accepted without its reservation");
            $display("  thread %0d granule %0d, reference %0b %0d, unit %0b %h", t, g, resv_v[t], resv_g[t],
                     dut.resv_valid[t], dut.resv_addr[t*WORD_ADDR_W+:WORD_ADDR_W]);
          end
          ms = 4'h0;
          if (!present[line_of(g)] || sc_inv_seen) begin
            st = DR_RESP_MISS;
            ms = next_mshr++;
            fill_q.push_back('{cycle + 2 + $urandom_range(8), ms, line_of(g)});
            cnt_sc_miss++;
          end else if ($urandom_range(99) < 15) begin
            st = DR_RESP_RETRY;
            cnt_sc_retry++;
          end else begin
            st = DR_RESP_ACK;
            mem[g] = merge(mem[g], l1dr_req_data, l1dr_req_mask);
          end
          dresp_q.push_back('{cycle + 2, 1, t, g, st, ms});
        end
        DRAIN_UNLOCK: begin
          if (!lock_held || g != lock_granule) fail("unlocking drain outside the lock");
          mem[g] = merge(mem[g], l1dr_req_data, l1dr_req_mask);
          lock_held = 1'b0;
          dresp_q.push_back('{cycle + 2, 2, t, g, DR_RESP_ACK, 4'h0});
          // younger loads are released from the acceptance on
          for (int k = 0; k < prog[t].size(); k++) begin
            if (prog[t][k].kind == KIND_AMO && prog[t][k].started && !prog[t][k].ended) begin
              if (mem[g] !== prog[t][k].result) fail("AMO wrote a wrong value");
              prog[t][k].ended = 1'b1;
              release_at = cycle + 1;
              release_sq = prog[t][k].sq;
            end
          end
        end
        default: fail("drain kind");
      endcase
      // a drain of one thread clears the other thread's reservation of the granule
      for (int u = 0; u < NAS_THREADS; u++) if (u != t && resv_v[u] && resv_g[u] == g) resv_v[u] = 1'b0;
    end else if (offer_v && amo_dr_ready) begin
      fail("SQ ready without acceptance");
    end
    if (l1dr_req_valid && l1dr_req_kind == DRAIN_SC && !l1dr_req_ready) cnt_withdraw++;
    if (sc_held && !(l1dr_req_valid && l1dr_req_kind == DRAIN_SC))
      fail("SC request dropped before it was accepted");
    sc_held = l1dr_req_valid && l1dr_req_kind == DRAIN_SC && !l1dr_req_ready;
    if (!sc_held) sc_inv_seen = 1'b0;

    // locked load
    if (l1ld_req_valid[0] && l1ld_req_lock[0]) begin
      int g;
      int k;
      int t;
      bit [1:0] st;
      bit [3:0] ms;
      g = granule_of(l1ld_req_addr[PA_W-1:WORD_OFS_W]);
      t = l1ld_req_thread[0];
      if (ldp_ld_req_valid[0]) fail("locked load on a busy port");
      k = -1;
      for (int j = 0; j < prog[t].size(); j++) begin
        if (!prog[t][j].committed) begin
          k = j;
          break;
        end
      end
      if (k < 0 || prog[t][k].kind != KIND_AMO || prog[t][k].granule != g) fail("locked load of no AMO at the head");
      else if (!older_stores_drained(t, k)) fail("AMO before older stores drained");
      else prog[t][k].started = 1'b1;
      ms = 4'h0;
      if (!present[line_of(g)]) begin
        st = LD_RESP_MISS;
        ms = next_mshr++;
        fill_q.push_back('{cycle + 2 + $urandom_range(8), ms, line_of(g)});
        cnt_amo_miss++;
      end else if ($urandom_range(99) < 15) begin
        st = LD_RESP_REPLAY;
        cnt_amo_replay++;
      end else begin
        st = LD_RESP_HIT;
      end
      lresp_q.push_back('{cycle + 2, 1'b1, 0, g, st, 64'h0, ms});
    end

    // completion port
    if (cmpl_valid) begin
      int t;
      int k;
      t = cmpl_thread;
      if (sq_cmpl_valid && amo_sq_cmpl_ready) begin
        if (cmpl_thread != cmpl_offer_thread || cmpl_rob_tag != cmpl_offer_rob || cmpl_data != 0)
          fail("SQ completion fields");
        cmpl_offer_v = 1'b0;
        cnt_sq_report++;
      end else begin
        k = find_rob(t, cmpl_rob_tag);
        if (k < 0 || prog[t][k].done) begin
          fail($sformatf("completion of thread %0d tag %0d names no waiting op", t, cmpl_rob_tag));
        end else begin
          op_t o;
          o = prog[t][k];
          if (cmpl_trap) fail("completion with a trap");
          if ((o.kind == KIND_SC || o.kind == KIND_AMO) && !o.released)
            fail("SC or AMO completed before its filter release");
          if (flush_now && flush_t == t && !o.committed && ((o.rob - flush_tag) & 8'h80) == 0)
            fail("completion of a flushed op");
          case (o.kind)
            KIND_FENCE: if (cmpl_data != 0) fail("FENCE data");
            KIND_SC: begin
              if (cmpl_data > 1) fail("SC result not 0 or 1");
              if (cmpl_data == 0) cnt_sc_ok++;
              else if (o.started) cnt_sc_fail_later++;
              else cnt_sc_fail_start++;
              if (!o.started && cmpl_data == 0) fail("SC succeeded without a drain");
              // any SC ends the thread's reservation
              resv_v[t] = 1'b0;
              if (o.aq) prog[t][k].ended = 1'b1;
            end
            KIND_AMO: begin
              if (cmpl_data !== amo_old(o, last_old[t]))
                fail($sformatf("AMO old value %h expected %h", cmpl_data, amo_old(o, last_old[t])));
              cnt_amo++;
              cnt_amo_op[o.amo_op]++;
            end
            default: fail("completion of a load");
          endcase
          prog[t][k].done = 1'b1;
        end
      end
    end
    if (amo_sq_cmpl_ready && sq_cmpl_valid && !cmpl_valid) fail("SQ report taken but not shown");

    // load holds
    for (int t = 0; t < NAS_THREADS; t++) begin
      for (int k = 0; k < prog[t].size(); k++) begin
        op_t o;
        bit  want;
        o = prog[t][k];
        if (o.lq < 0 || o.committed || cycle < o.born + 2) continue;
        want = hold_needed(t, k) ||
               (o.kind == KIND_LR && (k != head_index(t) || !older_stores_drained(t, k)));
        if (want && !amo_load_hold[o.lq]) fail($sformatf("load of thread %0d tag %0d not held", t, o.rob));
        if (want) cnt_held++;
        lq_late[o.lq] = (!want && amo_load_hold[o.lq] && !fence_may_hold(t, k)) ?
                        lq_late[o.lq] + 1 : 0;
        if (lq_late[o.lq] > LATE_HOLD) begin
          fail($sformatf("load of thread %0d tag %0d held too long", t, o.rob));
          for (int j = 0; j < prog[t].size(); j++)
            $display("  op %0d kind %0d rob %0d lq %0d sq %0d aq %0b done %0b ended %0b started %0b cm %0b dr %0b",
                     j, prog[t][j].kind, prog[t][j].rob, prog[t][j].lq, prog[t][j].sq, prog[t][j].aq,
                     prog[t][j].done, prog[t][j].ended, prog[t][j].started, prog[t][j].committed,
                     prog[t][j].drained);
        end
      end
    end
  endtask

  // old word of the AMO that holds the lock or has just left it
  bit [63:0] last_old [NAS_THREADS];

  // an older FENCE with R or I in its successor set may still hold the load
  function automatic bit fence_may_hold(input int t, input int k);
    for (int j = 0; j < k; j++) begin
      if (prog[t][j].kind == KIND_FENCE && (prog[t][j].succ[FENCE_BIT_R] || prog[t][j].succ[FENCE_BIT_I]))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    bit       flush_now;
    int       flush_t;
    bit [7:0] flush_tag;

    errors = 0;
    cycle  = 0;
    idle_cycles = 0;
    release_at  = -1;
    release_sq  = -1;
    cnt_release = 0;
    clear_inputs();
    lq_valid = '0; lq_thread = '0; lq_rob_tag = '0; lq_bound = '0;
    sq_valid = '0; sq_thread = '0; sq_rob_tag = '0; sq_committed = '0; sq_done = '0;
    sq_word_addr = '0; sq_data = '0; sq_mask = '0; head_valid = '0; head_rob_tag = '0;
    alloc_sq_head_tag = '0; sq_dr_thread = '0; sq_dr_addr = '0; sq_dr_data = '0; sq_dr_mask = '0;
    sq_cmpl_thread = '0; sq_cmpl_rob_tag = '0;
    for (int t = 0; t < NAS_THREADS; t++) begin
      next_rob[t]   = 8'($urandom);
      store_tail[t] = 7'($urandom);
      resv_v[t]     = 1'b0;
      resv_g[t]     = 0;
      last_lr[t]    = 0;
      last_old[t]   = '0;
    end
    for (int i = 0; i < LQ_ENTRIES; i++) lq_free.push_back(i);
    for (int i = 0; i < SQ_ENTRIES; i++) sq_free.push_back(i);
    for (int g = 0; g < GRANULES; g++) mem[g] = {$urandom, $urandom};
    for (int l = 0; l < GRANULES / 2; l++) present[l] = 1'b1;
    foreach (cnt_amo_op[i]) cnt_amo_op[i] = 0;
    lock_held = 1'b0;
    offer_v = 1'b0;
    cmpl_offer_v = 1'b0;
    inv_line_now = -1;
    sc_held = 1'b0;
    sc_first_ok = 1'b0;
    sc_inv_seen = 1'b0;
    next_mshr = '0;
    pipe0_free = 1'b1;
    rst_n = 1'b0;
    repeat (RESET_LEN) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int n = 0; n < CYCLES; n++) begin
      @(posedge clk);
      #1;
      cycle++;
      idle_cycles++;
      clear_inputs();
      choose_flush(flush_now, flush_t, flush_tag);
      resv_v_start = resv_v;
      resv_g_start = resv_g;
      drive_state();
      #0;
      drive_l1();
      drive_loads(flush_now, flush_t, flush_tag);
      if (inv_line_now >= 0) begin
        for (int t = 0; t < NAS_THREADS; t++)
          if (resv_v[t] && line_of(resv_g[t]) == inv_line_now) resv_v[t] = 1'b0;
      end
      drive_sq(flush_now, flush_t, flush_tag);
      drive_commit(flush_now, flush_t);
      if (flush_now) begin
        alloc_flush_f1         = 1'b1;
        alloc_flush_thread_f1  = flush_t;
        alloc_flush_rob_tag_f1 = flush_tag;
        for (int k = 0; k < prog[flush_t].size(); k++) begin
          op_t o;
          o = prog[flush_t][k];
          if (o.committed || ((o.rob - flush_tag) & 8'h80) != 0) continue;
          if (o.lq >= 0) lq_flush_kill[o.lq] = 1'b1;
          if (o.sq >= 0) sq_flush_kill[o.sq] = 1'b1;
        end
        cnt_flush++;
      end
      drive_dispatch(flush_now, flush_t);
      #1;

      // the AMO result is fixed at the locked hit
      for (int t = 0; t < NAS_THREADS; t++) begin
        for (int k = 0; k < prog[t].size(); k++) begin
          if (prog[t][k].kind == KIND_AMO && prog[t][k].started && !prog[t][k].ended &&
              lock_held && prog[t][k].granule == lock_granule) begin
            prog[t][k].result = amo_apply(prog[t][k], lock_old);
            last_old[t] = lock_old;
          end
        end
      end
      for (int t = 0; t < NAS_THREADS; t++) begin
        if (l1dr_req_valid && l1dr_req_kind == DRAIN_SC && l1dr_req_thread == t) begin
          for (int k = 0; k < prog[t].size(); k++) begin
            if (prog[t][k].kind == KIND_SC && !prog[t][k].committed) begin
              prog[t][k].started = 1'b1;
              break;
            end
          end
        end
      end
      // an SC shown for the first time needs the reservation held at the start
      // of the cycle, and an invalidation of its line while it waits makes the
      // L1 refuse it
      if (l1dr_req_valid && l1dr_req_kind == DRAIN_SC) begin
        int g;
        int t;
        g = granule_of(l1dr_req_addr[PA_W-1:WORD_OFS_W]);
        t = l1dr_req_thread;
        if (!sc_held) sc_first_ok = resv_v_start[t] && resv_g_start[t] == g;
        if (inv_line_now == line_of(g)) sc_inv_seen = 1'b1;
      end
      check_outputs(flush_now, flush_t, flush_tag);

      // a matrix select of pipe 0 is blocked for the next cycle
      pipe0_free = !amo_sel_block[0];

      // flush removal and freed entries
      if (flush_now) begin
        for (int k = prog[flush_t].size() - 1; k >= 0; k--) begin
          op_t o;
          o = prog[flush_t][k];
          if (o.committed || ((o.rob - flush_tag) & 8'h80) != 0) continue;
          if (o.lq >= 0) lq_free.push_back(o.lq);
          if (o.sq >= 0) begin
            sq_free.push_back(o.sq);
            store_tail[flush_t] = o.store_tag;
            if (offer_v && offer_sq == o.sq) offer_v = 1'b0;
          end
          for (int n2 = bind_q.size() - 1; n2 >= 0; n2--) if (bind_q[n2].lq == o.lq) bind_q.delete(n2);
          prog[flush_t].delete(k);
        end
        next_rob[flush_t] = flush_tag;
      end
      for (int t = 0; t < NAS_THREADS; t++) begin
        while (prog[t].size() > 0 && prog[t][0].committed &&
               (prog[t][0].sq < 0 || prog[t][0].drained)) begin
          if (prog[t][0].lq >= 0) lq_free.push_back(prog[t][0].lq);
          void'(prog[t].pop_front());
        end
      end
      if (idle_cycles > WATCHDOG) begin
        fail("no commit for too long");
        break;
      end
    end

    $display("SC success %0d, fail at start %0d, fail later %0d, misses %0d, retries %0d, cycles held on the port %0d",
             cnt_sc_ok, cnt_sc_fail_start, cnt_sc_fail_later, cnt_sc_miss, cnt_sc_retry, cnt_withdraw);
    $display("AMO %0d (misses %0d, replays %0d), LR %0d (aq %0d), FENCE %0d, flushes %0d",
             cnt_amo, cnt_amo_miss, cnt_amo_replay, cnt_lr, cnt_lr_aq, cnt_fence, cnt_flush);
    $display("held load cycles %0d, store drains %0d, SQ reports %0d, invalidations %0d, filter releases %0d",
             cnt_held, cnt_store_drain, cnt_sq_report, cnt_inv, cnt_release);
    for (int i = 0; i < 9; i++) if (cnt_amo_op[i] == 0) fail($sformatf("AMO op %0d not reached", i));
    if (cnt_sc_ok == 0 || cnt_sc_fail_start == 0 || cnt_sc_fail_later == 0 || cnt_sc_miss == 0 ||
        cnt_sc_retry == 0 || cnt_amo_miss == 0 || cnt_amo_replay == 0 || cnt_lr_aq == 0 ||
        cnt_flush == 0 || cnt_held == 0 || cnt_store_drain == 0 || cnt_sq_report == 0 ||
        cnt_release == 0) begin
      fail("a case was not reached");
    end
    if (errors != 0) begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
