// =============================================================================
// tb_nas_ldpipe.sv : load pipe unit smoke test
// =============================================================================

module tb_nas_ldpipe;

`include "nas_params.vh"
`include "nas_defs.vh"

  localparam integer PIPE       = 1;
  localparam integer CYCLES     = 40000;
  localparam integer RESET_LEN  = 5;

  // ===========================================================================
  // Clock, reset and DUT nets
  // ===========================================================================
  logic                              clk;
  logic                              rst_n;

  logic                              ldop_valid;
  logic [LQ_IDX_W-1:0]               ldop_lq_idx;
  logic [TID_W-1:0]                  ldop_thread;
  logic [ROB_TAG_W-1:0]              ldop_rob_tag;
  logic [VA_W-1:0]                   ldop_base;
  logic [IMM_W-1:0]                  ldop_imm;
  logic [LQ_ENTRIES-1:0]             lq_valid;
  logic [LQ_ENTRIES*TID_W-1:0]       lq_thread;
  logic [LQ_ENTRIES*ROB_TAG_W-1:0]   lq_rob_tag;
  logic [LQ_ENTRIES*SIZE_W-1:0]      lq_size;
  logic                              alloc_flush_f1;
  logic [TID_W-1:0]                  alloc_flush_thread_f1;
  logic [ROB_TAG_W-1:0]              alloc_flush_rob_tag_f1;
  logic [NAS_THREADS*TAG_W-1:0]      alloc_sq_head_tag;
  logic                              lq_rd_valid_c1;
  logic [LQ_IDX_W-1:0]               lq_rd_idx_c1;
  logic [TID_W-1:0]                  lq_rd_thread_c1;
  logic [ROB_TAG_W-1:0]              lq_rd_rob_tag_c1;
  logic [PA_W-1:0]                   lq_rd_addr_c1;
  logic [MASK_W-1:0]                 lq_rd_mask_c1;
  logic [SIZE_W-1:0]                 lq_rd_size_c1;
  logic                              lq_rd_signed_c1;
  logic [TAG_W-1:0]                  lq_rd_store_tail_c1;
  logic [SQ_ENTRIES-1:0]             lq_rd_fp_c1;
  logic [SQ_ENTRIES-1:0]             lq_rd_fp1_c1;
  logic                              lq_rd_trap_c1;
  logic [CAUSE_W-1:0]                lq_rd_cause_c1;
  logic                              sq_fp_valid_c2;
  logic [TID_W-1:0]                  sq_fp_thread_c2;
  logic [TAG_W-1:0]                  sq_fp_tag_c2;
  logic [WORD_ADDR_W-1:0]            sq_fp_addr_c2;
  logic [MASK_W-1:0]                 sq_fp_mask_c2;
  logic [DATA_W-1:0]                 sq_fp_data_c2;
  logic                              sq_fp_completed_c2;
  logic                              sq_fp_searched_c2;
  logic [FILTER_CNT_W-1:0]           sq_filt_cnt_c2;
  logic [NAS_THREADS*TAG_W-1:0]      sq_search_ptr;
  logic [LQ_ENTRIES-1:0]             amo_lq_lr;
  logic                              amo_fp_atomic_c2;
  logic [NAS_THREADS-1:0]            amo_thread_atomic;
  logic                              l1ld_resp_valid;
  logic [L1_STATUS_W-1:0]            l1ld_resp_status;
  logic [DATA_W-1:0]                 l1ld_resp_data;
  logic [MSHR_W-1:0]                 l1ld_resp_mshr;

  wire                               l1ld_req_valid;
  wire  [PA_W-1:0]                   l1ld_req_addr;
  wire  [TID_W-1:0]                  l1ld_req_thread;
  wire                               l1ld_req_lock;
  wire                               ldp_ag_wr_a2;
  wire  [LQ_IDX_W-1:0]               ldp_ag_idx_a2;
  wire  [PA_W-1:0]                   ldp_ag_addr_a2;
  wire  [MASK_W-1:0]                 ldp_ag_mask_a2;
  wire                               ldp_ag_trap_a2;
  wire  [CAUSE_W-1:0]                ldp_ag_cause_a2;
  wire                               ldp_filt_rd_c1;
  wire  [TID_W-1:0]                  ldp_filt_thread_c1;
  wire  [WORD_ADDR_W-1:0]            ldp_filt_addr_c1;
  wire  [SQ_ENTRIES-1:0]             ldp_fp_c2;
  wire                               ldp_fwd_valid_c2;
  wire  [LQ_IDX_W-1:0]               ldp_fwd_idx_c2;
  wire                               ldp_fwd_hit_c2;
  wire  [TAG_W-1:0]                  ldp_fwd_tag_c2;
  wire                               ldp_res_valid_c3;
  wire  [LQ_IDX_W-1:0]               ldp_res_idx_c3;
  wire  [RES_KIND_W-1:0]             ldp_res_kind_c3;
  wire  [MSHR_W-1:0]                 ldp_res_mshr_c3;
  wire  [TAG_W-1:0]                  ldp_res_wait_tag_c3;
  wire                               wb_valid;
  wire  [TID_W-1:0]                  wb_thread;
  wire  [ROB_TAG_W-1:0]              wb_rob_tag;
  wire  [DATA_W-1:0]                 wb_data;
  wire                               wb_trap;
  wire  [CAUSE_W-1:0]                wb_cause;
  wire                               ldp_sq_cmp_event;
  wire                               ldp_fwd_event;
  wire                               ldp_walk_event;
  wire                               ldp_hint_event;
  wire                               ldp_wait_hint_valid_c4;
  wire  [LQ_IDX_W-1:0]               ldp_wait_hint_idx_c4;
  wire  [TID_W-1:0]                  ldp_wait_hint_thread_c4;
  wire  [DIST_W-1:0]                 ldp_wait_hint_dist_c4;

  // store index table ways and floor bit of the load in c2, held over its
  // walk
  logic [SIT_WAYS-1:0]               sq_sit_valid_c2;
  logic [SIT_WAYS*SQ_IDX_W-1:0]      sq_sit_idx_c2;
  logic [SIT_WAYS*TAG_W-1:0]         sq_sit_tag_c2;
  logic [SIT_WAYS*MASK_W-1:0]        sq_sit_mask_c2;
  logic [SIT_WAYS*SIT_PTAG_W-1:0]    sq_sit_ptag_c2;
  logic                              sq_sit_floor_c2;

  nas_ldpipe #(
      .PIPE_ID(PIPE)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ldop_valid            (ldop_valid),
      .ldop_lq_idx           (ldop_lq_idx),
      .ldop_thread           (ldop_thread),
      .ldop_rob_tag          (ldop_rob_tag),
      .ldop_base             (ldop_base),
      .ldop_imm              (ldop_imm),
      .lq_valid              (lq_valid),
      .lq_thread             (lq_thread),
      .lq_rob_tag            (lq_rob_tag),
      .lq_size               (lq_size),
      .alloc_flush_f1        (alloc_flush_f1),
      .alloc_flush_thread_f1 (alloc_flush_thread_f1),
      .alloc_flush_rob_tag_f1(alloc_flush_rob_tag_f1),
      .alloc_sq_head_tag     (alloc_sq_head_tag),
      .lq_rd_valid_c1        (lq_rd_valid_c1),
      .lq_rd_idx_c1          (lq_rd_idx_c1),
      .lq_rd_thread_c1       (lq_rd_thread_c1),
      .lq_rd_rob_tag_c1      (lq_rd_rob_tag_c1),
      .lq_rd_addr_c1         (lq_rd_addr_c1),
      .lq_rd_mask_c1         (lq_rd_mask_c1),
      .lq_rd_size_c1         (lq_rd_size_c1),
      .lq_rd_signed_c1       (lq_rd_signed_c1),
      .lq_rd_store_tail_c1   (lq_rd_store_tail_c1),
      .lq_rd_fp_c1           (lq_rd_fp_c1),
      .lq_rd_fp1_c1          (lq_rd_fp1_c1),
      .lq_rd_trap_c1         (lq_rd_trap_c1),
      .lq_rd_cause_c1        (lq_rd_cause_c1),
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
      .amo_lq_lr             (amo_lq_lr),
      .amo_fp_atomic_c2      (amo_fp_atomic_c2),
      .amo_thread_atomic     (amo_thread_atomic),
      .l1ld_resp_valid       (l1ld_resp_valid),
      .l1ld_resp_status      (l1ld_resp_status),
      .l1ld_resp_data        (l1ld_resp_data),
      .l1ld_resp_mshr        (l1ld_resp_mshr),
      .l1ld_req_valid        (l1ld_req_valid),
      .l1ld_req_addr         (l1ld_req_addr),
      .l1ld_req_thread       (l1ld_req_thread),
      .l1ld_req_lock         (l1ld_req_lock),
      .ldp_ag_wr_a2          (ldp_ag_wr_a2),
      .ldp_ag_idx_a2         (ldp_ag_idx_a2),
      .ldp_ag_addr_a2        (ldp_ag_addr_a2),
      .ldp_ag_mask_a2        (ldp_ag_mask_a2),
      .ldp_ag_trap_a2        (ldp_ag_trap_a2),
      .ldp_ag_cause_a2       (ldp_ag_cause_a2),
      .ldp_filt_rd_c1        (ldp_filt_rd_c1),
      .ldp_filt_thread_c1    (ldp_filt_thread_c1),
      .ldp_filt_addr_c1      (ldp_filt_addr_c1),
      .ldp_fp_c2             (ldp_fp_c2),
      .ldp_fwd_valid_c2      (ldp_fwd_valid_c2),
      .ldp_fwd_idx_c2        (ldp_fwd_idx_c2),
      .ldp_fwd_hit_c2        (ldp_fwd_hit_c2),
      .ldp_fwd_tag_c2        (ldp_fwd_tag_c2),
      .ldp_res_valid_c3      (ldp_res_valid_c3),
      .ldp_res_idx_c3        (ldp_res_idx_c3),
      .ldp_res_kind_c3       (ldp_res_kind_c3),
      .ldp_res_mshr_c3       (ldp_res_mshr_c3),
      .ldp_res_wait_tag_c3   (ldp_res_wait_tag_c3),
      .wb_valid              (wb_valid),
      .wb_thread             (wb_thread),
      .wb_rob_tag            (wb_rob_tag),
      .wb_data               (wb_data),
      .wb_trap               (wb_trap),
      .wb_cause              (wb_cause),
      .ldp_wait_hint_valid_c4    (ldp_wait_hint_valid_c4),
      .ldp_wait_hint_idx_c4      (ldp_wait_hint_idx_c4),
      .ldp_wait_hint_thread_c4   (ldp_wait_hint_thread_c4),
      .ldp_wait_hint_dist_c4     (ldp_wait_hint_dist_c4),
      .ldp_sq_cmp_event      (ldp_sq_cmp_event),
      .ldp_fwd_event         (ldp_fwd_event),
      .ldp_walk_event        (ldp_walk_event),
      .ldp_hint_event        (ldp_hint_event)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // SQ model, read through the one-hot FP
  // ===========================================================================
  bit                   sq_v         [SQ_ENTRIES];
  bit [TID_W-1:0]       sq_thr       [SQ_ENTRIES];
  bit [TAG_W-1:0]       sq_tg        [SQ_ENTRIES];
  bit [WORD_ADDR_W-1:0] sq_word      [SQ_ENTRIES];
  bit [MASK_W-1:0]      sq_msk       [SQ_ENTRIES];
  bit [DATA_W-1:0]      sq_dat       [SQ_ENTRIES];
  bit                   sq_cmp       [SQ_ENTRIES];
  bit                   sq_srch      [SQ_ENTRIES];
  bit                   sq_atom      [SQ_ENTRIES];

  always_comb begin
    sq_fp_valid_c2     = '0;
    sq_fp_thread_c2    = '0;
    sq_fp_tag_c2       = '0;
    sq_fp_addr_c2      = '0;
    sq_fp_mask_c2      = '0;
    sq_fp_data_c2      = '0;
    sq_fp_completed_c2 = '0;
    sq_fp_searched_c2  = '0;
    amo_fp_atomic_c2   = '0;
    for (int e = 0; e < SQ_ENTRIES; e++) begin
      if (ldp_fp_c2[e]) begin
        sq_fp_valid_c2     |= sq_v[e];
        sq_fp_thread_c2    |= sq_thr[e];
        sq_fp_tag_c2       |= sq_tg[e];
        sq_fp_addr_c2      |= sq_word[e];
        sq_fp_mask_c2      |= sq_msk[e];
        sq_fp_data_c2      |= sq_dat[e];
        sq_fp_completed_c2 |= sq_cmp[e];
        sq_fp_searched_c2  |= sq_srch[e];
        amo_fp_atomic_c2   |= sq_atom[e];
      end
    end
  end

  // ===========================================================================
  // Reference records
  // ===========================================================================
  typedef struct {
    bit                   v;
    bit [LQ_IDX_W-1:0]    idx;
    bit [TID_W-1:0]       thr;
    bit [ROB_TAG_W-1:0]   rob;
    bit [VA_W-1:0]        base;
    bit [IMM_W-1:0]       imm;
  } ag_rec_t;

  typedef struct {
    bit                   v;
    bit [LQ_IDX_W-1:0]    idx;
    bit [TID_W-1:0]       thr;
    bit [ROB_TAG_W-1:0]   rob;
    bit [PA_W-1:0]        addr;
    bit [MASK_W-1:0]      mask;
    bit [SIZE_W-1:0]      size;
    bit                   sgn;
    bit [TAG_W-1:0]       tail;
    bit [SQ_ENTRIES-1:0]  fp;
    bit [SQ_ENTRIES-1:0]  fp1;
    bit                   trap;
    bit [CAUSE_W-1:0]     cause;
    bit                   full;
    bit                   partial;
    bit                   fwait;
    bit [TAG_W-1:0]       wtag;
    bit [DATA_W-1:0]      fdata;
    bit                   walk;
    bit [FILTER_CNT_W-1:0] fcnt;
    bit                   again;
    bit                   way_v    [SIT_WAYS];
    bit [SQ_IDX_W-1:0]    way_idx  [SIT_WAYS];
    bit [TAG_W-1:0]       way_tag  [SIT_WAYS];
    bit [MASK_W-1:0]      way_mask [SIT_WAYS];
    bit [SIT_PTAG_W-1:0]  way_ptag [SIT_WAYS];
    bit                   floor;
    bit [SQ_ENTRIES-1:0]  walk_fp;
    bit                   cand;
    bit [TAG_W-1:0]       cand_tag;
    bit                   hint;
    bit                   hint_held;
    bit                   hint_held_fp;
    bit [DIST_W-1:0]      hint_dist;
  } ld_rec_t;

  typedef struct {
    bit                   v;
    bit [TID_W-1:0]       thr;
    bit [ROB_TAG_W-1:0]   rob;
    bit [DATA_W-1:0]      data;
    bit                   trap;
    bit [CAUSE_W-1:0]     cause;
    bit                   cancel;
  } wb_rec_t;

  ag_rec_t a1r, a2r, a0r;
  ld_rec_t c1r, c2r, c3r;
  ld_rec_t wkr;
  bit      skip_next;
  wb_rec_t c4r;

  typedef struct {
    bit                   v;
    bit [LQ_IDX_W-1:0]    idx;
    bit [TID_W-1:0]       thr;
    bit [ROB_TAG_W-1:0]   rob;
    bit [DIST_W-1:0]      distance;
  } hint_rec_t;

  hint_rec_t h4r;
  bit      req_d1, req_d2;

  int errors;
  int cnt_ag_wr, cnt_ag_drop, cnt_ag_misalign, cnt_ag_fault, cnt_ag_late_alloc;
  int cnt_kill_a0, cnt_kill_a1, cnt_kill_a2, cnt_kill_c1, cnt_kill_c2, cnt_kill_c3, cnt_kill_c4;
  int cnt_kind[8];
  int cnt_fwd, cnt_fwd_hit_c2, cnt_exempt_unsearched, cnt_exempt_single, cnt_cmp, cnt_neg;
  int cnt_exempt_none_between;
  int cnt_lr_misalign, cnt_atomic_wait;
  int cnt_walk, cnt_walk_fwd, cnt_walk_partial, cnt_walk_none, cnt_walk_cancel, cnt_walk_exempt;
  int cnt_walk_kill, cnt_walk_atomic;
  int cnt_wait_hit_c2;
  int cnt_cand_way[SIT_WAYS];
  string ways_text;
  int cnt_cand_fwd, cnt_cand_stale, cnt_cand_over_fp1, cnt_ptag_ruled_out;
  int cnt_way_exempt, cnt_way_exempt_between, cnt_way_blocked;
  int cnt_bucket_exempt, cnt_bucket_floor, cnt_bucket_atomic, cnt_walk_bucket;
  int cnt_hint, cnt_hint_held_fp, cnt_hint_held_fp1, cnt_hint_walk, cnt_hint_kill;

  // ===========================================================================
  // Reference functions
  // ===========================================================================
  function automatic bit rob_older_ref(bit [ROB_TAG_W-1:0] a, bit [ROB_TAG_W-1:0] b);
    int d;
    d = (int'(a) - int'(b) + 256) % 256;
    return d >= 128;
  endfunction

  function automatic bit tag_older_ref(bit [TAG_W-1:0] a, bit [TAG_W-1:0] b);
    int d;
    d = (int'(a) - int'(b) + 128) % 128;
    return d >= 64;
  endfunction

  function automatic bit killed_ref(bit [TID_W-1:0] thr, bit [ROB_TAG_W-1:0] rob);
    return alloc_flush_f1 && thr == alloc_flush_thread_f1 &&
           !rob_older_ref(rob, alloc_flush_rob_tag_f1);
  endfunction

  function automatic bit entry_ok_ref(bit [LQ_IDX_W-1:0] idx, bit [TID_W-1:0] thr,
                                      bit [ROB_TAG_W-1:0] rob);
    return lq_valid[idx] && lq_thread[idx] == thr && lq_rob_tag[idx*ROB_TAG_W+:ROB_TAG_W] == rob;
  endfunction

  function automatic bit [MASK_W-1:0] bytes_of(bit [SIZE_W-1:0] size, int offset);
    bit [MASK_W-1:0] m;
    m = '0;
    for (int b = 0; b < (1 << size); b++) m[offset+b] = 1'b1;
    return m;
  endfunction

  function automatic bit [DATA_W-1:0] extract(bit [DATA_W-1:0] word, int offset,
                                              bit [SIZE_W-1:0] size, bit sgn);
    bit [DATA_W-1:0] v;
    int              n;
    n = 1 << size;
    v = '0;
    for (int b = 0; b < 8; b++) begin
      if (b < n) v[b*8+:8] = word[(offset+b)*8+:8];
      else v[b*8+:8] = (sgn && v[n*8-1]) ? 8'hff : 8'h00;
    end
    return v;
  endfunction

  function automatic bit [TAG_W-1:0] tag_near(bit [TAG_W-1:0] base, int lo, int hi);
    return TAG_W'(int'(base) + $urandom_range(hi - lo) + lo + 128);
  endfunction

  // ===========================================================================
  // Store index table ways
  // ===========================================================================
  // the word address (PA bits 55 to 3) from bit 5 up, folded in three slices
  function automatic bit [15:0] ptag_of(bit [PA_W-1:0] addr);
    return addr[23:8] ^ addr[39:24] ^ addr[55:40];
  endfunction

  // valid, older than the load, of its partial tag and with one of its bytes
  function automatic bit way_writes(ld_rec_t r, int w);
    return r.way_v[w] && tag_older_ref(r.way_tag[w], r.tail) &&
           r.way_ptag[w] == ptag_of(r.addr) && (r.way_mask[w] & r.mask) != 0;
  endfunction

  function automatic bit way_names(ld_rec_t r, int w, bit [SQ_ENTRIES-1:0] onehot);
    return int'(r.way_idx[w]) < SQ_ENTRIES && onehot[r.way_idx[w]];
  endfunction

  // the youngest of a set of ways by tag, or -1
  function automatic int youngest_way(ld_rec_t r, bit [SIT_WAYS-1:0] set);
    int pick;
    pick = -1;
    for (int w = 0; w < SIT_WAYS; w++) begin
      if (set[w] && (pick < 0 || tag_older_ref(r.way_tag[pick], r.way_tag[w]))) pick = w;
    end
    return pick;
  endfunction

  // the way that is the store at entry e with tag, or -1
  function automatic int way_of(ld_rec_t r, int e, bit [TAG_W-1:0] tag);
    for (int w = 0; w < SIT_WAYS; w++) begin
      if (r.way_v[w] && int'(r.way_idx[w]) == e && r.way_tag[w] == tag) return w;
    end
    return -1;
  endfunction

  // ways younger than way f and older than the load: those that write the
  // load's bytes, and those of its partial tag that write none of them
  function automatic bit ways_between(ld_rec_t r, int f, bit other_bytes);
    for (int w = 0; w < SIT_WAYS; w++) begin
      if (w != f && r.way_v[w] && tag_older_ref(r.way_tag[f], r.way_tag[w]) &&
          tag_older_ref(r.way_tag[w], r.tail) && r.way_ptag[w] == ptag_of(r.addr) &&
          (((r.way_mask[w] & r.mask) != 0) != other_bytes)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit way_exempt_ref(ld_rec_t r, int e, bit [TAG_W-1:0] tag);
    int f;
    f = way_of(r, e, tag);
    return f >= 0 && !ways_between(r, f, 1'b0);
  endfunction

  // no way older than the load writes its bytes, the floor bit is clear and
  // the thread has no SC or AMO in the SQ
  function automatic bit bucket_clear_ref(ld_rec_t r);
    for (int w = 0; w < SIT_WAYS; w++) if (way_writes(r, w)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit bucket_exempt_ref(ld_rec_t r);
    return bucket_clear_ref(r) && !r.floor && !amo_thread_atomic[r.thr];
  endfunction

  task automatic count_way_exempt(ld_rec_t r, int e, bit [TAG_W-1:0] tag, bit as_way);
    int f;
    f = way_of(r, e, tag);
    if (as_way) begin
      cnt_way_exempt++;
      if (ways_between(r, f, 1'b1)) cnt_way_exempt_between++;
    end else if (f >= 0) begin
      cnt_way_blocked++;
    end
  endtask

  // Ways in age order, way 0 the youngest, with gaps, some younger than the
  // load, and indexes, partial tags and masks aimed at the load and its FP
  // and FP1 entries.
  task automatic draw_ways(ref ld_rec_t r);
    int back;
    int fp_e, fp1_e;
    fp_e  = (r.fp != 0) ? $clog2(r.fp) : -1;
    fp1_e = (r.fp1 != 0) ? $clog2(r.fp1) : -1;
    back  = $urandom_range(10) - 5;
    for (int w = 0; w < SIT_WAYS; w++) begin
      bit clash;
      r.way_v[w]   = ($urandom_range(99) < 70);
      r.way_tag[w] = TAG_W'(int'(r.tail) - back + 128);
      back         = back + $urandom_range(12, 1);
      case ($urandom_range(9))
        0, 1:    r.way_idx[w] = (fp_e >= 0) ? SQ_IDX_W'(fp_e) : SQ_IDX_W'($urandom_range(SQ_ENTRIES - 1));
        2, 3:    r.way_idx[w] = (fp1_e >= 0) ? SQ_IDX_W'(fp1_e) : SQ_IDX_W'($urandom_range(SQ_ENTRIES - 1));
        default: r.way_idx[w] = SQ_IDX_W'($urandom_range(SQ_ENTRIES - 1));
      endcase
      // no two valid ways name one entry
      clash = 1'b0;
      for (int v = 0; v < w; v++) if (r.way_v[v] && r.way_idx[v] == r.way_idx[w]) clash = 1'b1;
      if (clash) r.way_v[w] = 1'b0;
      r.way_ptag[w] = ($urandom_range(99) < 75) ? ptag_of(r.addr) : SIT_PTAG_W'($urandom);
      case ($urandom_range(3))
        0:       r.way_mask[w] = r.mask | MASK_W'($urandom);
        1:       r.way_mask[w] = r.mask & MASK_W'($urandom);
        2:       r.way_mask[w] = MASK_W'($urandom);
        default: r.way_mask[w] = ~r.mask & MASK_W'($urandom);
      endcase
    end
    r.floor = ($urandom_range(99) < 25);
  endtask

  task automatic drive_ways(ld_rec_t r, bit any);
    for (int w = 0; w < SIT_WAYS; w++) begin
      sq_sit_valid_c2[w]                         = any && r.way_v[w];
      sq_sit_idx_c2[w*SQ_IDX_W+:SQ_IDX_W]        = any ? r.way_idx[w] : '0;
      sq_sit_tag_c2[w*TAG_W+:TAG_W]              = any ? r.way_tag[w] : '0;
      sq_sit_mask_c2[w*MASK_W+:MASK_W]           = any ? r.way_mask[w] : '0;
      sq_sit_ptag_c2[w*SIT_PTAG_W+:SIT_PTAG_W]   = any ? r.way_ptag[w] : '0;
    end
    sq_sit_floor_c2 = any && r.floor;
  endtask

  // ===========================================================================
  // Stimulus for one cycle
  // ===========================================================================
  task automatic drive_cycle();
    bit [VA_W-1:0]       addr;
    bit [SIZE_W-1:0]     size;
    bit [ROB_TAG_W-1:0]  pick[$];
    int                  e;
    bit [TAG_W-1:0]      tail;

    // an entry freed under an operand in flight is given out again
    if (a0r.v && !lq_valid[a0r.idx] && $urandom_range(1) == 1) begin
      lq_valid[a0r.idx] = 1'b1;
      lq_thread[a0r.idx] = a0r.thr;
      lq_rob_tag[a0r.idx*ROB_TAG_W+:ROB_TAG_W] = a0r.rob;
    end

    // LQ state drift, mostly on entries in the address pipe
    if ($urandom_range(99) < 10) begin
      case ($urandom_range(2))
        0: e = a1r.v ? int'(a1r.idx) : $urandom_range(LQ_ENTRIES - 1);
        1: e = a2r.v ? int'(a2r.idx) : $urandom_range(LQ_ENTRIES - 1);
        default: e = $urandom_range(LQ_ENTRIES - 1);
      endcase
      case ($urandom_range(2))
        0: lq_valid[e] = ~lq_valid[e];
        1: lq_rob_tag[e*ROB_TAG_W+:ROB_TAG_W] = ROB_TAG_W'($urandom);
        default: lq_size[e*SIZE_W+:SIZE_W] = SIZE_W'($urandom);
      endcase
      amo_lq_lr[e] = ($urandom_range(99) < 20);
    end

    // load operand
    ldop_valid = ($urandom_range(99) < 70);
    ldop_lq_idx = LQ_IDX_W'($urandom);
    if ($urandom_range(99) < 85) begin
      ldop_thread  = lq_thread[ldop_lq_idx];
      ldop_rob_tag = lq_rob_tag[ldop_lq_idx*ROB_TAG_W+:ROB_TAG_W];
    end else begin
      ldop_thread  = TID_W'($urandom);
      ldop_rob_tag = ROB_TAG_W'($urandom);
    end
    size = lq_size[ldop_lq_idx*SIZE_W+:SIZE_W];
    addr = {8'h00, 24'($urandom), 32'($urandom)};
    // Sums beside a power of two carry or borrow across a long run of the
    // upper bits, the worst case of the carry-select add.
    if ($urandom_range(99) < 15) begin
      addr = (VA_W'(1) << $urandom_range(VA_W - 1, IMM_W)) + VA_W'($urandom_range(4095)) -
             VA_W'(2048);
    end
    if ($urandom_range(99) < 80) addr = addr & ~((VA_W'(1) << size) - 1);
    if ($urandom_range(99) < 8) addr[VA_W-1-$urandom_range(7)] = 1'b1;
    ldop_imm  = IMM_W'($urandom);
    ldop_base = addr - {{(VA_W - IMM_W) {ldop_imm[IMM_W-1]}}, ldop_imm};
    a0r       = '{ldop_valid, ldop_lq_idx, ldop_thread, ldop_rob_tag, ldop_base, ldop_imm};

    // LQ read at c1
    c1r       = '{default: '0};
    c1r.v     = ($urandom_range(99) < 75) && !skip_next;
    c1r.idx   = {(LQ_IDX_W - 1)'($urandom), 1'(PIPE)};
    c1r.thr   = TID_W'($urandom);
    c1r.rob   = ROB_TAG_W'($urandom);
    c1r.size  = SIZE_W'($urandom);
    c1r.addr  = {24'($urandom), 32'($urandom)};
    c1r.addr  = c1r.addr & ~((PA_W'(1) << c1r.size) - 1);
    c1r.mask  = bytes_of(c1r.size, int'(c1r.addr[2:0]));
    c1r.sgn   = 1'($urandom);
    c1r.tail  = TAG_W'($urandom);
    c1r.fp    = ($urandom_range(99) < 80) ? (SQ_ENTRIES'(1) << $urandom_range(SQ_ENTRIES - 1)) : '0;
    if (c1r.fp != 0 && $urandom_range(99) < 50) begin
      do c1r.fp1 = SQ_ENTRIES'(1) << $urandom_range(SQ_ENTRIES - 1); while (c1r.fp1 == c1r.fp);
    end
    c1r.trap  = ($urandom_range(99) < 8);
    c1r.cause = c1r.trap ? (($urandom_range(1) == 1) ? CAUSE_LD_FAULT : CAUSE_LD_MISALIGN) : '0;
    lq_rd_valid_c1      = c1r.v;
    lq_rd_idx_c1        = c1r.idx;
    lq_rd_thread_c1     = c1r.thr;
    lq_rd_rob_tag_c1    = c1r.rob;
    lq_rd_addr_c1       = c1r.addr;
    lq_rd_mask_c1       = c1r.mask;
    lq_rd_size_c1       = c1r.size;
    lq_rd_signed_c1     = c1r.sgn;
    lq_rd_store_tail_c1 = c1r.tail;
    lq_rd_fp_c1         = c1r.fp;
    lq_rd_fp1_c1        = c1r.fp1;
    lq_rd_trap_c1       = c1r.trap;
    lq_rd_cause_c1      = c1r.cause;

    // SQ entry read by the load now in c2, biased towards a match. The FP
    // store of a load with an FP1 is more often at another word, and the FP1
    // store of a walking load is drawn like an FP store.
    // The table registers hold over a walk, so a walking load keeps its ways.
    if (!wkr.v && c2r.v) draw_ways(c2r);
    drive_ways(wkr.v ? wkr : c2r, wkr.v || c2r.v);

    tail = wkr.v ? wkr.tail : c2r.tail;
    for (int i = 0; i < SQ_ENTRIES; i++) begin
      if (wkr.v ? wkr.walk_fp[i] : c2r.fp[i]) begin
        bit [TID_W-1:0]       thr;
        bit [PA_W-1:0]        addr;
        bit [MASK_W-1:0]      mask;
        int                   same_word;
        thr  = wkr.v ? wkr.thr : c2r.thr;
        addr = wkr.v ? wkr.addr : c2r.addr;
        mask = wkr.v ? wkr.mask : c2r.mask;
        same_word = (!wkr.v && c2r.fp1 != 0) ? 50 : 80;
        sq_v[i]    = ($urandom_range(99) < 92);
        sq_thr[i]  = ($urandom_range(99) < 88) ? thr : TID_W'($urandom);
        sq_tg[i]   = ($urandom_range(99) < 85) ? tag_near(tail, -40, -1) : tag_near(tail, 0, 60);
        sq_word[i] = ($urandom_range(99) < same_word) ? addr[PA_W-1:WORD_OFS_W] :
                                                        WORD_ADDR_W'({$urandom, $urandom});
        case ($urandom_range(3))
          0, 1: sq_msk[i] = mask | MASK_W'($urandom);
          2: sq_msk[i] = mask & MASK_W'($urandom);
          default: sq_msk[i] = MASK_W'($urandom);
        endcase
        sq_dat[i]  = {$urandom, $urandom};
        sq_cmp[i]  = ($urandom_range(99) < 90);
        sq_srch[i] = 1'($urandom);
        sq_atom[i] = ($urandom_range(99) < 15);
        // An entry named by a way mostly still holds the way's store, and a
        // table candidate is read where its entry may have been reused.
        if (wkr.v && wkr.cand) begin
          if ($urandom_range(99) < 85) sq_tg[i] = wkr.cand_tag;
        end else if (!wkr.v) begin
          for (int w = 0; w < SIT_WAYS; w++) begin
            if (c2r.way_v[w] && int'(c2r.way_idx[w]) == i && $urandom_range(99) < 85) begin
              sq_tg[i] = c2r.way_tag[w];
            end
          end
        end
      end
    end

    // an SC or AMO of each thread in the SQ
    for (int t = 0; t < NAS_THREADS; t++) amo_thread_atomic[t] = ($urandom_range(99) < 15);

    // filter, head and search pointer
    case ($urandom_range(3))
      0, 1: sq_filt_cnt_c2 = '0;
      2: sq_filt_cnt_c2 = FILTER_CNT_W'(1);
      default: sq_filt_cnt_c2 = FILTER_CNT_W'($urandom_range(63, 2));
    endcase
    for (int t = 0; t < NAS_THREADS; t++) begin
      bit [TAG_W-1:0] head;
      head = ($urandom_range(99) < 30) ? tail : tag_near(tail, -12, -1);
      alloc_sq_head_tag[t*TAG_W+:TAG_W] = head;
      sq_search_ptr[t*TAG_W+:TAG_W] = tag_near(head, 0, 16);
    end

    // L1 response to the request two cycles back
    l1ld_resp_valid  = req_d2;
    l1ld_resp_status = ($urandom_range(99) < 60) ? LD_RESP_HIT :
                       (($urandom_range(1) == 1) ? LD_RESP_MISS : LD_RESP_REPLAY);
    l1ld_resp_data   = {$urandom, $urandom};
    l1ld_resp_mshr   = MSHR_W'($urandom);

    // registered flush, aimed at ops in flight
    alloc_flush_f1 = ($urandom_range(99) < 12);
    if (a0r.v) pick.push_back(a0r.rob);
    if (a1r.v) pick.push_back(a1r.rob);
    if (a2r.v) pick.push_back(a2r.rob);
    if (c1r.v) pick.push_back(c1r.rob);
    if (c2r.v) pick.push_back(c2r.rob);
    if (wkr.v) pick.push_back(wkr.rob);
    if (c3r.v) pick.push_back(c3r.rob);
    if (c4r.v) pick.push_back(c4r.rob);
    if (pick.size() > 0 && $urandom_range(99) < 80) begin
      alloc_flush_rob_tag_f1 = pick[$urandom_range(pick.size() - 1)] -
                               ROB_TAG_W'($urandom_range(2)) + 8'd1;
      alloc_flush_thread_f1 = ($urandom_range(99) < 80) ?
                              (c2r.v ? c2r.thr : (wkr.v ? wkr.thr : a1r.thr)) :
                                                           TID_W'($urandom);
    end else begin
      alloc_flush_rob_tag_f1 = ROB_TAG_W'($urandom);
      alloc_flush_thread_f1  = TID_W'($urandom);
    end
  endtask

  // ===========================================================================
  // Checks for one cycle
  // ===========================================================================
  task automatic check(string what, bit ok);
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR %0t: %s", $time, what);
    end
  endtask

  task automatic check_cycle();
    bit              exp;
    bit [VA_W-1:0]   va;
    bit [SIZE_W-1:0] size;
    bit              mis, flt;
    int              e;
    bit              match, covered, overlap, exempt, stores_left, between;
    bit [TAG_W-1:0]  head, sptr, ftag;
    bit              w_full, w_partial, w_exempt, w_bind;
    bit [TAG_W-1:0]  w_tag;
    bit [DATA_W-1:0] w_data;
    bit              c3_early;
    bit              partial, fwait, full;
    bit [TAG_W-1:0]  wtag;
    ld_rec_t         again;
    bit [2:0]        kind;
    bit [DATA_W-1:0] word;
    ld_rec_t         n3;
    wb_rec_t         n4;
    hint_rec_t       nh4;
    bit              as_way, w_as_way, ptag_passed, stale;
    bit [SIT_WAYS-1:0] cand_set, hint_set;
    bit [SQ_ENTRIES-1:0] decider;
    int              cw, hw;

    // A2 write
    exp = a2r.v && entry_ok_ref(a2r.idx, a2r.thr, a2r.rob) && !killed_ref(a2r.thr, a2r.rob);
    if (a2r.v && killed_ref(a2r.thr, a2r.rob)) cnt_kill_a2++;
    if (a2r.v && !entry_ok_ref(a2r.idx, a2r.thr, a2r.rob)) cnt_ag_late_alloc++;
    check("ag write valid", ldp_ag_wr_a2 == exp);
    if (exp) begin
      va   = a2r.base + {{(VA_W - IMM_W) {a2r.imm[IMM_W-1]}}, a2r.imm};
      size = lq_size[a2r.idx*SIZE_W+:SIZE_W];
      mis  = (va % (64'd1 << size)) != 0;
      flt  = va[63:56] != 0;
      cnt_ag_wr++;
      if (mis) cnt_ag_misalign++;
      if (flt && !mis) cnt_ag_fault++;
      check("ag idx", ldp_ag_idx_a2 == a2r.idx);
      check("ag addr", ldp_ag_addr_a2 == va[PA_W-1:0]);
      check("ag trap", ldp_ag_trap_a2 == (mis || flt));
      if (mis || flt) begin
        // a misaligned LR traps as a store
        check("ag cause", ldp_ag_cause_a2 == (!mis ? CAUSE_LD_FAULT :
                                              amo_lq_lr[a2r.idx] ? CAUSE_ST_MISALIGN :
                                                                   CAUSE_LD_MISALIGN));
        if (mis && amo_lq_lr[a2r.idx]) cnt_lr_misalign++;
        check("ag trap mask", ldp_ag_mask_a2 == 0);
      end else begin
        check("ag mask", ldp_ag_mask_a2 == bytes_of(size, int'(va[2:0])));
      end
    end

    // C1 request and filter read
    exp = c1r.v && !killed_ref(c1r.thr, c1r.rob) && !c1r.trap;
    if (c1r.v && killed_ref(c1r.thr, c1r.rob)) cnt_kill_c1++;
    check("l1 req valid", l1ld_req_valid == exp);
    check("filter read", ldp_filt_rd_c1 == exp);
    if (exp) begin
      check("l1 req addr", l1ld_req_addr == {c1r.addr[PA_W-1:3], 3'b000});
      check("l1 req thread", l1ld_req_thread == c1r.thr);
      check("l1 req lock", l1ld_req_lock == 1'b0);
      check("filter addr", ldp_filt_addr_c1 == c1r.addr[PA_W-1:3]);
      check("filter thread", ldp_filt_thread_c1 == c1r.thr);
    end

    // C2 compare and filter, or the FP1 compare of a walking load
    if (wkr.v) begin
      check("walk fp", ldp_fp_c2 == wkr.walk_fp);
      check("hint event", ldp_hint_event == wkr.cand);
      check("walk cmp event", ldp_sq_cmp_event);
      check("walk event", ldp_walk_event);
      check("no c2 load beside a walk", !c2r.v);
    end else begin
      check("fp", ldp_fp_c2 == ((c2r.v && !c2r.trap) ? c2r.fp : '0));
      check("cmp event", ldp_sq_cmp_event == (c2r.v && !c2r.trap && c2r.fp != 0));
      check("no walk event", !ldp_walk_event);
      check("no hint event", !ldp_hint_event);
    end
    if (ldp_sq_cmp_event) cnt_cmp++;
    exp = c2r.v && !killed_ref(c2r.thr, c2r.rob);
    if (c2r.v && killed_ref(c2r.thr, c2r.rob)) cnt_kill_c2++;
    n3 = c2r;
    n3.v = exp;
    n3.walk = 1'b0;
    n3.fcnt = sq_filt_cnt_c2;
    if (c2r.v && !c2r.trap && c2r.fp != 0) begin
      bit word_eq;
      e = $clog2(c2r.fp);
      word_eq = sq_word[e] == c2r.addr[PA_W-1:3];
      match = sq_v[e] && sq_thr[e] == c2r.thr && tag_older_ref(sq_tg[e], c2r.tail) &&
              sq_cmp[e] && word_eq;
      covered = 1'b1;
      overlap = 1'b0;
      for (int b = 0; b < 8; b++) begin
        if (c2r.mask[b] && !sq_msk[e][b]) covered = 1'b0;
        if (c2r.mask[b] && sq_msk[e][b]) overlap = 1'b1;
      end
      // a completed SC or AMO has written the L1, so the load reads the L1
      n3.full    = match && covered && !sq_atom[e];
      n3.partial = match && overlap && !covered && !sq_atom[e];
      if (exp && match && overlap && sq_atom[e]) cnt_atomic_wait++;
      n3.fdata   = sq_dat[e];
      ftag       = sq_tg[e];
      // the FP store is done and writes none of the load's bytes
      n3.walk    = exp && c2r.fp1 != 0 && sq_v[e] && sq_thr[e] == c2r.thr && sq_cmp[e] &&
                   (!word_eq || !overlap);
    end else begin
      n3.full    = 1'b0;
      n3.partial = 1'b0;
      ftag       = sq_fp_tag_c2;
    end
    head        = alloc_sq_head_tag[c2r.thr*TAG_W+:TAG_W];
    sptr        = sq_search_ptr[c2r.thr*TAG_W+:TAG_W];
    stores_left = tag_older_ref(head, c2r.tail);
    between     = ftag != c2r.tail - 1'b1 && tag_older_ref(ftag, sptr - 1'b1);
    as_way      = c2r.v && !c2r.trap && c2r.fp != 0 && way_exempt_ref(c2r, $clog2(c2r.fp), ftag) &&
                  !amo_thread_atomic[c2r.thr];
    exempt      = (n3.full && (!sq_fp_searched_c2 || !between || sq_filt_cnt_c2 == 1 || as_way)) ||
                  bucket_exempt_ref(c2r);
    n3.fwait    = !c2r.trap && sq_filt_cnt_c2 != 0 && stores_left && !exempt;
    if (exp && n3.full && sq_filt_cnt_c2 != 0 && stores_left) begin
      if (!sq_fp_searched_c2) cnt_exempt_unsearched++;
      else if (!between) cnt_exempt_none_between++;
      else if (sq_filt_cnt_c2 == 1) cnt_exempt_single++;
      else count_way_exempt(c2r, $clog2(c2r.fp), ftag, as_way);
    end
    // a load that takes no bytes from a store, exempt by its bucket or held
    // by the floor bit or an SC or AMO
    if (exp && !c2r.trap && !n3.full && sq_filt_cnt_c2 != 0 && stores_left && bucket_clear_ref(c2r)) begin
      if (bucket_exempt_ref(c2r)) cnt_bucket_exempt++;
      else if (c2r.floor) cnt_bucket_floor++;
      else cnt_bucket_atomic++;
      if (bucket_exempt_ref(c2r) && n3.walk) cnt_walk_bucket++;
    end

    // Second candidate by address, the youngest way that writes the load's
    // bytes and is not its FP store, and the wait hint of the load
    cand_set = '0;
    for (int w = 0; w < SIT_WAYS; w++) cand_set[w] = way_writes(c2r, w) && !way_names(c2r, w, c2r.fp);
    cw          = youngest_way(c2r, cand_set);
    n3.cand     = n3.walk && cw >= 0;
    n3.cand_tag = (cw >= 0) ? c2r.way_tag[cw] : '0;
    n3.walk_fp  = !n3.walk ? '0 : (cw >= 0) ? (SQ_ENTRIES'(1) << c2r.way_idx[cw]) : c2r.fp1;
    if (n3.walk) begin
      // a way of another word that would be the candidate but for its tag
      for (int w = 0; w < SIT_WAYS; w++) begin
        if (c2r.way_v[w] && tag_older_ref(c2r.way_tag[w], c2r.tail) &&
            (c2r.way_mask[w] & c2r.mask) != 0 && !way_names(c2r, w, c2r.fp) &&
            c2r.way_ptag[w] != ptag_of(c2r.addr) &&
            (cw < 0 || tag_older_ref(c2r.way_tag[cw], c2r.way_tag[w]))) begin
          ptag_passed = 1'b1;
        end
      end
      if (ptag_passed) cnt_ptag_ruled_out++;
      if (cw >= 0) begin
        cnt_cand_way[cw]++;
        if (c2r.fp1 != 0 && !way_names(c2r, cw, c2r.fp1)) cnt_cand_over_fp1++;
      end
    end
    decider = n3.walk ? n3.walk_fp : ((c2r.v && !c2r.trap) ? c2r.fp : '0);
    hint_set = '0;
    for (int w = 0; w < SIT_WAYS; w++) hint_set[w] = way_writes(c2r, w) && !way_names(c2r, w, decider);
    hw = youngest_way(c2r, hint_set);
    n3.hint_held = hw >= 0 && !c2r.trap &&
                   (way_names(c2r, hw, c2r.fp) || way_names(c2r, hw, c2r.fp1));
    n3.hint_held_fp = n3.hint_held && way_names(c2r, hw, c2r.fp);
    n3.hint      = hw >= 0 && !n3.hint_held;
    n3.hint_dist = (hw >= 0) ? DIST_W'(c2r.tail - 1'b1 - c2r.way_tag[hw]) : '0;
    n3.wtag = n3.partial ? ftag + 1'b1 : (tag_older_ref(sptr, c2r.tail) ? sptr : c2r.tail);
    // a walking load reports from its FP1 compare
    if (!wkr.v) check("fwd valid", ldp_fwd_valid_c2 == (exp && !n3.walk));
    if (exp && !n3.walk) begin
      check("fwd idx", ldp_fwd_idx_c2 == c2r.idx);
      // an issue that waits for a partial store reports a hit from the store
      // before its tail
      check("fwd hit", ldp_fwd_hit_c2 == (n3.full || n3.partial));
      if (n3.partial) begin
        check("wait tag", ldp_fwd_tag_c2 == c2r.tail - 1'b1);
        cnt_wait_hit_c2++;
      end else if (n3.full) begin
        check("fwd tag", ldp_fwd_tag_c2 == ftag);
        cnt_fwd_hit_c2++;
      end
    end else if (!wkr.v) begin
      check("fwd hit without valid", !ldp_fwd_hit_c2);
    end

    // FP1 compare
    w_full    = 1'b0;
    w_partial = 1'b0;
    w_exempt  = 1'b0;
    w_tag     = '0;
    w_data    = '0;
    if (wkr.v) begin
      e = $clog2(wkr.walk_fp);
      // a table candidate is compared only while its entry holds the way's store
      stale = wkr.cand && sq_tg[e] != wkr.cand_tag;
      match = sq_v[e] && sq_thr[e] == wkr.thr && tag_older_ref(sq_tg[e], wkr.tail) &&
              sq_cmp[e] && sq_word[e] == wkr.addr[PA_W-1:3] && !stale;
      covered = 1'b1;
      overlap = 1'b0;
      for (int b = 0; b < 8; b++) begin
        if (wkr.mask[b] && !sq_msk[e][b]) covered = 1'b0;
        if (wkr.mask[b] && sq_msk[e][b]) overlap = 1'b1;
      end
      // an SC or AMO as FP1 is not forwarded from either
      w_full    = match && covered && !sq_atom[e];
      w_partial = match && overlap && !covered && !sq_atom[e];
      if (!killed_ref(wkr.thr, wkr.rob) && match && overlap && sq_atom[e]) cnt_walk_atomic++;
      between   = sq_tg[e] != wkr.tail - 1'b1 &&
                  tag_older_ref(sq_tg[e], sq_search_ptr[wkr.thr*TAG_W+:TAG_W] - 1'b1);
      w_as_way  = way_exempt_ref(wkr, e, sq_tg[e]) && !amo_thread_atomic[wkr.thr];
      // the bucket rule is decided at the FP compare, so only a forward
      // lifts a filter wait here
      w_exempt  = w_full && (!sq_fp_searched_c2 || !between || wkr.fcnt == 1 || w_as_way);
      if (!killed_ref(wkr.thr, wkr.rob) && w_full && wkr.fcnt != 0 &&
          tag_older_ref(alloc_sq_head_tag[wkr.thr*TAG_W+:TAG_W], wkr.tail) &&
          sq_fp_searched_c2 && between && wkr.fcnt != 1) begin
        count_way_exempt(wkr, e, sq_tg[e], w_as_way);
      end
      if (wkr.cand && stale) cnt_cand_stale++;
      w_tag     = sq_tg[e];
      w_data    = sq_dat[e];
      cnt_walk++;
      if (killed_ref(wkr.thr, wkr.rob)) cnt_walk_kill++;
      check("walk fwd valid", ldp_fwd_valid_c2 == !killed_ref(wkr.thr, wkr.rob));
      if (!killed_ref(wkr.thr, wkr.rob)) begin
        check("walk fwd idx", ldp_fwd_idx_c2 == wkr.idx);
        check("walk fwd hit", ldp_fwd_hit_c2 == (w_full || w_partial));
        if (w_partial) check("walk wait tag", ldp_fwd_tag_c2 == wkr.tail - 1'b1);
        else if (w_full) check("walk fwd tag", ldp_fwd_tag_c2 == w_tag);
      end else begin
        check("walk fwd hit without valid", !ldp_fwd_hit_c2);
      end
    end

    // C3 outcome, with the FP1 outcome for a walking load
    exp = c3r.v && !killed_ref(c3r.thr, c3r.rob);
    if (c3r.v && killed_ref(c3r.thr, c3r.rob)) cnt_kill_c3++;
    check("res valid", ldp_res_valid_c3 == (exp && !c3r.again));
    // wait hint of the load that waited on the filter in c3 a cycle ago
    exp = h4r.v && !killed_ref(h4r.thr, h4r.rob);
    if (h4r.v && !exp) cnt_hint_kill++;
    check("wait hint valid", ldp_wait_hint_valid_c4 == exp);
    if (exp) begin
      cnt_hint++;
      check("wait hint idx", ldp_wait_hint_idx_c4 == h4r.idx);
      check("wait hint thread", ldp_wait_hint_thread_c4 == h4r.thr);
      check($sformatf("wait hint dist %0d exp %0d", ldp_wait_hint_dist_c4, h4r.distance),
            ldp_wait_hint_dist_c4 == h4r.distance);
    end
    exp = c3r.v && !killed_ref(c3r.thr, c3r.rob);
    if (c3r.walk) check("walk record", wkr.v && wkr.idx == c3r.idx);
    partial = c3r.partial || (c3r.walk && w_partial);
    fwait   = c3r.fwait && !(c3r.walk && w_exempt);
    full    = c3r.full || (c3r.walk && w_full);
    if (c3r.trap) kind = RES_TRAP;
    else if (partial) kind = RES_WAIT_STORE;
    else if (fwait) kind = RES_WAIT_DRAIN;
    else if (full) kind = RES_BOUND;
    else if (l1ld_resp_valid && l1ld_resp_status == LD_RESP_HIT) kind = RES_BOUND;
    else if (l1ld_resp_valid && l1ld_resp_status == LD_RESP_MISS) kind = RES_MISS;
    else kind = RES_REPLAY;
    if (c3r.walk) begin
      sptr   = sq_search_ptr[c3r.thr*TAG_W+:TAG_W];
      wtag   = w_partial ? w_tag + 1'b1 : (tag_older_ref(sptr, c3r.tail) ? sptr : c3r.tail);
    end else begin
      wtag   = c3r.wtag;
    end
    // the write into c4 follows the registered outcome
    c3_early = c3r.trap || (!c3r.partial && !c3r.fwait &&
                            (c3r.full || (l1ld_resp_valid && l1ld_resp_status == LD_RESP_HIT)));
    word = c3r.full ? c3r.fdata : l1ld_resp_data;
    n4   = '{default: '0};
    again = '{default: '0};
    if (exp && !c3r.again) begin
      cnt_kind[kind]++;
      check("res idx", ldp_res_idx_c3 == c3r.idx);
      check($sformatf("res kind %0d exp %0d", ldp_res_kind_c3, kind), ldp_res_kind_c3 == kind);
      if (kind == RES_MISS) check("res mshr", ldp_res_mshr_c3 == l1ld_resp_mshr);
      if (kind == RES_WAIT_STORE || kind == RES_WAIT_DRAIN)
        check("res wait tag", ldp_res_wait_tag_c3 == wtag);
      check("fwd event", ldp_fwd_event == (kind == RES_BOUND && full));
      if (ldp_fwd_event) cnt_fwd++;
      if (c3r.walk) begin
        if (w_full && kind == RES_BOUND) cnt_walk_fwd++;
        if (w_full && kind == RES_BOUND && c3r.cand) cnt_cand_fwd++;
        if (w_partial) cnt_walk_partial++;
        if (!w_full && !w_partial) cnt_walk_none++;
        if (w_exempt && c3r.fwait && kind == RES_BOUND) cnt_walk_exempt++;
        if ((w_full || w_partial) && c3_early) cnt_walk_cancel++;
        // a forward from FP1 passes c3 again and writes back one cycle later
        if (w_full && kind == RES_BOUND) begin
          again       = c3r;
          again.again = 1'b1;
          again.walk  = 1'b0;
          again.full  = 1'b1;
          again.fwait = 1'b0;
          again.fdata = w_data;
        end
      end
      // a filter wait raises the hint chosen at the first compare
      nh4 = '{default: '0};
      if (kind == RES_WAIT_DRAIN && c3r.hint) begin
        nh4 = '{1'b1, c3r.idx, c3r.thr, c3r.rob, c3r.hint_dist};
        if (c3r.walk) cnt_hint_walk++;
      end
      if (kind == RES_WAIT_DRAIN && c3r.hint_held) begin
        if (c3r.hint_held_fp) cnt_hint_held_fp++;
        else cnt_hint_held_fp1++;
      end
    end else begin
      check("fwd event without result", !ldp_fwd_event);
      nh4 = '{default: '0};
    end
    if (exp && c3_early) begin
      check("write outcome", c3r.walk || c3r.again || kind == RES_BOUND || kind == RES_TRAP);
      n4.v      = 1'b1;
      n4.thr    = c3r.thr;
      n4.rob    = c3r.rob;
      n4.trap   = c3r.trap;
      n4.cause  = c3r.cause;
      n4.cancel = c3r.walk && (w_full || w_partial);
      n4.data   = c3r.trap ? '0 : extract(word, int'(c3r.addr[2:0]), c3r.size, c3r.sgn);
      if (!c3r.trap && n4.data[63]) cnt_neg++;
    end

    // C4 writeback, cancelled when the FP1 compare matched
    exp = c4r.v && !killed_ref(c4r.thr, c4r.rob) && !c4r.cancel;
    if (c4r.v && killed_ref(c4r.thr, c4r.rob)) cnt_kill_c4++;
    check($sformatf("wb valid %0b exp %0b (c4 %0b cancel %0b)", wb_valid, exp, c4r.v, c4r.cancel), wb_valid == exp);
    if (exp) begin
      check("wb thread", wb_thread == c4r.thr);
      check("wb rob tag", wb_rob_tag == c4r.rob);
      check("wb trap", wb_trap == c4r.trap);
      check($sformatf("wb data %h exp %h", wb_data, c4r.data), wb_data == c4r.data);
      if (c4r.trap) check("wb cause", wb_cause == c4r.cause);
    end

    // advance the reference pipeline
    if (a1r.v && killed_ref(a1r.thr, a1r.rob)) cnt_kill_a1++;
    if (a0r.v && entry_ok_ref(a0r.idx, a0r.thr, a0r.rob) && killed_ref(a0r.thr, a0r.rob))
      cnt_kill_a0++;
    if (a0r.v && !entry_ok_ref(a0r.idx, a0r.thr, a0r.rob)) cnt_ag_drop++;
    a2r   = a1r;
    a2r.v = a1r.v && !killed_ref(a1r.thr, a1r.rob);
    a1r   = a0r;
    a1r.v = a0r.v && entry_ok_ref(a0r.idx, a0r.thr, a0r.rob) && !killed_ref(a0r.thr, a0r.rob);
    check("c3 taken once", !(n3.v && again.v));
    c4r   = n4;
    h4r   = nh4;
    c3r   = again.v ? again : n3;
    wkr   = n3.walk ? n3 : '{default: '0};
    skip_next = c1r.v && c1r.fp1 != 0;
    c2r   = c1r;
    c2r.v = c1r.v && !killed_ref(c1r.thr, c1r.rob);
    req_d2 = req_d1;
    req_d1 = l1ld_req_valid;
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    errors = 0;
    a0r = '{default: '0};
    a1r = '{default: '0};
    a2r = '{default: '0};
    c1r = '{default: '0};
    c2r = '{default: '0};
    c3r = '{default: '0};
    c4r = '{default: '0};
    h4r = '{default: '0};
    wkr = '{default: '0};
    skip_next = 1'b0;
    req_d1 = 1'b0;
    req_d2 = 1'b0;
    rst_n = 1'b0;
    ldop_valid = 1'b0;
    lq_rd_valid_c1 = 1'b0;
    alloc_flush_f1 = 1'b0;
    l1ld_resp_valid = 1'b0;
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      lq_valid[i] = 1'b1;
      lq_thread[i] = TID_W'($urandom);
      lq_rob_tag[i*ROB_TAG_W+:ROB_TAG_W] = ROB_TAG_W'($urandom);
      lq_size[i*SIZE_W+:SIZE_W] = SIZE_W'($urandom);
    end
    for (int i = 0; i < SQ_ENTRIES; i++) begin
      sq_v[i] = 1'b0;
      sq_atom[i] = 1'b0;
    end
    amo_lq_lr = '0;
    repeat (RESET_LEN) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int cyc = 0; cyc < CYCLES; cyc++) begin
      drive_cycle();
      #1;
      check_cycle();
      @(posedge clk);
      #1;
    end

    $display("ag writes %0d (misaligned %0d, fault %0d), dropped on arrival %0d, at a2 %0d",
             cnt_ag_wr, cnt_ag_misalign, cnt_ag_fault, cnt_ag_drop, cnt_ag_late_alloc);
    $display("kills a0 %0d a1 %0d a2 %0d c1 %0d c2 %0d c3 %0d c4 %0d", cnt_kill_a0, cnt_kill_a1,
             cnt_kill_a2, cnt_kill_c1, cnt_kill_c2, cnt_kill_c3, cnt_kill_c4);
    $display("outcomes bound %0d miss %0d replay %0d wait-store %0d wait-drain %0d trap %0d",
             cnt_kind[RES_BOUND], cnt_kind[RES_MISS], cnt_kind[RES_REPLAY],
             cnt_kind[RES_WAIT_STORE], cnt_kind[RES_WAIT_DRAIN], cnt_kind[RES_TRAP]);
    $display("compares %0d, c2 full forwards %0d, c2 wait hits %0d, forwards bound %0d, exempt %0d/%0d/%0d, negative %0d",
             cnt_cmp, cnt_fwd_hit_c2, cnt_wait_hit_c2, cnt_fwd, cnt_exempt_unsearched,
             cnt_exempt_none_between, cnt_exempt_single, cnt_neg);
    $display("walks %0d: FP1 forwards %0d, partial %0d, no match %0d, L1 write cancelled %0d, filter wait lifted %0d, killed %0d",
             cnt_walk, cnt_walk_fwd, cnt_walk_partial, cnt_walk_none, cnt_walk_cancel,
             cnt_walk_exempt, cnt_walk_kill);

    check("case not reached", cnt_ag_wr > 0 && cnt_ag_misalign > 0 && cnt_ag_fault > 0 &&
          cnt_ag_drop > 0 && cnt_ag_late_alloc > 0);
    check("kill not reached", cnt_kill_a0 > 0 && cnt_kill_a1 > 0 && cnt_kill_a2 > 0 &&
          cnt_kill_c1 > 0 && cnt_kill_c2 > 0 && cnt_kill_c3 > 0 && cnt_kill_c4 > 0);
    check("outcome not reached", cnt_kind[RES_BOUND] > 0 && cnt_kind[RES_MISS] > 0 &&
          cnt_kind[RES_REPLAY] > 0 && cnt_kind[RES_WAIT_STORE] > 0 &&
          cnt_kind[RES_WAIT_DRAIN] > 0 && cnt_kind[RES_TRAP] > 0);
    check("forward case not reached", cnt_fwd > 0 && cnt_exempt_unsearched > 0 &&
          cnt_exempt_single > 0 && cnt_exempt_none_between > 0 && cnt_neg > 0 &&
          cnt_wait_hit_c2 > 0);
    check("walk case not reached", cnt_walk_fwd > 0 && cnt_walk_partial > 0 && cnt_walk_none > 0 &&
          cnt_walk_cancel > 0 && cnt_walk_exempt > 0 && cnt_walk_kill > 0);
    $display("misaligned LR %0d, L1 reads past an SC or AMO %0d, past an SC or AMO as FP1 %0d",
             cnt_lr_misalign, cnt_atomic_wait, cnt_walk_atomic);
    check("atomic case not reached", cnt_lr_misalign > 0 && cnt_atomic_wait > 0 &&
          cnt_walk_atomic > 0);
    ways_text = "";
    for (int w = 0; w < SIT_WAYS; w++) ways_text = {ways_text, $sformatf(" %0d", cnt_cand_way[w])};
    $display("table candidates by way position%s, forwards %0d, entry reused %0d, taken over FP1 %0d, way of another word passed %0d",
             ways_text, cnt_cand_fwd, cnt_cand_stale, cnt_cand_over_fp1, cnt_ptag_ruled_out);
    $display("way exemptions %0d (ways writing other bytes between %0d), refused by a way between %0d",
             cnt_way_exempt, cnt_way_exempt_between, cnt_way_blocked);
    $display("bucket exemptions %0d (of walking loads %0d), refused by the floor %0d, by an SC or AMO %0d",
             cnt_bucket_exempt, cnt_walk_bucket, cnt_bucket_floor, cnt_bucket_atomic);
    $display("wait hints %0d (walking loads %0d, killed in c4 %0d), held as FP %0d, as FP1 %0d",
             cnt_hint, cnt_hint_walk, cnt_hint_kill, cnt_hint_held_fp, cnt_hint_held_fp1);
    for (int w = 0; w < SIT_WAYS; w++) check($sformatf("candidate way %0d not reached", w), cnt_cand_way[w] > 0);
    check("table case not reached", cnt_cand_fwd > 0 && cnt_cand_stale > 0 && cnt_cand_over_fp1 > 0 &&
          cnt_ptag_ruled_out > 0 && cnt_way_exempt > 0 && cnt_way_exempt_between > 0 &&
          cnt_way_blocked > 0);
    check("bucket exemption case not reached", cnt_bucket_exempt > 0 && cnt_walk_bucket > 0 &&
          cnt_bucket_floor > 0 && cnt_bucket_atomic > 0);
    check("wait hint case not reached", cnt_hint > 0 && cnt_hint_walk > 0 && cnt_hint_kill > 0 &&
          cnt_hint_held_fp > 0 && cnt_hint_held_fp1 > 0);

    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED %0d cycles", CYCLES);
    $finish;
  end

endmodule
