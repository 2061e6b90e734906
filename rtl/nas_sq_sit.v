// =============================================================================
// nas_sq_sit.v : store index table, youngest stores per word hash
// =============================================================================

module nas_sq_sit (
    clk,
    rst_n,
    disp_thread,
    alloc_sq_wr_d0,
    alloc_store_tag_d0,
    alloc_flush_f1,
    alloc_flush_thread_f1,
    alloc_sq_head_tag,
    sq_flush_kill,
    upd_valid_a2,
    upd_thread_a2,
    upd_idx_a2,
    upd_tag_a2,
    upd_bucket_a2,
    upd_mask_a2,
    upd_ptag_a2,
    free_valid,
    free_thread,
    free_idx,
    free_bucket,
    ldp_filt_rd_c1,
    ldp_filt_thread_c1,
    ldp_filt_addr_c1,
    sq_sit_valid_c2,
    sq_sit_idx_c2,
    sq_sit_tag_c2,
    sq_sit_mask_c2,
    sq_sit_ptag_c2,
    sq_sit_floor_c2,
    sit_way_valid,
    sit_way_idx,
    sit_way_tag,
    sit_way_mask,
    sit_way_ptag,
    sit_upd_valid,
    sit_upd_idx,
    sit_floor_valid,
    sit_floor_tag,
    sit_word_valid,
    sit_word_bucket,
    sit_word_ptag,
    sit_word_tag
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ---------------------------------------------------------------------------
  // Table geometry
  // ---------------------------------------------------------------------------
  localparam SETS      = NAS_THREADS * SIT_BUCKETS;
  localparam SET_W     = TID_W + SIT_IDX_W;
  localparam SLOTS     = SETS * SIT_WAYS;
  localparam WAY_CNT_W = $clog2(SIT_WAYS + 1);
  localparam KILL_BITS = 64;
  localparam KILL_W    = 7;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                                    clk;
  input  wire                                    rst_n;

  // allocation, for the store tail of each thread
  input  wire [DISP_SLOTS*TID_W-1:0]             disp_thread;
  input  wire [DISP_SLOTS-1:0]                   alloc_sq_wr_d0;
  input  wire [DISP_SLOTS*TAG_W-1:0]             alloc_store_tag_d0;

  // flush and drain position
  input  wire                                    alloc_flush_f1;
  input  wire [TID_W-1:0]                        alloc_flush_thread_f1;
  input  wire [NAS_THREADS*TAG_W-1:0]            alloc_sq_head_tag;
  input  wire [SQ_ENTRIES-1:0]                   sq_flush_kill;

  // address write of a plain store
  input  wire                                    upd_valid_a2;
  input  wire [TID_W-1:0]                        upd_thread_a2;
  input  wire [SQ_IDX_W-1:0]                     upd_idx_a2;
  input  wire [TAG_W-1:0]                        upd_tag_a2;
  input  wire [FILTER_IDX_W-1:0]                 upd_bucket_a2;
  input  wire [MASK_W-1:0]                       upd_mask_a2;
  input  wire [SIT_PTAG_W-1:0]                   upd_ptag_a2;

  // drain ack of a plain store
  input  wire                                    free_valid;
  input  wire [TID_W-1:0]                        free_thread;
  input  wire [SQ_IDX_W-1:0]                     free_idx;
  input  wire [FILTER_IDX_W-1:0]                 free_bucket;

  // load pipe reads
  input  wire [LD_PIPES-1:0]                     ldp_filt_rd_c1;
  input  wire [LD_PIPES*TID_W-1:0]               ldp_filt_thread_c1;
  input  wire [LD_PIPES*WORD_ADDR_W-1:0]         ldp_filt_addr_c1;
  output wire [LD_PIPES*SIT_WAYS-1:0]            sq_sit_valid_c2;
  output wire [LD_PIPES*SIT_WAYS*SQ_IDX_W-1:0]   sq_sit_idx_c2;
  output wire [LD_PIPES*SIT_WAYS*TAG_W-1:0]      sq_sit_tag_c2;
  output wire [LD_PIPES*SIT_WAYS*MASK_W-1:0]     sq_sit_mask_c2;
  output wire [LD_PIPES*SIT_WAYS*SIT_PTAG_W-1:0] sq_sit_ptag_c2;
  output wire [LD_PIPES-1:0]                     sq_sit_floor_c2;

  // table state for the bound checkers
  output wire [SLOTS-1:0]                        sit_way_valid;
  output wire [SLOTS*SQ_IDX_W-1:0]               sit_way_idx;
  output wire [SLOTS*TAG_W-1:0]                  sit_way_tag;
  output wire [SLOTS*MASK_W-1:0]                 sit_way_mask;
  output wire [SLOTS*SIT_PTAG_W-1:0]             sit_way_ptag;
  output wire                                    sit_upd_valid;
  output wire [SQ_IDX_W-1:0]                     sit_upd_idx;
  output wire [SETS-1:0]                         sit_floor_valid;
  output wire [SETS*TAG_W-1:0]                   sit_floor_tag;
  output wire [NAS_THREADS-1:0]                  sit_word_valid;
  output wire [NAS_THREADS*SIT_IDX_W-1:0]        sit_word_bucket;
  output wire [NAS_THREADS*SIT_PTAG_W-1:0]       sit_word_ptag;
  output wire [NAS_THREADS*TAG_W-1:0]            sit_word_tag;

  `include "nas_age_fn.vh"
  `include "nas_sit_fn.vh"

  // The table folds the filter's bucket once more, so stores of one word
  // share a filter bucket and a table bucket.
  function automatic [SIT_IDX_W-1:0] sit_fold;
    input [FILTER_IDX_W-1:0] filter_bucket;
    integer bit_pos;
    begin
      sit_fold = {SIT_IDX_W{1'b0}};
      for (bit_pos = 0; bit_pos < FILTER_IDX_W; bit_pos = bit_pos + 1) begin
        sit_fold[bit_pos%SIT_IDX_W] = sit_fold[bit_pos%SIT_IDX_W] ^ filter_bucket[bit_pos];
      end
    end
  endfunction

  // ===========================================================================
  // Way storage
  // ===========================================================================
  // Slot (set * SIT_WAYS + way), set = {thread, bucket}.
  reg  [SLOTS-1:0]                   way_valid_q;
  reg  [SLOTS*SQ_IDX_W-1:0]          way_idx_q;
  reg  [SLOTS*TAG_W-1:0]             way_tag_q;
  reg  [SLOTS*MASK_W-1:0]            way_mask_q;
  reg  [SLOTS*SIT_PTAG_W-1:0]        way_ptag_q;

  // ===========================================================================
  // Store tail of each thread
  // ===========================================================================
  // A way whose tag is not older than the tail names a store that a flush
  // removed. The tail follows the allocator: the tag after the youngest
  // store taken, less the stores a flush removes in f1.
  reg  [NAS_THREADS*TAG_W-1:0]       tail_q;
  wire [KILL_W-1:0]                  kill_count;

  nas_alloc_count #(
      .LEVELS(KILL_W - 1)
  ) u_kill_count (
      .bits ({{(KILL_BITS - SQ_ENTRIES) {1'b0}}, sq_flush_kill}),
      .count(kill_count)
  );

  genvar thread;
  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_tail
      localparam [TID_W-1:0] THREAD_ID = thread;

      wire take0 = alloc_sq_wr_d0[0] && (disp_thread[0*TID_W+:TID_W] == THREAD_ID);
      wire take1 = alloc_sq_wr_d0[1] && (disp_thread[1*TID_W+:TID_W] == THREAD_ID);
      wire flush_here = alloc_flush_f1 && (alloc_flush_thread_f1 == THREAD_ID);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tail_q[thread*TAG_W+:TAG_W] <= {TAG_W{1'b0}};
        end else if (flush_here) begin
          tail_q[thread*TAG_W+:TAG_W] <= tail_q[thread*TAG_W+:TAG_W] - kill_count;
        end else if (take1) begin
          tail_q[thread*TAG_W+:TAG_W] <= alloc_store_tag_d0[1*TAG_W+:TAG_W] +
              {{(TAG_W - 1) {1'b0}}, 1'b1};
        end else if (take0) begin
          tail_q[thread*TAG_W+:TAG_W] <= alloc_store_tag_d0[0*TAG_W+:TAG_W] +
              {{(TAG_W - 1) {1'b0}}, 1'b1};
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Drain release
  // ===========================================================================
  wire [SIT_IDX_W-1:0]               free_set_bucket = sit_fold(free_bucket);

  // ===========================================================================
  // Update register
  // ===========================================================================
  // The address write is registered, and the next cycle reads the bucket's
  // ways, orders the store against them and writes the bucket back, so two
  // updates of one bucket in a row need no bypass.
  reg                                upd_valid_q;
  reg  [TID_W-1:0]                   upd_thread_q;
  reg  [SQ_IDX_W-1:0]                upd_idx_q;
  reg  [TAG_W-1:0]                   upd_tag_q;
  reg  [SIT_IDX_W-1:0]               upd_bucket_q;
  reg  [MASK_W-1:0]                  upd_mask_q;
  reg  [SIT_PTAG_W-1:0]              upd_ptag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_q  <= 1'b0;
      upd_thread_q <= {TID_W{1'b0}};
      upd_idx_q    <= {SQ_IDX_W{1'b0}};
      upd_tag_q    <= {TAG_W{1'b0}};
      upd_bucket_q <= {SIT_IDX_W{1'b0}};
      upd_mask_q   <= {MASK_W{1'b0}};
      upd_ptag_q   <= {SIT_PTAG_W{1'b0}};
    end else begin
      upd_valid_q <= upd_valid_a2;
      if (upd_valid_a2) begin
        upd_thread_q <= upd_thread_a2;
        upd_idx_q    <= upd_idx_a2;
        upd_tag_q    <= upd_tag_a2;
        upd_bucket_q <= sit_fold(upd_bucket_a2);
        upd_mask_q   <= upd_mask_a2;
        upd_ptag_q   <= upd_ptag_a2;
      end
    end
  end

  // ===========================================================================
  // Bucket read of the update
  // ===========================================================================
  wire [SET_W-1:0]                   upd_set = {upd_thread_q, upd_bucket_q};
  wire [TAG_W-1:0]                   upd_tail = tail_q[upd_thread_q*TAG_W+:TAG_W];
  wire                               upd_free_here = free_valid && (free_thread == upd_thread_q) &&
                                                     (free_set_bucket == upd_bucket_q);
  reg  [SIT_WAYS-1:0]                read_valid;
  reg  [SIT_WAYS*SQ_IDX_W-1:0]       read_idx;
  reg  [SIT_WAYS*TAG_W-1:0]          read_tag;
  reg  [SIT_WAYS*MASK_W-1:0]         read_mask;
  reg  [SIT_WAYS*SIT_PTAG_W-1:0]     read_ptag;

  // A way released in this cycle reads as empty.
  always @(*) begin : p_upd_read
    integer way;
    integer slot;
    for (way = 0; way < SIT_WAYS; way = way + 1) begin
      slot = upd_set * SIT_WAYS + way;
      read_idx[way*SQ_IDX_W+:SQ_IDX_W]       = way_idx_q[slot*SQ_IDX_W+:SQ_IDX_W];
      read_tag[way*TAG_W+:TAG_W]             = way_tag_q[slot*TAG_W+:TAG_W];
      read_mask[way*MASK_W+:MASK_W]          = way_mask_q[slot*MASK_W+:MASK_W];
      read_ptag[way*SIT_PTAG_W+:SIT_PTAG_W]  = way_ptag_q[slot*SIT_PTAG_W+:SIT_PTAG_W];
      read_valid[way] = way_valid_q[slot] &&
          !(upd_free_here && (read_idx[way*SQ_IDX_W+:SQ_IDX_W] == free_idx)) &&
          tag_older(read_tag[way*TAG_W+:TAG_W], upd_tail);
    end
  end

  // ===========================================================================
  // Order the store against the bucket
  // ===========================================================================
  // Valid ways are in age order, the lower way younger, but not packed: a
  // flush clears the youngest ways and leaves free ways below valid ones. The
  // update writes its bucket back packed, with the store at its age position
  // and the valid ways moved down past the free ones.
  //
  // A store younger than some valid way always enters, and a full bucket
  // then evicts its oldest way. A store older than every valid way is
  // refused by a full bucket, and enters a free way only when it is younger
  // than the bucket's floors, the youngest stores of the bucket evicted or
  // refused while undrained. Every resolved store of a bucket outside its
  // ways is then older than every way, also after a flush or drain has
  // emptied ways.
  //
  // A dropped store goes to the word floor of its thread when that floor is
  // free or holds its bucket and partial tag, and to its bucket's floor
  // otherwise. A word stored over and over in one bucket so keeps the bucket
  // floor clear for the loads of other words.
  reg  [SETS-1:0]                    floor_valid_q;
  reg  [SETS*TAG_W-1:0]              floor_tag_q;
  reg  [NAS_THREADS-1:0]             word_valid_q;
  reg  [NAS_THREADS*SIT_IDX_W-1:0]   word_bucket_q;
  reg  [NAS_THREADS*SIT_PTAG_W-1:0]  word_ptag_q;
  reg  [NAS_THREADS*TAG_W-1:0]       word_tag_q;
  wire [NAS_THREADS-1:0]             word_passed;

  wire                               upd_word_valid  = word_valid_q[upd_thread_q];
  wire [TAG_W-1:0]                   upd_word_tag    = word_tag_q[upd_thread_q*TAG_W+:TAG_W];
  wire                               upd_word_here   = upd_word_valid &&
                                                       (word_bucket_q[upd_thread_q*SIT_IDX_W+:SIT_IDX_W] ==
                                                        upd_bucket_q);
  wire                               upd_bucket_floor = floor_valid_q[upd_set];
  wire [TAG_W-1:0]                   upd_bucket_tag   = floor_tag_q[upd_set*TAG_W+:TAG_W];

  reg  [SIT_WAYS-1:0]                way_older;
  reg  [SIT_WAYS*WAY_CNT_W-1:0]      way_rank;
  reg  [WAY_CNT_W-1:0]               store_pos;

  // age compares and positions
  always @(*) begin : p_order
    integer way;
    reg [WAY_CNT_W-1:0] count;
    count     = {WAY_CNT_W{1'b0}};
    store_pos = {WAY_CNT_W{1'b0}};
    for (way = 0; way < SIT_WAYS; way = way + 1) begin
      way_older[way] = read_valid[way] && tag_older(read_tag[way*TAG_W+:TAG_W], upd_tag_q);
      way_rank[way*WAY_CNT_W+:WAY_CNT_W] = count;
      count = count + {{(WAY_CNT_W - 1) {1'b0}}, read_valid[way]};
      store_pos = store_pos + {{(WAY_CNT_W - 1) {1'b0}}, read_valid[way] && !way_older[way]};
    end
  end

  // outcome of the update
  wire                               any_older    = |way_older;
  wire                               bucket_full  = &read_valid;
  wire                               floor_ok     = (!upd_bucket_floor ||
                                                     tag_older(upd_bucket_tag, upd_tag_q)) &&
                                                    (!upd_word_here ||
                                                     tag_older(upd_word_tag, upd_tag_q));
  wire                               store_enter  = any_older || (!bucket_full && floor_ok);
  wire                               evict        = any_older && bucket_full;
  wire                               refuse_order = !any_older && bucket_full;
  wire                               refuse_floor = !any_older && !bucket_full && !floor_ok;

  // way contents after the update
  reg  [SIT_WAYS-1:0]                new_valid;
  reg  [SIT_WAYS*SQ_IDX_W-1:0]       new_idx;
  reg  [SIT_WAYS*TAG_W-1:0]          new_tag;
  reg  [SIT_WAYS*MASK_W-1:0]         new_mask;
  reg  [SIT_WAYS*SIT_PTAG_W-1:0]     new_ptag;

  // A way moves to its rank among the valid ways, one further when the store
  // enters ahead of it. Only the ways at or above one position below can land
  // on a position.
  always @(*) begin : p_place
    integer             position;
    integer             way;
    reg                 take;
    reg [WAY_CNT_W-1:0] dest;
    for (position = 0; position < SIT_WAYS; position = position + 1) begin
      take = store_enter && (store_pos == position[WAY_CNT_W-1:0]);
      new_valid[position] = take;
      new_idx[position*SQ_IDX_W+:SQ_IDX_W]      = {SQ_IDX_W{take}} & upd_idx_q;
      new_tag[position*TAG_W+:TAG_W]            = {TAG_W{take}} & upd_tag_q;
      new_mask[position*MASK_W+:MASK_W]         = {MASK_W{take}} & upd_mask_q;
      new_ptag[position*SIT_PTAG_W+:SIT_PTAG_W] = {SIT_PTAG_W{take}} & upd_ptag_q;
      for (way = 0; way < SIT_WAYS; way = way + 1) begin
        if (way + 1 >= position) begin
          dest = way_rank[way*WAY_CNT_W+:WAY_CNT_W] +
              {{(WAY_CNT_W - 1) {1'b0}}, store_enter && way_older[way]};
          take = read_valid[way] && (dest == position[WAY_CNT_W-1:0]);
          new_valid[position] = new_valid[position] || take;
          new_idx[position*SQ_IDX_W+:SQ_IDX_W] = new_idx[position*SQ_IDX_W+:SQ_IDX_W] |
              ({SQ_IDX_W{take}} & read_idx[way*SQ_IDX_W+:SQ_IDX_W]);
          new_tag[position*TAG_W+:TAG_W] = new_tag[position*TAG_W+:TAG_W] |
              ({TAG_W{take}} & read_tag[way*TAG_W+:TAG_W]);
          new_mask[position*MASK_W+:MASK_W] = new_mask[position*MASK_W+:MASK_W] |
              ({MASK_W{take}} & read_mask[way*MASK_W+:MASK_W]);
          new_ptag[position*SIT_PTAG_W+:SIT_PTAG_W] = new_ptag[position*SIT_PTAG_W+:SIT_PTAG_W] |
              ({SIT_PTAG_W{take}} & read_ptag[way*SIT_PTAG_W+:SIT_PTAG_W]);
        end
      end
    end
  end

  // the store that leaves the ways or never enters them
  wire                               floor_set  = upd_valid_q && (evict || refuse_order || refuse_floor);
  wire [TAG_W-1:0]                   floor_cand = evict ? read_tag[(SIT_WAYS-1)*TAG_W+:TAG_W] : upd_tag_q;
  wire [SIT_PTAG_W-1:0]              floor_ptag = evict ? read_ptag[(SIT_WAYS-1)*SIT_PTAG_W+:SIT_PTAG_W] :
                                                          upd_ptag_q;

  // the word floor takes the store when free, passed or of the same word
  wire                               word_same  = upd_word_here &&
                                                  (word_ptag_q[upd_thread_q*SIT_PTAG_W+:SIT_PTAG_W] ==
                                                   floor_ptag);
  wire                               word_take  = !upd_word_valid || word_passed[upd_thread_q] || word_same;

  // ===========================================================================
  // Way registers
  // ===========================================================================
  // A way is released when its store is acked by the drain or when a flush
  // has rolled the tail back over it. The update writes its bucket whole.
  genvar bucket;
  genvar way;
  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_way_thread
      localparam [TID_W-1:0] THREAD_ID = thread;

      for (bucket = 0; bucket < SIT_BUCKETS; bucket = bucket + 1) begin : g_bucket
        localparam [SIT_IDX_W-1:0] BUCKET_ID = bucket;
        localparam integer         SET       = thread * SIT_BUCKETS + bucket;

        wire write_here = upd_valid_q && (upd_thread_q == THREAD_ID) && (upd_bucket_q == BUCKET_ID);
        wire free_here  = free_valid && (free_thread == THREAD_ID) && (free_set_bucket == BUCKET_ID);

        for (way = 0; way < SIT_WAYS; way = way + 1) begin : g_way
          localparam integer SLOT = SET * SIT_WAYS + way;

          wire [TAG_W-1:0] tag_here = way_tag_q[SLOT*TAG_W+:TAG_W];
          wire             freed    = free_here && (way_idx_q[SLOT*SQ_IDX_W+:SQ_IDX_W] == free_idx);
          wire             flushed  = !tag_older(tag_here, tail_q[thread*TAG_W+:TAG_W]);

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              way_valid_q[SLOT] <= 1'b0;
            end else if (write_here) begin
              way_valid_q[SLOT] <= new_valid[way];
            end else if (freed || flushed) begin
              way_valid_q[SLOT] <= 1'b0;
            end
          end

          always @(posedge clk) begin
            if (write_here) begin
              way_idx_q[SLOT*SQ_IDX_W+:SQ_IDX_W]      <= new_idx[way*SQ_IDX_W+:SQ_IDX_W];
              way_tag_q[SLOT*TAG_W+:TAG_W]            <= new_tag[way*TAG_W+:TAG_W];
              way_mask_q[SLOT*MASK_W+:MASK_W]         <= new_mask[way*MASK_W+:MASK_W];
              way_ptag_q[SLOT*SIT_PTAG_W+:SIT_PTAG_W] <= new_ptag[way*SIT_PTAG_W+:SIT_PTAG_W];
            end
          end
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Floors
  // ===========================================================================
  // A floor is dropped once the drain has passed it, so its tag never wraps
  // against live stores. A flushed store keeps its floor until the store that
  // takes its place has drained.
  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_floor
      localparam [TID_W-1:0] THREAD_ID = thread;

      wire [TAG_W-1:0] head_tag = alloc_sq_head_tag[thread*TAG_W+:TAG_W];
      wire             drop     = floor_set && (upd_thread_q == THREAD_ID);

      // word floor
      wire [TAG_W-1:0] word_here  = word_tag_q[thread*TAG_W+:TAG_W];
      wire             word_fresh = !word_valid_q[thread] || word_passed[thread];
      wire             word_raise = word_fresh || tag_older(word_here, floor_cand);

      assign word_passed[thread] = tag_older(word_here, head_tag);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          word_valid_q[thread]                      <= 1'b0;
          word_bucket_q[thread*SIT_IDX_W+:SIT_IDX_W] <= {SIT_IDX_W{1'b0}};
          word_ptag_q[thread*SIT_PTAG_W+:SIT_PTAG_W] <= {SIT_PTAG_W{1'b0}};
          word_tag_q[thread*TAG_W+:TAG_W]           <= {TAG_W{1'b0}};
        end else if (drop && word_take) begin
          word_valid_q[thread] <= 1'b1;
          if (word_fresh) begin
            word_bucket_q[thread*SIT_IDX_W+:SIT_IDX_W] <= upd_bucket_q;
            word_ptag_q[thread*SIT_PTAG_W+:SIT_PTAG_W] <= floor_ptag;
          end
          if (word_raise) begin
            word_tag_q[thread*TAG_W+:TAG_W] <= floor_cand;
          end
        end else if (word_passed[thread]) begin
          word_valid_q[thread] <= 1'b0;
        end
      end

      // bucket floors
      for (bucket = 0; bucket < SIT_BUCKETS; bucket = bucket + 1) begin : g_bucket_floor
        localparam [SIT_IDX_W-1:0] BUCKET_ID = bucket;
        localparam integer         SET       = thread * SIT_BUCKETS + bucket;

        wire             set_here   = drop && !word_take && (upd_bucket_q == BUCKET_ID);
        wire [TAG_W-1:0] floor_here = floor_tag_q[SET*TAG_W+:TAG_W];
        wire             raise      = !floor_valid_q[SET] || tag_older(floor_here, floor_cand);
        wire             passed     = tag_older(floor_here, head_tag);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            floor_valid_q[SET]            <= 1'b0;
            floor_tag_q[SET*TAG_W+:TAG_W] <= {TAG_W{1'b0}};
          end else if (set_here) begin
            floor_valid_q[SET] <= 1'b1;
            if (raise) begin
              floor_tag_q[SET*TAG_W+:TAG_W] <= floor_cand;
            end
          end else if (passed) begin
            floor_valid_q[SET] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Read ports
  // ===========================================================================
  // Read in c1 beside the filter. The registers hold while the pipe reads
  // nothing, so a walking load keeps its ways for the second compare. The
  // floors are taken in the same cycle as the ways, so a load judges ways and
  // floors of one table state. The floor bit is set by the bucket's floor,
  // or by the thread's word floor when it holds the load's word.
  genvar pipe;
  generate
    for (pipe = 0; pipe < LD_PIPES; pipe = pipe + 1) begin : g_read
      wire [FILTER_IDX_W-1:0]        filter_bucket_c1;
      wire [SIT_IDX_W-1:0]           bucket_c1;
      wire [TID_W-1:0]               thread_c1;
      wire [SET_W-1:0]               set_c1;
      wire                           word_hit_c1;
      reg  [SIT_WAYS-1:0]            valid_c2_q;
      reg                            floor_c2_q;
      reg  [SIT_WAYS*SQ_IDX_W-1:0]   idx_c2_q;
      reg  [SIT_WAYS*TAG_W-1:0]      tag_c2_q;
      reg  [SIT_WAYS*MASK_W-1:0]     mask_c2_q;
      reg  [SIT_WAYS*SIT_PTAG_W-1:0] ptag_c2_q;

      nas_sq_hash u_hash (
          .word_addr(ldp_filt_addr_c1[pipe*WORD_ADDR_W+:WORD_ADDR_W]),
          .bucket   (filter_bucket_c1)
      );

      assign thread_c1   = ldp_filt_thread_c1[pipe*TID_W+:TID_W];
      assign bucket_c1   = sit_fold(filter_bucket_c1);
      assign set_c1      = {thread_c1, bucket_c1};
      assign word_hit_c1 = word_valid_q[thread_c1] &&
                           (word_bucket_q[thread_c1*SIT_IDX_W+:SIT_IDX_W] == bucket_c1) &&
                           (word_ptag_q[thread_c1*SIT_PTAG_W+:SIT_PTAG_W] ==
                            sit_ptag(ldp_filt_addr_c1[pipe*WORD_ADDR_W+:WORD_ADDR_W]));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_c2_q <= {SIT_WAYS{1'b0}};
          floor_c2_q <= 1'b0;
        end else if (ldp_filt_rd_c1[pipe]) begin
          valid_c2_q <= way_valid_q[set_c1*SIT_WAYS+:SIT_WAYS];
          floor_c2_q <= floor_valid_q[set_c1] || word_hit_c1;
        end
      end

      always @(posedge clk) begin
        if (ldp_filt_rd_c1[pipe]) begin
          idx_c2_q  <= way_idx_q[set_c1*SIT_WAYS*SQ_IDX_W+:SIT_WAYS*SQ_IDX_W];
          tag_c2_q  <= way_tag_q[set_c1*SIT_WAYS*TAG_W+:SIT_WAYS*TAG_W];
          mask_c2_q <= way_mask_q[set_c1*SIT_WAYS*MASK_W+:SIT_WAYS*MASK_W];
          ptag_c2_q <= way_ptag_q[set_c1*SIT_WAYS*SIT_PTAG_W+:SIT_WAYS*SIT_PTAG_W];
        end
      end

      assign sq_sit_valid_c2[pipe*SIT_WAYS+:SIT_WAYS]                      = valid_c2_q;
      assign sq_sit_idx_c2[pipe*SIT_WAYS*SQ_IDX_W+:SIT_WAYS*SQ_IDX_W]      = idx_c2_q;
      assign sq_sit_tag_c2[pipe*SIT_WAYS*TAG_W+:SIT_WAYS*TAG_W]            = tag_c2_q;
      assign sq_sit_mask_c2[pipe*SIT_WAYS*MASK_W+:SIT_WAYS*MASK_W]         = mask_c2_q;
      assign sq_sit_ptag_c2[pipe*SIT_WAYS*SIT_PTAG_W+:SIT_WAYS*SIT_PTAG_W] = ptag_c2_q;
      assign sq_sit_floor_c2[pipe]                                         = floor_c2_q;
    end
  endgenerate

  // ===========================================================================
  // Checker view
  // ===========================================================================
  assign sit_way_valid = way_valid_q;
  assign sit_way_idx   = way_idx_q;
  assign sit_way_tag   = way_tag_q;
  assign sit_way_mask  = way_mask_q;
  assign sit_way_ptag  = way_ptag_q;
  assign sit_upd_valid = upd_valid_q;
  assign sit_upd_idx   = upd_idx_q;

  assign sit_floor_valid = floor_valid_q;
  assign sit_floor_tag   = floor_tag_q;
  assign sit_word_valid  = word_valid_q;
  assign sit_word_bucket = word_bucket_q;
  assign sit_word_ptag   = word_ptag_q;
  assign sit_word_tag    = word_tag_q;

endmodule
