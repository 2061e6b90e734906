// =============================================================================
// nas_sq_drain.v : in-order pipelined drain of committed stores
// =============================================================================

module nas_sq_drain (
    clk,
    rst_n,
    entry_valid,
    entry_thread,
    entry_tag,
    entry_committed,
    entry_addr,
    entry_data,
    entry_mask,
    entry_bucket,
    entry_atomic,
    entry_performed,
    amo_dr_ready,
    amo_dr_resp_valid,
    amo_dr_resp_status,
    amo_dr_resp_mshr,
    l1fill_valid,
    l1fill_mshr,
    sq_dr_valid,
    sq_dr_thread,
    sq_dr_kind,
    sq_dr_addr,
    sq_dr_data,
    sq_dr_mask,
    sq_free,
    sq_free_thread,
    sq_free_idx,
    free_bucket,
    free_store,
    drain_skip
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                              clk;
  input  wire                              rst_n;

  // entry state
  input  wire [SQ_ENTRIES-1:0]             entry_valid;
  input  wire [SQ_ENTRIES*TID_W-1:0]       entry_thread;
  input  wire [SQ_ENTRIES*TAG_W-1:0]       entry_tag;
  input  wire [SQ_ENTRIES-1:0]             entry_committed;
  input  wire [SQ_ENTRIES*WORD_ADDR_W-1:0] entry_addr;
  input  wire [SQ_ENTRIES*DATA_W-1:0]      entry_data;
  input  wire [SQ_ENTRIES*MASK_W-1:0]      entry_mask;
  input  wire [SQ_ENTRIES*FILTER_IDX_W-1:0] entry_bucket;
  input  wire [SQ_ENTRIES-1:0]             entry_atomic;
  input  wire [SQ_ENTRIES-1:0]             entry_performed;

  // drain port
  input  wire                              amo_dr_ready;
  input  wire                              amo_dr_resp_valid;
  input  wire [L1_STATUS_W-1:0]            amo_dr_resp_status;
  input  wire [MSHR_W-1:0]                 amo_dr_resp_mshr;
  input  wire                              l1fill_valid;
  input  wire [MSHR_W-1:0]                 l1fill_mshr;
  output wire                              sq_dr_valid;
  output wire [TID_W-1:0]                  sq_dr_thread;
  output wire [DRAIN_KIND_W-1:0]           sq_dr_kind;
  output wire [PA_W-1:0]                   sq_dr_addr;
  output wire [DATA_W-1:0]                 sq_dr_data;
  output wire [MASK_W-1:0]                 sq_dr_mask;

  // entry release
  output wire                              sq_free;
  output wire [TID_W-1:0]                  sq_free_thread;
  output wire [SQ_IDX_W-1:0]               sq_free_idx;
  output wire [FILTER_IDX_W-1:0]           free_bucket;
  output wire                              free_store;

  // turn of a performed SC or AMO taken
  output wire                              drain_skip;

  // ===========================================================================
  // Offer register and drains in flight
  // ===========================================================================
  // The offer names its entry one-hot, and the payload is read through it.
  reg                      offer_valid_q;
  reg  [SQ_ENTRIES-1:0]    offer_sel_q;
  reg  [TID_W-1:0]         offer_thread_q;
  reg                      offer_epoch_q;
  reg                      offer_skip_q;

  // Responses come two cycles after acceptance, so two stages track them.
  reg                      flight1_valid_q;
  reg  [TID_W-1:0]         flight1_thread_q;
  reg  [SQ_IDX_W-1:0]      flight1_idx_q;
  reg                      flight1_epoch_q;
  reg  [FILTER_IDX_W-1:0]  flight1_bucket_q;
  reg                      flight1_skip_q;

  reg                      flight2_valid_q;
  reg  [TID_W-1:0]         flight2_thread_q;
  reg  [SQ_IDX_W-1:0]      flight2_idx_q;
  reg                      flight2_epoch_q;
  reg  [FILTER_IDX_W-1:0]  flight2_bucket_q;
  reg                      flight2_skip_q;

  reg                      last_grant_q;

  // An offer left from before a rewind of its thread is withdrawn, so that a
  // thread waiting for its fill does not keep the port from the other one. An
  // SC or AMO has already written the L1 when it commits, so its turn on the
  // port passes without a request and ends as an ack.
  wire [NAS_THREADS-1:0]   epoch;
  wire                     offer_stale = offer_valid_q & (offer_epoch_q != epoch[offer_thread_q]);
  wire                     offer_live = offer_valid_q & ~offer_stale;
  wire                     accept = offer_live & (offer_skip_q | amo_dr_ready);
  wire                     offer_load = ~offer_live | accept;

  // ===========================================================================
  // Offer payload
  // ===========================================================================
  reg  [WORD_ADDR_W-1:0]   offer_addr;
  reg  [DATA_W-1:0]        offer_data;
  reg  [MASK_W-1:0]        offer_mask;
  reg  [FILTER_IDX_W-1:0]  offer_bucket;
  reg  [SQ_IDX_W-1:0]      offer_idx;

  always @(*) begin : p_offer_read
    integer e;
    offer_addr   = {WORD_ADDR_W{1'b0}};
    offer_data   = {DATA_W{1'b0}};
    offer_mask   = {MASK_W{1'b0}};
    offer_bucket = {FILTER_IDX_W{1'b0}};
    offer_idx    = {SQ_IDX_W{1'b0}};
    for (e = 0; e < SQ_ENTRIES; e = e + 1) begin
      offer_addr   = offer_addr | ({WORD_ADDR_W{offer_sel_q[e]}} &
          entry_addr[e*WORD_ADDR_W+:WORD_ADDR_W]);
      offer_data   = offer_data | ({DATA_W{offer_sel_q[e]}} & entry_data[e*DATA_W+:DATA_W]);
      offer_mask   = offer_mask | ({MASK_W{offer_sel_q[e]}} & entry_mask[e*MASK_W+:MASK_W]);
      offer_bucket = offer_bucket | ({FILTER_IDX_W{offer_sel_q[e]}} &
          entry_bucket[e*FILTER_IDX_W+:FILTER_IDX_W]);
      offer_idx    = offer_idx | ({SQ_IDX_W{offer_sel_q[e]}} & e[SQ_IDX_W-1:0]);
    end
  end

  assign sq_dr_valid  = offer_live & ~offer_skip_q;
  assign drain_skip   = accept & offer_skip_q;
  assign sq_dr_thread = offer_thread_q;
  assign sq_dr_kind   = DRAIN_STORE;
  assign sq_dr_addr   = {offer_addr, {WORD_OFS_W{1'b0}}};
  assign sq_dr_data   = offer_data;
  assign sq_dr_mask   = offer_mask;

  // ===========================================================================
  // Responses
  // ===========================================================================
  // A response to a drain sent before the thread's last rewind carries the
  // old epoch and is ignored. The L1 retries such drains.
  wire                     resp_live = amo_dr_resp_valid & flight2_valid_q & ~flight2_skip_q &
      (flight2_epoch_q == epoch[flight2_thread_q]);
  wire                     skip_ack  = flight2_valid_q & flight2_skip_q &
      (flight2_epoch_q == epoch[flight2_thread_q]);
  wire                     resp_ack  = (resp_live & (amo_dr_resp_status == DR_RESP_ACK)) | skip_ack;
  wire                     resp_miss = resp_live & (amo_dr_resp_status == DR_RESP_MISS);
  wire                     resp_refuse = resp_live & (amo_dr_resp_status != DR_RESP_ACK);

  assign sq_free        = resp_ack;
  assign sq_free_thread = flight2_thread_q;
  assign sq_free_idx    = flight2_idx_q;
  assign free_bucket    = flight2_bucket_q;

  // An SC or AMO has left the filter when its write was made, so only the
  // ack of a drain request takes a count out.
  assign free_store     = resp_live & (amo_dr_resp_status == DR_RESP_ACK);

  // ===========================================================================
  // Per-thread drain order
  // ===========================================================================
  wire [NAS_THREADS-1:0]            eligible;
  wire [NAS_THREADS*SQ_ENTRIES-1:0] candidate;
  wire                              grant_valid;
  wire [TID_W-1:0]                  grant_thread;

  genvar thread;
  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_thread
      localparam [TID_W-1:0] THREAD_ID = thread;

      reg  [TAG_W-1:0]    send_ptr_q;
      reg  [TAG_W-1:0]    ack_ptr_q;
      reg                 epoch_q;
      reg                 wait_fill_q;
      reg  [MSHR_W-1:0]   wait_mshr_q;
      reg  [SQ_ENTRIES-1:0] match;

      wire                refuse_here = resp_refuse & (flight2_thread_q == THREAD_ID);
      wire                ack_here    = resp_ack & (flight2_thread_q == THREAD_ID);
      wire                fill_now    = l1fill_valid & (l1fill_mshr == amo_dr_resp_mshr);
      wire                fill_wait   = wait_fill_q & l1fill_valid & (l1fill_mshr == wait_mshr_q);

      always @(*) begin : p_match
        integer e;
        for (e = 0; e < SQ_ENTRIES; e = e + 1) begin
          match[e] = entry_valid[e] & entry_committed[e] & (~entry_atomic[e] | entry_performed[e]) &
              (entry_thread[e*TID_W+:TID_W] == THREAD_ID) &
              (entry_tag[e*TAG_W+:TAG_W] == send_ptr_q);
        end
      end

      // A thread is not picked in the cycle of its own rewind, whose pick
      // would carry the old epoch.
      assign eligible[thread] = (|match) & ~wait_fill_q & ~refuse_here;
      assign candidate[thread*SQ_ENTRIES+:SQ_ENTRIES] = match;
      assign epoch[thread] = epoch_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          send_ptr_q  <= {TAG_W{1'b0}};
          ack_ptr_q   <= {TAG_W{1'b0}};
          epoch_q     <= 1'b0;
          wait_fill_q <= 1'b0;
          wait_mshr_q <= {MSHR_W{1'b0}};
        end else begin
          // rewind to the oldest unacknowledged store
          if (refuse_here) begin
            send_ptr_q <= ack_ptr_q;
            epoch_q    <= ~epoch_q;
          end else if (offer_load && grant_valid && (grant_thread == THREAD_ID)) begin
            send_ptr_q <= send_ptr_q + {{(TAG_W - 1) {1'b0}}, 1'b1};
          end

          if (ack_here) begin
            ack_ptr_q <= ack_ptr_q + {{(TAG_W - 1) {1'b0}}, 1'b1};
          end

          // fill wait after a miss
          if (refuse_here && resp_miss) begin
            wait_fill_q <= ~fill_now;
            wait_mshr_q <= amo_dr_resp_mshr;
          end else if (fill_wait) begin
            wait_fill_q <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Thread arbitration and offer
  // ===========================================================================
  // Threads take turns when both have a store to send.
  assign grant_valid  = |eligible;
  assign grant_thread = (eligible[1] && (!eligible[0] || (last_grant_q == 1'b0))) ? 1'b1 : 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_grant_q   <= 1'b0;
      offer_valid_q  <= 1'b0;
      offer_sel_q    <= {SQ_ENTRIES{1'b0}};
      offer_thread_q <= {TID_W{1'b0}};
      offer_epoch_q  <= 1'b0;
      offer_skip_q   <= 1'b0;
    end else if (offer_load) begin
      offer_valid_q <= grant_valid;
      if (grant_valid) begin
        last_grant_q   <= grant_thread;
        offer_sel_q    <= candidate[grant_thread*SQ_ENTRIES+:SQ_ENTRIES];
        offer_thread_q <= grant_thread;
        offer_epoch_q  <= epoch[grant_thread];
        offer_skip_q   <= |(candidate[grant_thread*SQ_ENTRIES+:SQ_ENTRIES] & entry_atomic);
      end
    end
  end

  // ===========================================================================
  // Drains in flight
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight1_valid_q  <= 1'b0;
      flight1_thread_q <= {TID_W{1'b0}};
      flight1_idx_q    <= {SQ_IDX_W{1'b0}};
      flight1_epoch_q  <= 1'b0;
      flight1_bucket_q <= {FILTER_IDX_W{1'b0}};
      flight1_skip_q   <= 1'b0;
      flight2_valid_q  <= 1'b0;
      flight2_thread_q <= {TID_W{1'b0}};
      flight2_idx_q    <= {SQ_IDX_W{1'b0}};
      flight2_epoch_q  <= 1'b0;
      flight2_bucket_q <= {FILTER_IDX_W{1'b0}};
      flight2_skip_q   <= 1'b0;
    end else begin
      flight1_valid_q  <= accept;
      flight1_thread_q <= offer_thread_q;
      flight1_idx_q    <= offer_idx;
      flight1_epoch_q  <= offer_epoch_q;
      flight1_bucket_q <= offer_bucket;
      flight1_skip_q   <= offer_skip_q;
      flight2_valid_q  <= flight1_valid_q;
      flight2_thread_q <= flight1_thread_q;
      flight2_idx_q    <= flight1_idx_q;
      flight2_epoch_q  <= flight1_epoch_q;
      flight2_bucket_q <= flight1_bucket_q;
      flight2_skip_q   <= flight1_skip_q;
    end
  end

endmodule
