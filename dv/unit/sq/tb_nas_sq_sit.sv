// =============================================================================
// tb_nas_sq_sit.sv : store index table unit test
// =============================================================================

module tb_nas_sq_sit;

`include "nas_params.vh"
`include "nas_defs.vh"

  localparam integer RESET_LEN = 5;
  localparam integer SETS      = NAS_THREADS * SIT_BUCKETS;
  localparam integer SLOTS     = SETS * SIT_WAYS;
  localparam integer MAX_LIVE  = 36;
  localparam integer TAG_SPAN2 = 1 << TAG_W;

  // ===========================================================================
  // Clock, reset and DUT nets
  // ===========================================================================
  logic                                    clk;
  logic                                    rst_n;

  logic [DISP_SLOTS*TID_W-1:0]             disp_thread;
  logic [DISP_SLOTS-1:0]                   alloc_sq_wr_d0;
  logic [DISP_SLOTS*TAG_W-1:0]             alloc_store_tag_d0;
  logic                                    alloc_flush_f1;
  logic [TID_W-1:0]                        alloc_flush_thread_f1;
  logic [NAS_THREADS*TAG_W-1:0]            alloc_sq_head_tag;
  logic [SQ_ENTRIES-1:0]                   sq_flush_kill;
  logic                                    upd_valid_a2;
  logic [TID_W-1:0]                        upd_thread_a2;
  logic [SQ_IDX_W-1:0]                     upd_idx_a2;
  logic [TAG_W-1:0]                        upd_tag_a2;
  logic [FILTER_IDX_W-1:0]                 upd_bucket_a2;
  logic [MASK_W-1:0]                       upd_mask_a2;
  logic [SIT_PTAG_W-1:0]                   upd_ptag_a2;
  logic                                    free_valid;
  logic [TID_W-1:0]                        free_thread;
  logic [SQ_IDX_W-1:0]                     free_idx;
  logic [FILTER_IDX_W-1:0]                 free_bucket;
  logic [LD_PIPES-1:0]                     ldp_filt_rd_c1;
  logic [LD_PIPES*TID_W-1:0]               ldp_filt_thread_c1;
  logic [LD_PIPES*WORD_ADDR_W-1:0]         ldp_filt_addr_c1;

  wire  [LD_PIPES*SIT_WAYS-1:0]            sq_sit_valid_c2;
  wire  [LD_PIPES*SIT_WAYS*SQ_IDX_W-1:0]   sq_sit_idx_c2;
  wire  [LD_PIPES*SIT_WAYS*TAG_W-1:0]      sq_sit_tag_c2;
  wire  [LD_PIPES*SIT_WAYS*MASK_W-1:0]     sq_sit_mask_c2;
  wire  [LD_PIPES*SIT_WAYS*SIT_PTAG_W-1:0] sq_sit_ptag_c2;
  wire  [LD_PIPES-1:0]                     sq_sit_floor_c2;
  wire  [SLOTS-1:0]                        sit_way_valid;
  wire  [SLOTS*SQ_IDX_W-1:0]               sit_way_idx;
  wire  [SLOTS*TAG_W-1:0]                  sit_way_tag;
  wire  [SLOTS*MASK_W-1:0]                 sit_way_mask;
  wire  [SLOTS*SIT_PTAG_W-1:0]             sit_way_ptag;
  wire                                     sit_upd_valid;
  wire  [SQ_IDX_W-1:0]                     sit_upd_idx;
  wire  [SETS-1:0]                         sit_floor_valid;
  wire  [SETS*TAG_W-1:0]                   sit_floor_tag;
  wire  [NAS_THREADS-1:0]                  sit_word_valid;
  wire  [NAS_THREADS*SIT_IDX_W-1:0]        sit_word_bucket;
  wire  [NAS_THREADS*SIT_PTAG_W-1:0]       sit_word_ptag;
  wire  [NAS_THREADS*TAG_W-1:0]            sit_word_tag;

  nas_sq_sit dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .disp_thread          (disp_thread),
      .alloc_sq_wr_d0       (alloc_sq_wr_d0),
      .alloc_store_tag_d0   (alloc_store_tag_d0),
      .alloc_flush_f1       (alloc_flush_f1),
      .alloc_flush_thread_f1(alloc_flush_thread_f1),
      .alloc_sq_head_tag    (alloc_sq_head_tag),
      .sq_flush_kill        (sq_flush_kill),
      .upd_valid_a2         (upd_valid_a2),
      .upd_thread_a2        (upd_thread_a2),
      .upd_idx_a2           (upd_idx_a2),
      .upd_tag_a2           (upd_tag_a2),
      .upd_bucket_a2        (upd_bucket_a2),
      .upd_mask_a2          (upd_mask_a2),
      .upd_ptag_a2          (upd_ptag_a2),
      .free_valid           (free_valid),
      .free_thread          (free_thread),
      .free_idx             (free_idx),
      .free_bucket          (free_bucket),
      .ldp_filt_rd_c1       (ldp_filt_rd_c1),
      .ldp_filt_thread_c1   (ldp_filt_thread_c1),
      .ldp_filt_addr_c1     (ldp_filt_addr_c1),
      .sq_sit_valid_c2      (sq_sit_valid_c2),
      .sq_sit_idx_c2        (sq_sit_idx_c2),
      .sq_sit_tag_c2        (sq_sit_tag_c2),
      .sq_sit_mask_c2       (sq_sit_mask_c2),
      .sq_sit_ptag_c2       (sq_sit_ptag_c2),
      .sq_sit_floor_c2      (sq_sit_floor_c2),
      .sit_way_valid        (sit_way_valid),
      .sit_way_idx          (sit_way_idx),
      .sit_way_tag          (sit_way_tag),
      .sit_way_mask         (sit_way_mask),
      .sit_way_ptag         (sit_way_ptag),
      .sit_upd_valid        (sit_upd_valid),
      .sit_upd_idx          (sit_upd_idx),
      .sit_floor_valid      (sit_floor_valid),
      .sit_floor_tag        (sit_floor_tag),
      .sit_word_valid       (sit_word_valid),
      .sit_word_bucket      (sit_word_bucket),
      .sit_word_ptag        (sit_word_ptag),
      .sit_word_tag         (sit_word_tag)
  );

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  // ===========================================================================
  // Scenario knobs
  // ===========================================================================
  string  test_name;
  int     seed;
  bit     directed;         // the test drives its own sequence
  int     run_cycles;
  int     thread_mask;      // threads that dispatch
  int     alloc_pct;        // chance of a store per slot and cycle
  int     resolve_pct;      // chance of an address write per cycle
  bit     in_order;         // addresses resolve in program order
  int     drain_pct;        // chance of a drain ack per cycle
  int     flush_pct;        // chance of a flush per cycle
  int     word_count;       // distinct words per thread
  int     shared_words;     // of these, how many share one table bucket
  bit     same_words;       // both threads use the same words
  int     entry_window;     // entries the allocator picks from, lowest first
  bit     strict;           // the ways are exactly the youngest stores

  // ===========================================================================
  // Stores of the stimulus
  // ===========================================================================
  typedef struct {
    int                     seq;
    int                     idx;
    logic [WORD_ADDR_W-1:0] word;
    logic [MASK_W-1:0]      mask;
    int                     resolved_at;   // cycle of the address write, -1 before
  } store_t;

  typedef struct {
    int               thread;
    int               idx;
    logic [TAG_W-1:0] tag;
    int               cycle;
  } killed_t;

  store_t                 live      [NAS_THREADS][$];
  int                     tail_seq  [NAS_THREADS];
  int                     head_seq  [NAS_THREADS];
  bit                     busy      [SQ_ENTRIES];
  bit                     held      [SQ_ENTRIES];
  bit                     reserved  [SQ_ENTRIES];
  killed_t                killed    [$];
  logic [WORD_ADDR_W-1:0] words     [NAS_THREADS][$];
  int                     cycle;
  int                     last_release[SQ_ENTRIES];
  int                     errors;
  bit                     flushed_once;

  // counts of the run
  int n_alloc, n_update, n_free, n_flush, n_kill, n_b2b, n_flush_update, n_reuse;
  int n_wrap, n_reads, n_read_hits, n_read_floors, n_out_of_order, n_full_seen;
  int n_insert[SIT_WAYS];
  int n_evict, n_refuse_order, n_refuse_floor, n_floor_pass, n_floor_drop;
  int n_ptag_mixed;
  int n_drop_word, n_drop_bucket, n_word_take_over, n_set_passed, n_read_word, n_read_word_other;

  function automatic logic [TAG_W-1:0] tag_of(int seq);
    return TAG_W'(seq);
  endfunction

  function automatic bit tag_older(logic [TAG_W-1:0] tag_a, logic [TAG_W-1:0] tag_b);
    logic [TAG_W-1:0] diff;
    diff = tag_a - tag_b;
    return diff[TAG_W-1];
  endfunction

  // partial tag: the word address from bit 5 up, folded in three slices
  function automatic logic [15:0] ptag_of(logic [52:0] word);
    return word[20:5] ^ word[36:21] ^ word[52:37];
  endfunction

  // filter hash of a word, then the table's fold
  function automatic logic [FILTER_IDX_W-1:0] filter_hash(logic [WORD_ADDR_W-1:0] word);
    logic [FILTER_IDX_W-1:0] bucket;
    bucket = '0;
    for (int bit_pos = 0; bit_pos < WORD_ADDR_W; bit_pos++) begin
      bucket[bit_pos%FILTER_IDX_W] ^= word[bit_pos];
    end
    return bucket;
  endfunction

  function automatic logic [SIT_IDX_W-1:0] table_fold(logic [FILTER_IDX_W-1:0] bucket);
    logic [SIT_IDX_W-1:0] folded;
    folded = '0;
    for (int bit_pos = 0; bit_pos < FILTER_IDX_W; bit_pos++) begin
      folded[bit_pos%SIT_IDX_W] ^= bucket[bit_pos];
    end
    return folded;
  endfunction

  function automatic int bucket_of(logic [WORD_ADDR_W-1:0] word);
    return int'(table_fold(filter_hash(word)));
  endfunction

  function automatic int set_of(int thread, logic [WORD_ADDR_W-1:0] word);
    return thread * SIT_BUCKETS + bucket_of(word);
  endfunction

  // A word of the given table bucket: bits 0 up fold into table bits 0 up,
  // so the low bits of a random word are set to reach the bucket.
  function automatic logic [WORD_ADDR_W-1:0] word_in_bucket(logic [WORD_ADDR_W-1:0] word,
                                                           logic [SIT_IDX_W-1:0] bucket);
    logic [SIT_IDX_W-1:0] now;
    now = table_fold(filter_hash(word));
    word[SIT_IDX_W-1:0] = word[SIT_IDX_W-1:0] ^ (now ^ bucket);
    return word;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors > 10) begin
      $display("TEST FAILED %s", test_name);
      $finish;
    end
  endtask

  // ===========================================================================
  // Reference model of the table
  // ===========================================================================
  // The model keeps program-order numbers instead of tags, so it never
  // compares across a wrap, and holds each bucket as an age-ordered list. It
  // steps once a cycle from the inputs driven for the next edge.
  typedef struct {
    bit                    valid;
    int                    seq;
    int                    idx;
    logic [MASK_W-1:0]     mask;
    logic [SIT_PTAG_W-1:0] ptag;
  } way_t;

  way_t                  m_way        [SETS][SIT_WAYS];
  way_t                  m_read       [LD_PIPES][SIT_WAYS];
  bit                    m_read_floor [LD_PIPES];
  bit                    m_floor_valid[SETS];
  int                    m_floor_seq  [SETS];
  bit                    m_word_valid [NAS_THREADS];
  int                    m_word_bucket[NAS_THREADS];
  logic [SIT_PTAG_W-1:0] m_word_ptag  [NAS_THREADS];
  int                    m_word_seq   [NAS_THREADS];
  int                    m_tail       [NAS_THREADS];

  // registered update
  bit                    mu_valid;
  int                    mu_thread;
  int                    mu_seq;
  int                    mu_idx;
  int                    mu_set;
  logic [MASK_W-1:0]     mu_mask;
  logic [SIT_PTAG_W-1:0] mu_ptag;

  // inputs of the cycle, as the model sees them
  bit                    in_free;
  int                    in_free_thread;
  int                    in_free_idx;
  int                    in_free_set;
  bit                    in_upd;
  int                    in_upd_thread;
  int                    in_upd_seq;
  int                    in_upd_idx;
  int                    in_upd_set;
  logic [MASK_W-1:0]     in_upd_mask;
  logic [SIT_PTAG_W-1:0] in_upd_ptag;
  bit                    in_read [LD_PIPES];
  int                    in_read_set[LD_PIPES];
  int                    in_read_thread[LD_PIPES];
  logic [WORD_ADDR_W-1:0] in_read_word[LD_PIPES];

  task automatic model_reset();
    way_t empty;
    empty.valid = 1'b0;
    empty.seq   = 0;
    empty.idx   = 0;
    empty.mask  = '0;
    empty.ptag  = '0;
    for (int set = 0; set < SETS; set++) begin
      for (int w = 0; w < SIT_WAYS; w++) m_way[set][w] = empty;
    end
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      for (int w = 0; w < SIT_WAYS; w++) m_read[pipe][w] = empty;
      m_read_floor[pipe] = 1'b0;
    end
    for (int set = 0; set < SETS; set++) begin
      m_floor_valid[set] = 1'b0;
      m_floor_seq[set]   = 0;
    end
    for (int t = 0; t < NAS_THREADS; t++) begin
      m_word_valid[t]  = 1'b0;
      m_word_bucket[t] = 0;
      m_word_ptag[t]   = '0;
      m_word_seq[t]    = 0;
      m_tail[t]        = 0;
    end
    mu_valid = 1'b0;
  endtask

  function automatic bit model_freed(int set, way_t way);
    return in_free && (in_free_set == set) && (in_free_idx == way.idx);
  endfunction

  // A floor is passed once the drain head is beyond its store.
  function automatic bit word_passed(int thread);
    return m_word_seq[thread] < head_seq[thread];
  endfunction

  // A dropped store goes to the word floor when it is free or holds the same
  // bucket and partial tag, else to its bucket's floor.
  task automatic floor_drop(int thread, int set, logic [SIT_PTAG_W-1:0] ptag, int seq,
                            ref bit word_set[NAS_THREADS], ref bit floor_set[SETS]);
    bit free;
    bit same;
    free = !m_word_valid[thread] || word_passed(thread);
    same = m_word_valid[thread] && (m_word_bucket[thread] == set % SIT_BUCKETS) &&
           (m_word_ptag[thread] == ptag);
    if (free || same) begin
      if (m_word_valid[thread] && word_passed(thread)) begin
        n_set_passed++;
        if (!same) n_word_take_over++;
      end
      if (free) begin
        m_word_bucket[thread] = set % SIT_BUCKETS;
        m_word_ptag[thread]   = ptag;
        m_word_seq[thread]    = seq;
      end else if (m_word_seq[thread] < seq) begin
        m_word_seq[thread] = seq;
      end
      m_word_valid[thread] = 1'b1;
      word_set[thread]     = 1'b1;
      n_drop_word++;
    end else begin
      if (m_floor_valid[set] && m_floor_seq[set] < head_seq[thread]) n_set_passed++;
      if (!m_floor_valid[set] || m_floor_seq[set] < seq) m_floor_seq[set] = seq;
      m_floor_valid[set] = 1'b1;
      floor_set[set]     = 1'b1;
      n_drop_bucket++;
    end
  endtask

  // floor bit of a read: its bucket's floor, or the word floor of its word
  function automatic bit read_floor(int thread, logic [WORD_ADDR_W-1:0] word);
    bit word_here;
    word_here = m_word_valid[thread] && (m_word_bucket[thread] == bucket_of(word));
    if (word_here && m_word_ptag[thread] == ptag_of(word) && !m_floor_valid[set_of(thread, word)]) n_read_word++;
    if (word_here && m_word_ptag[thread] != ptag_of(word)) n_read_word_other++;
    return m_floor_valid[set_of(thread, word)] || (word_here && m_word_ptag[thread] == ptag_of(word));
  endfunction

  task automatic model_step();
    way_t next[SETS][SIT_WAYS];
    bit   floor_set[SETS];
    bit   word_set[NAS_THREADS];

    for (int set = 0; set < SETS; set++) floor_set[set] = 1'b0;
    for (int t = 0; t < NAS_THREADS; t++) word_set[t] = 1'b0;

    // reads see the table before this edge
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      if (in_read[pipe]) begin
        for (int w = 0; w < SIT_WAYS; w++) m_read[pipe][w] = m_way[in_read_set[pipe]][w];
        m_read_floor[pipe] = read_floor(in_read_thread[pipe], in_read_word[pipe]);
        if (m_read_floor[pipe]) n_read_floors++;
      end
    end

    // releases by drain and flush
    for (int set = 0; set < SETS; set++) begin
      for (int w = 0; w < SIT_WAYS; w++) begin
        next[set][w] = m_way[set][w];
        if (m_way[set][w].valid &&
            (model_freed(set, m_way[set][w]) || m_way[set][w].seq >= m_tail[set / SIT_BUCKETS])) begin
          next[set][w].valid = 1'b0;
        end
      end
    end

    // update: the age-ordered list of the bucket's ways, the store placed
    // by the rules, the list written back from way 0
    if (mu_valid) begin
      way_t list[$];
      way_t store;
      bit   older_way;
      int   thread;
      bit   bucket_floor;
      bit   word_here;
      bit   floor_ok;
      thread       = mu_thread;
      older_way    = 1'b0;
      bucket_floor = m_floor_valid[mu_set];
      word_here    = m_word_valid[thread] && (m_word_bucket[thread] == mu_set % SIT_BUCKETS);
      floor_ok     = (!bucket_floor || m_floor_seq[mu_set] < mu_seq) &&
                     (!word_here || m_word_seq[thread] < mu_seq);
      for (int w = 0; w < SIT_WAYS; w++) begin
        way_t way;
        way = m_way[mu_set][w];
        if (way.valid && !model_freed(mu_set, way) && way.seq < m_tail[thread]) begin
          list.push_back(way);
          if (way.seq < mu_seq) older_way = 1'b1;
        end
      end
      for (int k = 1; k < list.size(); k++) begin
        if (!(list[k].seq < list[k-1].seq)) fail($sformatf("model: set %0d ways out of order", mu_set));
      end
      if (list.size() == SIT_WAYS) n_full_seen++;
      store.valid = 1'b1;
      store.seq   = mu_seq;
      store.idx   = mu_idx;
      store.mask  = mu_mask;
      store.ptag  = mu_ptag;
      if (older_way) begin
        int pos;
        pos = 0;
        while (pos < list.size() && list[pos].seq > mu_seq) pos++;
        list.insert(pos, store);
        n_insert[pos]++;
        if (list.size() > SIT_WAYS) begin
          way_t gone;
          gone = list.pop_back();
          n_evict++;
          floor_drop(thread, mu_set, gone.ptag, gone.seq, word_set, floor_set);
        end
      end else if (list.size() == SIT_WAYS) begin
        n_refuse_order++;
        floor_drop(thread, mu_set, mu_ptag, mu_seq, word_set, floor_set);
      end else if (floor_ok) begin
        if (bucket_floor || word_here) n_floor_pass++;
        n_insert[list.size()]++;
        list.push_back(store);
      end else begin
        n_refuse_floor++;
        floor_drop(thread, mu_set, mu_ptag, mu_seq, word_set, floor_set);
      end
      for (int w = 0; w < SIT_WAYS; w++) begin
        if (w < list.size()) begin
          next[mu_set][w] = list[w];
        end else begin
          next[mu_set][w].valid = 1'b0;
        end
      end
    end

    // floors released once the drain has passed them, unless set in this cycle
    for (int set = 0; set < SETS; set++) begin
      if (!floor_set[set] && m_floor_valid[set] && m_floor_seq[set] < head_seq[set / SIT_BUCKETS]) begin
        m_floor_valid[set] = 1'b0;
        n_floor_drop++;
      end
    end
    for (int t = 0; t < NAS_THREADS; t++) begin
      if (!word_set[t] && m_word_valid[t] && word_passed(t)) begin
        m_word_valid[t] = 1'b0;
        n_floor_drop++;
      end
    end

    m_way = next;
    for (int t = 0; t < NAS_THREADS; t++) m_tail[t] = tail_seq[t];

    mu_valid  = in_upd;
    mu_thread = in_upd_thread;
    mu_seq    = in_upd_seq;
    mu_idx    = in_upd_idx;
    mu_set    = in_upd_set;
    mu_mask   = in_upd_mask;
    mu_ptag   = in_upd_ptag;
  endtask

  // every way, the floors and both read ports against the model
  task automatic check_model();
    for (int set = 0; set < SETS; set++) begin
      for (int w = 0; w < SIT_WAYS; w++) begin
        int   slot;
        way_t way;
        slot = set * SIT_WAYS + w;
        way  = m_way[set][w];
        if (sit_way_valid[slot] !== way.valid) begin
          fail($sformatf("set %0d way %0d valid %b, model %b (model store %0d)", set, w,
                         sit_way_valid[slot], way.valid, way.seq));
        end else if (way.valid &&
                     (sit_way_idx[slot*SQ_IDX_W+:SQ_IDX_W] !== SQ_IDX_W'(way.idx) ||
                      sit_way_tag[slot*TAG_W+:TAG_W] !== tag_of(way.seq) ||
                      sit_way_mask[slot*MASK_W+:MASK_W] !== way.mask ||
                      sit_way_ptag[slot*SIT_PTAG_W+:SIT_PTAG_W] !== way.ptag)) begin
          fail($sformatf("set %0d way %0d holds idx %0d tag %0d, model idx %0d tag %0d", set, w,
                         sit_way_idx[slot*SQ_IDX_W+:SQ_IDX_W], sit_way_tag[slot*TAG_W+:TAG_W],
                         way.idx, tag_of(way.seq)));
        end
      end
    end
    for (int set = 0; set < SETS; set++) begin
      if (sit_floor_valid[set] !== m_floor_valid[set] ||
          (m_floor_valid[set] && sit_floor_tag[set*TAG_W+:TAG_W] !== tag_of(m_floor_seq[set]))) begin
        fail($sformatf("set %0d floor %b/%0d, model %b/%0d", set, sit_floor_valid[set],
                       sit_floor_tag[set*TAG_W+:TAG_W], m_floor_valid[set], tag_of(m_floor_seq[set])));
      end
    end
    for (int t = 0; t < NAS_THREADS; t++) begin
      if (sit_word_valid[t] !== m_word_valid[t] ||
          (m_word_valid[t] && (sit_word_bucket[t*SIT_IDX_W+:SIT_IDX_W] !== SIT_IDX_W'(m_word_bucket[t]) ||
                               sit_word_ptag[t*SIT_PTAG_W+:SIT_PTAG_W] !== m_word_ptag[t] ||
                               sit_word_tag[t*TAG_W+:TAG_W] !== tag_of(m_word_seq[t])))) begin
        fail($sformatf("thread %0d word floor %b bucket %0d tag %h/%0d, model %b bucket %0d tag %h/%0d", t,
                       sit_word_valid[t], sit_word_bucket[t*SIT_IDX_W+:SIT_IDX_W],
                       sit_word_ptag[t*SIT_PTAG_W+:SIT_PTAG_W], sit_word_tag[t*TAG_W+:TAG_W],
                       m_word_valid[t], m_word_bucket[t], m_word_ptag[t], tag_of(m_word_seq[t])));
      end
    end
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      // the floor bit of the read, taken with the ways
      if (sq_sit_floor_c2[pipe] !== m_read_floor[pipe]) begin
        fail($sformatf("pipe %0d read floor %b, model %b", pipe, sq_sit_floor_c2[pipe], m_read_floor[pipe]));
      end
      for (int w = 0; w < SIT_WAYS; w++) begin
        int   port;
        way_t way;
        port = pipe * SIT_WAYS + w;
        way  = m_read[pipe][w];
        if (sq_sit_valid_c2[port] !== way.valid) begin
          fail($sformatf("pipe %0d read way %0d valid %b, model %b", pipe, w, sq_sit_valid_c2[port], way.valid));
        end else if (way.valid) begin
          n_read_hits++;
          if (sq_sit_idx_c2[port*SQ_IDX_W+:SQ_IDX_W] !== SQ_IDX_W'(way.idx) ||
              sq_sit_tag_c2[port*TAG_W+:TAG_W] !== tag_of(way.seq) ||
              sq_sit_mask_c2[port*MASK_W+:MASK_W] !== way.mask ||
              sq_sit_ptag_c2[port*SIT_PTAG_W+:SIT_PTAG_W] !== way.ptag) begin
            fail($sformatf("pipe %0d read way %0d fields", pipe, w));
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // Rules of the table against the stores
  // ===========================================================================
  // A store is in the table two cycles after its address write. A way may
  // still name a store that a flush removed in the cycle before.
  function automatic bit in_table(store_t st);
    return (st.resolved_at >= 0) && (cycle >= st.resolved_at + 2);
  endfunction

  // A store outside the ways is not younger than its bucket's floor, or than
  // the word floor when that holds its bucket and partial tag.
  function automatic bit floor_covers(int thread, store_t st);
    int               set;
    logic [TAG_W-1:0] tag;
    bit               bucket_cover;
    bit               word_cover;
    set          = set_of(thread, st.word);
    tag          = tag_of(st.seq);
    bucket_cover = sit_floor_valid[set] && !tag_older(sit_floor_tag[set*TAG_W+:TAG_W], tag);
    word_cover   = sit_word_valid[thread] &&
                   (sit_word_bucket[thread*SIT_IDX_W+:SIT_IDX_W] == SIT_IDX_W'(bucket_of(st.word))) &&
                   (sit_word_ptag[thread*SIT_PTAG_W+:SIT_PTAG_W] == ptag_of(st.word)) &&
                   !tag_older(sit_word_tag[thread*TAG_W+:TAG_W], tag);
    return bucket_cover || word_cover;
  endfunction

  task automatic check_table();
    bit check_set[SETS];
    for (int set = 0; set < SETS; set++) begin
      check_set[set] = |sit_way_valid[set*SIT_WAYS+:SIT_WAYS];
    end
    for (int t = 0; t < NAS_THREADS; t++) begin
      for (int k = 0; k < live[t].size(); k++) check_set[set_of(t, live[t][k].word)] = 1'b1;
    end
    for (int set = 0; set < SETS; set++) begin
      int               thread;
      int               eligible[$];
      logic [TAG_W-1:0] way_tags[SIT_WAYS];
      int               ptags[$];
      if (!check_set[set]) continue;
      thread = set / SIT_BUCKETS;
      for (int w = 0; w < SIT_WAYS; w++) way_tags[w] = sit_way_tag[(set*SIT_WAYS+w)*TAG_W+:TAG_W];

      // every valid way names a store of this thread and bucket
      for (int w = 0; w < SIT_WAYS; w++) begin
        int slot;
        bit found;
        slot  = set * SIT_WAYS + w;
        found = 1'b0;
        if (!sit_way_valid[slot]) continue;
        for (int k = 0; k < live[thread].size(); k++) begin
          store_t st;
          st = live[thread][k];
          if (st.idx == sit_way_idx[slot*SQ_IDX_W+:SQ_IDX_W] && tag_of(st.seq) == way_tags[w]) begin
            found = 1'b1;
            if (!in_table(st)) fail($sformatf("set %0d way %0d names a store before its update", set, w));
            if (set_of(thread, st.word) != set) fail($sformatf("set %0d way %0d names a store of another bucket", set, w));
            if (sit_way_mask[slot*MASK_W+:MASK_W] != st.mask) fail($sformatf("set %0d way %0d mask", set, w));
            if (sit_way_ptag[slot*SIT_PTAG_W+:SIT_PTAG_W] != ptag_of(st.word)) fail($sformatf("set %0d way %0d partial tag", set, w));
            if (!(ptag_of(st.word) inside {ptags})) ptags.push_back(int'(ptag_of(st.word)));
          end
        end
        for (int k = 0; k < killed.size(); k++) begin
          if (killed[k].thread == thread && killed[k].idx == sit_way_idx[slot*SQ_IDX_W+:SQ_IDX_W] &&
              killed[k].tag == way_tags[w] && cycle <= killed[k].cycle + 1) begin
            found = 1'b1;
          end
        end
        if (!found) fail($sformatf("set %0d way %0d names no live store (idx %0d tag %0d)", set, w,
                                   sit_way_idx[slot*SQ_IDX_W+:SQ_IDX_W], way_tags[w]));
      end
      if (ptags.size() > 1) n_ptag_mixed++;

      // the lower of two valid ways is the younger, and no entry twice
      for (int i = 0; i < SIT_WAYS; i++) begin
        for (int j = i + 1; j < SIT_WAYS; j++) begin
          if (sit_way_valid[set*SIT_WAYS+i] && sit_way_valid[set*SIT_WAYS+j]) begin
            if (!tag_older(way_tags[j], way_tags[i])) fail($sformatf("set %0d ways %0d and %0d out of order", set, i, j));
            if (sit_way_idx[(set*SIT_WAYS+i)*SQ_IDX_W+:SQ_IDX_W] == sit_way_idx[(set*SIT_WAYS+j)*SQ_IDX_W+:SQ_IDX_W])
              fail($sformatf("set %0d ways %0d and %0d name one entry", set, i, j));
          end
        end
      end

      // every store outside the ways is older than each of them
      for (int k = 0; k < live[thread].size(); k++) begin
        store_t st;
        bit     in_ways;
        st = live[thread][k];
        if (!in_table(st) || set_of(thread, st.word) != set) continue;
        eligible.push_back(k);
        in_ways = 1'b0;
        for (int w = 0; w < SIT_WAYS; w++) begin
          if (sit_way_valid[set*SIT_WAYS+w] && sit_way_idx[(set*SIT_WAYS+w)*SQ_IDX_W+:SQ_IDX_W] == st.idx &&
              way_tags[w] == tag_of(st.seq)) in_ways = 1'b1;
        end
        if (in_ways) continue;
        for (int w = 0; w < SIT_WAYS; w++) begin
          if (sit_way_valid[set*SIT_WAYS+w] && !tag_older(tag_of(st.seq), way_tags[w])) begin
            fail($sformatf("set %0d: store tag %0d outside the ways is not older than way %0d (tag %0d)",
                           set, tag_of(st.seq), w, way_tags[w]));
          end
        end
        if (!floor_covers(thread, st)) begin
          fail($sformatf("set %0d: store tag %0d outside the ways is above its floors", set, tag_of(st.seq)));
        end
      end

      // with stores resolving in order and no flush, the ways are the
      // youngest stores of the bucket, youngest first
      if (strict && !flushed_once) begin
        int n;
        n = eligible.size();
        for (int w = 0; w < SIT_WAYS; w++) begin
          if (w < n) begin
            store_t st;
            st = live[thread][eligible[n-1-w]];
            if (!sit_way_valid[set*SIT_WAYS+w] || way_tags[w] != tag_of(st.seq))
              fail($sformatf("set %0d: way %0d is not store %0d, the youngest but %0d", set, w, st.seq, w));
          end else if (sit_way_valid[set*SIT_WAYS+w]) begin
            fail($sformatf("set %0d: way %0d valid beside %0d stores", set, w, n));
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  function automatic int pick_entry();
    int choices[$];
    for (int e = 0; e < SQ_ENTRIES; e++) begin
      if (!busy[e] && !held[e] && !reserved[e] && (choices.size() < entry_window)) choices.push_back(e);
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size() - 1)];
  endfunction

  function automatic int live_total();
    int n;
    n = 0;
    for (int t = 0; t < NAS_THREADS; t++) n += live[t].size();
    return n;
  endfunction

  function automatic logic [MASK_W-1:0] random_mask();
    int offset;
    case ($urandom_range(3))
      0: return 8'hff;
      1: begin offset = $urandom_range(1) * 4; return 8'h0f << offset; end
      2: begin offset = $urandom_range(3) * 2; return 8'h03 << offset; end
      default: begin offset = $urandom_range(7); return 8'h01 << offset; end
    endcase
  endfunction

  // actions of the next cycle, set by the directed tests
  bit                     d_alloc;
  int                     d_alloc_thread;
  logic [WORD_ADDR_W-1:0] d_alloc_word;
  logic [MASK_W-1:0]      d_alloc_mask;
  int                     d_alloc_entry;
  int                     d_resolve_seq;
  int                     d_resolve_thread;
  bit                     d_drain;
  int                     d_drain_thread;
  bit                     d_read;
  int                     d_read_thread;
  logic [WORD_ADDR_W-1:0] d_read_word;
  int                     d_flush_count;

  logic [WORD_ADDR_W-1:0] last_upd_word;
  int                     last_upd_thread;
  bit                     last_upd_valid;

  task automatic quiet_inputs();
    alloc_sq_wr_d0 = '0;
    alloc_flush_f1 = 1'b0;
    sq_flush_kill  = '0;
    upd_valid_a2   = 1'b0;
    free_valid     = 1'b0;
    ldp_filt_rd_c1 = '0;
    in_free        = 1'b0;
    in_upd         = 1'b0;
    for (int pipe = 0; pipe < LD_PIPES; pipe++) in_read[pipe] = 1'b0;
    for (int e = 0; e < SQ_ENTRIES; e++) held[e] = 1'b0;
  endtask

  task automatic drive_flush(int thread, int count);
    alloc_flush_f1        = 1'b1;
    alloc_flush_thread_f1 = TID_W'(thread);
    n_flush++;
    flushed_once = 1'b1;
    for (int k = 0; k < count; k++) begin
      store_t  st;
      killed_t kill;
      st = live[thread].pop_back();
      sq_flush_kill[st.idx] = 1'b1;
      last_release[st.idx] = cycle;
      busy[st.idx] = 1'b0;
      held[st.idx] = 1'b1;
      kill.thread = thread;
      kill.idx    = st.idx;
      kill.tag    = tag_of(st.seq);
      kill.cycle  = cycle;
      killed.push_back(kill);
      if (sit_upd_valid && sit_upd_idx == SQ_IDX_W'(st.idx)) n_flush_update++;
      tail_seq[thread]--;
      n_kill++;
    end
  endtask

  // drain ack of the oldest store of a thread
  task automatic drive_drain(int thread);
    store_t st;
    st = live[thread].pop_front();
    free_valid     = 1'b1;
    free_thread    = TID_W'(thread);
    free_idx       = SQ_IDX_W'(st.idx);
    free_bucket    = filter_hash(st.word);
    in_free        = 1'b1;
    in_free_thread = thread;
    in_free_idx    = st.idx;
    in_free_set    = set_of(thread, st.word);
    last_release[st.idx] = cycle;
    busy[st.idx] = 1'b0;
    held[st.idx] = 1'b1;
    head_seq[thread]++;
    n_free++;
  endtask

  // address write of live store k of a thread
  task automatic drive_resolve(int thread, int k);
    store_t st;
    st = live[thread][k];
    live[thread][k].resolved_at = cycle;
    upd_valid_a2  = 1'b1;
    upd_thread_a2 = TID_W'(thread);
    upd_idx_a2    = SQ_IDX_W'(st.idx);
    upd_tag_a2    = tag_of(st.seq);
    upd_bucket_a2 = filter_hash(st.word);
    upd_mask_a2   = st.mask;
    upd_ptag_a2   = ptag_of(st.word);
    in_upd        = 1'b1;
    in_upd_thread = thread;
    in_upd_seq    = st.seq;
    in_upd_idx    = st.idx;
    in_upd_set    = set_of(thread, st.word);
    in_upd_mask   = st.mask;
    in_upd_ptag   = ptag_of(st.word);
    if (last_upd_valid && last_upd_thread == thread &&
        set_of(thread, last_upd_word) == set_of(thread, st.word)) n_b2b++;
    n_update++;
  endtask

  task automatic drive_alloc(int slot, int thread, logic [WORD_ADDR_W-1:0] word,
                             logic [MASK_W-1:0] mask, int entry);
    store_t st;
    st.seq         = tail_seq[thread];
    st.idx         = entry;
    st.word        = word;
    st.mask        = mask;
    st.resolved_at = -1;
    if (tail_seq[thread] >= TAG_SPAN2 && tag_of(tail_seq[thread]) == '0) n_wrap++;
    if (cycle - last_release[entry] <= 4) n_reuse++;
    live[thread].push_back(st);
    busy[entry] = 1'b1;
    tail_seq[thread]++;
    alloc_sq_wr_d0[slot]                  = 1'b1;
    disp_thread[slot*TID_W+:TID_W]        = TID_W'(thread);
    alloc_store_tag_d0[slot*TAG_W+:TAG_W] = tag_of(st.seq);
    n_alloc++;
  endtask

  task automatic drive_read(int pipe, int thread, logic [WORD_ADDR_W-1:0] word);
    ldp_filt_rd_c1[pipe]                            = 1'b1;
    ldp_filt_thread_c1[pipe*TID_W+:TID_W]           = TID_W'(thread);
    ldp_filt_addr_c1[pipe*WORD_ADDR_W+:WORD_ADDR_W] = word;
    in_read[pipe]        = 1'b1;
    in_read_set[pipe]    = set_of(thread, word);
    in_read_thread[pipe] = thread;
    in_read_word[pipe]   = word;
    n_reads++;
  endtask

  function automatic int find_seq(int thread, int seq);
    for (int k = 0; k < live[thread].size(); k++) begin
      if (live[thread][k].seq == seq) return k;
    end
    return -1;
  endfunction

  task automatic drive_random();
    int flush_thread;
    bit flush_now;
    int drain_thread;
    int upd_thread;
    int upd_k;
    int slot;

    // flush: the youngest stores of one thread, never one that resolves or
    // drains in this cycle
    flush_now    = 1'b0;
    flush_thread = $urandom_range(NAS_THREADS - 1);
    if ((thread_mask >> flush_thread) & 1 && ($urandom_range(99) < flush_pct) &&
        live[flush_thread].size() > 0) begin
      int room;
      room      = live[flush_thread].size();
      flush_now = 1'b1;
      drive_flush(flush_thread, $urandom_range(room < 6 ? room : 6, 1));
    end

    drain_thread = $urandom_range(NAS_THREADS - 1);
    if ((thread_mask >> drain_thread) & 1 && ($urandom_range(99) < drain_pct) &&
        live[drain_thread].size() > 0 && live[drain_thread][0].resolved_at >= 0 &&
        live[drain_thread][0].resolved_at + 3 < cycle) begin
      drive_drain(drain_thread);
    end

    upd_thread = $urandom_range(NAS_THREADS - 1);
    upd_k      = -1;
    if ($urandom_range(99) < resolve_pct) begin
      int pending[$];
      for (int k = 0; k < live[upd_thread].size(); k++) begin
        if (live[upd_thread][k].resolved_at < 0) pending.push_back(k);
      end
      if (pending.size() > 0) begin
        upd_k = in_order ? pending[0] : pending[$urandom_range(pending.size() - 1)];
        if (upd_k != pending[0]) n_out_of_order++;
      end
    end
    if (upd_k >= 0) drive_resolve(upd_thread, upd_k);
    last_upd_valid  = (upd_k >= 0);
    last_upd_thread = upd_thread;
    if (upd_k >= 0) last_upd_word = live[upd_thread][upd_k].word;

    // allocation, never for a thread flushed in this cycle
    slot = 0;
    for (int t = 0; t < NAS_THREADS && slot < DISP_SLOTS; t++) begin
      while (slot < DISP_SLOTS && ((thread_mask >> t) & 1) && !(flush_now && flush_thread == t) &&
             ($urandom_range(99) < alloc_pct) && live[t].size() < MAX_LIVE && live_total() < SQ_ENTRIES) begin
        int entry;
        entry = pick_entry();
        if (entry < 0) break;
        drive_alloc(slot, t, words[t][$urandom_range(words[t].size() - 1)], random_mask(), entry);
        slot++;
      end
    end

    // reads of both pipes, mostly of the words in use
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      int                     thread;
      logic [WORD_ADDR_W-1:0] word;
      if ($urandom_range(99) >= 60) continue;
      thread = $urandom_range(NAS_THREADS - 1);
      word   = ($urandom_range(3) == 0) ? {$urandom(), $urandom()} :
                                          words[thread][$urandom_range(words[thread].size() - 1)];
      drive_read(pipe, thread, word);
    end
  endtask

  task automatic drive_directed();
    if (d_flush_count > 0) drive_flush(0, d_flush_count);
    if (d_drain) drive_drain(d_drain_thread);
    if (d_resolve_seq >= 0) begin
      int k;
      k = find_seq(d_resolve_thread, d_resolve_seq);
      if (k < 0) fail($sformatf("directed: store %0d is not live", d_resolve_seq));
      else drive_resolve(d_resolve_thread, k);
    end
    if (d_alloc) begin
      int entry;
      entry = (d_alloc_entry >= 0) ? d_alloc_entry : pick_entry();
      if (entry < 0 || busy[entry]) fail("directed: no entry to allocate");
      else drive_alloc(0, d_alloc_thread, d_alloc_word, d_alloc_mask, entry);
    end
    if (d_read) drive_read(0, d_read_thread, d_read_word);
    d_alloc       = 1'b0;
    d_resolve_seq = -1;
    d_drain       = 1'b0;
    d_read        = 1'b0;
    d_flush_count = 0;
  endtask

  // one cycle: checks of the state after the last edge, then the inputs and
  // the model step for the next edge
  task automatic step();
    @(negedge clk);
    check_model();
    check_table();
    while (killed.size() > 0 && killed[0].cycle + 1 < cycle) void'(killed.pop_front());
    quiet_inputs();
    if (directed) drive_directed();
    else drive_random();
    for (int t = 0; t < NAS_THREADS; t++) alloc_sq_head_tag[t*TAG_W+:TAG_W] = tag_of(head_seq[t]);
    model_step();
    cycle++;
  endtask

  // ===========================================================================
  // Directed steps
  // ===========================================================================
  task automatic idle(int cycles);
    repeat (cycles) step();
  endtask

  task automatic alloc_store(int thread, logic [WORD_ADDR_W-1:0] word, output int seq, input int entry = -1);
    seq            = tail_seq[thread];
    d_alloc        = 1'b1;
    d_alloc_thread = thread;
    d_alloc_word   = word;
    d_alloc_mask   = random_mask();
    d_alloc_entry  = entry;
    step();
  endtask

  task automatic resolve_store(int thread, int seq);
    d_resolve_thread = thread;
    d_resolve_seq    = seq;
    step();
    idle(2);
  endtask

  task automatic drain_oldest(int thread);
    d_drain        = 1'b1;
    d_drain_thread = thread;
    step();
  endtask

  task automatic read_word(int thread, logic [WORD_ADDR_W-1:0] word);
    d_read        = 1'b1;
    d_read_thread = thread;
    d_read_word   = word;
    step();
    idle(1);
  endtask

  // the valid ways of a word's bucket, youngest first, are exactly these stores
  task automatic expect_ways(int thread, logic [WORD_ADDR_W-1:0] word, int seqs[$], string what);
    int set;
    int seen[$];
    set = set_of(thread, word);
    for (int w = 0; w < SIT_WAYS; w++) begin
      if (sit_way_valid[set*SIT_WAYS+w]) seen.push_back(int'(sit_way_tag[(set*SIT_WAYS+w)*TAG_W+:TAG_W]));
    end
    if (seen.size() != seqs.size()) begin
      fail($sformatf("%s: %0d valid ways, expected %0d", what, seen.size(), seqs.size()));
      return;
    end
    for (int k = 0; k < seqs.size(); k++) begin
      if (seen[k] != int'(tag_of(seqs[k]))) fail($sformatf("%s: way %0d holds tag %0d, expected store %0d",
                                                           what, k, seen[k], seqs[k]));
    end
  endtask

  // flush of the youngest stores of thread 0
  task automatic flush_youngest(int count);
    d_flush_count = count;
    step();
    idle(2);
  endtask

  // the bucket floor of a word's set
  task automatic expect_bucket_floor(int thread, logic [WORD_ADDR_W-1:0] word, bit valid, int seq, string what);
    int set;
    set = set_of(thread, word);
    if (sit_floor_valid[set] !== valid) begin
      fail($sformatf("%s: bucket floor valid %b, expected %b", what, sit_floor_valid[set], valid));
    end else if (valid && sit_floor_tag[set*TAG_W+:TAG_W] !== tag_of(seq)) begin
      fail($sformatf("%s: bucket floor tag %0d, expected store %0d", what, sit_floor_tag[set*TAG_W+:TAG_W], seq));
    end
  endtask

  // the word floor of a thread
  task automatic expect_word_floor(int thread, bit valid, logic [WORD_ADDR_W-1:0] word, int seq, string what);
    if (sit_word_valid[thread] !== valid) begin
      fail($sformatf("%s: word floor valid %b, expected %b", what, sit_word_valid[thread], valid));
    end else if (valid && (sit_word_bucket[thread*SIT_IDX_W+:SIT_IDX_W] !== SIT_IDX_W'(bucket_of(word)) ||
                           sit_word_ptag[thread*SIT_PTAG_W+:SIT_PTAG_W] !== ptag_of(word) ||
                           sit_word_tag[thread*TAG_W+:TAG_W] !== tag_of(seq))) begin
      fail($sformatf("%s: word floor bucket %0d tag %h/%0d, expected bucket %0d tag %h/%0d", what,
                     sit_word_bucket[thread*SIT_IDX_W+:SIT_IDX_W], sit_word_ptag[thread*SIT_PTAG_W+:SIT_PTAG_W],
                     sit_word_tag[thread*TAG_W+:TAG_W], bucket_of(word), ptag_of(word), tag_of(seq)));
    end
  endtask

  // the floor bit that pipe 0 reads for a word
  task automatic expect_read(int thread, logic [WORD_ADDR_W-1:0] word, bit floor, string what);
    read_word(thread, word);
    if (sq_sit_floor_c2[0] !== floor) fail($sformatf("%s: read floor bit %b, expected %b", what, sq_sit_floor_c2[0], floor));
  endtask

  // Another word of the same filter bucket with another partial tag (word
  // bits 7 and 14 share a filter bit and fold into partial-tag bits 2 and 9),
  // and another word with the same table bucket and partial tag (bits 5 and
  // 21 fold into one partial-tag bit, and their filter bits 5 and 0 into one
  // table bit).
  function automatic logic [WORD_ADDR_W-1:0] other_ptag_word(logic [WORD_ADDR_W-1:0] word);
    return word ^ (WORD_ADDR_W'(1) << 7) ^ (WORD_ADDR_W'(1) << 14);
  endfunction

  function automatic logic [WORD_ADDR_W-1:0] alias_word(logic [WORD_ADDR_W-1:0] word);
    return word ^ (WORD_ADDR_W'(1) << 5) ^ (WORD_ADDR_W'(1) << 21);
  endfunction

  task automatic check_word_pair(logic [WORD_ADDR_W-1:0] word, logic [WORD_ADDR_W-1:0] other, bit same_ptag,
                                 string what);
    if (bucket_of(other) != bucket_of(word) || other == word || (ptag_of(other) == ptag_of(word)) != same_ptag)
      fail($sformatf("%s: word %h against %h breaks its bucket and partial tag relation", what, other, word));
  endtask

  // words of distinct table buckets of thread 0, away from a list of sets
  function automatic logic [WORD_ADDR_W-1:0] fresh_word(int avoid[$]);
    logic [WORD_ADDR_W-1:0] word;
    do begin
      word = {$urandom(), $urandom()};
    end while (set_of(0, word) inside {avoid});
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // A word floor in another bucket, then late stores of this bucket
  // ---------------------------------------------------------------------------
  task automatic run_floor();
    logic [WORD_ADDR_W-1:0] word_a;
    logic [WORD_ADDR_W-1:0] word_b;
    logic [WORD_ADDR_W-1:0] word_c;
    int                     avoid[$];
    int                     seq[11];
    int                     passes;

    word_a = fresh_word(avoid);
    avoid.push_back(set_of(0, word_a));
    word_b = fresh_word(avoid);
    avoid.push_back(set_of(0, word_b));
    word_c = fresh_word(avoid);

    // program order: A A A C A B B B B B C
    alloc_store(0, word_a, seq[0]);
    alloc_store(0, word_a, seq[1]);
    alloc_store(0, word_a, seq[2]);
    alloc_store(0, word_c, seq[3]);
    alloc_store(0, word_a, seq[4]);
    for (int k = 5; k < 10; k++) alloc_store(0, word_b, seq[k]);
    alloc_store(0, word_c, seq[10]);

    resolve_store(0, seq[1]);
    resolve_store(0, seq[4]);
    expect_ways(0, word_a, '{seq[4], seq[1]}, "bucket A before the drop");

    // five stores of B in order: the oldest is evicted to the free word floor
    for (int k = 5; k < 10; k++) resolve_store(0, seq[k]);
    expect_ways(0, word_b, '{seq[9], seq[8], seq[7], seq[6]}, "bucket B full");
    expect_word_floor(0, 1'b1, word_b, seq[5], "store evicted from B");
    expect_bucket_floor(0, word_b, 1'b0, 0, "store evicted from B");

    // the late store of A enters between two ways
    resolve_store(0, seq[2]);
    expect_ways(0, word_a, '{seq[4], seq[2], seq[1]}, "late store between two ways");

    // older than every way of A and than B's word floor: the floor of
    // another bucket refuses nothing here, in A or in the empty bucket C
    passes = n_floor_pass;
    resolve_store(0, seq[0]);
    expect_ways(0, word_a, '{seq[4], seq[2], seq[1], seq[0]}, "store older than B's floor");
    resolve_store(0, seq[3]);
    expect_ways(0, word_c, '{seq[3]}, "empty bucket, store older than B's floor");
    resolve_store(0, seq[10]);
    expect_ways(0, word_c, '{seq[10], seq[3]}, "empty bucket, younger store");
    if (n_floor_pass != passes || n_refuse_floor != 0) fail("a floor of another bucket judged a store");
    read_word(0, word_a);

    // the drain passes the word floor and releases it
    for (int k = 0; k < 6; k++) drain_oldest(0);
    idle(1);
    expect_word_floor(0, 1'b0, word_b, 0, "after the drain passed the word floor");
    expect_ways(0, word_a, {}, "bucket A after its drains");
    while (live[0].size() > 0) drain_oldest(0);
    idle(3);
  endtask

  // ---------------------------------------------------------------------------
  // One word stored over and over, the word floor and the bucket floor
  // ---------------------------------------------------------------------------
  task automatic run_word();
    logic [WORD_ADDR_W-1:0] word_w;
    logic [WORD_ADDR_W-1:0] word_x;
    logic [WORD_ADDR_W-1:0] word_alias;
    logic [WORD_ADDR_W-1:0] word_z;
    logic [WORD_ADDR_W-1:0] word_v;
    int                     avoid[$];
    int                     seq_z0, seq_xo, seq_x0, seq_wo, seq_xp, seq_xr, seq_wq, seq_wn;
    int                     seq_w[8];
    int                     seq_v[5];
    int                     word_drops, bucket_drops, set_passed, passes, take_overs;

    word_w     = fresh_word(avoid);
    avoid.push_back(set_of(0, word_w));
    word_x     = other_ptag_word(word_w);
    word_alias = alias_word(word_w);
    word_z     = fresh_word(avoid);
    avoid.push_back(set_of(0, word_z));
    word_v     = fresh_word(avoid);
    check_word_pair(word_w, word_x, 1'b0, "word X");
    check_word_pair(word_w, word_alias, 1'b1, "alias of W");

    // program order: Z0 Xo X0 Wo Xp Xr W0..W7
    alloc_store(0, word_z, seq_z0);
    alloc_store(0, word_x, seq_xo);
    alloc_store(0, word_x, seq_x0);
    alloc_store(0, word_w, seq_wo);
    alloc_store(0, word_x, seq_xp);
    alloc_store(0, word_x, seq_xr);
    for (int k = 0; k < 8; k++) alloc_store(0, word_w, seq_w[k]);

    // W stored eight times: the word floor takes all four drops
    word_drops   = n_drop_word;
    bucket_drops = n_drop_bucket;
    for (int k = 0; k < 8; k++) begin
      resolve_store(0, seq_w[k]);
      if (k >= 4) expect_word_floor(0, 1'b1, word_w, seq_w[k-4], $sformatf("W%0d evicts W%0d", k, k - 4));
      expect_bucket_floor(0, word_w, 1'b0, 0, $sformatf("W%0d resolved", k));
    end
    expect_ways(0, word_w, '{seq_w[7], seq_w[6], seq_w[5], seq_w[4]}, "bucket of W full");
    if (n_drop_word != word_drops + 4 || n_drop_bucket != bucket_drops) fail("drops of W not all on the word floor");
    expect_read(0, word_x, 1'b0, "load of X beside W's word floor");
    expect_read(0, word_w, 1'b1, "load of W");
    expect_read(0, word_alias, 1'b1, "load of a word with W's bucket and partial tag");
    expect_read(1, word_w, 1'b0, "load of W by the other thread");

    // X0 refused by the full bucket while the word floor holds W: bucket floor
    resolve_store(0, seq_x0);
    expect_ways(0, word_w, '{seq_w[7], seq_w[6], seq_w[5], seq_w[4]}, "X0 refused");
    expect_bucket_floor(0, word_w, 1'b1, seq_x0, "X0 refused");
    expect_word_floor(0, 1'b1, word_w, seq_w[3], "X0 refused");
    expect_read(0, word_x, 1'b1, "load of X over the bucket floor");

    // W4..W7 flushed: the bucket empties, the floors stay
    flush_youngest(4);
    expect_ways(0, word_w, {}, "bucket of W after the flush");
    expect_bucket_floor(0, word_w, 1'b1, seq_x0, "after the flush");
    expect_word_floor(0, 1'b1, word_w, seq_w[3], "after the flush");

    // Xo below both floors is refused, Z0 below the word floor of another
    // bucket enters, Wn above both enters
    resolve_store(0, seq_xo);
    expect_ways(0, word_w, {}, "Xo below both floors");
    expect_bucket_floor(0, word_w, 1'b1, seq_x0, "Xo below both floors");
    resolve_store(0, seq_z0);
    expect_ways(0, word_z, '{seq_z0}, "Z0 below the word floor of another bucket");
    alloc_store(0, word_w, seq_wq);
    alloc_store(0, word_w, seq_wn);
    passes = n_floor_pass;
    resolve_store(0, seq_wn);
    expect_ways(0, word_w, '{seq_wn}, "Wn above both floors");
    if (n_floor_pass != passes + 1) fail("Wn not counted as a store past the floors");

    // the drain passes X0: the bucket floor goes, the word floor stays
    for (int k = 0; k < 3; k++) drain_oldest(0);
    idle(1);
    expect_bucket_floor(0, word_w, 1'b0, 0, "drain past X0");
    expect_word_floor(0, 1'b1, word_w, seq_w[3], "drain past X0");
    expect_read(0, word_x, 1'b0, "load of X after the bucket floor");

    // Wo below the word floor alone is refused and raises nothing, Wq above
    // it enters, Xp below it is refused to the bucket floor
    resolve_store(0, seq_wo);
    expect_ways(0, word_w, '{seq_wn}, "Wo below the word floor");
    expect_word_floor(0, 1'b1, word_w, seq_w[3], "Wo below the word floor");
    expect_bucket_floor(0, word_w, 1'b0, 0, "Wo below the word floor");
    resolve_store(0, seq_wq);
    expect_ways(0, word_w, '{seq_wn, seq_wq}, "Wq above the word floor");
    resolve_store(0, seq_xp);
    expect_ways(0, word_w, '{seq_wn, seq_wq}, "Xp below the word floor");
    expect_bucket_floor(0, word_w, 1'b1, seq_xp, "Xp below the word floor");
    expect_word_floor(0, 1'b1, word_w, seq_w[3], "Xp below the word floor");

    // Xr is dropped to the bucket floor in the cycle that the drain passes
    // Xp: the set wins over the release
    drain_oldest(0);
    set_passed = n_set_passed;
    d_resolve_thread = 0;
    d_resolve_seq    = seq_xr;
    step();
    drain_oldest(0);
    idle(2);
    if (n_set_passed != set_passed + 1) fail("Xr not dropped in the cycle of Xp's drain");
    expect_bucket_floor(0, word_w, 1'b1, seq_xr, "drop and release of the bucket floor in one cycle");
    drain_oldest(0);
    idle(1);
    expect_bucket_floor(0, word_w, 1'b0, 0, "drain past Xr");

    // V0 is evicted in the cycle that the drain passes W3: V takes over
    // the word floor, whose set wins over its release
    for (int k = 0; k < 5; k++) alloc_store(0, word_v, seq_v[k]);
    for (int k = 0; k < 4; k++) resolve_store(0, seq_v[k]);
    for (int k = 0; k < 3; k++) drain_oldest(0);
    take_overs = n_word_take_over;
    d_resolve_thread = 0;
    d_resolve_seq    = seq_v[4];
    step();
    drain_oldest(0);
    idle(2);
    if (n_word_take_over != take_overs + 1) fail("V0 did not take over the passed word floor");
    expect_word_floor(0, 1'b1, word_v, seq_v[0], "word floor taken over by V");
    expect_bucket_floor(0, word_v, 1'b0, 0, "word floor taken over by V");
    expect_read(0, word_w, 1'b0, "load of W after the take-over");
    expect_read(0, word_v, 1'b1, "load of V after the take-over");

    while (live[0].size() > 0) drain_oldest(0);
    idle(3);
    expect_word_floor(0, 1'b0, word_v, 0, "after every drain");
  endtask

  // ---------------------------------------------------------------------------
  // A bucket floor beside a word floor of another bucket, and a flushed drop
  // ---------------------------------------------------------------------------
  task automatic run_floors();
    logic [WORD_ADDR_W-1:0] word_u;
    logic [WORD_ADDR_W-1:0] word_v;
    logic [WORD_ADDR_W-1:0] word_y;
    int                     avoid[$];
    int                     seq_uo, seq_un, seq_again, seq_next;
    int                     seq_u[5];
    int                     seq_v[5];
    int                     seq_y[5];
    int                     refusals;

    word_u = fresh_word(avoid);
    avoid.push_back(set_of(0, word_u));
    word_v = fresh_word(avoid);
    avoid.push_back(set_of(0, word_v));
    word_y = fresh_word(avoid);
    check_word_pair(word_u, other_ptag_word(word_u), 1'b0, "other word of U");
    check_word_pair(word_v, other_ptag_word(word_v), 1'b0, "other word of V");

    // program order: Uo V0..V4 U0..U4
    alloc_store(0, word_u, seq_uo);
    for (int k = 0; k < 5; k++) alloc_store(0, word_v, seq_v[k]);
    for (int k = 0; k < 5; k++) alloc_store(0, word_u, seq_u[k]);

    // V0 to the word floor, then U0 to its bucket floor
    for (int k = 0; k < 5; k++) resolve_store(0, seq_v[k]);
    expect_word_floor(0, 1'b1, word_v, seq_v[0], "V0 evicted");
    for (int k = 0; k < 5; k++) resolve_store(0, seq_u[k]);
    expect_bucket_floor(0, word_u, 1'b1, seq_u[0], "U0 evicted beside V's word floor");
    expect_word_floor(0, 1'b1, word_v, seq_v[0], "U0 evicted beside V's word floor");

    // U1..U4 flushed; Uo below the bucket floor alone is refused, Un above
    // it enters
    flush_youngest(4);
    expect_ways(0, word_u, {}, "bucket of U after the flush");
    refusals = n_refuse_floor;
    resolve_store(0, seq_uo);
    expect_ways(0, word_u, {}, "Uo below the bucket floor");
    expect_bucket_floor(0, word_u, 1'b1, seq_u[0], "Uo below the bucket floor");
    if (n_refuse_floor != refusals + 1) fail("Uo not refused by the bucket floor");
    alloc_store(0, word_u, seq_un);
    resolve_store(0, seq_un);
    expect_ways(0, word_u, '{seq_un}, "Un above the bucket floor");
    expect_read(0, word_u, 1'b1, "load of U over its bucket floor");
    expect_read(0, other_ptag_word(word_u), 1'b1, "load of another word of U's bucket");
    expect_read(0, word_v, 1'b1, "load of V over the word floor");
    expect_read(0, other_ptag_word(word_v), 1'b0, "load of another word of V's bucket");

    // Y0 dropped to its bucket floor, then flushed with Y1..Y4: the floor
    // stays, and the store that takes Y0's tag is refused by it
    for (int k = 0; k < 5; k++) alloc_store(0, word_y, seq_y[k]);
    for (int k = 0; k < 5; k++) resolve_store(0, seq_y[k]);
    expect_bucket_floor(0, word_y, 1'b1, seq_y[0], "Y0 evicted");
    flush_youngest(5);
    expect_ways(0, word_y, {}, "bucket of Y after the flush");
    expect_bucket_floor(0, word_y, 1'b1, seq_y[0], "Y0 flushed");
    alloc_store(0, word_y, seq_again);
    if (seq_again != seq_y[0]) fail("the store after the flush does not take Y0's tag");
    alloc_store(0, word_y, seq_next);
    resolve_store(0, seq_again);
    expect_ways(0, word_y, {}, "store with Y0's tag");
    resolve_store(0, seq_next);
    expect_ways(0, word_y, '{seq_next}, "store above the flushed floor");

    while (live[0].size() > 0) drain_oldest(0);
    idle(3);
    expect_bucket_floor(0, word_y, 1'b0, 0, "after every drain");
    expect_bucket_floor(0, word_u, 1'b0, 0, "after every drain");
    expect_word_floor(0, 1'b0, word_v, 0, "after every drain");
  endtask

  // ---------------------------------------------------------------------------
  // A drained way, more than 128 stores elsewhere, then its entry and tag again
  // ---------------------------------------------------------------------------
  task automatic run_retag();
    logic [WORD_ADDR_W-1:0] word_a;
    logic [WORD_ADDR_W-1:0] others[$];
    int                     avoid[$];
    int                     seq_x;
    int                     seq_y;
    int                     entry;

    word_a = fresh_word(avoid);
    avoid.push_back(set_of(0, word_a));
    for (int k = 0; k < 6; k++) others.push_back(fresh_word(avoid));
    entry = 5;
    reserved[entry] = 1'b1;

    for (int round = 0; round < 2; round++) begin
      int stores;
      // X in bucket A, drained; bucket A is not written again
      alloc_store(0, word_a, seq_x, entry);
      resolve_store(0, seq_x);
      expect_ways(0, word_a, '{seq_x}, "store X in bucket A");
      drain_oldest(0);
      idle(1);
      expect_ways(0, word_a, {}, "bucket A after the drain of X");

      // stores of other buckets until X's tag comes round twice
      stores = 0;
      while (tail_seq[0] != seq_x + 2 * TAG_SPAN2) begin
        d_alloc        = (live[0].size() < 24);
        d_alloc_thread = 0;
        d_alloc_word   = others[$urandom_range(others.size() - 1)];
        d_alloc_mask   = random_mask();
        d_alloc_entry  = -1;
        if (d_alloc) stores++;
        for (int k = 0; k < live[0].size(); k++) begin
          if (live[0][k].resolved_at < 0) begin
            d_resolve_thread = 0;
            d_resolve_seq    = live[0][k].seq;
            break;
          end
        end
        d_drain        = live[0].size() > 0 && live[0][0].resolved_at >= 0 &&
                         live[0][0].resolved_at + 3 < cycle && $urandom_range(1);
        d_drain_thread = 0;
        step();
        if (sit_way_valid[set_of(0, word_a)*SIT_WAYS+:SIT_WAYS] != '0) fail("bucket A way came back");
      end
      if (stores <= TAG_SPAN2) fail($sformatf("only %0d stores between X and Y", stores));

      // Y: same entry, same tag; not a way before its own address write, and
      // a way of its own bucket after it
      alloc_store(0, (round == 0) ? others[0] : word_a, seq_y, entry);
      if (tag_of(seq_y) != tag_of(seq_x)) fail("Y does not carry X's tag");
      read_word(0, word_a);
      expect_ways(0, word_a, {}, "bucket A when X's entry and tag return");
      while (live[0][0].seq != seq_y) begin
        if (live[0][0].resolved_at < 0) resolve_store(0, live[0][0].seq);
        drain_oldest(0);
      end
      idle(3);
      expect_ways(0, word_a, {}, "bucket A before Y resolves");
      resolve_store(0, seq_y);
      if (round == 0) expect_ways(0, word_a, {}, "bucket A after Y resolves elsewhere");
      else expect_ways(0, word_a, '{seq_y}, "bucket A after Y resolves in it");
      drain_oldest(0);
      idle(2);
    end
    reserved[entry] = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Partial word tags: words of one table bucket, same and other partial tags
  // ---------------------------------------------------------------------------
  // Two word bits that fold into one filter bit leave the filter bucket as it
  // is, and two filter bits that fold into one table bit leave the table
  // bucket. Bits 5 and 21 fold into one partial-tag bit, bits 7 and 14 into
  // two, and bit 0 into none.
  task automatic setup_ptag_words();
    logic [WORD_ADDR_W-1:0] base;
    logic [WORD_ADDR_W-1:0] list[$];
    base = {$urandom(), $urandom()};
    list.push_back(base);
    list.push_back(alias_word(base));
    list.push_back(other_ptag_word(base));
    list.push_back(base ^ (WORD_ADDR_W'(1) << 5) ^ (WORD_ADDR_W'(1) << 0));
    for (int k = 1; k < list.size(); k++) begin
      if (set_of(0, list[k]) != set_of(0, base)) fail($sformatf("word %0d left the bucket", k));
    end
    if (ptag_of(list[1]) != ptag_of(base)) fail("word 1 does not share the partial tag");
    if (ptag_of(list[2]) == ptag_of(base) || ptag_of(list[3]) == ptag_of(base))
      fail("words 2 and 3 share the partial tag");
    for (int t = 0; t < NAS_THREADS; t++) words[t] = list;
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================
  task automatic configure();
    directed     = 1'b0;
    run_cycles   = 20000;
    thread_mask  = 1;
    alloc_pct    = 40;
    resolve_pct  = 60;
    in_order     = 1'b1;
    drain_pct    = 30;
    flush_pct    = 0;
    word_count   = 6;
    shared_words = 0;
    same_words   = 1'b0;
    entry_window = SQ_ENTRIES;
    strict       = 1'b1;
    case (test_name)
      // order with addresses resolving out of program order
      "order": begin
        in_order     = 1'b0;
        strict       = 1'b0;
        alloc_pct    = 50;
        resolve_pct  = 50;
        drain_pct    = 30;
        word_count   = 12;
        shared_words = 4;
      end
      // four ways of one bucket filled and evicted, in and out of order
      "evict": begin
        in_order     = 1'b0;
        strict       = 1'b0;
        drain_pct    = 20;
        alloc_pct    = 60;
        resolve_pct  = 70;
        word_count   = 4;
        shared_words = 4;
      end
      // drains release the ways, in order
      "drain": begin
        drain_pct    = 45;
        shared_words = 3;
      end
      // flushes of the youngest stores, also in the cycle of an update
      "flush": begin
        flush_pct    = 6;
        in_order     = 1'b0;
        strict       = 1'b0;
        word_count   = 3;
        shared_words = 2;
      end
      // few entries, so each is reused soon after its drain or flush
      "reuse": begin
        entry_window = 6;
        alloc_pct    = 70;
        drain_pct    = 60;
        flush_pct    = 3;
        word_count   = 2;
        strict       = 1'b0;
      end
      // long run past many wraps of the store tags
      "wrap": begin
        run_cycles   = 60000;
        alloc_pct    = 60;
        resolve_pct  = 90;
        drain_pct    = 70;
        word_count   = 4;
        shared_words = 2;
      end
      // both threads on the same words, each in its own table
      "threads": begin
        thread_mask  = 3;
        same_words   = 1'b1;
        word_count   = 3;
        shared_words = 3;
      end
      // one bucket, an address write every cycle
      "b2b": begin
        resolve_pct  = 100;
        alloc_pct    = 80;
        drain_pct    = 60;
        word_count   = 1;
      end
      // four words of one bucket, two partial tags among them
      "ptag": begin
        run_cycles   = 10000;
        in_order     = 1'b0;
        strict       = 1'b0;
        alloc_pct    = 50;
        drain_pct    = 25;
        word_count   = 0;
      end
      "random": begin
        thread_mask  = 3;
        in_order     = 1'b0;
        strict       = 1'b0;
        flush_pct    = 3;
        word_count   = 4;
        shared_words = 2;
        entry_window = 20;
      end
      "floor", "word", "floors", "retag": begin
        directed     = 1'b1;
        strict       = 1'b0;
        drain_pct    = 0;
        word_count   = 1;
      end
      default: begin
        $display("ERROR: unknown test %s", test_name);
        $display("TEST FAILED %s", test_name);
        $finish;
      end
    endcase
  endtask

  // counts a scenario needs, so a test that misses its case fails
  task automatic need(string what, int count, int least);
    if (count < least) fail($sformatf("scenario: %s %0d, needs %0d", what, count, least));
  endtask

  task automatic judge_scenario();
    case (test_name)
      "order", "evict", "random": begin
        for (int pos = 0; pos < SIT_WAYS; pos++) need($sformatf("inserts at way %0d", pos), n_insert[pos], 4);
        need("evictions", n_evict, 20);
        need("refusals by order", n_refuse_order, 2);
        if (test_name == "random") begin
          need("entries past the floor", n_floor_pass, 5);
          need("refusals by the floor", n_refuse_floor, 5);
          need("reads with the floor set", n_read_floors, 5);
          need("drops to the word floor", n_drop_word, 20);
          need("drops to a bucket floor", n_drop_bucket, 20);
          need("word floor take-overs", n_word_take_over, 5);
          need("floors set as passed", n_set_passed, 5);
          need("reads set by the word floor alone", n_read_word, 20);
          need("reads of another word of the word floor's bucket", n_read_word_other, 20);
        end
      end
      "flush": need("stores flushed in the update stage", n_flush_update, 5);
      "reuse": need("entries reused", n_reuse, 50);
      "wrap": need("tag wraps", n_wrap, 10);
      "b2b": begin
        need("updates of one bucket in a row", n_b2b, 1000);
        need("evictions", n_evict, 100);
        need("drops to the word floor", n_drop_word, 100);
        if (n_drop_bucket != 0) fail($sformatf("%0d drops of the only word went to the bucket floor", n_drop_bucket));
      end
      "ptag": begin
        need("buckets seen with two partial tags", n_ptag_mixed, 100);
        need("evictions", n_evict, 20);
      end
      "drain": need("drains", n_free, 1000);
      "threads": need("buckets found full", n_full_seen, 20);
      default: ;
    endcase
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    configure();

    for (int e = 0; e < SQ_ENTRIES; e++) begin
      last_release[e] = -100;
      busy[e]         = 1'b0;
      held[e]         = 1'b0;
      reserved[e]     = 1'b0;
    end
    for (int pos = 0; pos < SIT_WAYS; pos++) n_insert[pos] = 0;
    for (int t = 0; t < NAS_THREADS; t++) begin
      logic [SIT_IDX_W-1:0] shared_bucket;
      tail_seq[t]   = 0;
      head_seq[t]   = 0;
      shared_bucket = SIT_IDX_W'($urandom());
      for (int k = 0; k < word_count; k++) begin
        logic [WORD_ADDR_W-1:0] word;
        if (same_words && t > 0) begin
          word = words[0][k];
        end else begin
          word = (t == 0) ? WORD_ADDR_W'(64'h1000 + 64'd37 * k) : {$urandom(), $urandom()};
          if (k < shared_words) word = word_in_bucket({$urandom(), $urandom()}, shared_bucket);
        end
        words[t].push_back(word);
      end
    end
    if (test_name == "ptag") setup_ptag_words();

    d_alloc       = 1'b0;
    d_resolve_seq = -1;
    d_drain       = 1'b0;
    d_read        = 1'b0;
    d_flush_count = 0;
    model_reset();

    rst_n                 = 1'b0;
    disp_thread           = '0;
    alloc_sq_wr_d0        = '0;
    alloc_store_tag_d0    = '0;
    alloc_flush_f1        = 1'b0;
    alloc_flush_thread_f1 = '0;
    alloc_sq_head_tag     = '0;
    sq_flush_kill         = '0;
    upd_valid_a2          = 1'b0;
    upd_thread_a2         = '0;
    upd_idx_a2            = '0;
    upd_tag_a2            = '0;
    upd_bucket_a2         = '0;
    upd_mask_a2           = '0;
    upd_ptag_a2           = '0;
    free_valid            = 1'b0;
    free_thread           = '0;
    free_idx              = '0;
    free_bucket           = '0;
    ldp_filt_rd_c1        = '0;
    ldp_filt_thread_c1    = '0;
    ldp_filt_addr_c1      = '0;
    repeat (RESET_LEN) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;

    case (test_name)
      "floor": run_floor();
      "word": run_word();
      "floors": run_floors();
      "retag": run_retag();
      default: repeat (run_cycles) step();
    endcase
    step();
    judge_scenario();

    $display("stores %0d, address writes %0d (out of order %0d, same bucket in a row %0d), drains %0d",
             n_alloc, n_update, n_out_of_order, n_b2b, n_free);
    $display("flushes %0d removing %0d stores (store in the update stage %0d), entries reused %0d, tag wraps %0d",
             n_flush, n_kill, n_flush_update, n_reuse, n_wrap);
    $display("inserts at ways 0 to 3: %0d %0d %0d %0d, evictions %0d, refusals by order %0d, by the floor %0d",
             n_insert[0], n_insert[1], n_insert[2], n_insert[3], n_evict, n_refuse_order, n_refuse_floor);
    $display("entries past the floor %0d, floors dropped %0d, buckets found full %0d, buckets with two partial tags %0d",
             n_floor_pass, n_floor_drop, n_full_seen, n_ptag_mixed);
    $display("reads %0d with %0d valid ways, %0d with the floor set", n_reads, n_read_hits, n_read_floors);
    $display("drops to the word floor %0d, to a bucket floor %0d, word floor take-overs %0d, floors set as passed %0d",
             n_drop_word, n_drop_bucket, n_word_take_over, n_set_passed);
    $display("reads set by the word floor alone %0d, reads of another word of the word floor's bucket %0d",
             n_read_word, n_read_word_other);
    if (errors == 0 && n_update > 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s", test_name);
    $finish;
  end

endmodule
