// =============================================================================
// nas_sq_filter.v : per-thread searched-store counting filter
// =============================================================================

module nas_sq_filter (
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
    ldp_filt_addr_c1,
    sq_filt_cnt_c2
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // ---------------------------------------------------------------------------
  // Local sizes
  // ---------------------------------------------------------------------------
  localparam COUNTERS      = NAS_THREADS * FILTER_BUCKETS;
  localparam COUNTER_SEL_W = TID_W + FILTER_IDX_W;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                                   clk;
  input  wire                                   rst_n;

  // increment at pre-commit search
  input  wire                                   filt_inc_valid;
  input  wire [TID_W-1:0]                       filt_inc_thread;
  input  wire [FILTER_IDX_W-1:0]                filt_inc_bucket;

  // decrement at drain ack
  input  wire                                   filt_ack_valid;
  input  wire [TID_W-1:0]                       filt_ack_thread;
  input  wire [FILTER_IDX_W-1:0]                filt_ack_bucket;

  // decrement at the write of an SC or AMO
  input  wire                                   filt_rel_valid;
  input  wire [TID_W-1:0]                       filt_rel_thread;
  input  wire [FILTER_IDX_W-1:0]                filt_rel_bucket;

  // decrements of flushed searched stores
  input  wire                                   filt_dec_valid;
  input  wire [TID_W-1:0]                       filt_dec_thread;
  input  wire [FILTER_BUCKETS*FILTER_DEC_W-1:0] filt_dec_count;

  // read ports
  input  wire [LD_PIPES-1:0]                    ldp_filt_rd_c1;
  input  wire [LD_PIPES*TID_W-1:0]              ldp_filt_thread_c1;
  input  wire [LD_PIPES*WORD_ADDR_W-1:0]        ldp_filt_addr_c1;
  output wire [LD_PIPES*FILTER_CNT_W-1:0]       sq_filt_cnt_c2;

  // ===========================================================================
  // Counters
  // ===========================================================================
  wire [COUNTERS*FILTER_CNT_W-1:0] count_all;

  genvar thread;
  genvar bkt;
  generate
    for (thread = 0; thread < NAS_THREADS; thread = thread + 1) begin : g_thread
      localparam [TID_W-1:0] THREAD_ID = thread;

      for (bkt = 0; bkt < FILTER_BUCKETS; bkt = bkt + 1) begin : g_bucket
        localparam [FILTER_IDX_W-1:0] BUCKET_ID = bkt;

        reg  [FILTER_CNT_W-1:0] count_q;
        wire                    plus;
        wire                    minus_ack;
        wire                    minus_rel;
        wire [FILTER_DEC_W-1:0] minus_flush;
        wire [FILTER_CNT_W-1:0] minus_total;

        assign plus = filt_inc_valid & (filt_inc_thread == THREAD_ID) &
            (filt_inc_bucket == BUCKET_ID);
        assign minus_ack = filt_ack_valid & (filt_ack_thread == THREAD_ID) &
            (filt_ack_bucket == BUCKET_ID);
        assign minus_rel = filt_rel_valid & (filt_rel_thread == THREAD_ID) &
            (filt_rel_bucket == BUCKET_ID);
        assign minus_flush = (filt_dec_valid && (filt_dec_thread == THREAD_ID)) ?
            filt_dec_count[bkt*FILTER_DEC_W+:FILTER_DEC_W] : {FILTER_DEC_W{1'b0}};
        assign minus_total = {{(FILTER_CNT_W - FILTER_DEC_W) {1'b0}}, minus_flush} +
            {{(FILTER_CNT_W - 1) {1'b0}}, minus_ack} + {{(FILTER_CNT_W - 1) {1'b0}}, minus_rel};

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            count_q <= {FILTER_CNT_W{1'b0}};
          end else if (plus || minus_ack || minus_rel ||
                       (minus_flush != {FILTER_DEC_W{1'b0}})) begin
            count_q <= count_q + {{(FILTER_CNT_W - 1) {1'b0}}, plus} - minus_total;
          end
        end

        assign count_all[(thread*FILTER_BUCKETS+bkt)*FILTER_CNT_W+:FILTER_CNT_W] = count_q;
      end
    end
  endgenerate

  // ===========================================================================
  // Read ports
  // ===========================================================================
  genvar pipe;
  generate
    for (pipe = 0; pipe < LD_PIPES; pipe = pipe + 1) begin : g_read
      wire [FILTER_IDX_W-1:0]  bucket_c1;
      wire [COUNTER_SEL_W-1:0] counter_sel_c1;
      reg  [FILTER_CNT_W-1:0]  count_c2_q;

      nas_sq_hash u_hash (
          .word_addr(ldp_filt_addr_c1[pipe*WORD_ADDR_W+:WORD_ADDR_W]),
          .bucket   (bucket_c1)
      );

      assign counter_sel_c1 = {ldp_filt_thread_c1[pipe*TID_W+:TID_W], bucket_c1};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_c2_q <= {FILTER_CNT_W{1'b0}};
        end else if (ldp_filt_rd_c1[pipe]) begin
          count_c2_q <= count_all[counter_sel_c1*FILTER_CNT_W+:FILTER_CNT_W];
        end else begin
          count_c2_q <= {FILTER_CNT_W{1'b0}};
        end
      end

      assign sq_filt_cnt_c2[pipe*FILTER_CNT_W+:FILTER_CNT_W] = count_c2_q;
    end
  endgenerate

endmodule
