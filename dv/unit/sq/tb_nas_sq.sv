// =============================================================================
// tb_nas_sq.sv : store queue unit smoke test
// =============================================================================

module tb_nas_sq;

`include "nas_params.vh"
`include "nas_defs.vh"

  localparam integer RESET_LEN   = 4;
  localparam integer LQ_LATENCY  = 4;
  localparam integer LQ_LATENCY_MAX = 8;
  localparam integer MAX_STORES  = 36;

  // Cycles from an operand transfer to its entry write being visible. The
  // resolution search goes out in the same cycle as the address.
  localparam longint ADDR_LATENCY = 3;
  localparam longint DATA_LATENCY = 2;
  localparam integer WATCHDOG    = 4000;

  // Stream scenario floor, and the longest commit-to-ack time of a thread
  // whose drains hit while the other thread waits for fills
  localparam real    STREAM_RATE_MIN   = 0.9;

  // ROB tags that one thread's ops in flight may span
  localparam integer ROB_SPAN_MAX      = 120;
  localparam integer OTHER_LATENCY_MAX = 16;

  // ===========================================================================
  // Clock, reset and DUT nets
  // ===========================================================================
  logic                                clk;
  logic                                rst_n;

  logic [DISP_SLOTS*TID_W-1:0]         disp_thread;
  logic [DISP_SLOTS*KIND_W-1:0]        disp_kind;
  logic [DISP_SLOTS*SIZE_W-1:0]        disp_size;
  logic [DISP_SLOTS*ROB_TAG_W-1:0]     disp_rob_tag;
  logic [DISP_SLOTS-1:0]               alloc_sq_wr_d0;
  logic [DISP_SLOTS*SQ_IDX_W-1:0]      alloc_sq_idx_d0;
  logic [DISP_SLOTS*TAG_W-1:0]         alloc_store_tag_d0;
  logic                                alloc_sq_commit;
  logic [SQ_IDX_W-1:0]                 alloc_sq_commit_idx;
  logic                                alloc_flush_f1;
  logic [TID_W-1:0]                    alloc_flush_thread_f1;
  logic [ROB_TAG_W-1:0]                alloc_flush_rob_tag_f1;
  logic                                stop_valid;
  logic [SQ_IDX_W-1:0]                 stop_sq_idx;
  logic [TID_W-1:0]                    stop_thread;
  logic [ROB_TAG_W-1:0]                stop_rob_tag;
  logic [VA_W-1:0]                     stop_base;
  logic [IMM_W-1:0]                    stop_imm;
  logic                                stdata_valid;
  logic [SQ_IDX_W-1:0]                 stdata_sq_idx;
  logic [TID_W-1:0]                    stdata_thread;
  logic [ROB_TAG_W-1:0]                stdata_rob_tag;
  logic [DATA_W-1:0]                   stdata_data;
  logic [LD_PIPES-1:0]                 ldp_filt_rd_c1;
  logic [LD_PIPES*TID_W-1:0]           ldp_filt_thread_c1;
  logic [LD_PIPES*WORD_ADDR_W-1:0]     ldp_filt_addr_c1;
  logic [LD_PIPES*SQ_ENTRIES-1:0]      ldp_fp_c2;
  logic [LD_PIPES-1:0]                 ldp_walk_event;
  logic                                lq_psearch_done;
  logic [TID_W-1:0]                    lq_psearch_done_thread;
  logic [TAG_W-1:0]                    lq_psearch_done_tag;
  logic                                amo_dr_ready;
  logic                                amo_dr_resp_valid;
  logic [L1_STATUS_W-1:0]              amo_dr_resp_status;
  logic [MSHR_W-1:0]                   amo_dr_resp_mshr;
  logic                                l1fill_valid;
  logic [MSHR_W-1:0]                   l1fill_mshr;
  logic                                amo_sq_cmpl_ready;

  wire  [SQ_ENTRIES-1:0]               sq_valid;
  wire  [SQ_ENTRIES*TID_W-1:0]         sq_thread;
  wire  [SQ_ENTRIES*TAG_W-1:0]         sq_tag;
  wire  [SQ_ENTRIES-1:0]               sq_completed;
  wire  [SQ_ENTRIES*ROB_TAG_W-1:0]     sq_rob_tag;
  wire  [SQ_ENTRIES-1:0]               sq_flush_kill;
  wire  [LD_PIPES-1:0]                 sq_fp_valid_c2;
  wire  [LD_PIPES*TID_W-1:0]           sq_fp_thread_c2;
  wire  [LD_PIPES*TAG_W-1:0]           sq_fp_tag_c2;
  wire  [LD_PIPES*WORD_ADDR_W-1:0]     sq_fp_addr_c2;
  wire  [LD_PIPES*MASK_W-1:0]          sq_fp_mask_c2;
  wire  [LD_PIPES*DATA_W-1:0]          sq_fp_data_c2;
  wire  [LD_PIPES-1:0]                 sq_fp_completed_c2;
  wire  [LD_PIPES-1:0]                 sq_fp_searched_c2;
  wire  [LD_PIPES*FILTER_CNT_W-1:0]    sq_filt_cnt_c2;
  wire  [LD_PIPES*SIT_WAYS-1:0]        sq_sit_valid_c2;
  wire  [LD_PIPES*SIT_WAYS*SQ_IDX_W-1:0] sq_sit_idx_c2;
  wire  [LD_PIPES*SIT_WAYS*TAG_W-1:0]  sq_sit_tag_c2;
  wire  [LD_PIPES*SIT_WAYS*MASK_W-1:0] sq_sit_mask_c2;
  wire  [LD_PIPES*SIT_WAYS*SIT_PTAG_W-1:0] sq_sit_ptag_c2;
  wire  [LD_PIPES-1:0]                 sq_sit_floor_c2;
  logic [NAS_THREADS*TAG_W-1:0]        alloc_sq_head_tag;
  wire  [NAS_THREADS*TAG_W-1:0]        sq_search_ptr;
  wire                                 sq_rsearch_valid;
  wire  [TID_W-1:0]                    sq_rsearch_thread;
  wire  [TAG_W-1:0]                    sq_rsearch_tag;
  wire  [WORD_ADDR_W-1:0]              sq_rsearch_addr;
  wire  [MASK_W-1:0]                   sq_rsearch_mask;
  wire                                 sq_psearch_valid;
  wire  [TID_W-1:0]                    sq_psearch_thread;
  wire  [TAG_W-1:0]                    sq_psearch_tag;
  wire  [WORD_ADDR_W-1:0]              sq_psearch_addr;
  wire  [MASK_W-1:0]                   sq_psearch_mask;
  wire                                 sq_dr_valid;
  wire  [TID_W-1:0]                    sq_dr_thread;
  wire  [DRAIN_KIND_W-1:0]             sq_dr_kind;
  wire  [PA_W-1:0]                     sq_dr_addr;
  wire  [DATA_W-1:0]                   sq_dr_data;
  wire  [MASK_W-1:0]                   sq_dr_mask;
  wire                                 sq_free;
  wire  [TID_W-1:0]                    sq_free_thread;
  wire  [SQ_IDX_W-1:0]                 sq_free_idx;
  logic [SQ_ENTRIES-1:0]               amo_sq_atomic;
  logic [SQ_ENTRIES-1:0]               amo_sq_performed;
  logic [SQ_ENTRIES-1:0]               amo_sq_release;
  wire  [SQ_ENTRIES-1:0]               sq_committed;
  wire  [SQ_ENTRIES-1:0]               sq_done;
  wire  [SQ_ENTRIES*WORD_ADDR_W-1:0]   sq_word_addr;
  wire  [SQ_ENTRIES*DATA_W-1:0]        sq_data;
  wire  [SQ_ENTRIES*MASK_W-1:0]        sq_mask;
  wire  [NAS_THREADS-1:0]              sq_flush_busy;
  wire                                 sq_cmpl_valid;
  wire  [TID_W-1:0]                    sq_cmpl_thread;
  wire  [ROB_TAG_W-1:0]                sq_cmpl_rob_tag;
  wire                                 sq_cmpl_trap;
  wire  [CAUSE_W-1:0]                  sq_cmpl_cause;

  nas_sq dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .disp_thread           (disp_thread),
      .disp_kind             (disp_kind),
      .disp_size             (disp_size),
      .disp_rob_tag          (disp_rob_tag),
      .alloc_sq_wr_d0        (alloc_sq_wr_d0),
      .alloc_sq_idx_d0       (alloc_sq_idx_d0),
      .alloc_store_tag_d0    (alloc_store_tag_d0),
      .alloc_sq_commit       (alloc_sq_commit),
      .alloc_sq_commit_idx   (alloc_sq_commit_idx),
      .alloc_flush_f1        (alloc_flush_f1),
      .alloc_flush_thread_f1 (alloc_flush_thread_f1),
      .alloc_flush_rob_tag_f1(alloc_flush_rob_tag_f1),
      .alloc_sq_head_tag     (alloc_sq_head_tag),
      .stop_valid            (stop_valid),
      .stop_sq_idx           (stop_sq_idx),
      .stop_thread           (stop_thread),
      .stop_rob_tag          (stop_rob_tag),
      .stop_base             (stop_base),
      .stop_imm              (stop_imm),
      .stdata_valid          (stdata_valid),
      .stdata_sq_idx         (stdata_sq_idx),
      .stdata_thread         (stdata_thread),
      .stdata_rob_tag        (stdata_rob_tag),
      .stdata_data           (stdata_data),
      .ldp_filt_rd_c1        (ldp_filt_rd_c1),
      .ldp_filt_thread_c1    (ldp_filt_thread_c1),
      .ldp_filt_addr_c1      (ldp_filt_addr_c1),
      .ldp_fp_c2             (ldp_fp_c2),
      .ldp_walk_event        (ldp_walk_event),
      .lq_psearch_done       (lq_psearch_done),
      .lq_psearch_done_thread(lq_psearch_done_thread),
      .lq_psearch_done_tag   (lq_psearch_done_tag),
      .amo_dr_ready          (amo_dr_ready),
      .amo_dr_resp_valid     (amo_dr_resp_valid),
      .amo_dr_resp_status    (amo_dr_resp_status),
      .amo_dr_resp_mshr      (amo_dr_resp_mshr),
      .l1fill_valid          (l1fill_valid),
      .l1fill_mshr           (l1fill_mshr),
      .amo_sq_cmpl_ready     (amo_sq_cmpl_ready),
      .amo_sq_atomic         (amo_sq_atomic),
      .amo_sq_performed      (amo_sq_performed),
      .amo_sq_release        (amo_sq_release),
      .sq_committed          (sq_committed),
      .sq_done               (sq_done),
      .sq_word_addr          (sq_word_addr),
      .sq_data               (sq_data),
      .sq_mask               (sq_mask),
      .sq_valid              (sq_valid),
      .sq_thread             (sq_thread),
      .sq_tag                (sq_tag),
      .sq_completed          (sq_completed),
      .sq_rob_tag            (sq_rob_tag),
      .sq_flush_kill         (sq_flush_kill),
      .sq_fp_valid_c2        (sq_fp_valid_c2),
      .sq_fp_thread_c2       (sq_fp_thread_c2),
      .sq_fp_tag_c2          (sq_fp_tag_c2),
      .sq_fp_addr_c2         (sq_fp_addr_c2),
      .sq_fp_mask_c2         (sq_fp_mask_c2),
      .sq_fp_data_c2         (sq_fp_data_c2),
      .sq_fp_completed_c2    (sq_fp_completed_c2),
      .sq_fp_searched_c2     (sq_fp_searched_c2),
      .sq_filt_cnt_c2        (sq_filt_cnt_c2),
      .sq_sit_valid_c2       (sq_sit_valid_c2),
      .sq_sit_idx_c2         (sq_sit_idx_c2),
      .sq_sit_tag_c2         (sq_sit_tag_c2),
      .sq_sit_mask_c2        (sq_sit_mask_c2),
      .sq_sit_ptag_c2        (sq_sit_ptag_c2),
      .sq_sit_floor_c2       (sq_sit_floor_c2),
      .sq_search_ptr         (sq_search_ptr),
      .sq_rsearch_valid      (sq_rsearch_valid),
      .sq_rsearch_thread     (sq_rsearch_thread),
      .sq_rsearch_tag        (sq_rsearch_tag),
      .sq_rsearch_addr       (sq_rsearch_addr),
      .sq_rsearch_mask       (sq_rsearch_mask),
      .sq_psearch_valid      (sq_psearch_valid),
      .sq_psearch_thread     (sq_psearch_thread),
      .sq_psearch_tag        (sq_psearch_tag),
      .sq_psearch_addr       (sq_psearch_addr),
      .sq_psearch_mask       (sq_psearch_mask),
      .sq_dr_valid           (sq_dr_valid),
      .sq_dr_thread          (sq_dr_thread),
      .sq_dr_kind            (sq_dr_kind),
      .sq_dr_addr            (sq_dr_addr),
      .sq_dr_data            (sq_dr_data),
      .sq_dr_mask            (sq_dr_mask),
      .sq_free               (sq_free),
      .sq_free_thread        (sq_free_thread),
      .sq_free_idx           (sq_free_idx),
      .sq_flush_busy         (sq_flush_busy),
      .sq_cmpl_valid         (sq_cmpl_valid),
      .sq_cmpl_thread        (sq_cmpl_thread),
      .sq_cmpl_rob_tag       (sq_cmpl_rob_tag),
      .sq_cmpl_trap          (sq_cmpl_trap),
      .sq_cmpl_cause         (sq_cmpl_cause)
  );

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  // drain position of each thread, as the allocator keeps it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_sq_head_tag <= '0;
    end else if (sq_free) begin
      alloc_sq_head_tag[sq_free_thread*TAG_W+:TAG_W] <= alloc_sq_head_tag[sq_free_thread*TAG_W+:TAG_W] + 1'b1;
    end
  end

  // ===========================================================================
  // Scenario knobs
  // ===========================================================================
  string  test_name;
  int     seed;
  int     run_cycles;
  int     thread_mask;       // threads that dispatch
  int     alloc_pct;         // chance of a store per slot and cycle
  int     max_live;          // stores in flight per thread
  int     order_mode;        // 0 random, 1 address first, 2 data first, 3 alternate,
                             // 4 both together
  bit     alloc_stream;      // thread 0 dispatches one store every cycle
  int     operand_delay;     // largest operand delay
  int     commit_pct;
  int     cmpl_ready_pct;
  int     dr_ready_pct;
  int     ack_pct;           // of non-forced L1 answers
  int     miss_pct;
  int     fill_delay;        // largest fill delay after a miss
  int     flush_pct;         // chance of a random flush per cycle
  int     misalign_pct;
  int     fault_pct;
  int     stale_pct;         // chance of a stale operand after a flush
  bit     rob_reuse;         // a flush rolls the thread's ROB tags back
  int     word_span;         // distinct words per thread
  int     lq_base;           // report latency of the LQ model
  int     lq_extra;          // largest extra report latency
  int     flush_searched;    // random flushes aim at searched stores awaiting their report
  int     atomic_pct;        // stores taken as SC or AMO
  int     miss0_pct;         // when not negative, thread 0 drains miss at this rate, else ack
  int     window_start;      // measured cycles of the stream and fill-wait scenarios
  int     window_end;

  // forced L1 answers in acceptance order, used before random ones
  int     forced_status[$];

  // ===========================================================================
  // Reference model
  // ===========================================================================
  typedef struct {
    bit                     valid;
    bit [TID_W-1:0]         thread;
    bit [ROB_TAG_W-1:0]     rob;
    bit [TAG_W-1:0]         tag;
    bit [SIZE_W-1:0]        size;
    bit [VA_W-1:0]          va;
    bit [DATA_W-1:0]        value;
    longint                 addr_due;
    longint                 data_due;
    bit                     addr_sent;
    bit                     data_sent;
    longint                 addr_vis;
    longint                 data_vis;
    bit                     trap;
    bit [CAUSE_W-1:0]       cause;
    bit                     searched;
    longint                 search_cycle;
    bit                     done;
    bit                     reported;
    longint                 report_cycle;
    bit                     committed;
    longint                 commit_cycle;
    bit                     l1_written;
    bit                     atomic;
    bit                     performed;
    bit                     released;
    longint                 release_cycle;
  } store_t;

  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  store_t  st        [SQ_ENTRIES];
  int      free_list [$];
  int      order     [NAS_THREADS][$];
  bit [TAG_W-1:0]     tail_tag  [NAS_THREADS];
  bit [ROB_TAG_W-1:0] next_rob  [NAS_THREADS];
  bit [7:0]           data_seq  [NAS_THREADS];
  longint  now;
  int      errors;

  // pending flush from the ROB (trapped store at the head) or at random
  bit                     flush_req;
  bit [TID_W-1:0]         flush_req_thread;
  bit [ROB_TAG_W-1:0]     flush_req_rob;
  bit                     kill_now  [SQ_ENTRIES];
  bit                     flushing;
  bit [TID_W-1:0]         flushing_thread;

  // operands of stores removed by a flush, replayed to check the drop rule
  typedef struct {
    int                   idx;
    bit [TID_W-1:0]       thread;
    bit [ROB_TAG_W-1:0]   rob;
    longint               expire;
  } stale_t;
  stale_t  stale_list [$];

  // resolution searches expected
  typedef struct {
    longint               cycle;
    int                   idx;
    bit [TAG_W-1:0]       tag;
    bit [TID_W-1:0]       thread;
    bit [WORD_ADDR_W-1:0] addr;
    bit [MASK_W-1:0]      mask;
  } rsearch_t;
  rsearch_t rsearch_exp [$];

  // search reports from the LQ model
  typedef struct {
    longint               cycle;
    bit [TID_W-1:0]       thread;
    bit [TAG_W-1:0]       tag;
  } done_t;
  done_t   done_queue [$];
  longint  last_done_cycle;

  // L1 drain model
  typedef struct {
    longint               cycle;
    bit [TID_W-1:0]       thread;
    int                   idx;        // entry acked, or -1
    bit [L1_STATUS_W-1:0] status;
    bit [MSHR_W-1:0]      mshr;
    bit                   stale;
  } resp_t;
  resp_t   resp_queue [$];
  bit      refusing      [NAS_THREADS];
  int      refused_idx   [NAS_THREADS];
  bit      refused_miss  [NAS_THREADS];
  longint  refuse_cycle  [NAS_THREADS];
  longint  fill_cycle    [NAS_THREADS];
  typedef struct {
    longint               cycle;
    bit [MSHR_W-1:0]      mshr;
    bit [TID_W-1:0]       thread;
  } fill_t;
  fill_t   fill_queue [$];
  bit [MSHR_W-1:0] next_mshr;

  // filter reads waiting for their c2 result
  bit               filt_pending  [LD_PIPES];
  int               filt_expected [LD_PIPES];
  bit               flush_last;

  // A drained entry stays readable by the FP compare in the next cycle and
  // by an FP1 compare one cycle later, and returns to the free list only
  // when the allocator would pick it again
  store_t           freed_rec     [SQ_ENTRIES];
  longint           freed_at      [SQ_ENTRIES];
  int               held_idx      [$];
  longint           held_at       [$];

  // driven this cycle, checked at the falling edge
  int               fp_idx        [LD_PIPES];
  bit               commit_now;
  int               commit_idx;
  int               alloc_idx     [DISP_SLOTS];
  bit               resp_now;
  resp_t            resp_cur;
  bit               done_now;
  done_t            done_cur;

  // event counts
  int      cnt_alloc, cnt_addr_first, cnt_data_first, cnt_trap, cnt_fault, cnt_cmpl;
  int      cnt_commit, cnt_free, cnt_miss, cnt_retry, cnt_stale, cnt_psearch, cnt_rsearch;
  int      cnt_flush, cnt_kill, cnt_kill_searched, cnt_stale_sent, cnt_fp, cnt_fp_data;
  int      cnt_fp_freed;
  int      cnt_filt, cnt_filt_nonzero, cnt_fill_same, cnt_reset, cnt_stale_realloc;
  int      cnt_atomic, cnt_atomic_performed, cnt_atomic_free, cnt_atomic_trap;
  int      cnt_window_cmpl, cnt_window_commit, cnt_other_drain, max_other_latency;
  int      cnt_flush_again;
  bit      flush_thread_last_valid;
  bit [TID_W-1:0] flush_thread_last;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", now, what);
  endtask

  function automatic bit [MASK_W-1:0] mask_of(input bit [SIZE_W-1:0] size,
                                              input bit [WORD_OFS_W-1:0] ofs);
    case (size)
      SIZE_BYTE: return 8'h01 << ofs;
      SIZE_HALF: return 8'h03 << ofs;
      SIZE_WORD: return 8'h0f << ofs;
      default:   return 8'hff;
    endcase
  endfunction

  function automatic bit [DATA_W-1:0] lanes_of(input bit [SIZE_W-1:0] size,
                                               input bit [DATA_W-1:0] v);
    case (size)
      SIZE_BYTE: return {8{v[7:0]}};
      SIZE_HALF: return {4{v[15:0]}};
      SIZE_WORD: return {2{v[31:0]}};
      default:   return v;
    endcase
  endfunction

  function automatic bit misaligned_of(input bit [SIZE_W-1:0] size, input bit [VA_W-1:0] va);
    case (size)
      SIZE_BYTE: return 1'b0;
      SIZE_HALF: return va[0];
      SIZE_WORD: return |va[1:0];
      default:   return |va[2:0];
    endcase
  endfunction

  function automatic bit [FILTER_IDX_W-1:0] bucket_of(input bit [WORD_ADDR_W-1:0] addr);
    bit [FILTER_IDX_W-1:0] folded;
    folded = '0;
    for (int i = 0; i < WORD_ADDR_W; i++) folded[i%FILTER_IDX_W] ^= addr[i];
    return folded;
  endfunction

  function automatic bit [DATA_W-1:0] expand(input bit [MASK_W-1:0] m);
    bit [DATA_W-1:0] r;
    for (int i = 0; i < MASK_W; i++) r[i*8+:8] = {8{m[i]}};
    return r;
  endfunction

  function automatic bit younger_eq(input bit [ROB_TAG_W-1:0] a, input bit [ROB_TAG_W-1:0] b);
    bit [ROB_TAG_W-1:0] d;
    d = a - b;
    return !d[ROB_TAG_W-1];
  endfunction

  function automatic bit alive(input int i);
    return st[i].valid && !kill_now[i];
  endfunction

  function automatic int find_tag(input bit [TID_W-1:0] t, input bit [TAG_W-1:0] tag);
    for (int k = 0; k < order[t].size(); k++) if (st[order[t][k]].tag == tag) return order[t][k];
    return -1;
  endfunction

  function automatic int find_rob(input bit [TID_W-1:0] t, input bit [ROB_TAG_W-1:0] rob);
    for (int k = 0; k < order[t].size(); k++) if (st[order[t][k]].rob == rob) return order[t][k];
    return -1;
  endfunction

  // stale record of entry i for thread t and ROB tag rob, or -1
  function automatic int stale_of(input int i, input bit [TID_W-1:0] t,
                                  input bit [ROB_TAG_W-1:0] rob);
    foreach (stale_list[k]) begin
      if (stale_list[k].idx == i && stale_list[k].thread == t && stale_list[k].rob == rob) return k;
    end
    return -1;
  endfunction

  // A stale record whose entry is given to a new store with the same thread
  // and ROB tag in this cycle is taken first. It is the last cycle in which
  // the record may be sent, and only the arrival check drops it.
  function automatic int stale_pick();
    for (int s = 0; s < DISP_SLOTS; s++) begin
      if (alloc_idx[s] >= 0) begin
        int k;
        k = stale_of(alloc_idx[s], st[alloc_idx[s]].thread, st[alloc_idx[s]].rob);
        if (k >= 0) return k;
      end
    end
    return $urandom_range(0, stale_list.size() - 1);
  endfunction

  function automatic bit stale_realloc(input stale_t r);
    for (int s = 0; s < DISP_SLOTS; s++) begin
      if (alloc_idx[s] == r.idx && st[r.idx].thread == r.thread && st[r.idx].rob == r.rob) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int searched_uncommitted(input bit [TID_W-1:0] t);
    int n;
    n = 0;
    for (int k = 0; k < order[t].size(); k++) if (st[order[t][k]].searched && !st[order[t][k]].committed) n++;
    return n;
  endfunction

  // A released SC or AMO leaves the count at the end of its release cycle
  function automatic int filter_count(input bit [TID_W-1:0] t, input bit [FILTER_IDX_W-1:0] b);
    int n;
    n = 0;
    for (int k = 0; k < order[t].size(); k++) begin
      store_t s;
      s = st[order[t][k]];
      if (s.searched && !(s.released && s.release_cycle < now) &&
          bucket_of(s.va[PA_W-1:WORD_OFS_W]) == b) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic bit [VA_W-1:0] region(input bit [TID_W-1:0] t);
    return t ? 64'h0000_0000_2000_0000 : 64'h0000_0000_1000_0000;
  endfunction

  function automatic int pct(input int p);
    return ($urandom_range(0, 99) < p);
  endfunction

  // ===========================================================================
  // Drive phase
  // ===========================================================================
  task automatic clear_inputs();
    disp_thread            = '0;
    disp_kind              = '0;
    disp_size              = '0;
    disp_rob_tag           = '0;
    alloc_sq_wr_d0         = '0;
    alloc_sq_idx_d0        = '0;
    alloc_store_tag_d0     = '0;
    alloc_sq_commit        = 1'b0;
    alloc_sq_commit_idx    = '0;
    alloc_flush_f1         = 1'b0;
    alloc_flush_thread_f1  = '0;
    alloc_flush_rob_tag_f1 = '0;
    stop_valid             = 1'b0;
    stop_sq_idx            = '0;
    stop_thread            = '0;
    stop_rob_tag           = '0;
    stop_base              = '0;
    stop_imm               = '0;
    stdata_valid           = 1'b0;
    stdata_sq_idx          = '0;
    stdata_thread          = '0;
    stdata_rob_tag         = '0;
    stdata_data            = '0;
    ldp_filt_rd_c1         = '0;
    ldp_filt_thread_c1     = '0;
    ldp_filt_addr_c1       = '0;
    ldp_fp_c2              = '0;
    ldp_walk_event         = '0;
    lq_psearch_done        = 1'b0;
    lq_psearch_done_thread = '0;
    lq_psearch_done_tag    = '0;
    amo_dr_ready           = 1'b0;
    amo_dr_resp_valid      = 1'b0;
    amo_dr_resp_status     = '0;
    amo_dr_resp_mshr       = '0;
    l1fill_valid           = 1'b0;
    l1fill_mshr            = '0;
    amo_sq_cmpl_ready      = 1'b0;
    amo_sq_atomic          = '0;
    amo_sq_performed       = '0;
    amo_sq_release         = '0;
  endtask

  task automatic drive_flush();
    int victims[$];
    flush_thread_last_valid = flushing;
    flush_thread_last       = flushing_thread;
    flushing = 1'b0;
    foreach (kill_now[i]) kill_now[i] = 1'b0;

    if (!flush_req && flush_pct > 0 && pct(flush_pct)) begin
      int t;
      t = $urandom_range(0, NAS_THREADS - 1);
      victims.delete();
      for (int k = 0; k < order[t].size(); k++) begin
        int i;
        i = order[t][k];
        if (!st[i].committed && !st[i].performed &&
            (!flush_searched || (st[i].searched && !st[i].done))) begin
          victims.push_back(i);
        end
      end
      if (victims.size() > 0) begin
        int v;
        v = victims[$urandom_range(0, victims.size() - 1)];
        flush_req        = 1'b1;
        flush_req_thread = t[TID_W-1:0];
        flush_req_rob    = st[v].rob + ((pct(30) && !flush_searched) ? 8'd1 : 8'd0);
      end
    end

    if (flush_req) begin
      flush_req              = 1'b0;
      flushing               = 1'b1;
      flushing_thread        = flush_req_thread;
      if (flush_thread_last_valid && flush_thread_last == flush_req_thread) cnt_flush_again++;
      alloc_flush_f1         = 1'b1;
      alloc_flush_thread_f1  = flush_req_thread;
      alloc_flush_rob_tag_f1 = flush_req_rob;
      cnt_flush++;
      for (int k = 0; k < order[flush_req_thread].size(); k++) begin
        int i;
        i = order[flush_req_thread][k];
        if (!st[i].committed && younger_eq(st[i].rob, flush_req_rob)) kill_now[i] = 1'b1;
      end
    end
  endtask

  task automatic drive_commit();
    int first;
    commit_now = 1'b0;
    first = $urandom_range(0, NAS_THREADS - 1);
    for (int n = 0; n < NAS_THREADS; n++) begin
      int t;
      int i;
      t = (first + n) % NAS_THREADS;
      i = -1;
      for (int k = 0; k < order[t].size(); k++) begin
        if (!st[order[t][k]].committed) begin
          i = order[t][k];
          break;
        end
      end
      if (i < 0 || !st[i].reported || st[i].report_cycle >= now || kill_now[i]) continue;
      if (st[i].trap) begin
        // the ROB takes the trap at its head and flushes the store
        if (!flush_req && !(flushing && flushing_thread == t)) begin
          flush_req        = 1'b1;
          flush_req_thread = t[TID_W-1:0];
          flush_req_rob    = st[i].rob;
        end
        continue;
      end
      if (!commit_now && pct(commit_pct)) begin
        commit_now          = 1'b1;
        commit_idx          = i;
        alloc_sq_commit     = 1'b1;
        alloc_sq_commit_idx = i[SQ_IDX_W-1:0];
      end
    end
  endtask

  task automatic drive_alloc();
    for (int s = 0; s < DISP_SLOTS; s++) begin
      int t;
      int i;
      int pick;
      store_t n;
      alloc_idx[s] = -1;
      if (alloc_stream && s != 0) continue;
      if ((!alloc_stream && !pct(alloc_pct)) || free_list.size() == 0) continue;
      t = alloc_stream ? 0 : $urandom_range(0, NAS_THREADS - 1);
      if (((thread_mask >> t) & 1) == 0) continue;
      if (flushing && flushing_thread == t) continue;
      if (order[t].size() >= max_live) continue;
      begin
        bit [ROB_TAG_W-1:0] rob;
        rob = next_rob[t] + (pct(50) ? 8'd2 : 8'd1);
        // the thread's ops in flight span at most half the ROB tag space, so
        // a full ROB stops dispatch
        if (order[t].size() > 0 && 8'(rob - st[order[t][0]].rob) >= ROB_SPAN_MAX) continue;
        next_rob[t] = rob;
      end
      pick = $urandom_range(0, free_list.size() - 1);
      // mostly reuse the entry of a flushed store with this ROB tag, whose
      // stale operands may still arrive in this cycle
      if (rob_reuse) begin
        for (int k = 0; k < free_list.size(); k++) begin
          if (stale_of(free_list[k], t[TID_W-1:0], next_rob[t]) >= 0 && pct(70) != 0) pick = k;
        end
      end
      i = free_list[pick];
      free_list.delete(pick);

      n = '{default: 0};
      n.thread   = t[TID_W-1:0];
      n.tag      = tail_tag[t];
      tail_tag[t]++;
      n.rob      = next_rob[t];
      n.atomic   = pct(atomic_pct);
      n.size     = n.atomic ? $urandom_range(2, 3) : $urandom_range(0, 3);
      begin
        bit [VA_W-1:0] va;
        va = region(t) + 64'($urandom_range(0, word_span - 1)) * 8;
        va = va + 64'($urandom_range(0, 7) & ~((1 << n.size) - 1));
        if (misalign_pct > 0 && n.size != SIZE_BYTE && pct(misalign_pct)) va = va + 1;
        if (fault_pct > 0 && pct(fault_pct)) va[VA_W-1:PA_W] = 8'($urandom_range(1, 255));
        n.va = va;
      end
      data_seq[t]++;
      n.value = {$urandom, 24'($urandom), data_seq[t]};
      begin
        int mode;
        int d1;
        int d2;
        mode = (order_mode == 0) ? $urandom_range(1, 2) :
               (order_mode == 3) ? ((cnt_alloc % 2) + 1) : order_mode;
        d1 = $urandom_range(1, operand_delay);
        d2 = (mode == 4) ? d1 : d1 + $urandom_range(1, operand_delay);
        n.addr_due = now + ((mode == 1) ? d1 : d2);
        n.data_due = now + ((mode == 1) ? d2 : d1);
        if (mode == 1) cnt_addr_first++;
        else if (mode == 2) cnt_data_first++;
      end
      n.addr_vis = NEVER;
      n.data_vis = NEVER;
      n.trap     = misaligned_of(n.size, n.va) | (|n.va[VA_W-1:PA_W]);
      n.cause    = misaligned_of(n.size, n.va) ? CAUSE_ST_MISALIGN : CAUSE_ST_FAULT;
      st[i]      = n;
      st[i].valid = 1'b0;   // valid from the next cycle
      alloc_idx[s] = i;
      cnt_alloc++;

      alloc_sq_wr_d0[s]                          = 1'b1;
      alloc_sq_idx_d0[s*SQ_IDX_W+:SQ_IDX_W]      = i[SQ_IDX_W-1:0];
      alloc_store_tag_d0[s*TAG_W+:TAG_W]         = n.tag;
      disp_thread[s*TID_W+:TID_W]                = n.thread;
      disp_kind[s*KIND_W+:KIND_W]                = n.atomic ? KIND_AMO : KIND_STORE;
      if (n.atomic) cnt_atomic++;
      if (n.atomic && n.trap) cnt_atomic_trap++;
      disp_size[s*SIZE_W+:SIZE_W]                = n.size;
      disp_rob_tag[s*ROB_TAG_W+:ROB_TAG_W]       = n.rob;
      // slot 0 is older when both slots are of one thread
      order[t].push_back(i);
    end
  endtask

  task automatic drive_operands();
    int best;
    longint best_due;

    // address operand
    best = -1;
    best_due = NEVER;
    for (int i = 0; i < SQ_ENTRIES; i++) begin
      if (st[i].valid && !st[i].addr_sent && st[i].addr_due <= now && st[i].addr_due < best_due) begin
        best = i;
        best_due = st[i].addr_due;
      end
    end
    if (best < 0 && stale_list.size() > 0 && pct(stale_pct)) begin
      stale_t s;
      s = stale_list[stale_pick()];
      if (stale_realloc(s)) cnt_stale_realloc++;
      stop_valid   = 1'b1;
      stop_sq_idx  = s.idx[SQ_IDX_W-1:0];
      stop_thread  = s.thread;
      stop_rob_tag = s.rob;
      stop_base    = region(s.thread);
      stop_imm     = '0;
      cnt_stale_sent++;
    end else if (best >= 0) begin
      bit [IMM_W-1:0] imm;
      imm = IMM_W'($urandom);
      stop_valid   = 1'b1;
      stop_sq_idx  = best[SQ_IDX_W-1:0];
      stop_thread  = st[best].thread;
      stop_rob_tag = st[best].rob;
      stop_imm     = imm;
      stop_base    = st[best].va - {{(VA_W - IMM_W) {imm[IMM_W-1]}}, imm};
      st[best].addr_sent = 1'b1;
      st[best].addr_vis  = now + ADDR_LATENCY;
      if (!st[best].trap) begin
        rsearch_exp.push_back('{now + ADDR_LATENCY, best, st[best].tag, st[best].thread,
                                st[best].va[PA_W-1:WORD_OFS_W],
                                mask_of(st[best].size, st[best].va[WORD_OFS_W-1:0])});
      end else begin
        cnt_trap++;
        if (|st[best].va[VA_W-1:PA_W]) cnt_fault++;
      end
    end

    // data
    best = -1;
    best_due = NEVER;
    for (int i = 0; i < SQ_ENTRIES; i++) begin
      if (st[i].valid && !st[i].data_sent && st[i].data_due <= now && st[i].data_due < best_due) begin
        best = i;
        best_due = st[i].data_due;
      end
    end
    if (best < 0 && stale_list.size() > 0 && pct(stale_pct)) begin
      stale_t s;
      s = stale_list[stale_pick()];
      if (stale_realloc(s)) cnt_stale_realloc++;
      stdata_valid   = 1'b1;
      stdata_sq_idx  = s.idx[SQ_IDX_W-1:0];
      stdata_thread  = s.thread;
      stdata_rob_tag = s.rob;
      stdata_data    = {$urandom, $urandom};
      cnt_stale_sent++;
    end else if (best >= 0) begin
      stdata_valid   = 1'b1;
      stdata_sq_idx  = best[SQ_IDX_W-1:0];
      stdata_thread  = st[best].thread;
      stdata_rob_tag = st[best].rob;
      stdata_data    = st[best].value;
      st[best].data_sent = 1'b1;
      st[best].data_vis  = now + DATA_LATENCY;
    end
  endtask

  task automatic drive_lq();
    done_now = 1'b0;
    if (done_queue.size() > 0 && done_queue[0].cycle == now) begin
      done_cur = done_queue.pop_front();
      done_now = 1'b1;
      lq_psearch_done        = 1'b1;
      lq_psearch_done_thread = done_cur.thread;
      lq_psearch_done_tag    = done_cur.tag;
    end
  endtask

  task automatic drive_l1();
    resp_now = 1'b0;
    if (resp_queue.size() > 0 && resp_queue[0].cycle == now) begin
      resp_cur = resp_queue.pop_front();
      resp_now = 1'b1;
      amo_dr_resp_valid  = 1'b1;
      amo_dr_resp_status = resp_cur.status;
      amo_dr_resp_mshr   = resp_cur.mshr;
    end
    // one fill per cycle, a later one waits
    foreach (fill_queue[k]) begin
      if (fill_queue[k].cycle <= now) begin
        l1fill_valid = 1'b1;
        l1fill_mshr  = fill_queue[k].mshr;
        fill_cycle[fill_queue[k].thread] = now;
        if (resp_now && resp_cur.mshr == fill_queue[k].mshr &&
            resp_cur.status == DR_RESP_MISS) begin
          cnt_fill_same++;
        end
        fill_queue.delete(k);
        break;
      end
    end
    amo_dr_ready      = pct(dr_ready_pct);
    amo_sq_cmpl_ready = pct(cmpl_ready_pct);
  endtask

  task automatic drive_reads();
    for (int p = 0; p < LD_PIPES; p++) begin
      fp_idx[p] = -1;
      if (pct(70)) begin
        int i;
        i = $urandom_range(0, SQ_ENTRIES - 1);
        fp_idx[p] = i;
        ldp_fp_c2[p*SQ_ENTRIES+i] = 1'b1;
        ldp_walk_event[p] = pct(30);
      end
      if (pct(60)) begin
        int t;
        bit [VA_W-1:0] va;
        t  = $urandom_range(0, NAS_THREADS - 1);
        va = region(t) + 64'($urandom_range(0, word_span - 1)) * 8;
        ldp_filt_rd_c1[p]                              = 1'b1;
        ldp_filt_thread_c1[p*TID_W+:TID_W]             = t[TID_W-1:0];
        ldp_filt_addr_c1[p*WORD_ADDR_W+:WORD_ADDR_W]   = va[PA_W-1:WORD_OFS_W];
      end
    end
  endtask

  // ===========================================================================
  // Check phase
  // ===========================================================================
  task automatic check_fp();
    for (int p = 0; p < LD_PIPES; p++) begin
      int     i;
      bit     exp_completed;
      bit     shadow;
      store_t e;
      i = fp_idx[p];
      if (i < 0) begin
        if (sq_fp_valid_c2[p] || sq_fp_completed_c2[p] || sq_fp_searched_c2[p] ||
            sq_fp_mask_c2[p*MASK_W+:MASK_W] != 0 || sq_fp_data_c2[p*DATA_W+:DATA_W] != 0) begin
          fail($sformatf("pipe %0d read without a prediction is not zero", p));
        end
        continue;
      end
      cnt_fp++;
      shadow = (freed_at[i] == now - 1) || (ldp_walk_event[p] && freed_at[i] == now - 2);
      e      = shadow ? freed_rec[i] : st[i];
      if (shadow) cnt_fp_freed++;
      if (sq_fp_valid_c2[p] != (e.valid || shadow)) begin
        fail($sformatf("pipe %0d entry %0d valid %0b, expected %0b", p, i, sq_fp_valid_c2[p],
                       e.valid || shadow));
        continue;
      end
      if (!e.valid && !shadow) continue;
      if (sq_fp_thread_c2[p*TID_W+:TID_W] != e.thread ||
          sq_fp_tag_c2[p*TAG_W+:TAG_W] != e.tag) begin
        fail($sformatf("pipe %0d entry %0d thread or tag", p, i));
      end
      // an SC or AMO completes when it is performed, and a drained entry has
      exp_completed = shadow ||
                      ((e.addr_vis <= now) && (e.trap || e.data_vis <= now) &&
                       (!e.atomic || e.trap || e.performed));
      if (sq_fp_completed_c2[p] != exp_completed) begin
        fail($sformatf("pipe %0d entry %0d completed %0b, expected %0b", p, i,
                       sq_fp_completed_c2[p], exp_completed));
      end
      if ((e.searched || shadow) && !sq_fp_searched_c2[p]) begin
        fail($sformatf("pipe %0d entry %0d searched flag low after its search", p, i));
      end
      if (sq_fp_searched_c2[p] && !((e.addr_vis <= now) && (e.data_vis <= now))) begin
        fail($sformatf("pipe %0d entry %0d searched before completion", p, i));
      end
      if (e.addr_vis <= now) begin
        bit [MASK_W-1:0] m;
        m = e.trap ? '0 : mask_of(e.size, e.va[WORD_OFS_W-1:0]);
        if (sq_fp_mask_c2[p*MASK_W+:MASK_W] != m) begin
          fail($sformatf("pipe %0d entry %0d mask %h, expected %h", p, i,
                         sq_fp_mask_c2[p*MASK_W+:MASK_W], m));
        end
        if (!e.trap && sq_fp_addr_c2[p*WORD_ADDR_W+:WORD_ADDR_W] != e.va[PA_W-1:WORD_OFS_W]) begin
          fail($sformatf("pipe %0d entry %0d address", p, i));
        end
        if (!e.trap && e.data_vis <= now) begin
          bit [DATA_W-1:0] lane_mask;
          lane_mask = expand(m);
          cnt_fp_data++;
          if ((sq_fp_data_c2[p*DATA_W+:DATA_W] & lane_mask) != (lanes_of(e.size, e.value) & lane_mask)) begin
            fail($sformatf("pipe %0d entry %0d data %h, expected %h under mask %h", p, i,
                           sq_fp_data_c2[p*DATA_W+:DATA_W], lanes_of(e.size, e.value), m));
          end
        end
      end else if (sq_fp_mask_c2[p*MASK_W+:MASK_W] != 0) begin
        fail($sformatf("pipe %0d entry %0d has a mask before its address", p, i));
      end
    end
  endtask

  task automatic check_kill();
    for (int i = 0; i < SQ_ENTRIES; i++) begin
      if (sq_flush_kill[i] != kill_now[i]) begin
        fail($sformatf("entry %0d kill %0b, expected %0b", i, sq_flush_kill[i], kill_now[i]));
      end
    end
  endtask

  task automatic check_rsearch();
    bit expected;
    rsearch_t r;
    expected = 1'b0;
    while (rsearch_exp.size() > 0 && rsearch_exp[0].cycle < now) void'(rsearch_exp.pop_front());
    if (rsearch_exp.size() > 0 && rsearch_exp[0].cycle == now) begin
      r = rsearch_exp.pop_front();
      // an entry removed at a2 or in this cycle sends nothing
      expected = st[r.idx].valid && !kill_now[r.idx] && st[r.idx].tag == r.tag &&
                 st[r.idx].thread == r.thread && st[r.idx].addr_vis == now;
    end
    if (sq_rsearch_valid != expected) begin
      fail($sformatf("resolution search %0b, expected %0b", sq_rsearch_valid, expected));
    end else if (expected) begin
      cnt_rsearch++;
      if (sq_rsearch_thread != r.thread || sq_rsearch_tag != r.tag || sq_rsearch_addr != r.addr ||
          sq_rsearch_mask != r.mask) begin
        fail("resolution search fields");
      end
    end
  endtask

  task automatic check_psearch();
    int i;
    int t;
    if (!sq_psearch_valid) return;
    cnt_psearch++;
    t = sq_psearch_thread;
    i = find_tag(sq_psearch_thread, sq_psearch_tag);
    if (i < 0 || !alive(i)) begin
      fail($sformatf("search of thread %0d tag %0d names no live store", t, sq_psearch_tag));
      return;
    end
    for (int k = 0; k < order[t].size(); k++) begin
      if (order[t][k] == i) break;
      if (!st[order[t][k]].searched) fail("search out of program order");
    end
    if (st[i].searched) fail("store searched twice");
    if (st[i].trap) fail("trapped store searched");
    if (st[i].addr_vis > now - 2 || st[i].data_vis > now - 2) fail("search before completion");
    if (sq_psearch_addr != st[i].va[PA_W-1:WORD_OFS_W] ||
        sq_psearch_mask != mask_of(st[i].size, st[i].va[WORD_OFS_W-1:0])) begin
      fail("search fields");
    end
    st[i].searched     = 1'b1;
    st[i].search_cycle = now;
    if (searched_uncommitted(st[i].thread) > SEARCH_AHEAD) fail("search too far ahead of commit");
    begin
      longint due;
      due = now + lq_base + $urandom_range(0, lq_extra);
      if (due <= last_done_cycle) due = last_done_cycle + 1;
      last_done_cycle = due;
      done_queue.push_back('{due, sq_psearch_thread, sq_psearch_tag});
    end
  endtask

  task automatic check_filter();
    for (int p = 0; p < LD_PIPES; p++) begin
      if (filt_pending[p]) begin
        if (filt_expected[p] >= 0) begin
          cnt_filt++;
          if (filt_expected[p] != 0) cnt_filt_nonzero++;
          if (sq_filt_cnt_c2[p*FILTER_CNT_W+:FILTER_CNT_W] != filt_expected[p]) begin
            fail($sformatf("pipe %0d filter count %0d, expected %0d", p,
                           sq_filt_cnt_c2[p*FILTER_CNT_W+:FILTER_CNT_W], filt_expected[p]));
          end
        end
      end
      filt_pending[p]  = ldp_filt_rd_c1[p];
      // A flushed store leaves the filter at the end of the cycle after the
      // flush, and a store dropped in its search stage is counted for one
      // cycle only, so reads in both cycles are not judged.
      filt_expected[p] = (alloc_flush_f1 || flush_last) ? -1 :
          filter_count(ldp_filt_thread_c1[p*TID_W+:TID_W],
                       bucket_of(ldp_filt_addr_c1[p*WORD_ADDR_W+:WORD_ADDR_W]));
    end
    flush_last = alloc_flush_f1;
  endtask

  task automatic check_done();
    if (!done_now) return;
    for (int k = 0; k < order[done_cur.thread].size(); k++) begin
      int i;
      i = order[done_cur.thread][k];
      if (st[i].tag == done_cur.tag && st[i].searched && !st[i].done && alive(i)) st[i].done = 1'b1;
    end
  endtask

  task automatic check_cmpl();
    int i;
    if (!sq_cmpl_valid || !amo_sq_cmpl_ready) return;
    i = find_rob(sq_cmpl_thread, sq_cmpl_rob_tag);
    if (i < 0 || !alive(i)) begin
      fail("completion names no live store");
      return;
    end
    if (st[i].reported) fail("store reported twice");
    if (st[i].atomic && !st[i].trap) fail("SC or AMO reported by the SQ");
    if (st[i].trap) begin
      if (!sq_cmpl_trap || sq_cmpl_cause != st[i].cause) fail("trap report fields");
    end else begin
      if (sq_cmpl_trap) fail("store reported with a trap");
      if (!st[i].done) fail("store reported before its search report");
    end
    st[i].reported     = 1'b1;
    st[i].report_cycle = now;
    cnt_cmpl++;
    if (now >= window_start && now < window_end) cnt_window_cmpl++;
  endtask

  task automatic check_drain();
    // acceptance
    if (sq_dr_valid && amo_dr_ready) begin
      int t;
      int e;
      resp_t r;
      t = sq_dr_thread;
      e = -1;
      for (int k = 0; k < order[t].size(); k++) begin
        if (!st[order[t][k]].l1_written) begin
          e = order[t][k];
          break;
        end
      end
      r = '{now + 2, sq_dr_thread, -1, DR_RESP_RETRY, '0, 1'b0};
      if (sq_dr_kind != DRAIN_STORE) fail("drain kind");
      if (e < 0) begin
        fail("drain of a thread with nothing to drain");
      end else begin
        bit match;
        bit [MASK_W-1:0] m;
        m = mask_of(st[e].size, st[e].va[WORD_OFS_W-1:0]);
        match = st[e].committed && sq_dr_addr == {st[e].va[PA_W-1:WORD_OFS_W], 3'b000} &&
                sq_dr_mask == m &&
                (sq_dr_data & expand(m)) == (lanes_of(st[e].size, st[e].value) & expand(m));
        if (refusing[t]) begin
          if (match) begin
            if (refused_idx[t] != e) fail("resent store is not the refused one");
            if (refused_miss[t] && fill_cycle[t] >= now) fail("store resent before its fill");
            refusing[t] = 1'b0;
          end else begin
            // drains sent before the refusal was answered are retried, and
            // later ones must not be sent at all
            if (now > refuse_cycle[t]) begin
              fail($sformatf("drain of thread %0d sent after its rewind", t));
            end
            r.stale = 1'b1;
            cnt_stale++;
          end
        end else if (!match) begin
          fail($sformatf("drain of thread %0d out of order or wrong payload", t));
        end
        if (match) begin
          int status;
          if (forced_status.size() > 0) status = forced_status.pop_front();
          else if (miss0_pct >= 0) status = (t == 0 && pct(miss0_pct)) ? DR_RESP_MISS : DR_RESP_ACK;
          else status = pct(ack_pct) ? DR_RESP_ACK : (pct(miss_pct) ? DR_RESP_MISS : DR_RESP_RETRY);
          r.status = status[L1_STATUS_W-1:0];
          if (status == DR_RESP_ACK) begin
            r.idx = e;
            st[e].l1_written = 1'b1;
          end else begin
            refusing[t]     = 1'b1;
            refused_idx[t]  = e;
            refused_miss[t] = (status == DR_RESP_MISS);
            refuse_cycle[t] = now + 2;
            fill_cycle[t]   = NEVER;
            if (status == DR_RESP_MISS) begin
              longint fc;
              r.mshr = next_mshr;
              next_mshr++;
              fc = now + 2 + $urandom_range(0, fill_delay);
              fill_queue.push_back('{fc, r.mshr, sq_dr_thread});
              cnt_miss++;
            end else begin
              cnt_retry++;
            end
          end
        end
      end
      resp_queue.push_back(r);
    end

    // response and release
    if (resp_now) begin
      bit exp_free;
      exp_free = (resp_cur.status == DR_RESP_ACK) && !resp_cur.stale;
      if (sq_free != exp_free) begin
        fail($sformatf("free %0b, expected %0b", sq_free, exp_free));
      end else if (exp_free) begin
        int t;
        t = resp_cur.thread;
        if (sq_free_idx != resp_cur.idx || sq_free_thread != resp_cur.thread) fail("free entry");
        if (order[t].size() == 0 || order[t][0] != resp_cur.idx) fail("free out of order");
        else void'(order[t].pop_front());
        // a store of thread 1 drained while thread 0 waits for a fill
        if (t == 1 && miss0_pct >= 0) begin
          if (refusing[0] && refused_miss[0]) cnt_other_drain++;
          if (now - st[resp_cur.idx].commit_cycle > max_other_latency) begin
            max_other_latency = int'(now - st[resp_cur.idx].commit_cycle);
          end
        end
        drained(resp_cur.idx);
        cnt_free++;
      end
    end else if (sq_free) begin
      // a performed SC or AMO leaves after its commit without a drain request
      int t;
      int i;
      t = sq_free_thread;
      i = sq_free_idx;
      if (order[t].size() == 0 || order[t][0] != i || !st[i].atomic || !st[i].performed ||
          !st[i].committed) begin
        fail("free without a response");
      end else begin
        void'(order[t].pop_front());
        drained(i);
        cnt_free++;
        cnt_atomic_free++;
      end
    end
  endtask

  // The atomics unit performs the oldest store of a thread once it is an SC
  // or AMO whose search has reported, reports it in its place, and takes its
  // count out of the filter in the same cycle. It performs one at a time.
  task automatic drive_atomic();
    int first;
    first = $urandom_range(0, NAS_THREADS - 1);
    for (int k = 0; k < NAS_THREADS; k++) begin
      int t;
      int i;
      t = (first + k) % NAS_THREADS;
      if (order[t].size() == 0 || amo_sq_release != '0) continue;
      i = order[t][0];
      if (st[i].atomic && !st[i].trap && st[i].done && !st[i].performed && alive(i) && pct(30)) begin
        st[i].performed    = 1'b1;
        st[i].reported     = 1'b1;
        st[i].report_cycle = now;
        st[i].l1_written   = 1'b1;
        st[i].released      = 1'b1;
        st[i].release_cycle = now;
        amo_sq_release[i]   = 1'b1;
        cnt_atomic_performed++;
      end
    end
    for (int i = 0; i < SQ_ENTRIES; i++) begin
      amo_sq_atomic[i]    = st[i].atomic;
      amo_sq_performed[i] = st[i].performed;
    end
  endtask

  task automatic drained(input int i);
    freed_rec[i] = st[i];
    freed_at[i]  = now;
    st[i].valid  = 1'b0;
    held_idx.push_back(i);
    held_at.push_back(now);
  endtask

  task automatic apply_cycle_updates();
    // drained entries the allocator may pick again from the next cycle
    while (held_at.size() > 0 && held_at[0] + 1 <= now) begin
      free_list.push_back(held_idx.pop_front());
      void'(held_at.pop_front());
    end

    // commit
    if (commit_now) begin
      st[commit_idx].committed    = 1'b1;
      st[commit_idx].commit_cycle = now;
      cnt_commit++;
      if (now >= window_start && now < window_end) cnt_window_commit++;
    end

    // flush
    if (flushing) begin
      int t;
      t = flushing_thread;
      for (int i = 0; i < SQ_ENTRIES; i++) begin
        if (kill_now[i]) begin
          cnt_kill++;
          if (st[i].searched) cnt_kill_searched++;
          st[i].valid = 1'b0;
          free_list.push_back(i);
          stale_list.push_back('{i, st[i].thread, st[i].rob, now + 3});
        end
      end
      for (int k = order[t].size() - 1; k >= 0; k--) begin
        if (kill_now[order[t][k]]) begin
          tail_tag[t] = st[order[t][k]].tag;
          order[t].delete(k);
        end
      end
      // the next store of the thread takes the flushed ROB tag or the one after
      if (rob_reuse) next_rob[t] = alloc_flush_rob_tag_f1 - 8'd1;
    end
    for (int k = stale_list.size() - 1; k >= 0; k--) begin
      if (stale_list[k].expire < now) stale_list.delete(k);
    end

    // allocation, after which stale operands of its entry, thread and ROB tag
    // are no longer allowed
    for (int s = 0; s < DISP_SLOTS; s++) begin
      if (alloc_idx[s] >= 0) begin
        int k;
        st[alloc_idx[s]].valid = 1'b1;
        k = stale_of(alloc_idx[s], st[alloc_idx[s]].thread, st[alloc_idx[s]].rob);
        if (k >= 0) stale_list.delete(k);
      end
    end
  endtask

  // ===========================================================================
  // Test flow
  // ===========================================================================
  task automatic set_defaults();
    thread_mask    = 3;
    alloc_pct      = 30;
    max_live       = MAX_STORES;
    order_mode     = 0;
    operand_delay  = 8;
    commit_pct     = 60;
    cmpl_ready_pct = 80;
    dr_ready_pct   = 80;
    ack_pct        = 85;
    miss_pct       = 50;
    fill_delay     = 12;
    flush_pct      = 0;
    misalign_pct   = 0;
    fault_pct      = 0;
    stale_pct      = 0;
    rob_reuse      = 0;
    word_span      = 16;
    lq_base        = LQ_LATENCY;
    lq_extra       = 0;
    flush_searched = 0;
    atomic_pct     = 0;
    alloc_stream   = 0;
    miss0_pct      = -1;
    window_start   = 0;
    window_end     = 0;
    run_cycles     = 3000;
  endtask

  task automatic configure();
    set_defaults();
    case (test_name)
      "basic": begin
        // one thread, one store at a time, both operand orders, L1 always acks
        thread_mask   = 1;
        max_live      = 1;
        alloc_pct     = 50;
        order_mode    = 3;
        ack_pct       = 100;
        dr_ready_pct  = 100;
        run_cycles    = 1500;
      end
      "trap": begin
        misalign_pct  = 20;
        fault_pct     = 8;
        run_cycles    = 3000;
      end
      "drain": begin
        // many committed stores in flight, misses and retries with pipelined drains
        alloc_pct     = 60;
        operand_delay = 3;
        commit_pct    = 100;
        cmpl_ready_pct = 100;
        dr_ready_pct  = 95;
        ack_pct       = 70;
        miss_pct      = 50;
        forced_status = '{DR_RESP_ACK, DR_RESP_ACK, DR_RESP_MISS, DR_RESP_ACK, DR_RESP_ACK,
                          DR_RESP_RETRY, DR_RESP_ACK, DR_RESP_ACK};
        run_cycles    = 4000;
      end
      "flush": begin
        // slow commit so that searched stores wait, frequent flushes and stale operands
        commit_pct    = 15;
        alloc_pct     = 50;
        flush_pct     = 4;
        stale_pct     = 60;
        rob_reuse     = 1;
        word_span     = 4;
        run_cycles    = 4000;
      end
      "report": begin
        // flushes of searched stores whose report is still due, with the longest
        // report latency allowed and new stores of the same tags right after
        commit_pct     = 10;
        alloc_pct      = 70;
        operand_delay  = 1;
        flush_pct      = 10;
        flush_searched = 1;
        lq_base        = LQ_LATENCY_MAX;
        word_span      = 4;
        run_cycles     = 4000;
      end
      "atomic": begin
        // SC and AMO entries among stores, some misaligned, with misses and flushes
        atomic_pct    = 30;
        misalign_pct  = 4;
        flush_pct     = 2;
        commit_pct    = 70;
        dr_ready_pct  = 70;
        ack_pct       = 75;
        run_cycles    = 6000;
      end
      "stream": begin
        // one thread, one store a cycle with both operands in the cycle after
        // dispatch, every port ready and the ROB committing each store in the
        // cycle after its report
        alloc_stream   = 1;
        order_mode     = 4;
        operand_delay  = 1;
        commit_pct     = 100;
        cmpl_ready_pct = 100;
        dr_ready_pct   = 100;
        ack_pct        = 100;
        run_cycles     = 2000;
        window_start   = 200;
        window_end     = 1800;
      end
      "fill": begin
        // thread 0 misses on most drains with long fills, thread 1 keeps
        // committing stores that hit
        alloc_pct      = 60;
        operand_delay  = 3;
        commit_pct     = 100;
        cmpl_ready_pct = 100;
        dr_ready_pct   = 90;
        miss0_pct      = 60;
        fill_delay     = 40;
        run_cycles     = 4000;
      end
      "reset", "random": begin
        atomic_pct    = 5;
        misalign_pct  = 3;
        fault_pct     = 2;
        flush_pct     = 2;
        stale_pct     = 30;
        rob_reuse     = 1;
        commit_pct    = 50;
        cmpl_ready_pct = 60;
        dr_ready_pct  = 60;
        ack_pct       = 75;
        lq_extra      = 3;
        run_cycles    = 8000;
      end
      default: begin
        $display("FAIL: unknown test %s", test_name);
        $fatal(1);
      end
    endcase
  endtask

  task automatic one_cycle();
    @(posedge clk);
    #0.1;
    now++;
    clear_inputs();
    drive_flush();
    drive_commit();
    drive_alloc();
    drive_operands();
    drive_lq();
    drive_l1();
    drive_reads();
    drive_atomic();
    @(negedge clk);
    check_fp();
    check_kill();
    check_rsearch();
    check_psearch();
    check_filter();
    check_done();
    check_cmpl();
    check_drain();
    apply_cycle_updates();
  endtask

  function automatic int live_stores();
    int n;
    n = 0;
    for (int t = 0; t < NAS_THREADS; t++) n += order[t].size();
    return n;
  endfunction

  task automatic require(input string what, input int count);
    if (count == 0) fail($sformatf("scenario produced no %s", what));
  endtask

  task automatic reset_model();
    free_list.delete();
    held_idx.delete();
    held_at.delete();
    stale_list.delete();
    rsearch_exp.delete();
    done_queue.delete();
    resp_queue.delete();
    fill_queue.delete();
    last_done_cycle = now;
    next_mshr = '0;
    for (int i = 0; i < SQ_ENTRIES; i++) begin
      st[i]       = '{default: 0};
      freed_at[i] = -100;
      free_list.push_back(i);
    end
    for (int t = 0; t < NAS_THREADS; t++) begin
      order[t].delete();
      tail_tag[t]     = '0;
      next_rob[t]     = 8'($urandom);
      data_seq[t]     = '0;
      refusing[t]     = 1'b0;
      refused_idx[t]  = -1;
      refused_miss[t] = 1'b0;
      refuse_cycle[t] = NEVER;
      fill_cycle[t]   = NEVER;
    end
    foreach (kill_now[i]) kill_now[i] = 1'b0;
    for (int p = 0; p < LD_PIPES; p++) begin
      filt_pending[p] = 1'b0;
      fp_idx[p] = -1;
    end
    flush_last = 1'b0;
    flush_req  = 1'b0;
    flushing   = 1'b0;
    commit_now = 1'b0;
    resp_now   = 1'b0;
    done_now   = 1'b0;
    for (int s = 0; s < DISP_SLOTS; s++) alloc_idx[s] = -1;
    clear_inputs();
  endtask

  // Reset in mid-traffic with transfers offered on every port, which must have
  // no effect, then a clean restart.
  task automatic reset_in_traffic();
    rst_n = 1'b0;
    for (int c = 0; c < RESET_LEN; c++) begin
      @(posedge clk);
      #0.1;
      stop_valid        = 1'b1;
      stop_sq_idx       = SQ_IDX_W'($urandom_range(0, SQ_ENTRIES - 1));
      stdata_valid      = 1'b1;
      stdata_sq_idx     = SQ_IDX_W'($urandom_range(0, SQ_ENTRIES - 1));
      alloc_sq_wr_d0    = '1;
      alloc_sq_idx_d0   = {DISP_SLOTS{SQ_IDX_W'($urandom_range(0, SQ_ENTRIES - 1))}};
      alloc_sq_commit   = 1'b1;
      lq_psearch_done   = 1'b1;
      amo_dr_ready      = 1'b1;
      amo_dr_resp_valid = 1'b1;
      amo_sq_cmpl_ready = 1'b1;
      alloc_flush_f1    = 1'b1;
      @(negedge clk);
      if (sq_valid != '0 || sq_dr_valid || sq_cmpl_valid || sq_psearch_valid || sq_rsearch_valid ||
          sq_free || sq_flush_kill != '0) begin
        fail("an output is active in reset");
      end
    end
    reset_model();
    rst_n = 1'b1;
    cnt_reset++;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    configure();

    errors = 0;
    now = 0;
    reset_model();

    rst_n = 1'b0;
    repeat (RESET_LEN) @(negedge clk);
    rst_n = 1'b1;

    // traffic
    if (test_name == "reset") begin
      repeat (run_cycles / 2) one_cycle();
      reset_in_traffic();
      repeat (run_cycles / 2) one_cycle();
    end else begin
      repeat (run_cycles) one_cycle();
    end

    // wind down: no new stores, no random flush, everything drains
    alloc_pct      = 0;
    alloc_stream   = 0;
    flush_pct      = 0;
    stale_pct      = 0;
    commit_pct     = 100;
    cmpl_ready_pct = 100;
    begin
      int idle;
      idle = 0;
      while (live_stores() != 0 || resp_queue.size() != 0) begin
        one_cycle();
        idle++;
        if (idle > WATCHDOG) begin
          fail($sformatf("watchdog: %0d stores left", live_stores()));
          break;
        end
      end
    end
    repeat (8) one_cycle();

    if (sq_valid != '0) fail("entries left valid");
    if (sq_dr_valid) fail("drain offer left");
    if (sq_cmpl_valid) fail("completion offer left");

    // every filter bucket is back to zero
    for (int t = 0; t < NAS_THREADS; t++) begin
      for (int b = 0; b < FILTER_BUCKETS; b += LD_PIPES) begin
        @(posedge clk);
        #0.1;
        clear_inputs();
        for (int p = 0; p < LD_PIPES; p++) begin
          ldp_filt_rd_c1[p]                            = 1'b1;
          ldp_filt_thread_c1[p*TID_W+:TID_W]           = t[TID_W-1:0];
          ldp_filt_addr_c1[p*WORD_ADDR_W+:WORD_ADDR_W] = WORD_ADDR_W'(b + p);
        end
        @(posedge clk);
        #0.1;
        clear_inputs();
        @(negedge clk);
        for (int p = 0; p < LD_PIPES; p++) begin
          if (sq_filt_cnt_c2[p*FILTER_CNT_W+:FILTER_CNT_W] != 0) begin
            fail($sformatf("thread %0d bucket %0d left at %0d", t, b + p,
                           sq_filt_cnt_c2[p*FILTER_CNT_W+:FILTER_CNT_W]));
          end
        end
      end
    end

    // scenario coverage
    require("stores", cnt_alloc);
    require("frees", cnt_free);
    require("completions", cnt_cmpl);
    require("pre-commit searches", cnt_psearch);
    require("resolution searches", cnt_rsearch);
    require("forwarding reads with data", cnt_fp_data);
    require("non-zero filter reads", cnt_filt_nonzero);
    if (order_mode != 4) begin
      require("address-first stores", cnt_addr_first);
      require("data-first stores", cnt_data_first);
    end
    case (test_name)
      "stream": begin
        real cmpl_rate;
        real commit_rate;
        cmpl_rate   = real'(cnt_window_cmpl) / real'(window_end - window_start);
        commit_rate = real'(cnt_window_commit) / real'(window_end - window_start);
        $display("  stream of thread 0 over cycles %0d to %0d: %0.3f stores reported and %0.3f committed per cycle",
                 window_start, window_end, cmpl_rate, commit_rate);
        if (cmpl_rate < STREAM_RATE_MIN || commit_rate < STREAM_RATE_MIN) begin
          fail($sformatf("stream rate below %0.2f per cycle", STREAM_RATE_MIN));
        end
      end
      "fill": begin
        require("misses", cnt_miss);
        require("drains of thread 1 while thread 0 waits for a fill", cnt_other_drain);
        $display("  thread 1 drains while thread 0 waits for a fill %0d, longest commit to ack %0d cycles",
                 cnt_other_drain, max_other_latency);
        if (max_other_latency > OTHER_LATENCY_MAX) begin
          fail($sformatf("a store of thread 1 took %0d cycles from commit to ack", max_other_latency));
        end
      end
      "trap": begin
        require("traps", cnt_trap);
        require("range faults", cnt_fault);
        require("flushes", cnt_flush);
      end
      "drain": begin
        require("forwarding reads of a drained entry", cnt_fp_freed);
        require("misses", cnt_miss);
        require("retries", cnt_retry);
        require("ignored retries", cnt_stale);
        require("fills in the miss cycle", cnt_fill_same);
      end
      "report": begin
        require("killed searched stores", cnt_kill_searched);
        require("flushes of one thread in consecutive cycles", cnt_flush_again);
      end
      "flush": begin
        require("flushes", cnt_flush);
        require("killed searched stores", cnt_kill_searched);
        require("stale operands", cnt_stale_sent);
        require("stale operands in the reallocation cycle", cnt_stale_realloc);
      end
      "reset": require("resets in traffic", cnt_reset);
      "atomic": begin
        require("SC or AMO entries", cnt_atomic);
        require("performed SC or AMO entries", cnt_atomic_performed);
        require("SC or AMO entries freed without a drain", cnt_atomic_free);
        require("trapped SC or AMO entries", cnt_atomic_trap);
        require("misses", cnt_miss);
      end
      "random": begin
        require("misses", cnt_miss);
        require("flushes", cnt_flush);
        require("traps", cnt_trap);
      end
      default: ;
    endcase

    $display("test %s seed %0d: %0d cycles, stores %0d (address first %0d, data first %0d)",
             test_name, seed, now, cnt_alloc, cnt_addr_first, cnt_data_first);
    $display("  traps %0d (faults %0d), completions %0d, commits %0d, frees %0d",
             cnt_trap, cnt_fault, cnt_cmpl, cnt_commit, cnt_free);
    $display("  searches resolution %0d pre-commit %0d, flushes %0d, kills %0d (searched %0d)",
             cnt_rsearch, cnt_psearch, cnt_flush, cnt_kill, cnt_kill_searched);
    $display("  drains missed %0d (fill same cycle %0d), retried %0d, ignored %0d, stale operands %0d (reallocation cycle %0d)",
             cnt_miss, cnt_fill_same, cnt_retry, cnt_stale, cnt_stale_sent, cnt_stale_realloc);
    $display("  forwarding reads %0d (with data %0d, of drained entries %0d), filter reads %0d (non-zero %0d), flushes of one thread in consecutive cycles %0d",
             cnt_fp, cnt_fp_data, cnt_fp_freed, cnt_filt, cnt_filt_nonzero, cnt_flush_again);
    $display("  SC or AMO entries %0d (trapped %0d), performed %0d, freed without a drain %0d",
             cnt_atomic, cnt_atomic_trap, cnt_atomic_performed, cnt_atomic_free);
    if (errors != 0) begin
      $display("FAIL: %s, %0d errors", test_name, errors);
      $fatal(1);
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
