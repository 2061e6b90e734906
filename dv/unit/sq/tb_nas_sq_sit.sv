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

  // ===========================================================================
  // Clock, reset and DUT nets
  // ===========================================================================
  logic                                 clk;
  logic                                 rst_n;

  logic [DISP_SLOTS*TID_W-1:0]          disp_thread;
  logic [DISP_SLOTS-1:0]                alloc_sq_wr_d0;
  logic [DISP_SLOTS*TAG_W-1:0]          alloc_store_tag_d0;
  logic                                 alloc_flush_f1;
  logic [TID_W-1:0]                     alloc_flush_thread_f1;
  logic [NAS_THREADS*TAG_W-1:0]         alloc_sq_head_tag;
  logic [SQ_ENTRIES-1:0]                sq_flush_kill;
  logic                                 upd_valid_a2;
  logic [TID_W-1:0]                     upd_thread_a2;
  logic [SQ_IDX_W-1:0]                  upd_idx_a2;
  logic [TAG_W-1:0]                     upd_tag_a2;
  logic [FILTER_IDX_W-1:0]              upd_bucket_a2;
  logic [MASK_W-1:0]                    upd_mask_a2;
  logic [SIT_PTAG_W-1:0]                upd_ptag_a2;
  logic                                 free_valid;
  logic [TID_W-1:0]                     free_thread;
  logic [SQ_IDX_W-1:0]                  free_idx;
  logic [FILTER_IDX_W-1:0]              free_bucket;
  logic [LD_PIPES-1:0]                  ldp_filt_rd_c1;
  logic [LD_PIPES*TID_W-1:0]            ldp_filt_thread_c1;
  logic [LD_PIPES*WORD_ADDR_W-1:0]      ldp_filt_addr_c1;

  wire  [LD_PIPES*SIT_WAYS-1:0]         sq_sit_valid_c2;
  wire  [LD_PIPES*SIT_WAYS*SQ_IDX_W-1:0] sq_sit_idx_c2;
  wire  [LD_PIPES*SIT_WAYS*TAG_W-1:0]   sq_sit_tag_c2;
  wire  [LD_PIPES*SIT_WAYS*MASK_W-1:0]  sq_sit_mask_c2;
  wire  [LD_PIPES*SIT_WAYS*SIT_PTAG_W-1:0] sq_sit_ptag_c2;
  wire  [SLOTS-1:0]                     sit_way_valid;
  wire  [SLOTS*SQ_IDX_W-1:0]            sit_way_idx;
  wire  [SLOTS*TAG_W-1:0]               sit_way_tag;
  wire                                  sit_upd_valid;
  wire  [SQ_IDX_W-1:0]                  sit_upd_idx;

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
      .sit_way_valid        (sit_way_valid),
      .sit_way_idx          (sit_way_idx),
      .sit_way_tag          (sit_way_tag),
      .sit_upd_valid        (sit_upd_valid),
      .sit_upd_idx          (sit_upd_idx)
  );

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  // ===========================================================================
  // Scenario knobs
  // ===========================================================================
  string  test_name;
  int     seed;
  int     run_cycles;
  int     thread_mask;      // threads that dispatch
  int     alloc_pct;        // chance of a store per slot and cycle
  int     resolve_pct;      // chance of an address write per cycle
  bit     in_order;         // addresses resolve in program order
  int     drain_pct;        // chance of a drain ack per cycle
  int     flush_pct;        // chance of a flush per cycle
  int     word_count;       // distinct words per thread
  bit     same_words;       // both threads use the same words
  int     entry_window;     // entries the allocator picks from, lowest first
  bit     strict;           // the ways are exactly the two youngest stores

  // ===========================================================================
  // Reference model
  // ===========================================================================
  typedef struct {
    int                     seq;
    int                     idx;
    logic [WORD_ADDR_W-1:0] word;
    logic [MASK_W-1:0]      mask;
    int                     resolved_at;   // cycle of the address write, -1 before
  } store_t;

  typedef struct {
    int          thread;
    int          idx;
    logic [TAG_W-1:0] tag;
    int          cycle;
  } killed_t;

  store_t                 live      [NAS_THREADS][$];
  int                     tail_seq  [NAS_THREADS];
  int                     head_seq  [NAS_THREADS];
  bit                     busy      [SQ_ENTRIES];
  bit                     held      [SQ_ENTRIES];
  killed_t                killed    [$];
  logic [WORD_ADDR_W-1:0] words     [NAS_THREADS][$];
  int                     cycle;
  int                     last_release[SQ_ENTRIES];
  int                     errors;
  bit                     flushed_once;

  // read port expectations, one cycle later
  bit                     read_due  [LD_PIPES];
  logic [SIT_WAYS-1:0]    read_valid[LD_PIPES];
  logic [SIT_WAYS*SQ_IDX_W-1:0] read_idx[LD_PIPES];
  logic [SIT_WAYS*TAG_W-1:0] read_tag[LD_PIPES];

  // coverage
  int n_alloc, n_update, n_free, n_flush, n_kill, n_b2b, n_flush_update, n_reuse;
  int n_evict_seen, n_wrap, n_reads, n_read_hits, n_two_ways, n_out_of_order;

  function automatic logic [TAG_W-1:0] tag_of(int seq);
    return TAG_W'(seq);
  endfunction

  function automatic bit tag_older(logic [TAG_W-1:0] tag_a, logic [TAG_W-1:0] tag_b);
    logic [TAG_W-1:0] diff;
    diff = tag_a - tag_b;
    return diff[TAG_W-1];
  endfunction

  // filter hash of a word, then the table's fold
  function automatic logic [FILTER_IDX_W-1:0] filter_hash(logic [WORD_ADDR_W-1:0] word);
    logic [FILTER_IDX_W-1:0] bucket;
    bucket = '0;
    for (int bit_pos = 0; bit_pos < WORD_ADDR_W; bit_pos++) begin
      bucket[bit_pos % FILTER_IDX_W] ^= word[bit_pos];
    end
    return bucket;
  endfunction

  function automatic int set_of(int thread, logic [WORD_ADDR_W-1:0] word);
    logic [FILTER_IDX_W-1:0] bucket;
    bucket = filter_hash(word);
    return thread * SIT_BUCKETS +
           int'(bucket[SIT_IDX_W-1:0] ^ SIT_IDX_W'(bucket[FILTER_IDX_W-1]));
  endfunction

  task automatic fail(string what);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, what);
    if (errors > 10) begin
      $display("TEST FAILED %s", test_name);
      $finish;
    end
  endtask

  // ===========================================================================
  // Checks against the table
  // ===========================================================================
  // A store is in the table two cycles after its address write. A way may
  // still name a store that a flush removed in the cycle before.
  function automatic bit in_table(store_t st);
    return (st.resolved_at >= 0) && (cycle >= st.resolved_at + 2);
  endfunction

  task automatic check_table();
    bit check_set[SETS];
    for (int set = 0; set < SETS; set++) begin
      check_set[set] = sit_way_valid[set*SIT_WAYS] || sit_way_valid[set*SIT_WAYS+1];
    end
    for (int t = 0; t < NAS_THREADS; t++) begin
      for (int k = 0; k < words[t].size(); k++) check_set[set_of(t, words[t][k])] = 1'b1;
    end
    for (int set = 0; set < SETS; set++) begin
      int                thread;
      int                eligible[$];
      bit                named   [SIT_WAYS];
      logic [TAG_W-1:0]  way_tags[SIT_WAYS];
      if (!check_set[set]) continue;
      thread = set / SIT_BUCKETS;
      for (int w = 0; w < SIT_WAYS; w++) begin
        named[w]    = 1'b0;
        way_tags[w] = sit_way_tag[(set*SIT_WAYS+w)*TAG_W+:TAG_W];
      end

      // every valid way names a store of this thread and bucket
      for (int w = 0; w < SIT_WAYS; w++) begin
        int slot;
        bit found;
        slot  = set * SIT_WAYS + w;
        found = 1'b0;
        if (!sit_way_valid[slot]) continue;
        for (int k = 0; k < live[thread].size(); k++) begin
          if (live[thread][k].idx == sit_way_idx[slot*SQ_IDX_W+:SQ_IDX_W] &&
              tag_of(live[thread][k].seq) == way_tags[w]) begin
            found = 1'b1;
            named[w] = 1'b1;
            if (!in_table(live[thread][k])) fail($sformatf("set %0d way %0d names a store before its update", set, w));
            if (set_of(thread, live[thread][k].word) != set) fail($sformatf("set %0d way %0d names a store of another bucket", set, w));
            if (dut.way_mask_q[slot*MASK_W+:MASK_W] != live[thread][k].mask) fail($sformatf("set %0d way %0d mask", set, w));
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

      if (sit_way_valid[set*SIT_WAYS] && sit_way_valid[set*SIT_WAYS+1]) begin
        n_two_ways++;
        if (!tag_older(way_tags[1], way_tags[0])) fail($sformatf("set %0d ways out of order", set));
      end

      // every store outside the ways is older than both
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
      end

      // with stores resolving in order and no flush, the ways are the two
      // youngest stores of the bucket
      if (strict && !flushed_once) begin
        int n;
        n = eligible.size();
        if (n >= 1) begin
          store_t youngest;
          youngest = live[thread][eligible[n-1]];
          if (!sit_way_valid[set*SIT_WAYS] || way_tags[0] != tag_of(youngest.seq))
            fail($sformatf("set %0d: way 0 is not the youngest store", set));
        end
        if (n >= 2) begin
          store_t second;
          second = live[thread][eligible[n-2]];
          if (!sit_way_valid[set*SIT_WAYS+1] || way_tags[1] != tag_of(second.seq))
            fail($sformatf("set %0d: way 1 is not the second youngest store", set));
        end
        if (n < 2 && sit_way_valid[set*SIT_WAYS+1]) fail($sformatf("set %0d: way 1 valid beside %0d stores", set, n));
        if (n < 1 && sit_way_valid[set*SIT_WAYS]) fail($sformatf("set %0d: way 0 valid with no store", set));
      end
    end
  endtask

  // the read port returns the ways of the set read one cycle before
  task automatic check_reads();
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      if (!read_due[pipe]) continue;
      read_due[pipe] = 1'b0;
      if (sq_sit_valid_c2[pipe*SIT_WAYS+:SIT_WAYS] != read_valid[pipe]) begin
        fail($sformatf("pipe %0d read valid %b, expected %b", pipe,
                       sq_sit_valid_c2[pipe*SIT_WAYS+:SIT_WAYS], read_valid[pipe]));
        continue;
      end
      for (int w = 0; w < SIT_WAYS; w++) begin
        if (!read_valid[pipe][w]) continue;
        n_read_hits++;
        if (sq_sit_idx_c2[(pipe*SIT_WAYS+w)*SQ_IDX_W+:SQ_IDX_W] != read_idx[pipe][w*SQ_IDX_W+:SQ_IDX_W] ||
            sq_sit_tag_c2[(pipe*SIT_WAYS+w)*TAG_W+:TAG_W] != read_tag[pipe][w*TAG_W+:TAG_W])
          fail($sformatf("pipe %0d read way %0d", pipe, w));
      end
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  function automatic int pick_entry();
    int choices[$];
    for (int e = 0; e < SQ_ENTRIES; e++) begin
      if (!busy[e] && !held[e] && (choices.size() < entry_window)) choices.push_back(e);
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

  logic [WORD_ADDR_W-1:0] last_upd_word;
  int                     last_upd_thread;
  bit                     last_upd_valid;

  task automatic drive_cycle();
    int  flush_thread;
    bit  flush_now;
    int  drain_thread;
    int  upd_thread;
    int  upd_k;
    int  slot;

    alloc_sq_wr_d0 = '0;
    alloc_flush_f1 = 1'b0;
    sq_flush_kill  = '0;
    upd_valid_a2   = 1'b0;
    free_valid     = 1'b0;
    ldp_filt_rd_c1 = '0;
    for (int e = 0; e < SQ_ENTRIES; e++) held[e] = 1'b0;

    // flush: the youngest stores of one thread, never one that resolves or
    // drains in this cycle
    flush_now    = 1'b0;
    flush_thread = $urandom_range(NAS_THREADS - 1);
    if ((thread_mask >> flush_thread) & 1 && ($urandom_range(99) < flush_pct) &&
        live[flush_thread].size() > 0) begin
      int count;
      int room;
      room  = live[flush_thread].size();
      count = $urandom_range(room < 6 ? room : 6, 1);
      flush_now             = 1'b1;
      alloc_flush_f1        = 1'b1;
      alloc_flush_thread_f1 = TID_W'(flush_thread);
      n_flush++;
      flushed_once = 1'b1;
      for (int k = 0; k < count; k++) begin
        store_t st;
        killed_t kill;
        st = live[flush_thread].pop_back();
        sq_flush_kill[st.idx] = 1'b1;
        last_release[st.idx] = cycle;
        busy[st.idx] = 1'b0;
        held[st.idx] = 1'b1;
        kill.thread = flush_thread;
        kill.idx    = st.idx;
        kill.tag    = tag_of(st.seq);
        kill.cycle  = cycle;
        killed.push_back(kill);
        if (sit_upd_valid && sit_upd_idx == SQ_IDX_W'(st.idx)) n_flush_update++;
        tail_seq[flush_thread]--;
        n_kill++;
      end
    end

    // drain ack of the oldest resolved store of a thread
    drain_thread = $urandom_range(NAS_THREADS - 1);
    if ((thread_mask >> drain_thread) & 1 && ($urandom_range(99) < drain_pct) &&
        live[drain_thread].size() > 0 && live[drain_thread][0].resolved_at >= 0 &&
        live[drain_thread][0].resolved_at + 3 < cycle) begin
      store_t st;
      st = live[drain_thread].pop_front();
      free_valid  = 1'b1;
      free_thread = TID_W'(drain_thread);
      free_idx    = SQ_IDX_W'(st.idx);
      free_bucket = filter_hash(st.word);
      last_release[st.idx] = cycle;
      busy[st.idx] = 1'b0;
      held[st.idx] = 1'b1;
      head_seq[drain_thread]++;
      n_free++;
    end

    // address write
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
    if (upd_k >= 0) begin
      store_t st;
      st = live[upd_thread][upd_k];
      live[upd_thread][upd_k].resolved_at = cycle;
      upd_valid_a2  = 1'b1;
      upd_thread_a2 = TID_W'(upd_thread);
      upd_idx_a2    = SQ_IDX_W'(st.idx);
      upd_tag_a2    = tag_of(st.seq);
      upd_bucket_a2 = filter_hash(st.word);
      upd_mask_a2   = st.mask;
      upd_ptag_a2   = '0;
      if (last_upd_valid && last_upd_thread == upd_thread &&
          set_of(upd_thread, last_upd_word) == set_of(upd_thread, st.word)) n_b2b++;
      n_update++;
    end
    last_upd_valid  = (upd_k >= 0);
    last_upd_thread = upd_thread;
    if (upd_k >= 0) last_upd_word = live[upd_thread][upd_k].word;

    // allocation, never for a thread flushed in this cycle
    slot = 0;
    for (int t = 0; t < NAS_THREADS && slot < DISP_SLOTS; t++) begin
      while (slot < DISP_SLOTS && ((thread_mask >> t) & 1) && !(flush_now && flush_thread == t) &&
             ($urandom_range(99) < alloc_pct) && live[t].size() < MAX_LIVE && live_total() < SQ_ENTRIES) begin
        store_t st;
        int     entry;
        int     offset;
        entry = pick_entry();
        if (entry < 0) break;
        st.seq         = tail_seq[t];
        st.idx         = entry;
        st.word        = words[t][$urandom_range(words[t].size() - 1)];
        st.resolved_at = -1;
        case ($urandom_range(3))
          0: st.mask = 8'hff;
          1: begin offset = $urandom_range(1) * 4; st.mask = 8'h0f << offset; end
          2: begin offset = $urandom_range(3) * 2; st.mask = 8'h03 << offset; end
          default: begin offset = $urandom_range(7); st.mask = 8'h01 << offset; end
        endcase
        if (tail_seq[t] >= 128 && tag_of(tail_seq[t]) == '0) n_wrap++;
        if (cycle - last_release[entry] <= 4) n_reuse++;
        live[t].push_back(st);
        busy[entry] = 1'b1;
        tail_seq[t]++;
        alloc_sq_wr_d0[slot]                   = 1'b1;
        disp_thread[slot*TID_W+:TID_W]         = TID_W'(t);
        alloc_store_tag_d0[slot*TAG_W+:TAG_W]  = tag_of(st.seq);
        n_alloc++;
        slot++;
      end
    end

    // reads of both pipes
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      int                     thread;
      int                     set;
      logic [WORD_ADDR_W-1:0] word;
      if ($urandom_range(99) >= 60) continue;
      thread = $urandom_range(NAS_THREADS - 1);
      word   = ($urandom_range(3) == 0) ? {$urandom(), $urandom()} : words[thread][$urandom_range(words[thread].size() - 1)];
      set    = set_of(thread, word);
      ldp_filt_rd_c1[pipe]                               = 1'b1;
      ldp_filt_thread_c1[pipe*TID_W+:TID_W]              = TID_W'(thread);
      ldp_filt_addr_c1[pipe*WORD_ADDR_W+:WORD_ADDR_W]    = word;
      read_due[pipe]   = 1'b1;
      read_valid[pipe] = sit_way_valid[set*SIT_WAYS+:SIT_WAYS];
      read_idx[pipe]   = sit_way_idx[set*SIT_WAYS*SQ_IDX_W+:SIT_WAYS*SQ_IDX_W];
      read_tag[pipe]   = sit_way_tag[set*SIT_WAYS*TAG_W+:SIT_WAYS*TAG_W];
      n_reads++;
    end

    for (int t = 0; t < NAS_THREADS; t++) begin
      alloc_sq_head_tag[t*TAG_W+:TAG_W] = tag_of(head_seq[t]);
    end
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================
  task automatic configure();
    run_cycles   = 20000;
    thread_mask  = 1;
    alloc_pct    = 40;
    resolve_pct  = 60;
    in_order     = 1'b1;
    drain_pct    = 30;
    flush_pct    = 0;
    word_count   = 6;
    same_words   = 1'b0;
    entry_window = SQ_ENTRIES;
    strict       = 1'b1;
    case (test_name)
      // two-way order with addresses resolving out of program order
      "order": begin
        in_order    = 1'b0;
        strict      = 1'b0;
        drain_pct   = 15;
        word_count  = 3;
      end
      // drains release the ways, in order
      "drain": begin
        drain_pct   = 45;
      end
      // flushes of the youngest stores, also in the cycle of an update
      "flush": begin
        flush_pct   = 6;
        in_order    = 1'b0;
        strict      = 1'b0;
        word_count  = 3;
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
        run_cycles  = 60000;
        alloc_pct   = 60;
        resolve_pct = 90;
        drain_pct   = 70;
        word_count  = 4;
      end
      // both threads on the same words, each in its own table
      "threads": begin
        thread_mask = 3;
        same_words  = 1'b1;
        word_count  = 3;
      end
      // one bucket, an address write every cycle
      "b2b": begin
        resolve_pct = 100;
        alloc_pct   = 80;
        drain_pct   = 60;
        word_count  = 1;
      end
      "random": begin
        thread_mask  = 3;
        in_order     = 1'b0;
        strict       = 1'b0;
        flush_pct    = 3;
        word_count   = 4;
        entry_window = 20;
      end
      default: begin
        $display("ERROR: unknown test %s", test_name);
        $display("TEST FAILED %s", test_name);
        $finish;
      end
    endcase
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    configure();

    for (int e = 0; e < SQ_ENTRIES; e++) last_release[e] = -100;
    for (int t = 0; t < NAS_THREADS; t++) begin
      tail_seq[t] = 0;
      head_seq[t] = 0;
      for (int k = 0; k < word_count; k++) begin
        logic [WORD_ADDR_W-1:0] word;
        word = (same_words || t == 0) ? WORD_ADDR_W'(64'h1000 + 64'd37 * k) : {$urandom(), $urandom()};
        words[t].push_back(word);
      end
    end

    rst_n              = 1'b0;
    disp_thread        = '0;
    alloc_sq_wr_d0     = '0;
    alloc_store_tag_d0 = '0;
    alloc_flush_f1     = 1'b0;
    alloc_flush_thread_f1 = '0;
    alloc_sq_head_tag  = '0;
    sq_flush_kill      = '0;
    upd_valid_a2       = 1'b0;
    upd_thread_a2      = '0;
    upd_idx_a2         = '0;
    upd_tag_a2         = '0;
    upd_bucket_a2      = '0;
    upd_mask_a2        = '0;
    upd_ptag_a2        = '0;
    free_valid         = 1'b0;
    free_thread        = '0;
    free_idx           = '0;
    free_bucket        = '0;
    ldp_filt_rd_c1     = '0;
    ldp_filt_thread_c1 = '0;
    ldp_filt_addr_c1   = '0;
    repeat (RESET_LEN) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < run_cycles; cycle++) begin
      @(negedge clk);
      check_reads();
      check_table();
      while (killed.size() > 0 && killed[0].cycle + 1 < cycle) void'(killed.pop_front());
      drive_cycle();
    end

    $display("stores %0d, address writes %0d (out of order %0d, same bucket in a row %0d), drains %0d",
             n_alloc, n_update, n_out_of_order, n_b2b, n_free);
    $display("flushes %0d removing %0d stores (store in the update stage %0d), entries reused %0d, tag wraps %0d",
             n_flush, n_kill, n_flush_update, n_reuse, n_wrap);
    $display("reads %0d with %0d valid ways, buckets seen with both ways %0d", n_reads, n_read_hits, n_two_ways);
    if (errors == 0 && n_update > 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s", test_name);
    $finish;
  end

endmodule
