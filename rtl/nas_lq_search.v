// =============================================================================
// nas_lq_search.v : store searches, recheck marks and flags
// =============================================================================

module nas_lq_search (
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
    entry_addr,
    entry_mask,
    entry_ag,
    entry_trap,
    entry_store_tail,
    entry_issued,
    entry_fwd_pending,
    entry_fwd_valid,
    entry_fwd_tag,
    entry_fwd_done,
    entry_kill,
    entry_clear,
    coh_flag,
    flag_valid,
    flag_store,
    flag_coh,
    flag_tag,
    mark_valid,
    search_flag,
    search_mark,
    search_thread,
    lq_psearch_done,
    lq_psearch_done_thread,
    lq_psearch_done_tag
);

`include "nas_params.vh"
`include "nas_defs.vh"

  // port 0 resolution, port 1 pre-commit
  localparam integer SEARCH_PORTS = 2;
  localparam integer DONE_LATENCY = PSEARCH_DONE_LAT;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input  wire                                clk;
  input  wire                                rst_n;

  // store searches
  input  wire                                sq_rsearch_valid;
  input  wire [TID_W-1:0]                    sq_rsearch_thread;
  input  wire [TAG_W-1:0]                    sq_rsearch_tag;
  input  wire [WORD_ADDR_W-1:0]              sq_rsearch_addr;
  input  wire [MASK_W-1:0]                   sq_rsearch_mask;
  input  wire                                sq_psearch_valid;
  input  wire [TID_W-1:0]                    sq_psearch_thread;
  input  wire [TAG_W-1:0]                    sq_psearch_tag;
  input  wire [WORD_ADDR_W-1:0]              sq_psearch_addr;
  input  wire [MASK_W-1:0]                   sq_psearch_mask;

  // forward outcome of the deciding compare
  input  wire [LD_PIPES-1:0]                 ldp_fwd_hit_c2;
  input  wire [LD_PIPES*TAG_W-1:0]           ldp_fwd_tag_c2;

  // entry state
  input  wire [LQ_ENTRIES-1:0]               entry_valid;
  input  wire [LQ_ENTRIES*TID_W-1:0]         entry_thread;
  input  wire [LQ_ENTRIES*PA_W-1:0]          entry_addr;
  input  wire [LQ_ENTRIES*MASK_W-1:0]        entry_mask;
  input  wire [LQ_ENTRIES-1:0]               entry_ag;
  input  wire [LQ_ENTRIES-1:0]               entry_trap;
  input  wire [LQ_ENTRIES*TAG_W-1:0]         entry_store_tail;
  input  wire [LQ_ENTRIES-1:0]               entry_issued;
  input  wire [LQ_ENTRIES-1:0]               entry_fwd_pending;
  input  wire [LQ_ENTRIES-1:0]               entry_fwd_valid;
  input  wire [LQ_ENTRIES*TAG_W-1:0]         entry_fwd_tag;
  input  wire [LQ_ENTRIES-1:0]               entry_fwd_done;
  input  wire [LQ_ENTRIES-1:0]               entry_kill;
  input  wire [LQ_ENTRIES-1:0]               entry_clear;

  // coherence flags
  input  wire [LQ_ENTRIES-1:0]               coh_flag;

  // flags and marks
  output wire [LQ_ENTRIES-1:0]               flag_valid;
  output wire [LQ_ENTRIES-1:0]               flag_store;
  output wire [LQ_ENTRIES-1:0]               flag_coh;
  output wire [LQ_ENTRIES*TAG_W-1:0]         flag_tag;
  output wire [LQ_ENTRIES-1:0]               mark_valid;
  output wire [SEARCH_PORTS*LQ_ENTRIES-1:0]  search_flag;
  output wire [SEARCH_PORTS*LQ_ENTRIES-1:0]  search_mark;
  output wire [SEARCH_PORTS*TID_W-1:0]       search_thread;

  // pre-commit search report
  output wire                                lq_psearch_done;
  output wire [TID_W-1:0]                    lq_psearch_done_thread;
  output wire [TAG_W-1:0]                    lq_psearch_done_tag;

  // ===========================================================================
  // Age compare
  // ===========================================================================
  `include "nas_age_fn.vh"

  // ===========================================================================
  // Search ports
  // ===========================================================================
  wire [SEARCH_PORTS-1:0]                    port_valid;
  wire [SEARCH_PORTS*TID_W-1:0]              port_thread;
  wire [SEARCH_PORTS*TAG_W-1:0]              port_tag;
  wire [SEARCH_PORTS*WORD_ADDR_W-1:0]        port_addr;
  wire [SEARCH_PORTS*MASK_W-1:0]             port_mask;

  assign port_valid  = {sq_psearch_valid, sq_rsearch_valid};
  assign port_thread = {sq_psearch_thread, sq_rsearch_thread};
  assign port_tag    = {sq_psearch_tag, sq_rsearch_tag};
  assign port_addr   = {sq_psearch_addr, sq_rsearch_addr};
  assign port_mask   = {sq_psearch_mask, sq_rsearch_mask};

  // ===========================================================================
  // Stage 1: address, thread and age compare, registered
  // ===========================================================================
  // Issued and forwarding state is applied one cycle later, against the entry
  // as it is then. A load selected in the search cycle is then issued and
  // forward-pending, and a forward outcome of the search cycle is then saved.
  reg  [SEARCH_PORTS*LQ_ENTRIES-1:0]         match;
  reg  [SEARCH_PORTS*LQ_ENTRIES-1:0]         match_q;
  reg  [SEARCH_PORTS*TAG_W-1:0]              tag_q;
  reg  [SEARCH_PORTS*TID_W-1:0]              thread_q;
  integer                                    search_port;
  integer                                    search_entry;

  always @(*) begin
    for (search_port = 0; search_port < SEARCH_PORTS; search_port = search_port + 1) begin
      for (search_entry = 0; search_entry < LQ_ENTRIES; search_entry = search_entry + 1) begin
        match[search_port*LQ_ENTRIES+search_entry] =
            port_valid[search_port] && entry_valid[search_entry] &&
            entry_ag[search_entry] && !entry_trap[search_entry] &&
            (entry_thread[search_entry*TID_W+:TID_W] == port_thread[search_port*TID_W+:TID_W]) &&
            (entry_addr[search_entry*PA_W+WORD_OFS_W+:WORD_ADDR_W] ==
             port_addr[search_port*WORD_ADDR_W+:WORD_ADDR_W]) &&
            ((entry_mask[search_entry*MASK_W+:MASK_W] & port_mask[search_port*MASK_W+:MASK_W]) !=
             {MASK_W{1'b0}}) &&
            tag_older(port_tag[search_port*TAG_W+:TAG_W],
                      entry_store_tail[search_entry*TAG_W+:TAG_W]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_q  <= {(SEARCH_PORTS * LQ_ENTRIES) {1'b0}};
      tag_q    <= {(SEARCH_PORTS * TAG_W) {1'b0}};
      thread_q <= {(SEARCH_PORTS * TID_W) {1'b0}};
    end else begin
      match_q  <= match;
      tag_q    <= port_tag;
      thread_q <= port_thread;
    end
  end

  assign search_thread = thread_q;

  // ===========================================================================
  // Stage 2: port-level tag compares
  // ===========================================================================
  wire [TAG_W-1:0]                           tag_res;
  wire [TAG_W-1:0]                           tag_pre;
  wire [TAG_W-1:0]                           tag_youngest;
  reg  [LD_PIPES*SEARCH_PORTS-1:0]           port_covered;
  integer                                    cover_pipe;
  integer                                    cover_port;

  assign tag_res      = tag_q[0+:TAG_W];
  assign tag_pre      = tag_q[TAG_W+:TAG_W];
  assign tag_youngest = tag_older(tag_res, tag_pre) ? tag_pre : tag_res;

  // the load forwarded from the searching store or a younger one
  always @(*) begin
    for (cover_pipe = 0; cover_pipe < LD_PIPES; cover_pipe = cover_pipe + 1) begin
      for (cover_port = 0; cover_port < SEARCH_PORTS; cover_port = cover_port + 1) begin
        port_covered[cover_pipe*SEARCH_PORTS+cover_port] =
            ldp_fwd_hit_c2[cover_pipe] &&
            !tag_older(ldp_fwd_tag_c2[cover_pipe*TAG_W+:TAG_W], tag_q[cover_port*TAG_W+:TAG_W]);
      end
    end
  end

  // ===========================================================================
  // Stage 2: per-entry marks and flags
  // ===========================================================================
  genvar entry;
  generate
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin : g_entry
      localparam integer PIPE = entry % LD_PIPES;

      reg                                    mark_valid_q;
      reg  [TAG_W-1:0]                       mark_tag_q;
      reg                                    flag_valid_q;
      reg                                    flag_store_q;
      reg                                    flag_coh_q;
      reg  [TAG_W-1:0]                       flag_tag_q;

      wire [TAG_W-1:0]                       fwd_tag;
      wire                                   live;
      wire [SEARCH_PORTS-1:0]                hit;
      wire [SEARCH_PORTS-1:0]                fwd_ok;
      wire [SEARCH_PORTS-1:0]                direct;
      wire [SEARCH_PORTS-1:0]                marking;
      wire [TAG_W-1:0]                       hit_tag;
      wire                                   mark_new;
      wire                                   mark_newer;
      wire                                   merged_valid;
      wire [TAG_W-1:0]                       merged_tag;
      wire                                   mark_covered;
      wire                                   mark_flag;
      wire                                   store_flag;
      wire [TAG_W-1:0]                       new_tag;

      assign fwd_tag = entry_fwd_tag[entry*TAG_W+:TAG_W];
      assign live    = entry_valid[entry] && !entry_kill[entry] && entry_issued[entry];
      assign hit     = {match_q[LQ_ENTRIES+entry], match_q[entry]};

      // saved forwarding-store tag invalid or older than the store
      assign fwd_ok[0] = !entry_fwd_valid[entry] || tag_older(fwd_tag, tag_res);
      assign fwd_ok[1] = !entry_fwd_valid[entry] || tag_older(fwd_tag, tag_pre);

      assign direct  = hit & fwd_ok & {SEARCH_PORTS{live && !entry_fwd_pending[entry]}};
      assign marking = hit & {SEARCH_PORTS{live && entry_fwd_pending[entry]}};

      // The forward condition only gets easier for younger stores, so the
      // youngest hitting store is always among those that flag.
      assign hit_tag = (hit == 2'b11) ? tag_youngest : (hit[0] ? tag_res : tag_pre);

      // youngest marking store
      assign mark_new     = |marking;
      assign mark_newer   = !mark_valid_q || tag_older(mark_tag_q, hit_tag);
      assign merged_valid = mark_valid_q || mark_new;
      assign merged_tag   = (mark_new && mark_newer) ? hit_tag : mark_tag_q;

      // A mark set in the cycle of the forward outcome is resolved with it.
      assign mark_covered = ldp_fwd_hit_c2[PIPE] && !tag_older(ldp_fwd_tag_c2[PIPE*TAG_W+:TAG_W],
                                                                mark_tag_q);
      assign mark_flag    = entry_fwd_done[entry] &&
                            ((mark_valid_q && !mark_covered) ||
                             (marking[0] && !port_covered[PIPE*SEARCH_PORTS+0]) ||
                             (marking[1] && !port_covered[PIPE*SEARCH_PORTS+1]));

      assign store_flag = (|direct) || mark_flag;
      assign new_tag    = entry_fwd_pending[entry] ? merged_tag : hit_tag;

      // The youngest flagging store sets the training tag, because the
      // load takes its value from that store once it executes again.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mark_valid_q <= 1'b0;
          mark_tag_q   <= {TAG_W{1'b0}};
          flag_valid_q <= 1'b0;
          flag_store_q <= 1'b0;
          flag_coh_q   <= 1'b0;
          flag_tag_q   <= {TAG_W{1'b0}};
        end else if (entry_clear[entry]) begin
          mark_valid_q <= 1'b0;
          flag_valid_q <= 1'b0;
          flag_store_q <= 1'b0;
          flag_coh_q   <= 1'b0;
        end else begin
          mark_valid_q <= merged_valid && !entry_fwd_done[entry];
          if (mark_new) begin
            mark_tag_q <= merged_tag;
          end
          flag_valid_q <= flag_valid_q || store_flag || coh_flag[entry];
          flag_store_q <= flag_store_q || store_flag;
          flag_coh_q   <= flag_coh_q || coh_flag[entry];
          if (store_flag && (!flag_store_q || tag_older(flag_tag_q, new_tag))) begin
            flag_tag_q <= new_tag;
          end
        end
      end

      assign flag_valid[entry]                 = flag_valid_q;
      assign flag_store[entry]                 = flag_store_q;
      assign flag_coh[entry]                   = flag_coh_q;
      assign flag_tag[entry*TAG_W+:TAG_W]      = flag_tag_q;
      assign mark_valid[entry]                 = mark_valid_q;
      assign search_flag[entry]                = direct[0];
      assign search_flag[LQ_ENTRIES+entry]     = direct[1];
      assign search_mark[entry]                = marking[0];
      assign search_mark[LQ_ENTRIES+entry]     = marking[1];
    end
  endgenerate

  // ===========================================================================
  // Pre-commit search report
  // ===========================================================================
  // A search in cycle S sets flags at the end of S+1. A mark on a load
  // selected in S is judged at its deciding compare, c2 or the FP1 compare of
  // a walk in S+3, so it becomes a flag at the end of S+3 and the request
  // register holds it in S+5. The report is made in S+5.
  reg  [DONE_LATENCY-1:0]                    done_valid_q;
  reg  [DONE_LATENCY*TID_W-1:0]              done_thread_q;
  reg  [DONE_LATENCY*TAG_W-1:0]              done_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q  <= {DONE_LATENCY{1'b0}};
      done_thread_q <= {(DONE_LATENCY * TID_W) {1'b0}};
      done_tag_q    <= {(DONE_LATENCY * TAG_W) {1'b0}};
    end else begin
      done_valid_q  <= {done_valid_q[DONE_LATENCY-2:0], sq_psearch_valid};
      done_thread_q <= {done_thread_q[(DONE_LATENCY-1)*TID_W-1:0], sq_psearch_thread};
      done_tag_q    <= {done_tag_q[(DONE_LATENCY-1)*TAG_W-1:0], sq_psearch_tag};
    end
  end

  assign lq_psearch_done        = done_valid_q[DONE_LATENCY-1];
  assign lq_psearch_done_thread = done_thread_q[(DONE_LATENCY-1)*TID_W+:TID_W];
  assign lq_psearch_done_tag    = done_tag_q[(DONE_LATENCY-1)*TAG_W+:TAG_W];

endmodule
