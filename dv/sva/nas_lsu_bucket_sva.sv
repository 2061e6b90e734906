// =============================================================================
// nas_lsu_bucket_sva.sv : filter exemption by a clear table bucket
// =============================================================================

// A load whose table bucket holds no older way of its partial tag and bytes,
// with its floor bit clear and no SC or AMO of the thread in the SQ, is
// exempt from the filter wait and reads the L1. The floor bit is set by the
// floor of the load's bucket, or by its thread's word floor when that holds
// the load's bucket and partial tag. That is safe only while no
// store counted in its filter read writes one of its bytes. The counted
// stores are taken as the plain SQ entries that are searched at the load's
// c1 read, which holds every store of the count and the stores searched in
// that cycle, whose count comes one cycle later.
module nas_lsu_bucket_sva (
    clk,
    rst_sync_n,
    sq_valid,
    sq_thread,
    sq_tag,
    sq_word_addr,
    sq_mask,
    sq_searched,
    sq_resolved,
    amo_sq_atomic,
    ldp_filt_rd_c1,
    ldp_filt_addr_c1,
    lq_rd_thread_c1,
    lq_rd_mask_c1,
    lq_rd_store_tail_c1,
    exempt_c2,
    exempt_thread_c2,
    exempt_tail_c2
);

`include "nas_params.vh"

  input logic                              clk;
  input logic                              rst_sync_n;
  input logic [SQ_ENTRIES-1:0]             sq_valid;
  input logic [SQ_ENTRIES-1:0]             sq_thread;
  input logic [SQ_ENTRIES*TAG_W-1:0]       sq_tag;
  input logic [SQ_ENTRIES*WORD_ADDR_W-1:0] sq_word_addr;
  input logic [SQ_ENTRIES*MASK_W-1:0]      sq_mask;
  input logic [SQ_ENTRIES-1:0]             sq_searched;
  input logic [SQ_ENTRIES-1:0]             sq_resolved;
  input logic [SQ_ENTRIES-1:0]             amo_sq_atomic;
  input logic [LD_PIPES-1:0]               ldp_filt_rd_c1;
  input logic [LD_PIPES*WORD_ADDR_W-1:0]   ldp_filt_addr_c1;
  input logic [LD_PIPES-1:0]               lq_rd_thread_c1;
  input logic [LD_PIPES*MASK_W-1:0]        lq_rd_mask_c1;
  input logic [LD_PIPES*TAG_W-1:0]         lq_rd_store_tail_c1;
  input logic [LD_PIPES-1:0]               exempt_c2;
  input logic [LD_PIPES-1:0]               exempt_thread_c2;
  input logic [LD_PIPES*TAG_W-1:0]         exempt_tail_c2;

`include "nas_age_fn.vh"

  // ===========================================================================
  // Counted stores on the load's bytes at its c1 read
  // ===========================================================================
  // Registered like the table's ways, and held while the pipe reads nothing,
  // so the FP1 compare of a walk is judged against the read of its load.
  logic [SQ_ENTRIES-1:0] counted_c1 [LD_PIPES];
  logic [SQ_ENTRIES-1:0] counted_c2_q [LD_PIPES];

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      for (int e = 0; e < SQ_ENTRIES; e++) begin
        counted_c1[p][e] =
            sq_valid[e] && sq_searched[e] && sq_resolved[e] && !amo_sq_atomic[e] &&
            sq_thread[e] == lq_rd_thread_c1[p] &&
            sq_word_addr[e*WORD_ADDR_W+:WORD_ADDR_W] == ldp_filt_addr_c1[p*WORD_ADDR_W+:WORD_ADDR_W] &&
            (sq_mask[e*MASK_W+:MASK_W] & lq_rd_mask_c1[p*MASK_W+:MASK_W]) != '0 &&
            tag_older(sq_tag[e*TAG_W+:TAG_W], lq_rd_store_tail_c1[p*TAG_W+:TAG_W]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      for (int p = 0; p < LD_PIPES; p++) counted_c2_q[p] <= '0;
    end else begin
      for (int p = 0; p < LD_PIPES; p++) begin
        if (ldp_filt_rd_c1[p]) counted_c2_q[p] <= counted_c1[p];
      end
    end
  end

  // ===========================================================================
  // SC or AMO of the thread older than the load at the compare
  // ===========================================================================
  logic [LD_PIPES-1:0] atomic_older;
  logic [LD_PIPES-1:0] store_counted;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      atomic_older[p]  = 1'b0;
      store_counted[p] = counted_c2_q[p] != '0;
      for (int e = 0; e < SQ_ENTRIES; e++) begin
        if (sq_valid[e] && amo_sq_atomic[e] && sq_thread[e] == exempt_thread_c2[p] &&
            tag_older(sq_tag[e*TAG_W+:TAG_W], exempt_tail_c2[p*TAG_W+:TAG_W])) begin
          atomic_older[p] = 1'b1;
        end
      end
    end
  end

  a_bucket_exempt_no_counted_store :
  assert property (@(posedge clk) disable iff (!rst_sync_n) (exempt_c2 & store_counted) == '0);

  a_bucket_exempt_no_atomic :
  assert property (@(posedge clk) disable iff (!rst_sync_n) (exempt_c2 & atomic_older) == '0);

endmodule

// The rule is judged at the FP compare, also for a walking load, whose ways
// and floor bit are the same at its FP1 compare. A load that traps reads no table
// bucket, so it is left out.
bind nas_lsu nas_lsu_bucket_sva u_bucket_sva (
    .clk                (clk),
    .rst_sync_n         (rst_sync_n),
    .sq_valid           (sq_valid),
    .sq_thread          (sq_thread),
    .sq_tag             (sq_tag),
    .sq_word_addr       (sq_word_addr),
    .sq_mask            (sq_mask),
    .sq_searched        (u_sq.entry_searched),
    .sq_resolved        (u_sq.entry_resolved),
    .amo_sq_atomic      (amo_sq_atomic),
    .ldp_filt_rd_c1     (ldp_filt_rd_c1),
    .ldp_filt_addr_c1   (ldp_filt_addr_c1),
    .lq_rd_thread_c1    (lq_rd_thread_c1),
    .lq_rd_mask_c1      (lq_rd_mask_c1),
    .lq_rd_store_tail_c1(lq_rd_store_tail_c1),
    .exempt_c2          ({g_ldpipe[1].u_ldpipe.c2_first && !g_ldpipe[1].u_ldpipe.c2_trap_q &&
                          g_ldpipe[1].u_ldpipe.c2_bucket_exempt,
                          g_ldpipe[0].u_ldpipe.c2_first && !g_ldpipe[0].u_ldpipe.c2_trap_q &&
                          g_ldpipe[0].u_ldpipe.c2_bucket_exempt}),
    .exempt_thread_c2   ({g_ldpipe[1].u_ldpipe.c2_thread_q, g_ldpipe[0].u_ldpipe.c2_thread_q}),
    .exempt_tail_c2     ({g_ldpipe[1].u_ldpipe.c2_store_tail_q,
                          g_ldpipe[0].u_ldpipe.c2_store_tail_q})
);
