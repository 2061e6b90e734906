// =============================================================================
// tb_nas_alloc.sv : self-checking unit test of nas_alloc
// =============================================================================

module tb_nas_alloc;

`include "nas_params.vh"
`include "nas_defs.vh"

  // Loop bounds held in variables, so the simulator keeps the loops rolled
  int n_lq = LQ_ENTRIES;
  int n_sq = SQ_ENTRIES;

  localparam ROB_LIMIT    = 120;
  localparam RANDOM_END   = 40000;
  localparam ROUND_CYCLES = 1600;
  localparam ROUNDS       = 4;
  localparam CYCLES       = RANDOM_END + ROUNDS * ROUND_CYCLES;
  localparam LQ_MAX       = LQ_MIN + LQ_POOL;
  localparam SQ_MAX       = SQ_MIN + SQ_POOL;
  localparam LQ_HALF      = LQ_MIN + LQ_POOL / 2;
  localparam SQ_HALF      = SQ_MIN + SQ_POOL / 2;
  localparam LQ_COUNTED   = LQ_MIN - 1;
  localparam SQ_COUNTED   = SQ_MIN - 1;
  localparam LOW_HOLD     = 4;
  localparam LOW_END      = 1400;
  localparam NEVER        = -1000000;

  // The contention window is written out here and not taken from the RTL
  // parameter, so a wrong parameter fails the test.
  localparam CONTEND_WINDOW = 128;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                               clk;
  logic                               rst_n;
  logic [DISP_SLOTS-1:0]              disp_valid;
  logic [DISP_SLOTS*TID_W-1:0]        disp_thread;
  logic [DISP_SLOTS*KIND_W-1:0]       disp_kind;
  wire  [NAS_THREADS-1:0]             disp_ready;
  wire  [NAS_THREADS*ROOM_W-1:0]      disp_lq_room;
  wire  [NAS_THREADS*ROOM_W-1:0]      disp_sq_room;
  wire  [DISP_SLOTS-1:0]              disp_resp_valid;
  wire  [DISP_SLOTS*LQ_IDX_W-1:0]     disp_resp_lq_idx;
  wire  [DISP_SLOTS*SQ_IDX_W-1:0]     disp_resp_sq_idx;
  logic [DISP_SLOTS-1:0]              cmt_valid;
  logic [DISP_SLOTS*TID_W-1:0]        cmt_thread;
  logic [DISP_SLOTS*ROB_TAG_W-1:0]    cmt_rob_tag;
  logic                               flush_valid;
  logic [TID_W-1:0]                   flush_thread;
  logic [ROB_TAG_W-1:0]               flush_rob_tag;
  logic [LQ_ENTRIES*ROB_TAG_W-1:0]    lq_rob_tag;
  logic [LQ_ENTRIES-1:0]              lq_flush_kill;
  logic [SQ_ENTRIES*ROB_TAG_W-1:0]    sq_rob_tag;
  logic [SQ_ENTRIES-1:0]              sq_flush_kill;
  logic                               sq_free;
  logic [TID_W-1:0]                   sq_free_thread;
  logic [SQ_IDX_W-1:0]                sq_free_idx;
  logic                               pred_hold_req;
  logic [NAS_THREADS-1:0]             pred_train_pending;
  logic [NAS_THREADS-1:0]             sq_flush_busy;
  logic [NAS_THREADS-1:0]             amo_disp_ready;
  wire  [DISP_SLOTS-1:0]              alloc_accept_d0;
  wire  [DISP_SLOTS-1:0]              alloc_lq_wr_d0;
  wire  [DISP_SLOTS*LQ_IDX_W-1:0]     alloc_lq_idx_d0;
  wire  [DISP_SLOTS*TAG_W-1:0]        alloc_load_tag_d0;
  wire  [DISP_SLOTS-1:0]              alloc_sq_wr_d0;
  wire  [DISP_SLOTS*SQ_IDX_W-1:0]     alloc_sq_idx_d0;
  wire  [DISP_SLOTS*TAG_W-1:0]        alloc_store_tag_d0;
  wire  [DISP_SLOTS*DIST_W-1:0]       alloc_store_count_d0;
  wire  [DISP_SLOTS-1:0]              alloc_lq_commit;
  wire  [DISP_SLOTS*LQ_IDX_W-1:0]     alloc_lq_commit_idx;
  wire                                alloc_sq_commit;
  wire  [SQ_IDX_W-1:0]                alloc_sq_commit_idx;
  wire  [NAS_THREADS*TAG_W-1:0]       alloc_sq_head_tag;
  wire                                alloc_flush_f1;
  wire  [TID_W-1:0]                   alloc_flush_thread_f1;
  wire  [ROB_TAG_W-1:0]               alloc_flush_rob_tag_f1;
  wire                                alloc_hold_ack;

  nas_alloc u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .disp_valid            (disp_valid),
      .disp_thread           (disp_thread),
      .disp_kind             (disp_kind),
      .disp_ready            (disp_ready),
      .disp_lq_room          (disp_lq_room),
      .disp_sq_room          (disp_sq_room),
      .disp_resp_valid       (disp_resp_valid),
      .disp_resp_lq_idx      (disp_resp_lq_idx),
      .disp_resp_sq_idx      (disp_resp_sq_idx),
      .cmt_valid             (cmt_valid),
      .cmt_thread            (cmt_thread),
      .cmt_rob_tag           (cmt_rob_tag),
      .flush_valid           (flush_valid),
      .flush_thread          (flush_thread),
      .flush_rob_tag         (flush_rob_tag),
      .lq_rob_tag            (lq_rob_tag),
      .lq_flush_kill         (lq_flush_kill),
      .sq_rob_tag            (sq_rob_tag),
      .sq_flush_kill         (sq_flush_kill),
      .sq_free               (sq_free),
      .sq_free_thread        (sq_free_thread),
      .sq_free_idx           (sq_free_idx),
      .pred_hold_req         (pred_hold_req),
      .pred_train_pending    (pred_train_pending),
      .sq_flush_busy         (sq_flush_busy),
      .amo_disp_ready        (amo_disp_ready),
      .alloc_accept_d0       (alloc_accept_d0),
      .alloc_lq_wr_d0        (alloc_lq_wr_d0),
      .alloc_lq_idx_d0       (alloc_lq_idx_d0),
      .alloc_load_tag_d0     (alloc_load_tag_d0),
      .alloc_sq_wr_d0        (alloc_sq_wr_d0),
      .alloc_sq_idx_d0       (alloc_sq_idx_d0),
      .alloc_store_tag_d0    (alloc_store_tag_d0),
      .alloc_store_count_d0  (alloc_store_count_d0),
      .alloc_lq_commit       (alloc_lq_commit),
      .alloc_lq_commit_idx   (alloc_lq_commit_idx),
      .alloc_sq_commit       (alloc_sq_commit),
      .alloc_sq_commit_idx   (alloc_sq_commit_idx),
      .alloc_sq_head_tag     (alloc_sq_head_tag),
      .alloc_flush_f1        (alloc_flush_f1),
      .alloc_flush_thread_f1 (alloc_flush_thread_f1),
      .alloc_flush_rob_tag_f1(alloc_flush_rob_tag_f1),
      .alloc_hold_ack        (alloc_hold_ack)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Reference state
  // ===========================================================================
  typedef struct {
    int kind;
    int rob;
    int lq;
    int sq;
    int born;
  } op_t;

  typedef struct {
    int idx;
    int tag;
  } store_t;

  op_t    rob_list   [NAS_THREADS][$];
  store_t sq_list    [NAS_THREADS][$];
  int     next_rob   [NAS_THREADS];
  int     load_tail  [NAS_THREADS];
  int     store_tail [NAS_THREADS];
  int     parity     [NAS_THREADS];
  bit     lq_busy    [LQ_ENTRIES];
  int     lq_thr     [LQ_ENTRIES];
  int     lq_rob     [LQ_ENTRIES];
  bit     sq_busy    [SQ_ENTRIES];
  int     sq_thr     [SQ_ENTRIES];
  int     sq_rob     [SQ_ENTRIES];
  bit     sq_cmt     [SQ_ENTRIES];
  bit     ready_pred [NAS_THREADS];
  int     room_pred  [2][NAS_THREADS];
  int     room_turn  [2];
  int     last_take  [2][NAS_THREADS];
  int     last_low   [2][NAS_THREADS];
  int     room_base  [2][NAS_THREADS];
  int     edge_last  [2];
  int     busy_left  [NAS_THREADS];
  bit     hold_prev;
  bit     flush_prev;
  int     flush_prev_thread;
  int     flush_prev_tag;
  bit     resp_valid_exp [DISP_SLOTS];
  int     resp_lq_exp    [DISP_SLOTS];
  int     resp_sq_exp    [DISP_SLOTS];

  int     cycle;
  int     errors;
  int     phase;
  int     stat_loads;
  int     stat_stores;
  int     stat_lq_commits;
  int     stat_sq_commits;
  int     stat_drains;
  int     stat_flushes;
  int     stat_lq_kills;
  int     stat_sq_kills;
  int     stat_parity [2];
  int     stat_pool_max [NAS_THREADS];
  int     stat_both_last [2];
  int     stat_odd_split [2];
  int     stat_capped [2];
  int     stat_cap_room [2];
  int     stat_lapse [2];
  int     stat_edge [2];
  int     stat_low_takes [2];
  int     stat_low_free [2];
  int     stat_train;
  int     stat_busy;
  int     stat_rounds;
  bit     in_reset;
  bit     skip_wait;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  function automatic int lq_count(input int t);
    int n = 0;
    for (int e = 0; e < n_lq; e++) if (lq_busy[e] && lq_thr[e] == t) n++;
    return n;
  endfunction

  function automatic int sq_count(input int t);
    int n = 0;
    for (int e = 0; e < n_sq; e++) if (sq_busy[e] && sq_thr[e] == t) n++;
    return n;
  endfunction

  // an LR takes an LQ entry, an SC or AMO an SQ entry, a FENCE none
  function automatic bit takes_lq(input int kind);
    return kind == KIND_LOAD || kind == KIND_LR;
  endfunction

  function automatic bit takes_sq(input int kind);
    return kind == KIND_STORE || kind == KIND_SC || kind == KIND_AMO;
  endfunction

  function automatic int at_least(input int value, input int floor);
    return (value < floor) ? floor : value;
  endfunction

  function automatic int at_most(input int value, input int ceiling);
    return (value > ceiling) ? ceiling : value;
  endfunction

  function automatic bit younger_or_same(input int tag, input int ref_tag);
    return ((tag - ref_tag) & 8'hff) < 128;
  endfunction

  function automatic int room_out(input logic [NAS_THREADS*ROOM_W-1:0] room, input int t);
    return int'(room[t*ROOM_W+:ROOM_W]);
  endfunction

  // ---------------------------------------------------------------------------
  // Room rule
  // ---------------------------------------------------------------------------
  // Each thread is offered up to two entries, from its unused minimum first
  // and from the free pool after it. When the pool cannot cover what both
  // lack, a thread that lacks no more than half the pool gets what it lacks
  // and the other the rest. Otherwise each gets half, and the odd entry goes
  // to the threads in turn. A blocked thread is offered nothing. A thread at
  // half the queue or more lacks nothing from the pool while the other
  // thread contends and holds less than half.
  function automatic void split_pool(input int free, input int need0, input int need1,
                                     input int turn, output int share0, output int share1,
                                     output bit by_turn);
    int half;
    half    = free / 2;
    by_turn = 1'b0;
    if (need0 + need1 <= free) begin
      share0 = need0;
      share1 = need1;
    end else if (need0 > half && need1 > half) begin
      share0  = half;
      share1  = half;
      by_turn = (free % 2 == 1);
      if (by_turn && turn == 0) share0++;
      if (by_turn && turn == 1) share1++;
    end else if (need0 <= half) begin
      share0 = need0;
      share1 = free - need0;
    end else begin
      share1 = need1;
      share0 = free - need1;
    end
  endfunction

  task automatic predict_room(input int q, input int count0, input int count1,
                              input bit block0, input bit block1,
                              input bit contend0, input bit contend1);
    int minimum;
    int half_queue;
    int free;
    int counts   [NAS_THREADS];
    bit blocked  [NAS_THREADS];
    bit contends [NAS_THREADS];
    bit capped   [NAS_THREADS];
    int own      [NAS_THREADS];
    int lack     [NAS_THREADS];
    int need     [NAS_THREADS];
    int share    [NAS_THREADS];
    int open     [NAS_THREADS];
    bit by_turn;
    bit open_turn;
    minimum     = (q == 0) ? LQ_MIN : SQ_MIN;
    half_queue  = (q == 0) ? LQ_HALF : SQ_HALF;
    free        = (q == 0) ? LQ_POOL : SQ_POOL;
    counts[0]   = count0;
    counts[1]   = count1;
    blocked[0]  = block0;
    blocked[1]  = block1;
    contends[0] = contend0;
    contends[1] = contend1;
    for (int t = 0; t < NAS_THREADS; t++) begin
      free     -= at_least(counts[t] - minimum, 0);
      capped[t] = counts[t] >= half_queue && contends[1-t] && counts[1-t] < half_queue;
      own[t]    = blocked[t] ? 0 : at_most(at_least(minimum - counts[t], 0), 2);
      lack[t]   = blocked[t] ? 0 : 2 - own[t];
      need[t]   = capped[t] ? 0 : lack[t];
    end
    if (free < 0) fail($sformatf("queue %0d holds more than its pool", q));
    split_pool(free, need[0], need[1], room_turn[q], share[0], share[1], by_turn);
    split_pool(free, lack[0], lack[1], room_turn[q], open[0], open[1], open_turn);
    if (by_turn) room_turn[q] = 1 - room_turn[q];
    for (int t = 0; t < NAS_THREADS; t++) room_pred[q][t] = own[t] + share[t];

    // how often the cap is met and how often it changes the room
    if ((capped[0] && !blocked[0]) || (capped[1] && !blocked[1])) stat_capped[q]++;
    if (share[0] != open[0] || share[1] != open[1]) stat_cap_room[q]++;
  endtask

  task automatic model_reset();
    for (int t = 0; t < NAS_THREADS; t++) begin
      rob_list[t].delete();
      sq_list[t].delete();
      next_rob[t]     = $urandom_range(0, 255);
      load_tail[t]    = 0;
      store_tail[t]   = 0;
      parity[t]       = 0;
      ready_pred[t]   = 1'b0;
      room_pred[0][t] = 0;
      room_pred[1][t] = 0;
      busy_left[t]    = 0;
      last_take[0][t] = NEVER;
      last_take[1][t] = NEVER;
      last_low[0][t]  = NEVER;
      last_low[1][t]  = NEVER;
      room_base[0][t] = 0;
      room_base[1][t] = 0;
    end
    room_turn[0] = 0;
    room_turn[1] = 0;
    edge_last[0] = NEVER;
    edge_last[1] = NEVER;
    for (int e = 0; e < n_lq; e++) begin
      lq_busy[e] = 1'b0;
      lq_rob[e]  = 0;
    end
    for (int e = 0; e < n_sq; e++) begin
      sq_busy[e] = 1'b0;
      sq_cmt[e]  = 1'b0;
      sq_rob[e]  = 0;
    end
    for (int s = 0; s < DISP_SLOTS; s++) resp_valid_exp[s] = 1'b0;
    hold_prev  = 1'b0;
    flush_prev = 1'b0;
  endtask

  task automatic drive_idle();
    disp_valid         = '0;
    disp_thread        = '0;
    disp_kind          = '0;
    cmt_valid          = '0;
    cmt_thread         = '0;
    cmt_rob_tag        = '0;
    flush_valid        = 1'b0;
    flush_thread       = '0;
    flush_rob_tag      = '0;
    lq_flush_kill      = '0;
    sq_flush_kill      = '0;
    sq_free            = 1'b0;
    sq_free_thread     = '0;
    sq_free_idx        = '0;
    pred_hold_req      = 1'b0;
    pred_train_pending = '0;
    sq_flush_busy      = '0;
    amo_disp_ready     = '1;
  endtask

  // ===========================================================================
  // Stimulus knobs per phase
  // ===========================================================================
  // Random phases:
  //   0  balanced traffic
  //   1  thread 0 never commits, so it fills its share and, while thread 1
  //      takes entries and holds less than half, half of each queue
  //   2  many flushes
  //   3  hold, training, flush-busy and AMO back-pressure, single-thread bursts
  // Directed rounds after RANDOM_END, one thread "big" and the other "small",
  // each thread presenting up to its room every cycle (greedy):
  //   10 empty both threads
  //   11 big fills alone and must stop at exactly its maximum
  //   12 small fills and must stop at exactly its minimum
  //   13 big loses its youngest ops, both fill, commit and flush, so big is
  //      capped at half while small takes entries below half
  //   14 small leaves and then takes entries only while it holds fewer
  //      than LOW_HOLD of a queue. Big is capped up to exactly one window
  //      after small's last counted take, is offered room in the next
  //      cycle, and must reach exactly its maximum while small keeps taking
  //      entries far below its minimum.
  //   15 both fill without commits until the queues are full
  localparam PHASE_EMPTY    = 10;
  localparam PHASE_BIG      = 11;
  localparam PHASE_SMALL    = 12;
  localparam PHASE_CONTEND  = 13;
  localparam PHASE_LAPSE    = 14;
  localparam PHASE_SETTLE   = 15;

  int pct_disp;
  int pct_commit [NAS_THREADS];
  int pct_flush;
  int pct_drain;
  int pct_hold;
  int pct_amo_low;
  int pct_train;
  int pct_busy;
  bit greedy;
  bit disp_on [NAS_THREADS];
  int ops_max;
  int big;

  task automatic set_phase(input int p);
    phase   = p;
    greedy  = (p >= PHASE_EMPTY);
    disp_on[0] = 1'b1;
    disp_on[1] = 1'b1;
    pct_train  = 0;
    pct_busy   = 0;
    case (p)
      0: begin
        pct_disp = 80; pct_commit[0] = 60; pct_commit[1] = 60; pct_flush = 2;
        pct_drain = 60; pct_hold = 2; pct_amo_low = 2; pct_train = 1; pct_busy = 1;
      end
      1: begin
        pct_disp = 90; pct_commit[0] = 0; pct_commit[1] = 50; pct_flush = 0;
        pct_drain = 70; pct_hold = 0; pct_amo_low = 0;
      end
      2: begin
        pct_disp = 90; pct_commit[0] = 40; pct_commit[1] = 40; pct_flush = 12;
        pct_drain = 50; pct_hold = 1; pct_amo_low = 1; pct_busy = 2;
      end
      3: begin
        pct_disp = 70; pct_commit[0] = 50; pct_commit[1] = 50; pct_flush = 3;
        pct_drain = 50; pct_hold = 10; pct_amo_low = 15; pct_train = 8; pct_busy = 5;
      end
      PHASE_EMPTY: begin
        pct_disp = 0; pct_commit[0] = 100; pct_commit[1] = 100; pct_flush = 0;
        pct_drain = 100; pct_hold = 0; pct_amo_low = 0;
        disp_on[0] = 1'b0; disp_on[1] = 1'b0;
      end
      PHASE_BIG, PHASE_SMALL: begin
        pct_disp = 100; pct_commit[0] = 0; pct_commit[1] = 0; pct_flush = 0;
        pct_drain = 0; pct_hold = 0; pct_amo_low = 0;
        disp_on[1-big] = (p == PHASE_SMALL);
        disp_on[big]   = (p == PHASE_BIG);
      end
      PHASE_CONTEND: begin
        pct_disp = 100; pct_commit[0] = 10; pct_commit[1] = 10; pct_flush = 2;
        pct_drain = 50; pct_hold = 0; pct_amo_low = 0;
      end
      PHASE_LAPSE: begin
        pct_disp = 100; pct_commit[big] = 0; pct_commit[1-big] = 100; pct_flush = 0;
        pct_drain = 100; pct_hold = 0; pct_amo_low = 0;
      end
      default: begin
        pct_disp = 100; pct_commit[0] = 0; pct_commit[1] = 0; pct_flush = 0;
        pct_drain = 0; pct_hold = 0; pct_amo_low = 0;
      end
    endcase
  endtask

  // Directed round boundaries, as offsets into the round
  function automatic int round_phase(input int offset);
    if (offset < 400) return PHASE_EMPTY;
    if (offset < 600) return PHASE_BIG;
    if (offset < 750) return PHASE_SMALL;
    if (offset < 1150) return PHASE_CONTEND;
    if (offset < 1450) return PHASE_LAPSE;
    return PHASE_SETTLE;
  endfunction

  task automatic expect_counts(input string when, input int t, input int lq, input int sq);
    if (lq_count(t) != lq || sq_count(t) != sq) begin
      fail($sformatf("%s: thread %0d holds %0d LQ and %0d SQ entries, expected %0d and %0d",
                     when, t, lq_count(t), sq_count(t), lq, sq));
    end
  endtask

  // State checks at the start of each directed phase, after the previous one
  task automatic check_round(input int p);
    case (p)
      PHASE_BIG: begin
        expect_counts("emptied", 0, 0, 0);
        expect_counts("emptied", 1, 0, 0);
      end
      PHASE_SMALL: begin
        expect_counts("big alone", big, LQ_MAX, SQ_MAX);
        expect_counts("big alone", 1 - big, 0, 0);
      end
      PHASE_CONTEND: begin
        expect_counts("small after big", big, LQ_MAX, SQ_MAX);
        expect_counts("small after big", 1 - big, LQ_MIN, SQ_MIN);
      end
      PHASE_SETTLE: begin
        expect_counts("small left", big, LQ_MAX, SQ_MAX);
        expect_counts("small left", 1 - big, 0, 0);
      end
      PHASE_EMPTY: begin
        if (lq_count(0) + lq_count(1) != LQ_ENTRIES || sq_count(0) + sq_count(1) != SQ_ENTRIES ||
            lq_count(0) < LQ_MIN || lq_count(1) < LQ_MIN ||
            sq_count(0) < SQ_MIN || sq_count(1) < SQ_MIN) begin
          fail($sformatf("settled: LQ %0d + %0d and SQ %0d + %0d, expected both queues full",
                         lq_count(0), lq_count(1), sq_count(0), sq_count(1)));
        end
        stat_rounds++;
      end
      default: begin
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Cap edge in the lapse round
  // ---------------------------------------------------------------------------
  // Room of this cycle was worked out from room_base. While big holds half
  // a queue or more and small less than half, big is offered nothing up to
  // and including the cycle one window after small's last counted take, and
  // with two or more free pool entries it is offered room in every later
  // cycle, whatever small takes far below its minimum.
  task automatic check_lapse_edge();
    for (int q = 0; q < 2; q++) begin
      int minimum;
      int half_queue;
      int held;
      int other;
      int free;
      int room;
      int since;
      minimum    = (q == 0) ? LQ_MIN : SQ_MIN;
      half_queue = (q == 0) ? LQ_HALF : SQ_HALF;
      free       = (q == 0) ? LQ_POOL : SQ_POOL;
      held       = room_base[q][big];
      other      = room_base[q][1-big];
      free      -= at_least(held - minimum, 0) + at_least(other - minimum, 0);
      room       = room_out((q == 0) ? disp_lq_room : disp_sq_room, big);
      since      = cycle - last_take[q][1-big];
      if (ready_pred[big] && !sq_flush_busy[big] && held >= half_queue && other < half_queue) begin
        if (since <= CONTEND_WINDOW && room != 0) begin
          fail($sformatf("queue %0d: big offered %0d entries %0d cycles after the last counted take",
                         q, room, since));
        end
        if (since > CONTEND_WINDOW && free >= 2 && room == 0) begin
          fail($sformatf("queue %0d: big offered nothing %0d cycles after the last counted take",
                         q, since));
        end
        if (since == CONTEND_WINDOW && room == 0) edge_last[q] = cycle;
        if (since == CONTEND_WINDOW + 1 && room != 0 && edge_last[q] == cycle - 1) stat_edge[q]++;
        if (since > CONTEND_WINDOW && cycle - last_low[q][1-big] <= CONTEND_WINDOW && room != 0) begin
          stat_low_free[q]++;
        end
      end
    end
  endtask

  // ===========================================================================
  // Main loop
  // ===========================================================================
  int  cmt_pick_thread [DISP_SLOTS];
  int  cmt_pick_pos    [DISP_SLOTS];
  int  drain_thread;
  int  flush_pos;
  int  kill_lq_count;
  int  kill_sq_count;

  initial begin
    errors = 0;
    cycle  = 0;
    stat_loads = 0; stat_stores = 0; stat_lq_commits = 0; stat_sq_commits = 0;
    stat_drains = 0; stat_flushes = 0; stat_lq_kills = 0; stat_sq_kills = 0;
    stat_parity[0] = 0; stat_parity[1] = 0;
    stat_pool_max[0] = 0; stat_pool_max[1] = 0;
    stat_both_last[0] = 0; stat_both_last[1] = 0;
    stat_odd_split[0] = 0; stat_odd_split[1] = 0;
    stat_capped[0] = 0; stat_capped[1] = 0;
    stat_cap_room[0] = 0; stat_cap_room[1] = 0;
    stat_lapse[0] = 0; stat_lapse[1] = 0;
    stat_edge[0] = 0; stat_edge[1] = 0;
    stat_low_takes[0] = 0; stat_low_takes[1] = 0;
    stat_low_free[0] = 0; stat_low_free[1] = 0;
    stat_train = 0; stat_busy = 0; stat_rounds = 0;
    big = 1;
    ops_max = DISP_SLOTS;
    lq_rob_tag = '0;
    sq_rob_tag = '0;
    drive_idle();
    model_reset();
    set_phase(0);
    rst_n    = 1'b1;
    in_reset = 1'b1;
    #1;
    rst_n    = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n     = 1'b1;
    in_reset  = 1'b0;
    skip_wait = 1'b1;

    // the first cycle after each reset release is checked like any other
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      if (!skip_wait) begin
        @(posedge clk);
        #1;
      end
      skip_wait = 1'b0;

      if (cycle == 8000) set_phase(1);
      if (cycle == 14000) set_phase(0);
      if (cycle == 20000) set_phase(2);
      if (cycle == 28000) set_phase(3);
      if (cycle == 34000) set_phase(0);

      // directed rounds: big thread 1 with two ops a cycle, then thread 0
      // with one, thread 0 with two and thread 1 with one
      if (cycle >= RANDOM_END) begin
        int offset;
        int round;
        round  = (cycle - RANDOM_END) / ROUND_CYCLES;
        offset = (cycle - RANDOM_END) % ROUND_CYCLES;
        if (offset == 0) begin
          big     = (round == 0 || round == 3) ? 1 : 0;
          ops_max = (round % 2 == 0) ? DISP_SLOTS : 1;
        end
        if (round_phase(offset) != phase) begin
          if (phase >= PHASE_EMPTY) check_round(round_phase(offset));
          set_phase(round_phase(offset));
        end
      end

      // reset in mid-traffic
      if (cycle == 24000) begin
        rst_n = 1'b0;
        in_reset = 1'b1;
        drive_idle();
        #1;
        if (disp_ready != '0) fail("ready high in reset");
        model_reset();
        @(posedge clk);
        #1;
        if (disp_ready != '0) fail("ready high in reset");
        if (disp_lq_room != '0 || disp_sq_room != '0) fail("room offered in reset");
        rst_n     = 1'b1;
        in_reset  = 1'b0;
        skip_wait = 1'b1;
        continue;
      end

      // -----------------------------------------------------------------------
      // Apply the model state to the queue-side inputs
      // -----------------------------------------------------------------------
      for (int e = 0; e < n_lq; e++) lq_rob_tag[e*ROB_TAG_W+:ROB_TAG_W] = lq_rob[e];
      for (int e = 0; e < n_sq; e++) sq_rob_tag[e*ROB_TAG_W+:ROB_TAG_W] = sq_rob[e];
      drive_idle();

      // ready, hold, training and flush-busy seen this cycle
      for (int t = 0; t < NAS_THREADS; t++) begin
        amo_disp_ready[t] = ($urandom_range(0, 99) >= pct_amo_low);
        pred_train_pending[t] = ($urandom_range(0, 99) < pct_train);
        if (busy_left[t] == 0 && $urandom_range(0, 99) < pct_busy) begin
          busy_left[t] = $urandom_range(1, 4);
        end
        sq_flush_busy[t] = (busy_left[t] > 0);
        if (busy_left[t] > 0) busy_left[t]--;
        if (pred_train_pending[t]) stat_train++;
        if (sq_flush_busy[t]) stat_busy++;
      end
      if (alloc_hold_ack != hold_prev) fail("hold ack does not follow the request");

      // killed entries of the registered flush
      kill_lq_count = 0;
      kill_sq_count = 0;
      if (alloc_flush_f1) begin
        if (!flush_prev || alloc_flush_thread_f1 != flush_prev_thread ||
            alloc_flush_rob_tag_f1 != flush_prev_tag) begin
          fail("registered flush mismatch");
        end
        for (int e = 0; e < n_lq; e++) begin
          if (lq_busy[e] && lq_thr[e] == alloc_flush_thread_f1 &&
              younger_or_same(lq_rob[e], alloc_flush_rob_tag_f1)) begin
            lq_flush_kill[e] = 1'b1;
            kill_lq_count++;
          end
        end
        for (int e = 0; e < n_sq; e++) begin
          if (sq_busy[e] && !sq_cmt[e] && sq_thr[e] == alloc_flush_thread_f1 &&
              younger_or_same(sq_rob[e], alloc_flush_rob_tag_f1)) begin
            sq_flush_kill[e] = 1'b1;
            kill_sq_count++;
          end
        end
      end else if (flush_prev) begin
        fail("registered flush missing");
      end

      // commits: the oldest ops of a thread, at most one store
      begin
        int  taken [NAS_THREADS];
        bit  store_taken;
        taken[0] = 0;
        taken[1] = 0;
        store_taken = 1'b0;
        for (int s = 0; s < DISP_SLOTS; s++) begin
          int t;
          cmt_pick_pos[s] = -1;
          t = $urandom_range(0, NAS_THREADS - 1);
          cmt_pick_thread[s] = t;
          if ($urandom_range(0, 99) < pct_commit[t] && rob_list[t].size() > taken[t]) begin
            op_t op;
            op = rob_list[t][taken[t]];
            if (op.born <= cycle - 2 && !(takes_sq(op.kind) && store_taken)) begin
              cmt_valid[s] = 1'b1;
              cmt_thread[s*TID_W+:TID_W] = t;
              cmt_rob_tag[s*ROB_TAG_W+:ROB_TAG_W] = op.rob;
              cmt_pick_pos[s] = taken[t];
              taken[t]++;
              if (takes_sq(op.kind)) store_taken = 1'b1;
            end
          end
          if (!cmt_valid[s] && !greedy && $urandom_range(0, 99) < 3) begin
            // a commit that names no queue entry
            cmt_valid[s] = 1'b1;
            cmt_thread[s*TID_W+:TID_W] = t;
            cmt_rob_tag[s*ROB_TAG_W+:ROB_TAG_W] = next_rob[t] + 8'd77;
          end
        end

        // flush among the ops left after this cycle's commits; the contended
        // phase starts by taking the big thread's youngest eight ops
        flush_pos = -1;
        if (phase == PHASE_CONTEND && (cycle - RANDOM_END) % ROUND_CYCLES == 750) begin
          flush_pos     = at_least(rob_list[big].size() - 8, taken[big]);
          flush_valid   = 1'b1;
          flush_thread  = big;
          flush_rob_tag = (flush_pos < rob_list[big].size()) ? rob_list[big][flush_pos].rob :
              next_rob[big];
        end else if ($urandom_range(0, 99) < pct_flush) begin
          int t;
          t = $urandom_range(0, NAS_THREADS - 1);
          flush_pos = $urandom_range(taken[t], rob_list[t].size());
          flush_valid   = 1'b1;
          flush_thread  = t;
          flush_rob_tag = (flush_pos < rob_list[t].size()) ? rob_list[t][flush_pos].rob :
              next_rob[t];
        end
      end

      // drain of the oldest committed store of a thread
      drain_thread = -1;
      if ($urandom_range(0, 99) < pct_drain) begin
        int t;
        t = $urandom_range(0, NAS_THREADS - 1);
        if (!(sq_list[t].size() > 0 && sq_cmt[sq_list[t][0].idx])) t = 1 - t;
        if (sq_list[t].size() > 0 && sq_cmt[sq_list[t][0].idx]) begin
          drain_thread   = t;
          sq_free        = 1'b1;
          sq_free_thread = t;
          sq_free_idx    = sq_list[t][0].idx;
        end
      end

      // hold request
      pred_hold_req = ($urandom_range(0, 99) < pct_hold);

      // room as the dispatcher sees it, behind the flush-busy gate
      #1;

      // dispatch within the room of each thread
      begin
        int lq_left [NAS_THREADS];
        int sq_left [NAS_THREADS];
        int sent    [NAS_THREADS];
        for (int t = 0; t < NAS_THREADS; t++) begin
          lq_left[t] = room_out(disp_lq_room, t);
          sq_left[t] = room_out(disp_sq_room, t);
          sent[t]    = 0;
        end

        // small stays far below its minimum and leaves again before the
        // round settles
        if (phase == PHASE_LAPSE) begin
          if ((cycle - RANDOM_END) % ROUND_CYCLES < LOW_END) begin
            lq_left[1-big] = at_least(at_most(lq_left[1-big], LOW_HOLD - lq_count(1 - big)), 0);
            sq_left[1-big] = at_least(at_most(sq_left[1-big], LOW_HOLD - sq_count(1 - big)), 0);
          end else begin
            lq_left[1-big] = 0;
            sq_left[1-big] = 0;
          end
        end
        for (int s = 0; s < DISP_SLOTS; s++) begin
          int t;
          int r;
          int kind;
          bit valid;
          if (greedy) begin
            // with both threads on, one op a thread takes one slot each in
            // alternating order, and two ops a thread draw the slots at random
            if (disp_on[0] && disp_on[1]) begin
              t = (ops_max == 1) ? (s + cycle) % 2 : $urandom_range(0, 1);
            end else begin
              t = disp_on[0] ? 0 : 1;
            end
            valid = disp_on[t] && sent[t] < ops_max && (lq_left[t] > 0 || sq_left[t] > 0) &&
                (rob_list[t].size() < ROB_LIMIT - 2);
            kind = (lq_left[t] > 0 && (sq_left[t] == 0 || $urandom_range(0, 1) == 0)) ?
                KIND_LOAD : KIND_STORE;
          end else begin
            t = (phase == 3 && cycle % 64 < 32) ? (cycle / 64) % 2 : $urandom_range(0, 1);
            r = $urandom_range(0, 99);
            // in phase 1 thread 0 is load heavy, so it reaches its LQ share first
            if (phase == 1 && t == 0) r = (r < 70) ? 0 : r;
            kind = (r < 45) ? KIND_LOAD : (r < 80) ? KIND_STORE : (r < 85) ? KIND_LR :
                (r < 90) ? KIND_SC : (r < 95) ? KIND_AMO : KIND_FENCE;
            valid = ($urandom_range(0, 99) < pct_disp) && (rob_list[t].size() < ROB_LIMIT - 2);
            // beyond the room a queue op (LR counts as a load, SC and AMO as
            // stores) becomes a fence or is not sent
            if ((takes_lq(kind) && lq_left[t] == 0) || (takes_sq(kind) && sq_left[t] == 0)) begin
              kind  = KIND_FENCE;
              valid = valid && $urandom_range(0, 1);
            end
          end
          if (valid && takes_lq(kind)) lq_left[t]--;
          if (valid && takes_sq(kind)) sq_left[t]--;
          if (valid) sent[t]++;
          disp_thread[s*TID_W+:TID_W] = t;
          disp_kind[s*KIND_W+:KIND_W] = kind;
          disp_valid[s] = valid;
        end
      end

      #1;

      // -----------------------------------------------------------------------
      // Check outputs against the model
      // -----------------------------------------------------------------------
      for (int t = 0; t < NAS_THREADS; t++) begin
        bit exp_ready;
        int exp_lq_room;
        int exp_sq_room;
        exp_ready   = ready_pred[t] & amo_disp_ready[t] & ~sq_flush_busy[t];
        exp_lq_room = sq_flush_busy[t] ? 0 : room_pred[0][t];
        exp_sq_room = sq_flush_busy[t] ? 0 : room_pred[1][t];
        if (disp_ready[t] != exp_ready) begin
          fail($sformatf("ready[%0d] is %0d, expected %0d", t, disp_ready[t], exp_ready));
        end
        if (room_out(disp_lq_room, t) != exp_lq_room) begin
          fail($sformatf("LQ room[%0d] is %0d, expected %0d (LQ %0d + %0d)", t,
                         room_out(disp_lq_room, t), exp_lq_room, lq_count(0), lq_count(1)));
        end
        if (room_out(disp_sq_room, t) != exp_sq_room) begin
          fail($sformatf("SQ room[%0d] is %0d, expected %0d (SQ %0d + %0d)", t,
                         room_out(disp_sq_room, t), exp_sq_room, sq_count(0), sq_count(1)));
        end
      end
      if (alloc_hold_ack && disp_ready != '0) fail("ready high under hold ack");
      if (phase == PHASE_LAPSE) check_lapse_edge();

      // the last pool entries offered to both threads in one cycle
      for (int q = 0; q < 2; q++) begin
        int minimum;
        int free;
        int offered;
        minimum = (q == 0) ? LQ_MIN : SQ_MIN;
        free    = (q == 0) ? LQ_POOL : SQ_POOL;
        offered = 0;
        for (int t = 0; t < NAS_THREADS; t++) begin
          int held;
          int room;
          held  = (q == 0) ? lq_count(t) : sq_count(t);
          room  = room_out((q == 0) ? disp_lq_room : disp_sq_room, t);
          free -= at_least(held - minimum, 0);
          if (room > at_least(minimum - held, 0)) offered++;
        end
        if (free > 0 && free < 4 && offered == NAS_THREADS) stat_both_last[q]++;
        if (free % 2 == 1 && free < 4 && offered == 1) stat_odd_split[q]++;
      end

      for (int s = 0; s < DISP_SLOTS; s++) begin
        if (disp_resp_valid[s] != resp_valid_exp[s]) fail("response valid mismatch");
        if (resp_valid_exp[s] && resp_lq_exp[s] >= 0 &&
            disp_resp_lq_idx[s*LQ_IDX_W+:LQ_IDX_W] != resp_lq_exp[s]) begin
          fail("response LQ index mismatch");
        end
        if (resp_valid_exp[s] && resp_sq_exp[s] >= 0 &&
            disp_resp_sq_idx[s*SQ_IDX_W+:SQ_IDX_W] != resp_sq_exp[s]) begin
          fail("response SQ index mismatch");
        end
      end

      // store head tags
      for (int t = 0; t < NAS_THREADS; t++) begin
        int exp_head;
        exp_head = (sq_list[t].size() > 0) ? sq_list[t][0].tag : store_tail[t];
        if (alloc_sq_head_tag[t*TAG_W+:TAG_W] != exp_head[TAG_W-1:0]) begin
          fail($sformatf("store head tag[%0d] %0d expected %0d", t,
                         alloc_sq_head_tag[t*TAG_W+:TAG_W], exp_head));
        end
      end

      // commits
      begin
        bit exp_sq_commit;
        int exp_sq_idx;
        exp_sq_commit = 1'b0;
        exp_sq_idx    = 0;
        for (int s = 0; s < DISP_SLOTS; s++) begin
          bit exp_lq;
          int exp_idx;
          exp_lq  = 1'b0;
          exp_idx = 0;
          if (cmt_pick_pos[s] >= 0) begin
            op_t op;
            op = rob_list[cmt_pick_thread[s]][cmt_pick_pos[s]];
            if (takes_lq(op.kind)) begin
              exp_lq  = 1'b1;
              exp_idx = op.lq;
            end else if (takes_sq(op.kind)) begin
              exp_sq_commit = 1'b1;
              exp_sq_idx    = op.sq;
            end
          end
          if (alloc_lq_commit[s] != exp_lq) fail($sformatf("LQ commit slot %0d mismatch", s));
          if (exp_lq && alloc_lq_commit_idx[s*LQ_IDX_W+:LQ_IDX_W] != exp_idx) begin
            fail($sformatf("LQ commit index slot %0d", s));
          end
        end
        if (alloc_sq_commit != exp_sq_commit) fail("SQ commit mismatch");
        if (exp_sq_commit && alloc_sq_commit_idx != exp_sq_idx) fail("SQ commit index");
      end

      // dispatch acceptance, entries and tags
      begin
        int  lq_taken [DISP_SLOTS];
        int  sq_taken [DISP_SLOTS];
        int  use_load [NAS_THREADS];
        int  use_store[NAS_THREADS];
        int  half_free[2];
        int  base_lq  [NAS_THREADS];
        int  base_sq  [NAS_THREADS];
        int  sq_before[NAS_THREADS];
        bit  blocked  [NAS_THREADS];
        bit  contend  [2][NAS_THREADS];
        for (int t = 0; t < NAS_THREADS; t++) begin
          use_load[t]  = 0;
          use_store[t] = 0;
          base_lq[t]   = lq_count(t);
          base_sq[t]   = sq_count(t);
          sq_before[t] = sq_list[t].size();
        end
        half_free[0] = 0;
        half_free[1] = 0;
        for (int e = 0; e < n_lq; e++) if (!lq_busy[e]) half_free[e % 2]++;

        for (int s = 0; s < DISP_SLOTS; s++) begin
          int  t;
          int  kind;
          bit  exp_accept;
          t    = disp_thread[s*TID_W+:TID_W];
          kind = disp_kind[s*KIND_W+:KIND_W];
          lq_taken[s] = -1;
          sq_taken[s] = -1;
          exp_accept = disp_valid[s] && disp_ready[t] && !(flush_valid && flush_thread == t);
          if (alloc_accept_d0[s] != exp_accept) fail($sformatf("accept slot %0d mismatch", s));
          if (alloc_lq_wr_d0[s] != (exp_accept && takes_lq(kind))) fail("LQ write mismatch");
          if (alloc_sq_wr_d0[s] != (exp_accept && takes_sq(kind))) fail("SQ write mismatch");

          if (alloc_load_tag_d0[s*TAG_W+:TAG_W] != ((load_tail[t] + use_load[t]) & 7'h7f) &&
              exp_accept) begin
            fail($sformatf("load tag slot %0d is %0d, expected %0d", s,
                           alloc_load_tag_d0[s*TAG_W+:TAG_W], load_tail[t] + use_load[t]));
          end
          if (alloc_store_tag_d0[s*TAG_W+:TAG_W] != ((store_tail[t] + use_store[t]) & 7'h7f) &&
              exp_accept) begin
            fail($sformatf("store tag slot %0d", s));
          end
          if (exp_accept && takes_lq(kind) &&
              alloc_store_count_d0[s*DIST_W+:DIST_W] != sq_before[t] + use_store[t]) begin
            fail($sformatf("store count slot %0d is %0d, expected %0d", s,
                           alloc_store_count_d0[s*DIST_W+:DIST_W], sq_before[t] + use_store[t]));
          end

          if (exp_accept) begin
            op_t op;
            op.kind = kind;
            op.rob  = next_rob[t];
            op.lq   = -1;
            op.sq   = -1;
            op.born = cycle;
            next_rob[t] = (next_rob[t] + 1) & 8'hff;
            if (takes_lq(kind)) begin
              int idx;
              int want;
              idx  = alloc_lq_idx_d0[s*LQ_IDX_W+:LQ_IDX_W];
              want = parity[t];
              if (lq_busy[idx]) fail($sformatf("LQ entry %0d taken twice", idx));
              if (half_free[want] > 0 && idx % 2 != want) fail("LQ parity not alternated");
              half_free[idx % 2]--;
              parity[t] = 1 - parity[t];
              stat_parity[idx % 2]++;
              lq_busy[idx] = 1'b1;
              lq_thr[idx]  = t;
              lq_rob[idx]  = op.rob;
              op.lq        = idx;
              lq_taken[s]  = idx;
              use_load[t]++;
              stat_loads++;
            end else if (takes_sq(kind)) begin
              int idx;
              store_t st;
              idx = alloc_sq_idx_d0[s*SQ_IDX_W+:SQ_IDX_W];
              if (idx >= SQ_ENTRIES || sq_busy[idx]) fail($sformatf("SQ entry %0d taken twice", idx));
              sq_busy[idx] = 1'b1;
              sq_thr[idx]  = t;
              sq_rob[idx]  = op.rob;
              sq_cmt[idx]  = 1'b0;
              st.idx       = idx;
              st.tag       = (store_tail[t] + use_store[t]) & 8'h7f;
              sq_list[t].push_back(st);
              op.sq        = idx;
              sq_taken[s]  = idx;
              use_store[t]++;
              stat_stores++;
            end
            rob_list[t].push_back(op);
          end
          resp_valid_exp[s] = exp_accept;
          resp_lq_exp[s]    = lq_taken[s];
          resp_sq_exp[s]    = sq_taken[s];
        end

        // ready and room for the next cycle, from the occupancy after this
        // cycle's allocations and before its frees. A take counts when it
        // leaves the thread at its minimum less one or more, and a thread
        // contends for the next cycle when it made a counted take of the
        // queue in this cycle or in the window less one before.
        for (int t = 0; t < NAS_THREADS; t++) begin
          ready_pred[t] = !pred_hold_req && !(flush_valid && flush_thread == t) &&
              !pred_train_pending[t] && !sq_flush_busy[t];
          blocked[t] = !ready_pred[t];
          room_base[0][t] = base_lq[t] + use_load[t];
          room_base[1][t] = base_sq[t] + use_store[t];
          if (use_load[t] > 0) begin
            if (room_base[0][t] >= LQ_COUNTED) begin
              last_take[0][t] = cycle;
            end else begin
              last_low[0][t] = cycle;
              if (phase == PHASE_LAPSE) stat_low_takes[0]++;
            end
          end
          if (use_store[t] > 0) begin
            if (room_base[1][t] >= SQ_COUNTED) begin
              last_take[1][t] = cycle;
            end else begin
              last_low[1][t] = cycle;
              if (phase == PHASE_LAPSE) stat_low_takes[1]++;
            end
          end
          for (int q = 0; q < 2; q++) contend[q][t] = cycle - last_take[q][t] < CONTEND_WINDOW;
        end
        predict_room(0, base_lq[0] + use_load[0], base_lq[1] + use_load[1], blocked[0], blocked[1],
                     contend[0][0], contend[0][1]);
        predict_room(1, base_sq[0] + use_store[0], base_sq[1] + use_store[1], blocked[0],
                     blocked[1], contend[1][0], contend[1][1]);

        // a thread at half or more whose cap lapses with this cycle
        for (int t = 0; t < NAS_THREADS; t++) begin
          if (base_lq[t] + use_load[t] >= LQ_HALF &&
              cycle - last_take[0][1-t] == CONTEND_WINDOW - 1) begin
            stat_lapse[0]++;
          end
          if (base_sq[t] + use_store[t] >= SQ_HALF &&
              cycle - last_take[1][1-t] == CONTEND_WINDOW - 1) begin
            stat_lapse[1]++;
          end
        end
        for (int t = 0; t < NAS_THREADS; t++) begin
          load_tail[t]  = (load_tail[t] + use_load[t]) & 8'h7f;
          store_tail[t] = (store_tail[t] + use_store[t]) & 8'h7f;
        end
      end

      // -----------------------------------------------------------------------
      // Update the model to the end of this cycle
      // -----------------------------------------------------------------------
      // commits, oldest first
      for (int s = 0; s < DISP_SLOTS; s++) begin
        if (cmt_pick_pos[s] >= 0) begin
          op_t op;
          op = rob_list[cmt_pick_thread[s]].pop_front();
          if (takes_lq(op.kind)) begin
            lq_busy[op.lq] = 1'b0;
            stat_lq_commits++;
          end else if (takes_sq(op.kind)) begin
            sq_cmt[op.sq] = 1'b1;
            stat_sq_commits++;
          end
        end
      end

      // drain
      if (drain_thread >= 0) begin
        store_t st;
        st = sq_list[drain_thread].pop_front();
        sq_busy[st.idx] = 1'b0;
        sq_cmt[st.idx]  = 1'b0;
        stat_drains++;
      end

      // kills of the registered flush
      if (alloc_flush_f1) begin
        int t;
        t = alloc_flush_thread_f1;
        for (int e = 0; e < n_lq; e++) if (lq_flush_kill[e]) lq_busy[e] = 1'b0;
        for (int e = 0; e < n_sq; e++) if (sq_flush_kill[e]) begin
          sq_busy[e] = 1'b0;
        end
        while (sq_list[t].size() > 0 && !sq_busy[sq_list[t][$].idx]) begin
          void'(sq_list[t].pop_back());
        end
        load_tail[t]  = (load_tail[t] - kill_lq_count) & 8'h7f;
        store_tail[t] = (store_tail[t] - kill_sq_count) & 8'h7f;
        stat_lq_kills += kill_lq_count;
        stat_sq_kills += kill_sq_count;
      end

      // flush of the ROB: ops at the flush tag and younger leave now
      if (flush_valid) begin
        int t;
        t = flush_thread;
        while (rob_list[t].size() > 0 && younger_or_same(rob_list[t][$].rob, flush_rob_tag)) begin
          void'(rob_list[t].pop_back());
        end
        next_rob[t] = flush_rob_tag;
        stat_flushes++;
      end
      flush_prev        = flush_valid;
      flush_prev_thread = flush_thread;
      flush_prev_tag    = flush_rob_tag;
      hold_prev         = pred_hold_req;

      // reservation invariant and statistics
      begin
        int c0;
        int c1;
        c0 = lq_count(0);
        c1 = lq_count(1);
        if (at_least(c0, LQ_MIN) + at_least(c1, LQ_MIN) > LQ_ENTRIES) fail("LQ reservation broken");
        if (at_least(sq_count(0), SQ_MIN) + at_least(sq_count(1), SQ_MIN) > SQ_ENTRIES) begin
          fail("SQ reservation broken");
        end
        if (c0 > stat_pool_max[0]) stat_pool_max[0] = c0;
        if (c1 > stat_pool_max[1]) stat_pool_max[1] = c1;
      end
    end

    // the last round settles at the end of the run
    check_round(PHASE_EMPTY);

    // -------------------------------------------------------------------------
    // Summary
    // -------------------------------------------------------------------------
    $display("loads %0d stores %0d lq commits %0d sq commits %0d drains %0d",
             stat_loads, stat_stores, stat_lq_commits, stat_sq_commits, stat_drains);
    $display("flushes %0d lq kills %0d sq kills %0d parity even %0d odd %0d",
             stat_flushes, stat_lq_kills, stat_sq_kills, stat_parity[0], stat_parity[1]);
    $display("max LQ held thread0 %0d thread1 %0d, training holds %0d, flush-busy cycles %0d",
             stat_pool_max[0], stat_pool_max[1], stat_train, stat_busy);
    $display("last pool entries offered to both threads: LQ %0d SQ %0d cycles, odd entry split: LQ %0d SQ %0d cycles",
             stat_both_last[0], stat_both_last[1], stat_odd_split[0], stat_odd_split[1]);
    $display("cap met in LQ %0d SQ %0d cycles, decided the room in LQ %0d SQ %0d cycles, lapsed at half or more LQ %0d SQ %0d times",
             stat_capped[0], stat_capped[1], stat_cap_room[0], stat_cap_room[1], stat_lapse[0],
             stat_lapse[1]);
    $display("cap ended one window after the last counted take in LQ %0d SQ %0d rounds",
             stat_edge[0], stat_edge[1]);
    $display("takes far below the minimum in the lapse round LQ %0d SQ %0d, other thread not capped beside them LQ %0d SQ %0d cycles",
             stat_low_takes[0], stat_low_takes[1], stat_low_free[0], stat_low_free[1]);
    $display("directed rounds settled %0d of %0d", stat_rounds, ROUNDS);
    if (stat_flushes == 0 || stat_lq_kills == 0 || stat_sq_kills == 0 || stat_drains == 0 ||
        stat_pool_max[0] < LQ_MAX || stat_pool_max[1] < LQ_MAX || stat_train == 0 ||
        stat_busy == 0 || stat_both_last[0] == 0 || stat_both_last[1] == 0 ||
        stat_odd_split[0] == 0 || stat_odd_split[1] == 0 || stat_cap_room[0] == 0 ||
        stat_cap_room[1] == 0 || stat_lapse[0] == 0 || stat_lapse[1] == 0 ||
        stat_edge[0] != ROUNDS || stat_edge[1] != ROUNDS || stat_low_takes[0] == 0 ||
        stat_low_takes[1] == 0 || stat_low_free[0] == 0 || stat_low_free[1] == 0 ||
        stat_rounds != ROUNDS) begin
      fail("stimulus did not reach its targets");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $display("nas_alloc: 1 passed, 0 failed");
    end else begin
      $display("TEST FAILED");
      $display("nas_alloc: 0 passed, 1 failed");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
