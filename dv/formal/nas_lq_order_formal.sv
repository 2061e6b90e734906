// =============================================================================
// nas_lq_order_formal.sv : proof harness of the load ordering checker
// =============================================================================

module nas_lq_order_formal (
    clk,
    rst_n,
    sq_rsearch_valid,
    sq_rsearch_thread,
    sq_rsearch_tag,
    sq_rsearch_addr,
    sq_rsearch_mask,
    sq_psearch_valid,
    sq_psearch_thread,
    sq_psearch_tag,
    sq_psearch_addr,
    sq_psearch_mask,
    ldp_fwd_hit_c2,
    ldp_fwd_tag_c2,
    entry_valid,
    entry_thread,
    entry_rob_tag,
    entry_addr,
    entry_mask,
    entry_ag,
    entry_trap,
    entry_store_tail,
    entry_pred_idx,
    entry_issued,
    entry_fwd_pending,
    entry_fwd_valid,
    entry_fwd_tag,
    entry_fwd_done,
    entry_kill,
    entry_clear,
    coh_flag,
    lsm_older,
    alloc_flush_f1,
    alloc_flush_thread_f1,
    alloc_flush_rob_tag_f1,
    ordf_ready,
    pred_train_ready,
    pred_train_pending
);

`include "nas_params.vh"

  localparam SEARCH_PORTS = 2;
  localparam DONE_LATENCY = PSEARCH_DONE_LAT;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire                               clk;
  input wire                               rst_n;
  input wire                               sq_rsearch_valid;
  input wire [TID_W-1:0]                   sq_rsearch_thread;
  input wire [TAG_W-1:0]                   sq_rsearch_tag;
  input wire [WORD_ADDR_W-1:0]             sq_rsearch_addr;
  input wire [MASK_W-1:0]                  sq_rsearch_mask;
  input wire                               sq_psearch_valid;
  input wire [TID_W-1:0]                   sq_psearch_thread;
  input wire [TAG_W-1:0]                   sq_psearch_tag;
  input wire [WORD_ADDR_W-1:0]             sq_psearch_addr;
  input wire [MASK_W-1:0]                  sq_psearch_mask;
  input wire [LD_PIPES-1:0]                ldp_fwd_hit_c2;
  input wire [LD_PIPES*TAG_W-1:0]          ldp_fwd_tag_c2;
  input wire [LQ_ENTRIES-1:0]              entry_valid;
  input wire [LQ_ENTRIES*TID_W-1:0]        entry_thread;
  input wire [LQ_ENTRIES*ROB_TAG_W-1:0]    entry_rob_tag;
  input wire [LQ_ENTRIES*PA_W-1:0]         entry_addr;
  input wire [LQ_ENTRIES*MASK_W-1:0]       entry_mask;
  input wire [LQ_ENTRIES-1:0]              entry_ag;
  input wire [LQ_ENTRIES-1:0]              entry_trap;
  input wire [LQ_ENTRIES*TAG_W-1:0]        entry_store_tail;
  input wire [LQ_ENTRIES*PRED_IDX_W-1:0]   entry_pred_idx;
  input wire [LQ_ENTRIES-1:0]              entry_issued;
  input wire [LQ_ENTRIES-1:0]              entry_fwd_pending;
  input wire [LQ_ENTRIES-1:0]              entry_fwd_valid;
  input wire [LQ_ENTRIES*TAG_W-1:0]        entry_fwd_tag;
  input wire [LQ_ENTRIES-1:0]              entry_fwd_done;
  input wire [LQ_ENTRIES-1:0]              entry_kill;
  input wire [LQ_ENTRIES-1:0]              entry_clear;
  input wire [LQ_ENTRIES-1:0]              coh_flag;
  input wire [LQ_ENTRIES*LQ_ENTRIES-1:0]   lsm_older;
  input wire                               alloc_flush_f1;
  input wire [TID_W-1:0]                   alloc_flush_thread_f1;
  input wire [ROB_TAG_W-1:0]               alloc_flush_rob_tag_f1;
  input wire [NAS_THREADS-1:0]             ordf_ready;
  input wire                               pred_train_ready;
  input wire [NAS_THREADS-1:0]             pred_train_pending;

  // ===========================================================================
  // Design
  // ===========================================================================
  wire [LQ_ENTRIES-1:0]              flag_valid;
  wire [LQ_ENTRIES-1:0]              flag_store;
  wire [LQ_ENTRIES-1:0]              flag_coh;
  wire [LQ_ENTRIES*TAG_W-1:0]        flag_tag;
  wire [LQ_ENTRIES-1:0]              mark_valid;
  wire [SEARCH_PORTS*LQ_ENTRIES-1:0] search_flag;
  wire [SEARCH_PORTS*LQ_ENTRIES-1:0] search_mark;
  wire [SEARCH_PORTS*TID_W-1:0]      search_thread;
  wire                               lq_psearch_done;
  wire [TID_W-1:0]                   lq_psearch_done_thread;
  wire [TAG_W-1:0]                   lq_psearch_done_tag;
  wire [NAS_THREADS-1:0]             ordf_valid;
  wire [NAS_THREADS*ROB_TAG_W-1:0]   ordf_rob_tag;
  wire [NAS_THREADS-1:0]             lq_ordf_event;
  wire                               lq_coh_replay_event;
  wire                               lq_train_valid;
  wire [TID_W-1:0]                   lq_train_thread;
  wire [PRED_IDX_W-1:0]              lq_train_pred_idx;
  wire [DIST_W-1:0]                  lq_train_dist;
  wire [NAS_THREADS-1:0]             lq_train_hold;
  wire [NAS_THREADS-1:0]             train_push;
  wire [NAS_THREADS-1:0]             train_lost;

  nas_lq_search u_search (
      .clk                   (clk),
      .rst_n                 (rst_n),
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
      .ldp_fwd_hit_c2        (ldp_fwd_hit_c2),
      .ldp_fwd_tag_c2        (ldp_fwd_tag_c2),
      .entry_valid           (entry_valid),
      .entry_thread          (entry_thread),
      .entry_addr            (entry_addr),
      .entry_mask            (entry_mask),
      .entry_ag              (entry_ag),
      .entry_trap            (entry_trap),
      .entry_store_tail      (entry_store_tail),
      .entry_issued          (entry_issued),
      .entry_fwd_pending     (entry_fwd_pending),
      .entry_fwd_valid       (entry_fwd_valid),
      .entry_fwd_tag         (entry_fwd_tag),
      .entry_fwd_done        (entry_fwd_done),
      .entry_kill            (entry_kill),
      .entry_clear           (entry_clear),
      .coh_flag              (coh_flag),
      .flag_valid            (flag_valid),
      .flag_store            (flag_store),
      .flag_coh              (flag_coh),
      .flag_tag              (flag_tag),
      .mark_valid            (mark_valid),
      .search_flag           (search_flag),
      .search_mark           (search_mark),
      .search_thread         (search_thread),
      .lq_psearch_done       (lq_psearch_done),
      .lq_psearch_done_thread(lq_psearch_done_thread),
      .lq_psearch_done_tag   (lq_psearch_done_tag)
  );

  nas_lq_ordf u_ordf (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .alloc_flush_f1        (alloc_flush_f1),
      .alloc_flush_thread_f1 (alloc_flush_thread_f1),
      .alloc_flush_rob_tag_f1(alloc_flush_rob_tag_f1),
      .lsm_older             (lsm_older),
      .ordf_ready            (ordf_ready),
      .pred_train_ready      (pred_train_ready),
      .pred_train_pending    (pred_train_pending),
      .entry_valid           (entry_valid),
      .entry_thread          (entry_thread),
      .entry_rob_tag         (entry_rob_tag),
      .entry_store_tail      (entry_store_tail),
      .entry_pred_idx        (entry_pred_idx),
      .entry_kill            (entry_kill),
      .flag_valid            (flag_valid),
      .flag_store            (flag_store),
      .flag_coh              (flag_coh),
      .flag_tag              (flag_tag),
      .ordf_valid            (ordf_valid),
      .ordf_rob_tag          (ordf_rob_tag),
      .lq_ordf_event         (lq_ordf_event),
      .lq_coh_replay_event   (lq_coh_replay_event),
      .lq_train_valid        (lq_train_valid),
      .lq_train_thread       (lq_train_thread),
      .lq_train_pred_idx     (lq_train_pred_idx),
      .lq_train_dist         (lq_train_dist),
      .lq_train_hold         (lq_train_hold),
      .train_push            (train_push),
      .train_lost            (train_lost)
  );

  // ===========================================================================
  // Tag order
  // ===========================================================================
  // Tags carry a wrap bit, so tag_a is older than tag_b when the difference
  // is negative.
  function automatic logic tag_before(input logic [TAG_W-1:0] tag_a, input logic [TAG_W-1:0] tag_b);
    logic [TAG_W-1:0] diff;
    diff = tag_a - tag_b;
    return diff[TAG_W-1];
  endfunction

  function automatic logic rob_before(input logic [ROB_TAG_W-1:0] rob_a,
                                      input logic [ROB_TAG_W-1:0] rob_b);
    logic [ROB_TAG_W-1:0] diff;
    diff = rob_a - rob_b;
    return diff[ROB_TAG_W-1];
  endfunction

  // ===========================================================================
  // Reset and age order
  // ===========================================================================
  // The age order is the one proved for the scheduling matrix: among valid
  // flagged loads, loads of one thread form a strict total order, loads of
  // two threads are unrelated, and the order is transitive.
  reg started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  wire [LQ_ENTRIES-1:0] eligible = flag_valid & entry_valid;

  always @(*) begin
    if (!started_q) assume (!rst_n);
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      if (eligible[i]) begin
        assume (!lsm_older[i*LQ_ENTRIES+i]);
        for (int j = 0; j < LQ_ENTRIES; j++) begin
          if (eligible[j] && i != j) begin
            if (entry_thread[i*TID_W+:TID_W] == entry_thread[j*TID_W+:TID_W]) begin
              assume (lsm_older[i*LQ_ENTRIES+j] != lsm_older[j*LQ_ENTRIES+i]);
            end else begin
              assume (!lsm_older[i*LQ_ENTRIES+j]);
            end
            for (int k = 0; k < LQ_ENTRIES; k++) begin
              if (eligible[k] && lsm_older[i*LQ_ENTRIES+j] && lsm_older[j*LQ_ENTRIES+k]) begin
                assume (lsm_older[i*LQ_ENTRIES+k]);
              end
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Reference search
  // ===========================================================================
  // The address, thread and age of a load are taken in the search cycle, its
  // issue and forwarding state one cycle later.
  wire [SEARCH_PORTS-1:0]             port_valid  = {sq_psearch_valid, sq_rsearch_valid};
  wire [SEARCH_PORTS*TID_W-1:0]       port_thread = {sq_psearch_thread, sq_rsearch_thread};
  wire [SEARCH_PORTS*TAG_W-1:0]       port_tag    = {sq_psearch_tag, sq_rsearch_tag};
  wire [SEARCH_PORTS*WORD_ADDR_W-1:0] port_addr   = {sq_psearch_addr, sq_rsearch_addr};
  wire [SEARCH_PORTS*MASK_W-1:0]      port_mask   = {sq_psearch_mask, sq_rsearch_mask};

  reg  [SEARCH_PORTS*LQ_ENTRIES-1:0]  overlap;
  reg  [SEARCH_PORTS*LQ_ENTRIES-1:0]  overlap_q;
  reg  [SEARCH_PORTS*TAG_W-1:0]       store_tag_q;
  reg  [SEARCH_PORTS*TID_W-1:0]       store_thread_q;

  always @(*) begin
    for (int q = 0; q < SEARCH_PORTS; q++) begin
      for (int e = 0; e < LQ_ENTRIES; e++) begin
        overlap[q*LQ_ENTRIES+e] =
            port_valid[q] && entry_valid[e] && entry_ag[e] && !entry_trap[e] &&
            entry_thread[e*TID_W+:TID_W] == port_thread[q*TID_W+:TID_W] &&
            entry_addr[e*PA_W+WORD_OFS_W+:WORD_ADDR_W] == port_addr[q*WORD_ADDR_W+:WORD_ADDR_W] &&
            (entry_mask[e*MASK_W+:MASK_W] & port_mask[q*MASK_W+:MASK_W]) != '0 &&
            tag_before(port_tag[q*TAG_W+:TAG_W], entry_store_tail[e*TAG_W+:TAG_W]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overlap_q      <= '0;
      store_tag_q    <= '0;
      store_thread_q <= '0;
    end else begin
      overlap_q      <= overlap;
      store_tag_q    <= port_tag;
      store_thread_q <= port_thread;
    end
  end

  reg [SEARCH_PORTS*LQ_ENTRIES-1:0] want_flag;
  reg [SEARCH_PORTS*LQ_ENTRIES-1:0] want_mark;

  always @(*) begin
    for (int q = 0; q < SEARCH_PORTS; q++) begin
      for (int e = 0; e < LQ_ENTRIES; e++) begin
        automatic logic live = entry_valid[e] && !entry_kill[e] && entry_issued[e];
        automatic logic fwd_older = !entry_fwd_valid[e] ||
            tag_before(entry_fwd_tag[e*TAG_W+:TAG_W], store_tag_q[q*TAG_W+:TAG_W]);
        want_flag[q*LQ_ENTRIES+e] = overlap_q[q*LQ_ENTRIES+e] && live && !entry_fwd_pending[e] &&
                                    fwd_older;
        want_mark[q*LQ_ENTRIES+e] = overlap_q[q*LQ_ENTRIES+e] && live && entry_fwd_pending[e];
      end
    end
  end

  // ===========================================================================
  // Reference marks and flags
  // ===========================================================================
  // A mark keeps the youngest marking store. At the forward outcome it turns
  // into a flag unless the load forwarded from that store or a younger one.
  // The two ports are merged first, and then with the kept store.
  reg [LQ_ENTRIES-1:0]       ref_mark_q;
  reg [LQ_ENTRIES*TAG_W-1:0] ref_mark_tag_q;
  reg [LQ_ENTRIES-1:0]       ref_flag_q;
  reg [LQ_ENTRIES-1:0]       ref_store_q;
  reg [LQ_ENTRIES-1:0]       ref_coh_q;
  reg [LQ_ENTRIES-1:0]       mark_judged;
  reg [LQ_ENTRIES-1:0]       store_flagged;
  reg [LQ_ENTRIES-1:0]       mark_any;
  reg [LQ_ENTRIES*TAG_W-1:0] mark_youngest;

  always @(*) begin
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      automatic int          pipe = e % LD_PIPES;
      automatic logic [TAG_W-1:0] fwd_from = ldp_fwd_tag_c2[pipe*TAG_W+:TAG_W];
      automatic logic [TAG_W-1:0] new_tag;
      automatic logic        new_any = 1'b0;
      automatic logic        escaped = 1'b0;

      new_tag = '0;
      for (int q = 0; q < SEARCH_PORTS; q++) begin
        if (want_mark[q*LQ_ENTRIES+e]) begin
          if (!new_any || tag_before(new_tag, store_tag_q[q*TAG_W+:TAG_W])) begin
            new_tag = store_tag_q[q*TAG_W+:TAG_W];
          end
          new_any = 1'b1;
          if (!(ldp_fwd_hit_c2[pipe] && !tag_before(fwd_from, store_tag_q[q*TAG_W+:TAG_W]))) begin
            escaped = 1'b1;
          end
        end
      end
      if (ref_mark_q[e] &&
          !(ldp_fwd_hit_c2[pipe] && !tag_before(fwd_from, ref_mark_tag_q[e*TAG_W+:TAG_W]))) begin
        escaped = 1'b1;
      end

      mark_any[e] = ref_mark_q[e] || new_any;
      if (new_any && (!ref_mark_q[e] || tag_before(ref_mark_tag_q[e*TAG_W+:TAG_W], new_tag))) begin
        mark_youngest[e*TAG_W+:TAG_W] = new_tag;
      end else begin
        mark_youngest[e*TAG_W+:TAG_W] = ref_mark_tag_q[e*TAG_W+:TAG_W];
      end
      mark_judged[e]   = entry_fwd_done[e] && escaped;
      store_flagged[e] = want_flag[e] || want_flag[LQ_ENTRIES+e] || mark_judged[e];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_mark_q     <= '0;
      ref_mark_tag_q <= '0;
      ref_flag_q     <= '0;
      ref_store_q    <= '0;
      ref_coh_q      <= '0;
    end else begin
      for (int e = 0; e < LQ_ENTRIES; e++) begin
        if (entry_clear[e]) begin
          ref_mark_q[e]  <= 1'b0;
          ref_flag_q[e]  <= 1'b0;
          ref_store_q[e] <= 1'b0;
          ref_coh_q[e]   <= 1'b0;
        end else begin
          ref_mark_q[e]  <= mark_any[e] && !entry_fwd_done[e];
          ref_flag_q[e]  <= ref_flag_q[e] || store_flagged[e] || coh_flag[e];
          ref_store_q[e] <= ref_store_q[e] || store_flagged[e];
          ref_coh_q[e]   <= ref_coh_q[e] || coh_flag[e];
        end
        ref_mark_tag_q[e*TAG_W+:TAG_W] <= mark_youngest[e*TAG_W+:TAG_W];
      end
    end
  end

  // ===========================================================================
  // Search, mark and flag checks
  // ===========================================================================
  // A load that is valid, of the store's thread, younger, issued, overlapping
  // in the word and with no forwarding store or an older one is flagged, or
  // marked while its forward outcome is pending, and no other load is.
  always @(*) begin
    if (rst_n) begin
      a_search_flag : assert (search_flag == want_flag);
      a_search_mark : assert (search_mark == want_mark);
      a_search_thread : assert (search_thread == store_thread_q);
      a_mark_valid : assert (mark_valid == ref_mark_q);
      a_flag_valid : assert (flag_valid == ref_flag_q);
      a_flag_store : assert (flag_store == ref_store_q);
      a_flag_coh : assert (flag_coh == ref_coh_q);
    end
  end

  // ===========================================================================
  // Oldest flagged load per thread
  // ===========================================================================
  // The request register takes the oldest valid flagged load of each thread,
  // and a request is raised in the next cycle while that load is still valid,
  // survives the flush of that cycle, and the thread is not waiting for the
  // flush that answers its last transfer.
  reg [NAS_THREADS*LQ_ENTRIES-1:0] oldest;
  reg [NAS_THREADS*ROB_TAG_W-1:0]  oldest_rob_tag;
  reg [NAS_THREADS-1:0]            flagged;

  always @(*) begin
    oldest         = '0;
    oldest_rob_tag = '0;
    flagged        = '0;
    for (int t = 0; t < NAS_THREADS; t++) begin
      for (int e = 0; e < LQ_ENTRIES; e++) begin
        if (eligible[e] && entry_thread[e*TID_W+:TID_W] == TID_W'(t)) begin
          flagged[t] = 1'b1;
          if ((lsm_older[e*LQ_ENTRIES+:LQ_ENTRIES] & eligible) == '0) begin
            oldest[t*LQ_ENTRIES+e] = 1'b1;
            oldest_rob_tag[t*ROB_TAG_W+:ROB_TAG_W] = entry_rob_tag[e*ROB_TAG_W+:ROB_TAG_W];
          end
        end
      end
    end
  end

  reg [NAS_THREADS*LQ_ENTRIES-1:0] oldest_q;
  reg [NAS_THREADS*ROB_TAG_W-1:0]  oldest_rob_tag_q;
  reg [NAS_THREADS-1:0]            waiting_q;
  reg [NAS_THREADS*ROB_TAG_W-1:0]  sent_q;
  reg [NAS_THREADS-1:0]            answer;
  reg [NAS_THREADS-1:0]            want_request;

  always @(*) begin
    for (int t = 0; t < NAS_THREADS; t++) begin
      automatic logic flush_thread = alloc_flush_f1 && alloc_flush_thread_f1 == TID_W'(t);
      answer[t] = flush_thread && !rob_before(sent_q[t*ROB_TAG_W+:ROB_TAG_W], alloc_flush_rob_tag_f1);
      want_request[t] = (oldest_q[t*LQ_ENTRIES+:LQ_ENTRIES] & entry_valid) != '0 &&
                        !(flush_thread && !rob_before(oldest_rob_tag_q[t*ROB_TAG_W+:ROB_TAG_W],
                                                       alloc_flush_rob_tag_f1)) &&
                        (!waiting_q[t] || answer[t]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_q         <= '0;
      oldest_rob_tag_q <= '0;
      waiting_q        <= '0;
    end else begin
      oldest_q         <= oldest;
      oldest_rob_tag_q <= oldest_rob_tag;
      waiting_q        <= (want_request & ordf_ready) | (waiting_q & ~answer);
    end
  end

  always @(posedge clk) begin
    for (int t = 0; t < NAS_THREADS; t++) begin
      if (want_request[t] && ordf_ready[t]) begin
        sent_q[t*ROB_TAG_W+:ROB_TAG_W] <= oldest_rob_tag_q[t*ROB_TAG_W+:ROB_TAG_W];
      end
    end
  end

  for (genvar t = 0; t < NAS_THREADS; t++) begin : g_thread
    wire [LQ_ENTRIES-1:0] pick = oldest[t*LQ_ENTRIES+:LQ_ENTRIES];

    always @(*) begin
      if (rst_n) begin
        a_oldest_one : assert ((pick & (pick - 1'b1)) == '0);
        a_oldest_exists : assert ((pick != '0) == flagged[t]);
        a_pick : assert (u_ordf.pick[t*LQ_ENTRIES+:LQ_ENTRIES] == pick);
        a_request_valid : assert (ordf_valid[t] == want_request[t]);
        if (ordf_valid[t]) begin
          a_request_oldest : assert (ordf_rob_tag[t*ROB_TAG_W+:ROB_TAG_W] ==
                                     oldest_rob_tag_q[t*ROB_TAG_W+:ROB_TAG_W]);
        end
        a_request_event : assert (lq_ordf_event[t] == (ordf_valid[t] && ordf_ready[t]));
      end
    end
  end

  // ===========================================================================
  // Pre-commit search report
  // ===========================================================================
  reg [DONE_LATENCY-1:0]       done_q;
  reg [DONE_LATENCY*TID_W-1:0] done_thread_q;
  reg [DONE_LATENCY*TAG_W-1:0] done_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q        <= '0;
      done_thread_q <= '0;
      done_tag_q    <= '0;
    end else begin
      done_q        <= {done_q[DONE_LATENCY-2:0], sq_psearch_valid};
      done_thread_q <= {done_thread_q[(DONE_LATENCY-1)*TID_W-1:0], sq_psearch_thread};
      done_tag_q    <= {done_tag_q[(DONE_LATENCY-1)*TAG_W-1:0], sq_psearch_tag};
    end
  end

  always @(*) begin
    if (rst_n) begin
      a_done : assert (lq_psearch_done == done_q[DONE_LATENCY-1]);
      if (lq_psearch_done) begin
        a_done_store : assert (lq_psearch_done_thread == done_thread_q[(DONE_LATENCY-1)*TID_W+:TID_W] &&
                               lq_psearch_done_tag == done_tag_q[(DONE_LATENCY-1)*TAG_W+:TAG_W]);
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  // Run in cover mode: a flag and a mark from each port, a mark judged at the
  // forward outcome, and a request of each thread with two flagged loads.
  reg [NAS_THREADS-1:0] two_flagged;

  always @(*) begin
    for (int t = 0; t < NAS_THREADS; t++) begin
      automatic int count = 0;
      for (int e = 0; e < LQ_ENTRIES; e++) begin
        if (eligible[e] && entry_thread[e*TID_W+:TID_W] == TID_W'(t)) count++;
      end
      two_flagged[t] = count >= 2;
    end
  end

  always @(*) begin
    if (rst_n) begin
      c_flag_res : cover (|search_flag[0+:LQ_ENTRIES]);
      c_flag_pre : cover (|search_flag[LQ_ENTRIES+:LQ_ENTRIES]);
      c_mark_res : cover (|search_mark[0+:LQ_ENTRIES]);
      c_mark_pre : cover (|search_mark[LQ_ENTRIES+:LQ_ENTRIES]);
      c_mark_judged : cover (|(mark_judged & ref_mark_q));
      c_mark_covered : cover (|(entry_fwd_done & ref_mark_q & ~mark_judged));
      c_request_0 : cover (ordf_valid[0] && two_flagged[0]);
      c_request_1 : cover (ordf_valid[1] && two_flagged[1]);
    end
  end

endmodule
