// =============================================================================
// nas_sq_filter_formal.sv : proof harness of the searched-store filter
// =============================================================================

module nas_sq_filter_formal (
    clk,
    rst_n,
    filt_inc_valid,
    filt_inc_thread,
    filt_inc_bucket,
    filt_ack_valid,
    filt_ack_thread,
    filt_ack_bucket,
    filt_rel_valid,
    filt_rel_thread,
    filt_rel_bucket,
    filt_dec_valid,
    filt_dec_thread,
    filt_dec_count,
    ldp_filt_rd_c1,
    ldp_filt_thread_c1,
    ldp_filt_addr_c1
);

`include "nas_params.vh"
  localparam COUNTERS    = NAS_THREADS * FILTER_BUCKETS;
  localparam CNT_MAX     = (1 << FILTER_CNT_W) - 1;
  localparam STORED_W    = FILTER_CNT_W + 1;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire                                  clk;
  input wire                                  rst_n;
  input wire                                  filt_inc_valid;
  input wire [TID_W-1:0]                      filt_inc_thread;
  input wire [FILTER_IDX_W-1:0]               filt_inc_bucket;
  input wire                                  filt_ack_valid;
  input wire [TID_W-1:0]                      filt_ack_thread;
  input wire [FILTER_IDX_W-1:0]               filt_ack_bucket;
  input wire                                  filt_rel_valid;
  input wire [TID_W-1:0]                      filt_rel_thread;
  input wire [FILTER_IDX_W-1:0]               filt_rel_bucket;
  input wire                                  filt_dec_valid;
  input wire [TID_W-1:0]                      filt_dec_thread;
  input wire [FILTER_BUCKETS*FILTER_DEC_W-1:0] filt_dec_count;
  input wire [LD_PIPES-1:0]                   ldp_filt_rd_c1;
  input wire [LD_PIPES*TID_W-1:0]             ldp_filt_thread_c1;
  input wire [LD_PIPES*WORD_ADDR_W-1:0]       ldp_filt_addr_c1;

  // ===========================================================================
  // Design
  // ===========================================================================
  wire [LD_PIPES*FILTER_CNT_W-1:0] sq_filt_cnt_c2;

  nas_sq_filter u_filter (
      .clk                  (clk),
      .rst_n                (rst_n),
      .filt_inc_valid       (filt_inc_valid),
      .filt_inc_thread      (filt_inc_thread),
      .filt_inc_bucket      (filt_inc_bucket),
      .filt_ack_valid       (filt_ack_valid),
      .filt_ack_thread      (filt_ack_thread),
      .filt_ack_bucket      (filt_ack_bucket),
      .filt_rel_valid       (filt_rel_valid),
      .filt_rel_thread      (filt_rel_thread),
      .filt_rel_bucket      (filt_rel_bucket),
      .filt_dec_valid       (filt_dec_valid),
      .filt_dec_thread(filt_dec_thread),
      .filt_dec_count       (filt_dec_count),
      .ldp_filt_rd_c1       (ldp_filt_rd_c1),
      .ldp_filt_thread_c1   (ldp_filt_thread_c1),
      .ldp_filt_addr_c1     (ldp_filt_addr_c1),
      .sq_filt_cnt_c2       (sq_filt_cnt_c2)
  );

  // ===========================================================================
  // Counted stores
  // ===========================================================================
  // Stores counted at their search and not yet removed by a drain ack or a
  // flush, per thread and bucket.
  reg                          started_q = 1'b0;
  reg  [COUNTERS*STORED_W-1:0] stored_q;
  reg  [COUNTERS*STORED_W-1:0] stored_next;
  reg  [COUNTERS-1:0]          plus;
  reg  [COUNTERS-1:0]          minus_ack;
  reg  [COUNTERS-1:0]          minus_rel;
  reg  [COUNTERS*STORED_W-1:0] minus_flush;

  always @(posedge clk) started_q <= 1'b1;

  always @(*) begin
    for (int t = 0; t < NAS_THREADS; t++) begin
      for (int b = 0; b < FILTER_BUCKETS; b++) begin
        int c;
        c = t * FILTER_BUCKETS + b;
        plus[c] = filt_inc_valid && filt_inc_thread == TID_W'(t) &&
                  filt_inc_bucket == FILTER_IDX_W'(b);
        minus_ack[c] = filt_ack_valid && filt_ack_thread == TID_W'(t) &&
                       filt_ack_bucket == FILTER_IDX_W'(b);
        minus_rel[c] = filt_rel_valid && filt_rel_thread == TID_W'(t) &&
                       filt_rel_bucket == FILTER_IDX_W'(b);
        minus_flush[c*STORED_W+:STORED_W] =
            (filt_dec_valid && filt_dec_thread == TID_W'(t)) ?
            STORED_W'(filt_dec_count[b*FILTER_DEC_W+:FILTER_DEC_W]) : '0;
        stored_next[c*STORED_W+:STORED_W] = stored_q[c*STORED_W+:STORED_W] +
            STORED_W'(plus[c]) - STORED_W'(minus_ack[c]) - STORED_W'(minus_rel[c]) -
            minus_flush[c*STORED_W+:STORED_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stored_q <= '0;
    else stored_q <= stored_next;
  end

  // ===========================================================================
  // Input assumptions
  // ===========================================================================
  // A drain ack and a flush only remove stores that were counted in an
  // earlier cycle, and one bucket never counts more stores than the queue
  // holds.
  for (genvar c = 0; c < COUNTERS; c++) begin : g_assume
    wire [STORED_W-1:0] removed = STORED_W'(minus_ack[c]) + STORED_W'(minus_rel[c]) +
                                  minus_flush[c*STORED_W+:STORED_W];

    always @(*) begin
      assume (removed <= stored_q[c*STORED_W+:STORED_W]);
      assume (stored_next[c*STORED_W+:STORED_W] <= STORED_W'(SQ_ENTRIES));
    end
  end

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // ===========================================================================
  // Counters
  // ===========================================================================
  // Each counter holds its count of stores, so it neither drops below zero
  // nor passes its maximum.
  for (genvar t = 0; t < NAS_THREADS; t++) begin : g_thread
    for (genvar b = 0; b < FILTER_BUCKETS; b++) begin : g_bucket
      localparam C = t * FILTER_BUCKETS + b;

      wire [FILTER_CNT_W-1:0] count = u_filter.g_thread[t].g_bucket[b].count_q;
      wire [STORED_W:0]       up    = {2'b00, count} + (STORED_W + 1)'(plus[C]);
      wire [STORED_W:0]       down  = (STORED_W + 1)'(minus_ack[C]) + (STORED_W + 1)'(minus_rel[C]) +
                                      (STORED_W + 1)'(minus_flush[C*STORED_W+:STORED_W]);

      always @(*) begin
        if (rst_n) begin
          a_count_exact : assert (STORED_W'(count) == stored_q[C*STORED_W+:STORED_W]);
          a_no_underflow : assert (down <= up);
          a_no_overflow : assert (up - down <= (STORED_W + 1)'(CNT_MAX));
        end
      end
    end
  end

  // ===========================================================================
  // Read ports
  // ===========================================================================
  // The bucket of a word address is the XOR of its bits of equal position
  // modulo the bucket index width.
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_read
    wire [WORD_ADDR_W-1:0]  addr = ldp_filt_addr_c1[p*WORD_ADDR_W+:WORD_ADDR_W];
    wire [TID_W-1:0]        read_thread = ldp_filt_thread_c1[p*TID_W+:TID_W];
    reg  [FILTER_IDX_W-1:0] read_bucket;
    reg                     read_q;
    reg  [STORED_W-1:0]     expect_q;
    wire [FILTER_CNT_W-1:0] read_count = sq_filt_cnt_c2[p*FILTER_CNT_W+:FILTER_CNT_W];

    always @(*) begin
      read_bucket = '0;
      for (int k = 0; k < WORD_ADDR_W; k++) begin
        read_bucket[k%FILTER_IDX_W] = read_bucket[k%FILTER_IDX_W] ^ addr[k];
      end
    end

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_q   <= 1'b0;
        expect_q <= '0;
      end else begin
        read_q   <= ldp_filt_rd_c1[p];
        expect_q <= stored_q[(read_thread*FILTER_BUCKETS+read_bucket)*STORED_W+:STORED_W];
      end
    end

    always @(*) begin
      if (rst_n && read_q) begin
        a_filter_read : assert (STORED_W'(read_count) == expect_q);
        a_filter_hit : assert (expect_q == '0 || read_count != '0);
      end
    end
  end

endmodule
