// =============================================================================
// tb_nas_dc_stpipe.sv : drain and probe pipe unit test
// =============================================================================

module tb_nas_dc_stpipe;

  `include "nas_dc_params.vh"

  localparam integer RESET_LEN = 4;
  localparam integer RUN_DELAY = 3;
  localparam integer WATCHDOG = 8000;
  localparam integer POOL_TAGS = 12;
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;
  localparam real RATE_FULL = 0.95;
  localparam real RATE_HALF = 0.45;

  // ===========================================================================
  // Clock, reset and DUT nets
  // ===========================================================================
  logic                             clk;
  logic                             rst_n;
  logic                             dc_run;

  logic                             l1dr_req_valid;
  logic [             DC_TID_W-1:0] l1dr_req_thread;
  logic [            DC_KIND_W-1:0] l1dr_req_kind;
  logic [              DC_PA_W-1:0] l1dr_req_addr;
  logic [            DC_WORD_W-1:0] l1dr_req_data;
  logic [            DC_MASK_W-1:0] l1dr_req_mask;
  wire                              l1dr_req_ready;
  wire                              l1dr_resp_valid;
  wire  [          DC_STATUS_W-1:0] l1dr_resp_status;
  wire  [       DC_MSHR_PORT_W-1:0] l1dr_resp_mshr;
  wire  [           DC_CAUSE_W-1:0] stp_cause_s2;

  wire                              stp_rd_s0;
  wire  [             DC_SET_W-1:0] stp_set_s0;
  logic [     DC_WAYS*DC_TAG_W-1:0] tag_tags_s1;
  logic [              DC_WAYS-1:0] tag_valid_s1;
  logic [              DC_WAYS-1:0] tag_unique_s1;
  logic [              DC_WAYS-1:0] tag_dirty_s1;
  wire                              stp_tag_wr_s1;
  wire  [             DC_SET_W-1:0] stp_tag_set_s1;
  wire  [             DC_WAY_W-1:0] stp_tag_way_s1;
  wire  [             DC_TAG_W-1:0] stp_tag_tag_s1;
  wire                              stp_st_we_s1;
  wire  [             DC_SET_W-1:0] stp_st_set_s1;
  wire  [             DC_WAY_W-1:0] stp_st_way_s1;
  wire                              stp_st_valid_s1;
  wire                              stp_st_unique_s1;
  wire  [            DC_LINE_W-1:0] stp_st_line_s1;
  wire                              stp_dirty_we_s1;
  wire  [             DC_SET_W-1:0] stp_dirty_set_s1;
  wire  [             DC_WAY_W-1:0] stp_dirty_way_s1;
  wire                              stp_touch_s1;
  wire  [             DC_SET_W-1:0] stp_touch_set_s1;
  wire  [             DC_WAY_W-1:0] stp_touch_way_s1;
  wire                              stp_unlock_s1;

  logic                             tag_lock_valid;
  logic [            DC_LINE_W-1:0] tag_lock_line;
  logic                             ldp0_locked_l1;
  logic                             ldp0_locked_l2;
  logic [            DC_LINE_W-1:0] ldp0_locked_line_l1;
  logic [            DC_LINE_W-1:0] ldp0_locked_line_l2;

  wire  [            DC_LINE_W-1:0] stp_line_s1;
  logic                             mshr_match_s1;
  logic [            DC_MSHR_W-1:0] mshr_match_id_s1;
  logic                             mshr_match_upg_s1;
  logic [              DC_WAYS-1:0] mshr_leaving_s1;
  logic                             wb_match_s1;
  wire                              stp_alloc_req_s1;
  wire  [            DC_GROW_W-1:0] stp_alloc_grow_s1;
  wire  [             DC_WAY_W-1:0] stp_alloc_way_s1;
  wire                              stp_alloc_hold_s1;
  logic                             mshr_alloc_gnt_s1;
  logic [            DC_MSHR_W-1:0] mshr_alloc_id_s1;
  logic [           DC_CAUSE_W-1:0] mshr_alloc_cause_s1;

  logic                             prb_req;
  logic [            DC_LINE_W-1:0] prb_req_line;
  logic                             prb_req_cap;
  wire                              prb_gnt_s0;
  wire                              prb_done_s2;
  wire  [            DC_PERM_W-1:0] prb_held_s2;
  wire  [            DC_PERM_W-1:0] prb_left_s2;
  wire                              prb_dirty_s2;
  wire  [         DC_LINE_BITS-1:0] stp_line_data_s2;

  logic                             mshr_ev_req;
  logic [            DC_MSHR_W-1:0] mshr_ev_id;
  logic [             DC_SET_W-1:0] mshr_ev_set;
  logic [             DC_WAY_W-1:0] mshr_ev_way;
  logic [            DC_LINE_W-1:0] mshr_ev_line;
  logic [              DC_WB_W-1:0] mshr_ev_wb;
  wire                              mshr_ev_gnt_s0;
  wire                              ev_done_s2;
  wire  [            DC_MSHR_W-1:0] ev_id_s2;
  wire  [              DC_WB_W-1:0] ev_wb_s2;
  wire                              ev_present_s2;
  wire  [            DC_PERM_W-1:0] ev_held_s2;
  wire                              ev_dirty_s2;

  logic                             mshr_fl_req;
  logic [            DC_MSHR_W-1:0] mshr_fl_id;
  logic [             DC_SET_W-1:0] mshr_fl_set;
  logic [             DC_WAY_W-1:0] mshr_fl_way;
  logic [             DC_TAG_W-1:0] mshr_fl_tag;
  logic                             mshr_fl_unique;
  logic                             mshr_fl_wtag;
  wire                              mshr_fl_gnt_s0;
  wire                              stp_fill_s1;
  wire  [            DC_MSHR_W-1:0] stp_fill_id_s1;
  wire                              stp_upg_lost_s1;
  wire  [            DC_MSHR_W-1:0] stp_upg_lost_id_s1;

  logic [DC_LD_PORTS*DC_LINE_W-1:0] ldp_line_l1;
  logic [          DC_LD_PORTS-1:0] ldp_half_l1;
  wire  [  DC_LD_PORTS*DC_WAYS-1:0] stp_wq_ways_l1;
  wire                              stp_wq_req;
  wire                              stp_wq_write;
  wire  [            DC_BANK_W-1:0] stp_wq_bank;
  wire  [             DC_ROW_W-1:0] stp_wq_row;
  wire  [          DC_ROW_BITS-1:0] stp_wq_wdata;
  logic                             data_wq_gnt;
  wire                              stp_lread_s1;
  wire  [             DC_SET_W-1:0] stp_lread_set_s1;
  wire  [             DC_WAY_W-1:0] stp_lread_way_s1;
  logic [ DC_BANKS*DC_ROW_BITS-1:0] data_rdata;
  wire  [        DC_WQ_ENTRIES-1:0] stp_wq_busy;

  nas_dc_stpipe dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .dc_run             (dc_run),
      .l1dr_req_valid     (l1dr_req_valid),
      .l1dr_req_thread    (l1dr_req_thread),
      .l1dr_req_kind      (l1dr_req_kind),
      .l1dr_req_addr      (l1dr_req_addr),
      .l1dr_req_data      (l1dr_req_data),
      .l1dr_req_mask      (l1dr_req_mask),
      .l1dr_req_ready     (l1dr_req_ready),
      .l1dr_resp_valid    (l1dr_resp_valid),
      .l1dr_resp_status   (l1dr_resp_status),
      .l1dr_resp_mshr     (l1dr_resp_mshr),
      .stp_cause_s2       (stp_cause_s2),
      .stp_rd_s0          (stp_rd_s0),
      .stp_set_s0         (stp_set_s0),
      .tag_tags_s1        (tag_tags_s1),
      .tag_valid_s1       (tag_valid_s1),
      .tag_unique_s1      (tag_unique_s1),
      .tag_dirty_s1       (tag_dirty_s1),
      .stp_tag_wr_s1      (stp_tag_wr_s1),
      .stp_tag_set_s1     (stp_tag_set_s1),
      .stp_tag_way_s1     (stp_tag_way_s1),
      .stp_tag_tag_s1     (stp_tag_tag_s1),
      .stp_st_we_s1       (stp_st_we_s1),
      .stp_st_set_s1      (stp_st_set_s1),
      .stp_st_way_s1      (stp_st_way_s1),
      .stp_st_valid_s1    (stp_st_valid_s1),
      .stp_st_unique_s1   (stp_st_unique_s1),
      .stp_st_line_s1     (stp_st_line_s1),
      .stp_dirty_we_s1    (stp_dirty_we_s1),
      .stp_dirty_set_s1   (stp_dirty_set_s1),
      .stp_dirty_way_s1   (stp_dirty_way_s1),
      .stp_touch_s1       (stp_touch_s1),
      .stp_touch_set_s1   (stp_touch_set_s1),
      .stp_touch_way_s1   (stp_touch_way_s1),
      .stp_unlock_s1      (stp_unlock_s1),
      .tag_lock_valid     (tag_lock_valid),
      .tag_lock_line      (tag_lock_line),
      .ldp0_locked_l1     (ldp0_locked_l1),
      .ldp0_locked_l2     (ldp0_locked_l2),
      .ldp0_locked_line_l1(ldp0_locked_line_l1),
      .ldp0_locked_line_l2(ldp0_locked_line_l2),
      .stp_line_s1        (stp_line_s1),
      .mshr_match_s1      (mshr_match_s1),
      .mshr_match_id_s1   (mshr_match_id_s1),
      .mshr_match_upg_s1  (mshr_match_upg_s1),
      .mshr_leaving_s1    (mshr_leaving_s1),
      .wb_match_s1        (wb_match_s1),
      .stp_alloc_req_s1   (stp_alloc_req_s1),
      .stp_alloc_grow_s1  (stp_alloc_grow_s1),
      .stp_alloc_way_s1   (stp_alloc_way_s1),
      .stp_alloc_hold_s1  (stp_alloc_hold_s1),
      .mshr_alloc_gnt_s1  (mshr_alloc_gnt_s1),
      .mshr_alloc_id_s1   (mshr_alloc_id_s1),
      .mshr_alloc_cause_s1(mshr_alloc_cause_s1),
      .prb_req            (prb_req),
      .prb_req_line       (prb_req_line),
      .prb_req_cap        (prb_req_cap),
      .prb_gnt_s0         (prb_gnt_s0),
      .prb_done_s2        (prb_done_s2),
      .prb_held_s2        (prb_held_s2),
      .prb_left_s2        (prb_left_s2),
      .prb_dirty_s2       (prb_dirty_s2),
      .stp_line_data_s2   (stp_line_data_s2),
      .mshr_ev_req        (mshr_ev_req),
      .mshr_ev_id         (mshr_ev_id),
      .mshr_ev_set        (mshr_ev_set),
      .mshr_ev_way        (mshr_ev_way),
      .mshr_ev_line       (mshr_ev_line),
      .mshr_ev_wb         (mshr_ev_wb),
      .mshr_ev_gnt_s0     (mshr_ev_gnt_s0),
      .ev_done_s2         (ev_done_s2),
      .ev_id_s2           (ev_id_s2),
      .ev_wb_s2           (ev_wb_s2),
      .ev_present_s2      (ev_present_s2),
      .ev_held_s2         (ev_held_s2),
      .ev_dirty_s2        (ev_dirty_s2),
      .mshr_fl_req        (mshr_fl_req),
      .mshr_fl_id         (mshr_fl_id),
      .mshr_fl_set        (mshr_fl_set),
      .mshr_fl_way        (mshr_fl_way),
      .mshr_fl_tag        (mshr_fl_tag),
      .mshr_fl_unique     (mshr_fl_unique),
      .mshr_fl_wtag       (mshr_fl_wtag),
      .mshr_fl_gnt_s0     (mshr_fl_gnt_s0),
      .stp_fill_s1        (stp_fill_s1),
      .stp_fill_id_s1     (stp_fill_id_s1),
      .stp_upg_lost_s1    (stp_upg_lost_s1),
      .stp_upg_lost_id_s1 (stp_upg_lost_id_s1),
      .ldp_line_l1        (ldp_line_l1),
      .ldp_half_l1        (ldp_half_l1),
      .stp_wq_ways_l1     (stp_wq_ways_l1),
      .stp_wq_req         (stp_wq_req),
      .stp_wq_write       (stp_wq_write),
      .stp_wq_bank        (stp_wq_bank),
      .stp_wq_row         (stp_wq_row),
      .stp_wq_wdata       (stp_wq_wdata),
      .data_wq_gnt        (data_wq_gnt),
      .stp_lread_s1       (stp_lread_s1),
      .stp_lread_set_s1   (stp_lread_set_s1),
      .stp_lread_way_s1   (stp_lread_way_s1),
      .data_rdata         (data_rdata),
      .stp_wq_busy        (stp_wq_busy)
  );

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  // ===========================================================================
  // Scenario knobs
  // ===========================================================================
  string test_name;
  int seed;
  int run_cycles;
  int drain_pct;  // chance of a new drain per cycle
  int sc_pct;
  int thread1_pct;
  int wq_gnt_pct;  // data unit grants the write queue head
  int probe_pct;  // chance of a new probe per cycle
  int miss_pct;  // chance per cycle of a load miss allocation
  int alloc_ok_pct;  // allocations granted when possible
  int grant_delay;
  int lock_pct;  // chance per cycle of a locked load
  int hold_min;  // data unit: no WQ grant on line-read banks
  int num_sets;
  bit [DC_SET_W-1:0] set_pool[4];
  bit random_traffic;
  bit trace;
  bit ev_hold;  // MSHRs keep their eviction requests back
  bit lock_take;  // locked loads may take the lock

  // ===========================================================================
  // Models
  // ===========================================================================
  longint now;
  int errors;
  int max_print;
  int notes;
  bit wq_strict;

  // tag state
  bit [DC_TAG_W-1:0] t_tag[DC_SETS][DC_WAYS];
  bit t_valid[DC_SETS][DC_WAYS];
  bit t_unique[DC_SETS][DC_WAYS];
  bit t_dirty[DC_SETS][DC_WAYS];

  // copy-2 read registered at S0
  bit rd_pending;
  bit [DC_SET_W-1:0] rd_set;
  bit [DC_TAG_W-1:0] rd_tags[DC_WAYS];

  // lock and locked loads
  bit lock_valid;
  bit [DC_LINE_W-1:0] lock_line;
  bit lk_l1;
  bit [DC_LINE_W-1:0] lk_line_l1;
  bit lk_met_l1;
  bit lk_l2;
  bit [DC_LINE_W-1:0] lk_line_l2;
  bit lk_met_l2;

  // data banks: contents written by the design, and the reference contents
  bit [DC_ROW_BITS-1:0] bank_mem[DC_BANKS][DC_ROWS];
  bit [DC_ROW_BITS-1:0] ref_mem[DC_BANKS][DC_ROWS];
  bit rdata_set[DC_BANKS];
  bit [DC_ROW_BITS-1:0] rdata_next[DC_BANKS];

  // write queue
  typedef enum int {
    WQ_READ,
    WQ_WAIT,
    WQ_FOLDED
  } wq_phase_e;
  typedef struct {
    bit [DC_BANK_W-1:0]    bank;
    bit [DC_ROW_W-1:0]     row;
    bit [DC_ROW_BITS-1:0]  data;
    bit [DC_ROW_BYTES-1:0] mask;
    bit [DC_ROW_BITS-1:0]  read_row;
    wq_phase_e             phase;
    longint                push_cycle;
  } wq_t;
  wq_t wq[$];

  // MSHRs
  typedef struct {
    bit                 valid;
    bit [DC_LINE_W-1:0] line;
    bit [DC_GROW_W-1:0] grow;
    bit [DC_WAY_W-1:0]  way;
    bit                 victim;
    bit [DC_LINE_W-1:0] victim_line;
    bit                 leaving;
    int                 ev_state;     // 0 none, 1 wants the slot, 2 granted, 3 done
    longint             grant_at;
    bit                 needs_data;
    bit                 granted;
    bit                 uniq;
    bit                 wtag;
    int                 fl_state;     // 0 waits, 1 wants the slot, 2 granted
    bit                 filled;
    longint             free_at;
  } mshr_t;
  mshr_t                  m       [DC_MSHRS];
  int                     ev_cur;
  int                     fl_cur;

  // writeback buffer lines
  bit     [DC_LINE_W-1:0] wb_lines[       $];
  longint                 wb_until[       $];

  // drain driver
  typedef struct {
    bit                 thread;
    bit [DC_KIND_W-1:0] kind;
    bit [DC_PA_W-1:0]   addr;
    bit [DC_WORD_W-1:0] data;
    bit [DC_MASK_W-1:0] mask;
  } drain_t;
  bit     dr_on;
  drain_t dr_cur;
  drain_t dr_forced      [$];
  bit     dr_forced_only;
  bit     unlock_sent;

  // pipe stages as the model sees them
  typedef enum int {
    OP_NONE,
    OP_DRAIN,
    OP_PROBE,
    OP_EVICT,
    OP_FILL
  } op_e;
  typedef struct {
    op_e                   kind;
    drain_t                dr;
    bit [DC_LINE_W-1:0]    line;
    bit                    cap;
    int                    id;
    bit [DC_SET_W-1:0]     set;
    bit [DC_WAY_W-1:0]     way;
    bit [DC_TAG_W-1:0]     tag;
    bit                    uniq;
    bit                    wtag;
    bit [DC_WB_W-1:0]      wb;
    longint                s0;
    // S1 results for S2
    bit [DC_STATUS_W-1:0]  status;
    bit [DC_CAUSE_W-1:0]   cause;
    int                    mshr;
    bit [DC_PERM_W-1:0]    held;
    bit [DC_PERM_W-1:0]    left;
    bit                    dirty;
    bit                    present;
    bit [DC_LINE_BITS-1:0] data;
  } op_t;
  op_t                    st1;
  op_t                    st2;
  op_t                    st0;

  // refusal windows
  longint                 win_end                                  [DC_THREADS];

  // probe requester
  bit                     pr_on;
  bit     [DC_LINE_W-1:0] pr_line;
  bit                     pr_cap;
  bit                     pr_busy;  // granted, result not yet seen
  longint                 pr_next;
  typedef struct {
    bit [DC_LINE_W-1:0] line;
    bit                 cap;
  } probe_t;
  probe_t pr_forced      [$];
  bit     pr_forced_only;
  longint pr_since;

  // alloc responder of this cycle
  bit     al_gnt;
  int     al_id;
  int     al_cause;

  // drains accepted, by cycle
  longint last_accept;
  longint prev_accept;

  // measurement
  longint meas_start;
  int     meas_accepts;

  // event counts
  int cnt_drain, cnt_ack, cnt_miss, cnt_retry, cnt_cause[16], cnt_sc_ack, cnt_unlock;
  int cnt_merge, cnt_wq_write, cnt_probe, cnt_probe_held[3][2], cnt_probe_dirty, cnt_upg_lost;
  int cnt_evict, cnt_evict_gone, cnt_evict_dirty, cnt_fill, cnt_fill_tag, cnt_fill_upg;
  int cnt_window_retry, cnt_c1_block, cnt_unlock_blocked, cnt_alloc, cnt_ready_wq_low;
  int cnt_lock_set, cnt_read_ahead, cnt_wq_order, cnt_merge_older;
  int                     merge_alt;
  int                     cnt_merge_writing;
  longint                 last_wr_cycle;
  bit     [DC_BANK_W-1:0] last_wr_bank;
  bit     [ DC_ROW_W-1:0] last_wr_row;
  longint                 merge_cycle;

  // ===========================================================================
  // Utilities
  // ===========================================================================
  task automatic fail(input string what);
    errors++;
    if (errors <= max_print) $display("ERROR cycle %0d: %s", now, what);
  endtask

  // Write-queue scheduling other than one read-modify-write per entry in
  // queue order is counted here, and the rows it writes are still checked. It
  // fails only with +wq_strict, because in-order read-modify-write of one
  // entry at a time cannot drain one store a cycle to rows of different banks.
  task automatic note(input string what);
    notes++;
    if (wq_strict) fail(what);
    else if (notes <= 10) $display("NOTE cycle %0d: %s", now, what);
  endtask

  task automatic require(input string what, input int count);
    if (count == 0) fail($sformatf("scenario never reached: %s", what));
  endtask

  function automatic bit [DC_SET_W-1:0] set_of(input bit [DC_LINE_W-1:0] line);
    return line[DC_SET_W-1:0];
  endfunction

  function automatic bit [DC_TAG_W-1:0] tag_of(input bit [DC_LINE_W-1:0] line);
    return line[DC_LINE_W-1:DC_SET_W];
  endfunction

  function automatic bit [DC_LINE_W-1:0] line_of(input bit [DC_TAG_W-1:0] tag,
                                                 input bit [DC_SET_W-1:0] set);
    return {tag, set};
  endfunction

  function automatic bit [DC_LINE_W-1:0] addr_line(input bit [DC_PA_W-1:0] addr);
    return addr[DC_PA_W-1:DC_LINE_LSB];
  endfunction

  function automatic string cause_name(input int cause);
    case (cause)
      0:       return "NONE";
      4:       return "MSHR_FULL";
      5:       return "NO_VICTIM";
      6:       return "WB_FULL";
      7:       return "WB_LINE";
      8:       return "ALLOC";
      9:       return "LEAVING";
      12:      return "WINDOW";
      default: return $sformatf("cause %0d", cause);
    endcase
  endfunction

  function automatic int find_way(input bit [DC_LINE_W-1:0] line);
    bit [DC_SET_W-1:0] set;
    set = set_of(line);
    for (int w = 0; w < DC_WAYS; w++) begin
      if (t_valid[set][w] && t_tag[set][w] == tag_of(line)) return w;
    end
    return -1;
  endfunction

  function automatic int match_id(input bit [DC_LINE_W-1:0] line);
    for (int i = 0; i < DC_MSHRS; i++) begin
      if (m[i].valid && !m[i].filled && m[i].line == line) return i;
    end
    return -1;
  endfunction

  function automatic bit line_busy(input bit [DC_LINE_W-1:0] line);
    for (int i = 0; i < DC_MSHRS; i++) begin
      if (m[i].valid && (m[i].line == line || (m[i].victim && m[i].victim_line == line)))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit wb_holds(input bit [DC_LINE_W-1:0] line);
    foreach (wb_lines[k]) if (wb_lines[k] == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit [DC_WAYS-1:0] leaving_of(input bit [DC_SET_W-1:0] set);
    bit [DC_WAYS-1:0] v;
    v = '0;
    for (int i = 0; i < DC_MSHRS; i++) begin
      if (m[i].valid && m[i].victim && m[i].leaving && set_of(m[i].line) == set) v[m[i].way] = 1'b1;
    end
    return v;
  endfunction

  function automatic bit [DC_BANK_W-1:0] bank_of(input bit [DC_SET_W-1:0] set, input int half);
    return {set[0], half[0]};
  endfunction

  function automatic bit [DC_ROW_W-1:0] row_of(input bit [DC_SET_W-1:0] set, input int way);
    return {set[DC_SET_W-1:1], DC_WAY_W'(way)};
  endfunction

  function automatic bit [DC_LINE_BITS-1:0] ref_line(input bit [DC_SET_W-1:0] set, input int way);
    return {ref_mem[bank_of(set, 1)][row_of(set, way)], ref_mem[bank_of(set, 0)][row_of(set, way)]};
  endfunction

  function automatic bit [DC_LINE_BITS-1:0] bank_line(input bit [DC_SET_W-1:0] set, input int way);
    return {
      bank_mem[bank_of(set, 1)][row_of(set, way)], bank_mem[bank_of(set, 0)][row_of(set, way)]
    };
  endfunction

  function automatic bit [DC_LINE_W-1:0] pool_line();
    return line_of(
        DC_TAG_W'(44'h0c3_0000_0000 + $urandom_range(
            1, POOL_TAGS
        )),
        set_pool[$urandom_range(
            0, num_sets-1)]
    );
  endfunction

  function automatic bit [DC_ROW_BITS-1:0] random_row();
    bit [DC_ROW_BITS-1:0] r;
    for (int k = 0; k < DC_ROW_BITS / 32; k++) r[k*32+:32] = $urandom;
    return r;
  endfunction

  function automatic bit [DC_ROW_BITS-1:0] overlay(input bit [DC_ROW_BITS-1:0] base,
                                                   input bit [DC_ROW_BITS-1:0] data,
                                                   input bit [DC_ROW_BYTES-1:0] mask);
    bit [DC_ROW_BITS-1:0] r;
    r = base;
    for (int b = 0; b < DC_ROW_BYTES; b++) if (mask[b]) r[b*8+:8] = data[b*8+:8];
    return r;
  endfunction

  // ===========================================================================
  // Drain driver
  // ===========================================================================
  function automatic drain_t random_drain();
    drain_t d;
    bit [DC_LINE_W-1:0] line;
    line     = pool_line();
    d.thread = ($urandom_range(0, 99) < thread1_pct);
    d.kind   = ($urandom_range(0, 99) < sc_pct) ? DC_KIND_SC : DC_KIND_STORE;
    d.addr   = {line, 3'($urandom), 3'b000};
    d.data   = {$urandom, $urandom};
    d.mask   = DC_MASK_W'($urandom_range(1, 255));
    if (lock_valid && !unlock_sent && $urandom_range(0, 3) == 0) begin
      d.kind = DC_KIND_UNLOCK;
      d.addr = {lock_line, 3'($urandom), 3'b000};
    end
    return d;
  endfunction

  task automatic drive_drain();
    if (!dr_on && dc_run) begin
      if (dr_forced.size() != 0) begin
        dr_cur = dr_forced.pop_front();
        dr_on  = 1'b1;
      end else if (!dr_forced_only && $urandom_range(0, 99) < drain_pct) begin
        dr_cur = random_drain();
        dr_on  = 1'b1;
      end
      if (dr_on && dr_cur.kind == DC_KIND_UNLOCK) unlock_sent = 1'b1;
    end
    l1dr_req_valid  = dr_on;
    l1dr_req_thread = dr_cur.thread;
    l1dr_req_kind   = dr_cur.kind;
    l1dr_req_addr   = dr_cur.addr;
    l1dr_req_data   = dr_cur.data;
    l1dr_req_mask   = dr_cur.mask;
  endtask

  // ===========================================================================
  // Probe requester, locked loads, MSHR requests
  // ===========================================================================
  task automatic drive_probe();
    if (!pr_on && !pr_busy && now >= pr_next) begin
      if (pr_forced.size() != 0) begin
        probe_t p;
        p       = pr_forced.pop_front();
        pr_line = p.line;
        pr_cap  = p.cap;
        pr_on   = 1'b1;
      end else if (!pr_forced_only && $urandom_range(0, 99) < probe_pct) begin
        pr_line = pool_line();
        pr_cap  = 1'($urandom);
        pr_on   = 1'b1;

        // often a toN of a line that an MSHR upgrades
        for (int i = 0; i < DC_MSHRS; i++) begin
          if (m[i].valid && m[i].grow == DC_GROW_STOU && !m[i].granted && $urandom_range(
                  0, 1
              ) == 0) begin
            pr_line = m[i].line;
            pr_cap  = DC_CAP_TON;
          end
        end
      end

      // the probe unit holds a probe of the locked line; the home sends none
      // between its Grant and the GrantAck
      if (pr_on && !pr_forced_only && lock_valid && lock_line == pr_line) pr_on = 1'b0;
      for (int i = 0; i < DC_MSHRS; i++)
      if (m[i].valid && m[i].granted && m[i].line == pr_line) pr_on = 1'b0;
      if (pr_on) pr_since = now;
    end
    prb_req      = pr_on;
    prb_req_line = pr_line;
    prb_req_cap  = pr_cap;
  endtask

  task automatic drive_locks();
    tag_lock_valid      = lock_valid;
    tag_lock_line       = lock_line;
    ldp0_locked_l2      = lk_l2;
    ldp0_locked_line_l2 = lk_line_l2;
    lk_l1               = 1'b0;
    if ($urandom_range(0, 99) < lock_pct) begin
      lk_l1      = 1'b1;
      lk_line_l1 = pool_line();
      lk_met_l1  = 1'b0;
    end
    ldp0_locked_l1      = lk_l1;
    ldp0_locked_line_l1 = lk_line_l1;
  endtask

  // Victim of an allocation in the model: first invalid free way, else a
  // random valid one that is free and not locked. Returns -1 for none.
  function automatic int model_victim(input bit [DC_SET_W-1:0] set);
    bit [DC_WAYS-1:0] ok;
    int pick[$];
    ok = '1;
    for (int i = 0; i < DC_MSHRS; i++)
    if (m[i].valid && set_of(m[i].line) == set) ok[m[i].way] = 1'b0;
    for (int w = 0; w < DC_WAYS; w++) begin
      if (lock_valid && t_valid[set][w] && line_of(t_tag[set][w], set) == lock_line) ok[w] = 1'b0;
      if ((lk_l1 || lk_l2) && t_valid[set][w] && (line_of(
              t_tag[set][w], set
          ) == lk_line_l1 || line_of(
              t_tag[set][w], set
          ) == lk_line_l2)) begin
        ok[w] = 1'b0;
      end
    end
    for (int w = 0; w < DC_WAYS; w++) if (ok[w] && !t_valid[set][w]) return w;
    for (int w = 0; w < DC_WAYS; w++) if (ok[w]) pick.push_back(w);
    if (pick.size() == 0) return -1;
    return pick[$urandom_range(0, pick.size()-1)];
  endfunction

  function automatic int free_id();
    for (int i = 0; i < DC_MSHRS; i++) if (!m[i].valid) return i;
    return -1;
  endfunction

  // new MSHR; the way is given for an upgrade
  task automatic model_alloc(input int id, input bit [DC_LINE_W-1:0] line,
                             input bit [DC_GROW_W-1:0] grow, input int way);
    bit [DC_SET_W-1:0] set;
    set            = set_of(line);
    m[id]          = '{default: 0};
    m[id].valid    = 1'b1;
    m[id].line     = line;
    m[id].grow     = grow;
    m[id].way      = DC_WAY_W'(way);
    m[id].grant_at = NEVER;
    m[id].free_at  = NEVER;
    if (grow != DC_GROW_STOU && t_valid[set][way]) begin
      m[id].victim      = 1'b1;
      m[id].victim_line = line_of(t_tag[set][way], set);
      m[id].leaving     = 1'b1;
      m[id].ev_state    = 1;
    end else begin
      m[id].grant_at = now + longint'($urandom_range(3, grant_delay));
    end
    cnt_alloc++;
  endtask

  task automatic drive_mshr_requests();
    // eviction slot: one request at a time, held until the grant
    if (ev_cur < 0 && !ev_hold) begin
      for (int i = 0; i < DC_MSHRS; i++)
      if (ev_cur < 0 && m[i].valid && m[i].ev_state == 1) ev_cur = i;
    end
    mshr_ev_req = (ev_cur >= 0) && !(ev_hold && m[ev_cur].ev_state == 1);
    if (ev_cur >= 0) begin
      mshr_ev_id   = DC_MSHR_W'(ev_cur);
      mshr_ev_set  = set_of(m[ev_cur].victim_line);
      mshr_ev_way  = m[ev_cur].way;
      mshr_ev_line = m[ev_cur].victim_line;
      mshr_ev_wb   = DC_WB_W'(ev_cur % DC_WB_ENTRIES);
    end

    // Grants: data beats go to the banks before the fill slot
    for (int i = 0; i < DC_MSHRS; i++) begin
      if (m[i].valid && !m[i].granted && m[i].grant_at <= now) begin
        bit [DC_SET_W-1:0] set;
        set = set_of(m[i].line);
        m[i].granted = 1'b1;
        m[i].wtag    = (m[i].grow != DC_GROW_STOU) || m[i].needs_data;
        m[i].uniq    = (m[i].grow != DC_GROW_NTOS) || 1'($urandom);
        if (m[i].wtag) begin
          for (int h = 0; h < 2; h++) begin
            bit [DC_ROW_BITS-1:0] r;
            r = random_row();
            bank_mem[bank_of(set, h)][row_of(set, int'(m[i].way))] = r;
            ref_mem[bank_of(set, h)][row_of(set, int'(m[i].way))] = r;
          end
        end
        m[i].fl_state = 1;
      end
      if (m[i].valid && m[i].filled && m[i].free_at <= now) m[i].valid = 1'b0;
    end

    if (fl_cur < 0) begin
      for (int i = 0; i < DC_MSHRS; i++)
      if (fl_cur < 0 && m[i].valid && m[i].fl_state == 1) fl_cur = i;
    end
    mshr_fl_req = (fl_cur >= 0);
    if (fl_cur >= 0) begin
      mshr_fl_id     = DC_MSHR_W'(fl_cur);
      mshr_fl_set    = set_of(m[fl_cur].line);
      mshr_fl_way    = m[fl_cur].way;
      mshr_fl_tag    = tag_of(m[fl_cur].line);
      mshr_fl_unique = m[fl_cur].uniq;
      mshr_fl_wtag   = m[fl_cur].wtag;
    end
  endtask

  // a load miss allocates now and then, to bring lines in S
  task automatic load_miss();
    bit [DC_LINE_W-1:0] line;
    int id;
    int way;
    if ($urandom_range(0, 99) >= miss_pct) return;
    line = pool_line();
    id   = free_id();
    if (id < 0 || find_way(line) >= 0 || match_id(line) >= 0 || line_busy(line) || wb_holds(line))
      return;
    if (lock_valid && lock_line == line) return;
    way = model_victim(set_of(line));
    if (way < 0) return;
    model_alloc(id, line, DC_GROW_NTOS, way);
  endtask

  // ===========================================================================
  // Tag and data views
  // ===========================================================================
  task automatic drive_tags();
    bit [DC_SET_W-1:0] set;
    set = rd_set;
    for (int w = 0; w < DC_WAYS; w++) begin
      tag_tags_s1[w*DC_TAG_W+:DC_TAG_W] = rd_pending ? rd_tags[w] : DC_TAG_W'({$urandom, $urandom});
      tag_valid_s1[w] = t_valid[set][w];
      tag_unique_s1[w] = t_unique[set][w];
      tag_dirty_s1[w] = t_dirty[set][w];
    end
  endtask

  task automatic drive_rdata();
    for (int b = 0; b < DC_BANKS; b++) begin
      data_rdata[b*DC_ROW_BITS+:DC_ROW_BITS] = rdata_set[b] ? rdata_next[b] : random_row();
      rdata_set[b] = 1'b0;
    end
  endtask

  task automatic drive_load_lines();
    for (int p = 0; p < DC_LD_PORTS; p++) begin
      ldp_line_l1[p*DC_LINE_W+:DC_LINE_W] = pool_line();
      ldp_half_l1[p] = 1'($urandom);
    end
  endtask

  // phase two: matchers on the S1 line, and the data unit's grant
  task automatic drive_matchers();
    int id;
    bit [DC_LINE_W-1:0] line;
    line              = stp_line_s1;
    id                = match_id(line);
    mshr_match_s1     = (id >= 0);
    mshr_match_id_s1  = (id >= 0) ? DC_MSHR_W'(id) : DC_MSHR_W'($urandom);
    mshr_match_upg_s1 = (id >= 0) && (m[id].grow == DC_GROW_STOU);
    mshr_leaving_s1   = leaving_of(set_of(line));
    wb_match_s1       = wb_holds(line);

    data_wq_gnt       = 1'b0;
    if (stp_wq_req === 1'b1 && $urandom_range(0, 99) < wq_gnt_pct) begin
      data_wq_gnt = 1'b1;
      if (stp_lread_s1 === 1'b1 && stp_wq_bank[1] == stp_lread_set_s1[0]) data_wq_gnt = 1'b0;
    end
  endtask

  // phase three: the allocation answer
  task automatic drive_alloc();
    al_gnt   = 1'b0;
    al_id    = -1;
    al_cause = int'(DC_CAUSE_NONE);
    if (stp_alloc_req_s1 !== 1'b1) begin
      mshr_alloc_gnt_s1   = 1'b0;
      mshr_alloc_cause_s1 = DC_CAUSE_W'($urandom);
      mshr_alloc_id_s1    = DC_MSHR_W'($urandom);
      return;
    end
    al_id = free_id();
    if (al_id < 0) al_cause = int'(DC_CAUSE_MSHR_FULL);
    else if ($urandom_range(0, 99) >= alloc_ok_pct) begin
      case ($urandom_range(
          0, 2
      ))
        0:       al_cause = int'(DC_CAUSE_ALLOC);
        1:       al_cause = int'(DC_CAUSE_WB_FULL);
        default: al_cause = int'(DC_CAUSE_MSHR_FULL);
      endcase
    end else if (stp_alloc_grow_s1 != DC_GROW_STOU && model_victim(set_of(stp_line_s1)) < 0) begin
      al_cause = int'(DC_CAUSE_NO_VICTIM);
    end
    al_gnt              = (al_cause == int'(DC_CAUSE_NONE));
    mshr_alloc_gnt_s1   = al_gnt;
    mshr_alloc_id_s1    = al_gnt ? DC_MSHR_W'(al_id) : DC_MSHR_W'($urandom);
    mshr_alloc_cause_s1 = DC_CAUSE_W'(al_cause);
  endtask

  // ===========================================================================
  // Checks, once the outputs settle
  // ===========================================================================
  // what the S1 owner must do, from the inputs driven this cycle
  task automatic s1_drain();
    drain_t d;
    bit [DC_LINE_W-1:0] line;
    bit [DC_SET_W-1:0] set;
    int hit;
    bit uniq;
    bit leaving;
    bit want_alloc;
    bit [DC_GROW_W-1:0] grow;
    d    = st1.dr;
    line = addr_line(d.addr);
    set  = set_of(line);
    hit  = -1;
    for (int w = 0; w < DC_WAYS; w++) begin
      if (tag_valid_s1[w] && rd_tags_s1(w) == tag_of(line)) hit = w;
    end
    uniq       = (hit >= 0) && tag_unique_s1[hit];
    leaving    = (hit >= 0) && mshr_leaving_s1[hit];
    want_alloc = 1'b0;
    grow       = DC_GROW_NTOU;
    st1.cause  = DC_CAUSE_NONE;
    st1.mshr   = -1;
    if (stp_line_s1 != line)
      fail($sformatf("drain in S1: line %h, expected %h", stp_line_s1, line));

    if (d.kind == DC_KIND_UNLOCK) st1.status = DC_ST_HIT;
    else if (win_end[d.thread] != NEVER && st1.s0 <= win_end[d.thread]) begin
      st1.status = DC_ST_REPLAY;
      st1.cause  = DC_CAUSE_WINDOW;
      cnt_window_retry++;
    end else if (hit >= 0 && uniq && !leaving) st1.status = DC_ST_HIT;
    else if (leaving) begin
      st1.status = DC_ST_REPLAY;
      st1.cause  = DC_CAUSE_LEAVING;
    end else if (hit < 0 && wb_match_s1) begin
      st1.status = DC_ST_REPLAY;
      st1.cause  = DC_CAUSE_WB_LINE;
    end else if (mshr_match_s1) begin
      st1.status = DC_ST_MISS;
      st1.mshr   = int'(mshr_match_id_s1);
    end else begin
      want_alloc = 1'b1;
      grow       = (hit >= 0) ? DC_GROW_STOU : DC_GROW_NTOU;
      if (al_gnt) begin
        st1.status = DC_ST_MISS;
        st1.mshr   = al_id;
      end else begin
        st1.status = DC_ST_REPLAY;
        st1.cause  = DC_CAUSE_W'(al_cause);
      end
    end

    // allocation request
    if (stp_alloc_req_s1 !== want_alloc) begin
      fail($sformatf(
           "drain %h in S1: allocation request %b, expected %b", line, stp_alloc_req_s1, want_alloc
           ));
    end else if (want_alloc) begin
      if (stp_alloc_grow_s1 != grow || (grow == DC_GROW_STOU && int'(stp_alloc_way_s1) != hit) ||
          stp_alloc_hold_s1 !== 1'b1) begin
        fail($sformatf(
             "drain %h: allocation grow %0d way %0d hold %b, expected grow %0d way %0d hold 1",
             line,
             stp_alloc_grow_s1,
             stp_alloc_way_s1,
             stp_alloc_hold_s1,
             grow,
             hit
             ));
      end
      if (al_gnt) model_alloc(al_id, line, grow, (grow == DC_GROW_STOU) ? hit : model_victim(set));
    end

    // refusal opens a window
    if (d.kind != DC_KIND_UNLOCK && st1.status != DC_ST_HIT && st1.cause != DC_CAUSE_WINDOW) begin
      win_end[d.thread] = st1.s0 + 2;
    end

    // an ack writes
    if (st1.status == DC_ST_HIT) begin
      bit [DC_BANK_W-1:0] bank;
      bit [DC_ROW_W-1:0] row;
      bit [DC_ROW_BITS-1:0] data;
      bit [DC_ROW_BYTES-1:0] mask;
      int word;
      if (hit < 0) begin
        fail($sformatf("unlocking write to %h, which is not in the cache", line));
        return;
      end
      word = int'(d.addr[4:3]);
      bank = d.addr[6:5];
      row = row_of(set, hit);
      data = '0;
      mask = '0;
      data[word*DC_WORD_W+:DC_WORD_W] = d.data;
      mask[word*DC_MASK_W+:DC_MASK_W] = d.mask;
      ref_mem[bank][row] = overlay(ref_mem[bank][row], data, mask);
      wq_push(bank, row, data, mask);
      if (stp_dirty_we_s1 !== 1'b1 || stp_dirty_set_s1 != set || int'(stp_dirty_way_s1) != hit) begin
        fail($sformatf(
             "ack of %h: dirty write %b set %0d way %0d, expected set %0d way %0d",
             line,
             stp_dirty_we_s1,
             stp_dirty_set_s1,
             stp_dirty_way_s1,
             set,
             hit
             ));
      end
      if (stp_touch_s1 !== 1'b1 || stp_touch_set_s1 != set || int'(stp_touch_way_s1) != hit) begin
        fail($sformatf(
             "ack of %h: touch %b set %0d way %0d, expected set %0d way %0d",
             line,
             stp_touch_s1,
             stp_touch_set_s1,
             stp_touch_way_s1,
             set,
             hit
             ));
      end
      t_dirty[set][hit] = 1'b1;
      if (d.kind == DC_KIND_SC) cnt_sc_ack++;
    end else begin
      if (stp_dirty_we_s1 === 1'b1) fail($sformatf("refused drain %h sets dirty", line));
    end
    if (stp_unlock_s1 !== (d.kind == DC_KIND_UNLOCK)) begin
      fail($sformatf("drain kind %0d in S1: unlock %b", d.kind, stp_unlock_s1));
    end
    if (d.kind == DC_KIND_UNLOCK) begin
      lock_valid  = 1'b0;
      unlock_sent = 1'b0;
      cnt_unlock++;
    end
    if (stp_st_we_s1 === 1'b1) fail("state write in the S1 of a drain");
  endtask

  // tag read at S0 as the design sees it in S1
  function automatic bit [DC_TAG_W-1:0] rd_tags_s1(input int w);
    return tag_tags_s1[w*DC_TAG_W+:DC_TAG_W];
  endfunction

  function automatic int s1_hit(input bit [DC_LINE_W-1:0] line);
    for (int w = 0; w < DC_WAYS; w++) begin
      if (tag_valid_s1[w] && rd_tags_s1(w) == tag_of(line)) return w;
    end
    return -1;
  endfunction

  task automatic expect_state_write(input string who, input bit we, input bit [DC_SET_W-1:0] set,
                                    input int way, input bit valid, input bit uniq,
                                    input bit [DC_LINE_W-1:0] line);
    if (stp_st_we_s1 !== we) begin
      fail($sformatf("%s: state write %b, expected %b", who, stp_st_we_s1, we));
    end else if (we && (stp_st_set_s1 != set || int'(stp_st_way_s1) != way || stp_st_valid_s1 != valid ||
                        stp_st_unique_s1 != uniq || stp_st_line_s1 != line)) begin
      fail($sformatf(
           "%s: state write set %0d way %0d valid %b unique %b line %h, expected %0d %0d %b %b %h",
           who,
           stp_st_set_s1,
           stp_st_way_s1,
           stp_st_valid_s1,
           stp_st_unique_s1,
           stp_st_line_s1,
           set,
           way,
           valid,
           uniq,
           line
           ));
    end
    if (we) begin
      t_valid[set][way]  = valid;
      t_unique[set][way] = uniq;
      t_dirty[set][way]  = 1'b0;
    end
  endtask

  task automatic expect_line_read(input string who, input bit [DC_SET_W-1:0] set, input int way,
                                  input bit held);
    if (stp_lread_s1 !== 1'b1 || stp_lread_set_s1 != set || (way >= 0 && int'(stp_lread_way_s1) != way)) begin
      fail($sformatf(
           "%s: line read %b set %0d way %0d, expected set %0d way %0d",
           who,
           stp_lread_s1,
           stp_lread_set_s1,
           stp_lread_way_s1,
           set,
           way
           ));
    end
    if (held) begin
      // the write queue must hold no row of the line by now
      if (bank_line(set, way) != ref_line(set, way)) begin
        fail($sformatf(
             "%s: line read of set %0d way %0d while the write queue holds its rows", who, set, way
             ));
      end
      st1.data = ref_line(set, way);
    end
    for (int h = 0; h < 2; h++) begin
      rdata_set[bank_of(set, h)]  = 1'b1;
      rdata_next[bank_of(set, h)] = bank_mem[bank_of(set, h)][row_of(set, int'(stp_lread_way_s1))];
    end
  endtask

  task automatic s1_probe();
    int hit;
    bit [DC_SET_W-1:0] set;
    bit [DC_PERM_W-1:0] held;
    string who;
    set = set_of(st1.line);
    hit = s1_hit(st1.line);
    who = $sformatf("probe %s of %h", st1.cap ? "toN" : "toS", st1.line);
    held = (hit < 0) ? DC_PERM_N : (tag_unique_s1[hit] ? DC_PERM_U : DC_PERM_S);
    st1.held = held;
    st1.dirty = (hit >= 0) && tag_dirty_s1[hit];
    st1.left = (st1.cap == DC_CAP_TON || held == DC_PERM_N) ? DC_PERM_N : DC_PERM_S;
    if (stp_line_s1 != st1.line) fail($sformatf("%s: S1 line %h", who, stp_line_s1));
    if (st1.cap == DC_CAP_TON && hit >= 0)
      expect_state_write(who, 1'b1, set, hit, 1'b0, 1'b0, st1.line);
    else if (st1.cap == DC_CAP_TOS && held == DC_PERM_U)
      expect_state_write(who, 1'b1, set, hit, 1'b1, 1'b0, st1.line);
    else expect_state_write(who, 1'b0, set, 0, 1'b0, 1'b0, st1.line);
    begin
      bit lost;
      lost = (st1.cap == DC_CAP_TON) && (held == DC_PERM_S) && mshr_match_s1 && mshr_match_upg_s1;
      if (stp_upg_lost_s1 !== lost || (lost && stp_upg_lost_id_s1 != mshr_match_id_s1)) begin
        fail($sformatf(
             "%s: upgrade lost %b id %0d, expected %b id %0d",
             who,
             stp_upg_lost_s1,
             stp_upg_lost_id_s1,
             lost,
             mshr_match_id_s1
             ));
      end
      if (lost) begin
        m[int'(mshr_match_id_s1)].needs_data = 1'b1;
        cnt_upg_lost++;
      end
    end
    expect_line_read(who, set, hit, hit >= 0);
    cnt_probe_held[held][st1.cap]++;
    if (st1.dirty) cnt_probe_dirty++;
  endtask

  task automatic s1_evict();
    int hit;
    bit [DC_SET_W-1:0] set;
    string who;
    set = st1.set;
    who = $sformatf("eviction of MSHR %0d line %h", st1.id, st1.line);
    hit = s1_hit(st1.line);
    st1.present = (hit >= 0) && (hit == int'(st1.way));
    st1.held    = !st1.present ? DC_PERM_N : (tag_unique_s1[hit] ? DC_PERM_U : DC_PERM_S);
    st1.dirty   = st1.present && tag_dirty_s1[hit];
    if (stp_line_s1 != st1.line) fail($sformatf("%s: S1 line %h", who, stp_line_s1));
    if (st1.present) expect_state_write(who, 1'b1, set, int'(st1.way), 1'b0, 1'b0, st1.line);
    else expect_state_write(who, 1'b0, set, 0, 1'b0, 1'b0, st1.line);
    expect_line_read(who, set, int'(st1.way), st1.present);
    m[st1.id].leaving = 1'b0;
  endtask

  task automatic s1_fill();
    string who;
    int id;
    id  = st1.id;
    who = $sformatf("fill of MSHR %0d line %h", id, m[id].line);
    if (stp_fill_s1 !== 1'b1 || int'(stp_fill_id_s1) != id) begin
      fail($sformatf("%s: fill pulse %b id %0d", who, stp_fill_s1, stp_fill_id_s1));
    end
    if (stp_tag_wr_s1 !== st1.wtag)
      fail($sformatf("%s: tag write %b, expected %b", who, stp_tag_wr_s1, st1.wtag));
    else if (st1.wtag && (stp_tag_set_s1 != st1.set || stp_tag_way_s1 != st1.way || stp_tag_tag_s1 != st1.tag)) begin
      fail($sformatf(
           "%s: tag write set %0d way %0d tag %h",
           who,
           stp_tag_set_s1,
           stp_tag_way_s1,
           stp_tag_tag_s1
           ));
    end
    expect_state_write(who, 1'b1, st1.set, int'(st1.way), 1'b1, st1.uniq, line_of(st1.tag, st1.set
                       ));
    if (stp_touch_s1 !== 1'b1 || stp_touch_set_s1 != st1.set || stp_touch_way_s1 != st1.way) begin
      fail($sformatf(
           "%s: touch %b set %0d way %0d", who, stp_touch_s1, stp_touch_set_s1, stp_touch_way_s1));
    end
    if (st1.wtag) t_tag[st1.set][st1.way] = st1.tag;
    m[id].filled  = 1'b1;
    m[id].free_at = now + longint'($urandom_range(1, 6));
    cnt_fill++;
    if (st1.wtag) cnt_fill_tag++;
    else cnt_fill_upg++;
  endtask

  task automatic check_s1();
    if (st1.kind != OP_FILL && stp_fill_s1 === 1'b1) fail("fill pulse outside the S1 of a fill");
    if (st1.kind != OP_FILL && stp_tag_wr_s1 === 1'b1) fail("tag write outside the S1 of a fill");
    if (st1.kind != OP_PROBE && stp_upg_lost_s1 === 1'b1)
      fail("upgrade-lost pulse outside the S1 of a probe");
    if (st1.kind != OP_PROBE && st1.kind != OP_EVICT && stp_lread_s1 === 1'b1)
      fail("line read outside a probe or eviction");
    if (st1.kind != OP_DRAIN && stp_alloc_req_s1 === 1'b1)
      fail("allocation request without a drain in S1");
    if (st1.kind != OP_DRAIN && stp_dirty_we_s1 === 1'b1) fail("dirty write without a drain in S1");
    if (st1.kind != OP_DRAIN && stp_unlock_s1 === 1'b1) fail("unlock without a drain in S1");
    if (st1.kind != OP_DRAIN && st1.kind != OP_FILL && stp_touch_s1 === 1'b1)
      fail("touch without a drain or fill");
    case (st1.kind)
      OP_DRAIN: s1_drain();
      OP_PROBE: s1_probe();
      OP_EVICT: s1_evict();
      OP_FILL:  s1_fill();
      default: begin
        if (stp_st_we_s1 === 1'b1) fail("state write with no op in S1");
      end
    endcase
    if (st1.kind == OP_DRAIN && st1.status != DC_ST_HIT && stp_touch_s1 === 1'b1)
      fail("refused drain touches");
  endtask

  task automatic check_s2();
    // drain response
    if (l1dr_resp_valid !== (st2.kind == OP_DRAIN)) begin
      fail($sformatf("drain response %b, expected %b", l1dr_resp_valid, st2.kind == OP_DRAIN));
    end else if (st2.kind == OP_DRAIN) begin
      bit [DC_CAUSE_W-1:0] cause;
      cause = (st2.status == DC_ST_REPLAY) ? st2.cause : DC_CAUSE_NONE;
      if (l1dr_resp_status != st2.status || stp_cause_s2 != cause ||
          (st2.status == DC_ST_MISS && l1dr_resp_mshr != DC_MSHR_PORT_W'(st2.mshr))) begin
        fail($sformatf(
             "drain thread %0d kind %0d addr %h accepted at %0d: status %0d cause %s mshr %0d, expected %0d %s %0d",
             st2.dr.thread,
             st2.dr.kind,
             st2.dr.addr,
             st2.s0,
             l1dr_resp_status,
             cause_name(
                 int'(stp_cause_s2)
             ),
             l1dr_resp_mshr,
             st2.status,
             cause_name(
                 int'(cause)
             ),
             st2.mshr
             ));
      end
      case (st2.status)
        DC_ST_HIT:  cnt_ack++;
        DC_ST_MISS: cnt_miss++;
        default: begin
          cnt_retry++;
          cnt_cause[st2.cause]++;
        end
      endcase
    end

    // probe result
    if (prb_done_s2 !== (st2.kind == OP_PROBE)) begin
      fail($sformatf("probe done %b, expected %b", prb_done_s2, st2.kind == OP_PROBE));
    end else if (st2.kind == OP_PROBE) begin
      if (prb_held_s2 != st2.held || prb_left_s2 != st2.left || prb_dirty_s2 != st2.dirty) begin
        fail($sformatf(
             "probe %s of %h: held %0d left %0d dirty %b, expected %0d %0d %b",
             st2.cap ? "toN" : "toS",
             st2.line,
             prb_held_s2,
             prb_left_s2,
             prb_dirty_s2,
             st2.held,
             st2.left,
             st2.dirty
             ));
      end
      if (st2.dirty && stp_line_data_s2 != st2.data)
        fail($sformatf("probe of %h: wrong line data", st2.line));
      pr_busy = 1'b0;
      pr_next = now + longint'($urandom_range(1, 8));
      cnt_probe++;
    end

    // eviction result
    if (ev_done_s2 !== (st2.kind == OP_EVICT)) begin
      fail($sformatf("eviction done %b, expected %b", ev_done_s2, st2.kind == OP_EVICT));
    end else if (st2.kind == OP_EVICT) begin
      if (int'(ev_id_s2) != st2.id || ev_wb_s2 != st2.wb || ev_present_s2 != st2.present ||
          (st2.present && (ev_held_s2 != st2.held || ev_dirty_s2 != st2.dirty))) begin
        fail($sformatf(
             "eviction of MSHR %0d: id %0d wb %0d present %b held %0d dirty %b, expected wb %0d %b %0d %b",
             st2.id,
             ev_id_s2,
             ev_wb_s2,
             ev_present_s2,
             ev_held_s2,
             ev_dirty_s2,
             st2.wb,
             st2.present,
             st2.held,
             st2.dirty
             ));
      end
      if (st2.present && st2.dirty && stp_line_data_s2 != st2.data) begin
        fail($sformatf("eviction of %h: wrong line data", st2.line));
      end
      m[st2.id].ev_state = 3;
      m[st2.id].grant_at = now + longint'($urandom_range(3, grant_delay));
      if (st2.present) begin
        wb_lines.push_back(st2.line);
        wb_until.push_back(now + longint'($urandom_range(4, 40)));
        if (st2.dirty) cnt_evict_dirty++;
      end else cnt_evict_gone++;
      cnt_evict++;
    end
  endtask

  function automatic op_t empty_op();
    op_t o;
    o.kind    = OP_NONE;
    o.dr      = '{thread: 0, kind: 0, addr: 0, data: 0, mask: 0};
    o.line    = '0;
    o.cap     = 1'b0;
    o.id      = 0;
    o.set     = '0;
    o.way     = '0;
    o.tag     = '0;
    o.uniq    = 1'b0;
    o.wtag    = 1'b0;
    o.wb      = '0;
    o.s0      = 0;
    o.status  = '0;
    o.cause   = '0;
    o.mshr    = -1;
    o.held    = '0;
    o.left    = '0;
    o.dirty   = 1'b0;
    o.present = 1'b0;
    o.data    = '0;
    return o;
  endfunction

  // S0 owner of this cycle
  task automatic check_s0();
    int owners;
    bit accept;
    accept = (l1dr_req_valid && l1dr_req_ready === 1'b1);
    owners = int'(accept) + int'(prb_gnt_s0 === 1'b1) + int'(mshr_ev_gnt_s0 === 1'b1) +
             int'(mshr_fl_gnt_s0 === 1'b1);
    st0 = empty_op();
    st0.s0 = now;
    if (owners > 1) fail($sformatf("%0d owners of S0 in one cycle", owners));
    if (prb_gnt_s0 === 1'b1 && !prb_req) fail("probe grant without a request");
    if (mshr_ev_gnt_s0 === 1'b1 && !mshr_ev_req) fail("eviction grant without a request");
    if (mshr_fl_gnt_s0 === 1'b1 && !mshr_fl_req) fail("fill grant without a request");

    // internal ops take S0 with ready low; probes and evictions also with no
    // drain in S1 and outside the C1 conditions
    if ((prb_gnt_s0 === 1'b1 || mshr_ev_gnt_s0 === 1'b1 || mshr_fl_gnt_s0 === 1'b1) && l1dr_req_ready === 1'b1) begin
      fail("internal op takes S0 while drain ready is high");
    end
    if (prb_gnt_s0 === 1'b1 || mshr_ev_gnt_s0 === 1'b1) begin
      bit [DC_LINE_W-1:0] line;
      line = (prb_gnt_s0 === 1'b1) ? prb_req_line : mshr_ev_line;
      if (last_accept == now - 1)
        fail($sformatf("probe or eviction of %h in S0 with a drain in S1", line));
      if (lock_valid && lock_line == line)
        fail($sformatf("probe or eviction of locked line %h takes S0", line));
      if ((lk_l1 && lk_line_l1 == line) || (lk_l2 && lk_line_l2 == line)) begin
        fail($sformatf("probe or eviction of %h takes S0 with a locked load of it in L1 or L2", line
             ));
      end
    end

    if (accept) begin
      st0.kind = OP_DRAIN;
      st0.dr   = dr_cur;
      st0.line = addr_line(dr_cur.addr);
      dr_on    = 1'b0;
      prev_accept = last_accept;
      last_accept = now;
      cnt_drain++;
      if (now >= meas_start) meas_accepts++;
    end else if (prb_gnt_s0 === 1'b1) begin
      st0.kind = OP_PROBE;
      st0.line = prb_req_line;
      st0.cap  = prb_req_cap;
      pr_on    = 1'b0;
      pr_busy  = 1'b1;
    end else if (mshr_ev_gnt_s0 === 1'b1) begin
      st0.kind = OP_EVICT;
      st0.id = int'(mshr_ev_id);
      st0.set = mshr_ev_set;
      st0.way = mshr_ev_way;
      st0.line = mshr_ev_line;
      st0.wb = mshr_ev_wb;
      m[st0.id].ev_state = 2;
      ev_cur = -1;
    end else if (mshr_fl_gnt_s0 === 1'b1) begin
      st0.kind = OP_FILL;
      st0.id = int'(mshr_fl_id);
      st0.set = mshr_fl_set;
      st0.way = mshr_fl_way;
      st0.tag = mshr_fl_tag;
      st0.uniq = mshr_fl_unique;
      st0.wtag = mshr_fl_wtag;
      st0.line = line_of(mshr_fl_tag, mshr_fl_set);
      m[st0.id].fl_state = 2;
      fl_cur = -1;
    end

    // copy-2 read of the S0 set
    if (st0.kind != OP_NONE && !(st0.kind == OP_FILL && !st0.wtag)) begin
      if (stp_rd_s0 !== 1'b1 || stp_set_s0 != set_of(st0.line)) begin
        fail($sformatf(
             "S0 op %0d line %h: tag read %b set %0d", st0.kind, st0.line, stp_rd_s0, stp_set_s0));
      end
    end
    if (st0.kind == OP_NONE && stp_rd_s0 === 1'b1) fail("tag read with no S0 owner");
    if (stp_rd_s0 === 1'b1 && stp_tag_wr_s1 === 1'b1)
      fail("copy-2 tag read in the cycle of a tag write");
  endtask

  // ready must be low in these cycles
  task automatic check_ready();
    if (l1dr_req_ready !== 1'b1) return;
    if (!dc_run || !rst_n) fail("drain ready high before the run");
    if (wq.size() > DC_WQ_ENTRIES - 2) begin
      fail($sformatf("drain ready high with %0d write-queue entries in use", wq.size()));
    end
    if (st1.kind == OP_FILL) begin
      fail($sformatf(
           "drain ready high in the S1 of the fill of MSHR %0d (%s)",
           st1.id,
           st1.wtag ? "tag write" : "upgrade state change"
           ));
    end
  endtask

  // write queue: head requests, merges, data
  task automatic wq_push(input bit [DC_BANK_W-1:0] bank, input bit [DC_ROW_W-1:0] row,
                         input bit [DC_ROW_BITS-1:0] data, input bit [DC_ROW_BYTES-1:0] mask);
    int tail;
    bit tail_writing;
    tail = wq.size() - 1;
    tail_writing = (tail >= 0) && stp_wq_req && stp_wq_write && data_wq_gnt && stp_wq_bank == wq[tail].bank &&
                   stp_wq_row == wq[tail].row;
    if (tail >= 0 && wq[tail].bank == bank && wq[tail].row == row && !tail_writing) begin
      wq[tail].data = overlay(wq[tail].data, data, mask);
      wq[tail].mask = wq[tail].mask | mask;
      cnt_merge++;
    end else begin
      wq_t e;

      // an older entry of the row that the design may have merged into
      merge_alt   = -1;
      merge_cycle = now;
      foreach (wq[k]) begin
        if (wq[k].bank == bank && wq[k].row == row &&
            !(stp_wq_req && stp_wq_write && data_wq_gnt && stp_wq_bank == bank && stp_wq_row == row)) begin
          merge_alt = k;
        end
      end
      e.bank       = bank;
      e.row        = row;
      e.data       = data;
      e.mask       = mask;
      e.read_row   = '0;
      e.phase      = WQ_READ;
      e.push_cycle = now;
      wq.push_back(e);
    end
  endtask

  // The design merged last cycle's store into an older entry of its row
  // rather than opening an entry behind the tail. Report it, then follow.
  task automatic wq_resync();
    int held;
    int young;
    int older;
    held = 0;
    foreach (wq[k]) if (wq[k].push_cycle < now) held++;
    if (merge_alt < 0 || merge_cycle != now - 1 || $countones(stp_wq_busy) != held - 1) return;
    young = -1;
    older = -1;
    foreach (wq[k]) if (wq[k].push_cycle == now - 1) young = k;
    if (young < 0) return;
    foreach (wq[k]) begin
      if (older < 0 && k != young && wq[k].bank == wq[young].bank && wq[k].row == wq[young].row)
        older = k;
    end
    if (older < 0 || older > young) return;
    cnt_merge_older++;
    note($sformatf(
         "store accepted at %0d merged into older entry bank %0d row %0d, not the tail",
         now - 2,
         wq[young].bank,
         wq[young].row
         ));
    wq[older].data = overlay(wq[older].data, wq[young].data, wq[young].mask);
    wq[older].mask = wq[older].mask | wq[young].mask;
    wq.delete(young);
  endtask

  task automatic check_wq();
    // occupancy
    begin
      int held;
      held = 0;
      foreach (wq[k]) if (wq[k].push_cycle < now) held++;

      if (merge_cycle != now) merge_alt = -1;
      if ($countones(stp_wq_busy) != held) begin
        fail($sformatf("write queue busy %b, model holds %0d entries", stp_wq_busy, held));
      end
    end

    // ways that loads must see
    for (int p = 0; p < DC_LD_PORTS; p++) begin
      bit [DC_LINE_W-1:0] line;
      bit [  DC_WAYS-1:0] must;
      bit [  DC_WAYS-1:0] may;
      bit [  DC_WAYS-1:0] seen;
      bit [ DC_SET_W-1:0] load_set;
      bit [DC_BANK_W-1:0] load_bank;
      line = ldp_line_l1[p*DC_LINE_W+:DC_LINE_W];
      must = '0;
      may = '0;
      load_set = set_of(line);
      load_bank = bank_of(load_set, int'(ldp_half_l1[p]));
      foreach (wq[k]) begin
        if (wq[k].bank == load_bank && wq[k].row[DC_ROW_W-1:DC_WAY_W] == load_set[DC_SET_W-1:1]) begin
          may[wq[k].row[DC_WAY_W-1:0]] = 1'b1;
          if (!(stp_wq_req && stp_wq_write && data_wq_gnt && stp_wq_bank == wq[k].bank && stp_wq_row == wq[k].row) &&
              wq[k].push_cycle < now) begin
            must[wq[k].row[DC_WAY_W-1:0]] = 1'b1;
          end
        end
      end
      seen = stp_wq_ways_l1[p*DC_WAYS+:DC_WAYS];
      if ((must & ~seen) != '0 || (seen & ~may) != '0) begin
        fail($sformatf(
             "load port %0d set %0d half %0d: write-queue ways %b, expected %b",
             p,
             set_of(
                 line
             ),
             ldp_half_l1[p],
             seen,
             must
             ));
      end
    end

    // Requests: reads may run ahead of the head's write in queue order, and
    // writes leave in queue order. A request out of order is reported and
    // then followed, so that the data checks go on.
    if (stp_wq_req === 1'b1) begin
      int k;
      int first;
      k     = -1;
      first = -1;
      foreach (wq[j]) begin
        bit ready_phase;
        ready_phase = stp_wq_write ? (wq[j].phase != WQ_READ) : (wq[j].phase == WQ_READ && wq[j].push_cycle < now);
        if (first < 0 && ready_phase) first = j;
        if (k < 0 && ready_phase && wq[j].bank == stp_wq_bank && wq[j].row == stp_wq_row) k = j;
      end
      // A write of a row whose entry was never read: the design folded the
      // store onto a row it still held. Report it, check the data against the
      // bank row, then follow.
      if (k < 0 && stp_wq_write) begin
        foreach (wq[j]) begin
          if (k < 0 && wq[j].phase == WQ_READ && wq[j].bank == stp_wq_bank && wq[j].row == stp_wq_row &&
              wq[j].push_cycle < now) begin
            k = j;
            wq[j].phase    = WQ_FOLDED;
            wq[j].read_row = bank_mem[stp_wq_bank][stp_wq_row];
            cnt_merge_writing++;
            note($sformatf(
                 "write-queue write of bank %0d row %0d (store accepted at %0d) without a read of the row%s",
                 stp_wq_bank,
                 stp_wq_row,
                 wq[j].push_cycle - 1,
                 (last_wr_bank == stp_wq_bank && last_wr_row == stp_wq_row) ? $sformatf(
                     ", whose last write was at %0d", last_wr_cycle
                 ) : ""
                 ));
          end
        end
      end
      if (k < 0) begin
        fail($sformatf(
             "write-queue %s of bank %0d row %0d, no entry waits for it",
             stp_wq_write ? "write" : "read",
             stp_wq_bank,
             stp_wq_row
             ));
      end else begin
        if (data_wq_gnt && ((stp_wq_write && k != 0) || (!stp_wq_write && k != first))) begin
          cnt_wq_order++;
          note($sformatf(
               "write-queue %s of bank %0d row %0d (entry %0d, accepted at %0d) ahead of older entry bank %0d row %0d (accepted at %0d)",
               stp_wq_write ? "write" : "read",
               stp_wq_bank,
               stp_wq_row,
               k,
               wq[k].push_cycle - 1,
               wq[stp_wq_write?0 : first].bank,
               wq[stp_wq_write?0 : first].row,
               wq[stp_wq_write?0 : first].push_cycle - 1
               ));
        end
        if (!stp_wq_write && k > 0) cnt_read_ahead++;
        for (int j = 0; j < k; j++) begin
          if (data_wq_gnt && wq[j].bank == wq[k].bank && wq[j].row == wq[k].row) begin
            fail($sformatf(
                 "write-queue %s of bank %0d row %0d ahead of an older write of that row",
                 stp_wq_write ? "write" : "read",
                 wq[k].bank,
                 wq[k].row
                 ));
          end
        end
        if (data_wq_gnt && stp_wq_write) begin
          bit [DC_ROW_BITS-1:0] want;
          want = overlay(wq[k].read_row, wq[k].data, wq[k].mask);
          if (stp_wq_wdata != want) begin
            fail($sformatf(
                 "write-queue write of bank %0d row %0d: data differs from the folded row in bytes %h",
                 wq[k].bank,
                 wq[k].row,
                 byte_diff(
                     stp_wq_wdata, want
                 )
                 ));
          end
          bank_mem[wq[k].bank][wq[k].row] = stp_wq_wdata;
          last_wr_cycle = now;
          last_wr_bank = wq[k].bank;
          last_wr_row = wq[k].row;
          wq.delete(k);
          cnt_wq_write++;
        end else if (data_wq_gnt) begin
          wq[k].phase    = WQ_WAIT;
          wq[k].read_row = bank_mem[wq[k].bank][wq[k].row];
          rdata_set[wq[k].bank]  = 1'b1;
          rdata_next[wq[k].bank] = wq[k].read_row;
        end
      end
    end
  endtask

  function automatic bit [DC_ROW_BYTES-1:0] byte_diff(input bit [DC_ROW_BITS-1:0] a,
                                                      input bit [DC_ROW_BITS-1:0] b);
    bit [DC_ROW_BYTES-1:0] d;
    for (int k = 0; k < DC_ROW_BYTES; k++) d[k] = (a[k*8+:8] != b[k*8+:8]);
    return d;
  endfunction

  // locked load reaching L2: the lock is set for an E or M line that is not leaving
  task automatic update_locks();
    if (lk_l2 && !lock_valid && lock_take) begin
      int w;
      bit [DC_SET_W-1:0] set;
      bit [DC_WAYS-1:0] leaving;
      set     = set_of(lk_line_l2);
      w       = find_way(lk_line_l2);
      leaving = leaving_of(set);
      if (w >= 0 && t_unique[set][w] && !leaving[w] && !lk_met_l2 &&
          !(stp_st_we_s1 && stp_st_set_s1 == set && int'(stp_st_way_s1) == w)) begin
        lock_valid = 1'b1;
        lock_line  = lk_line_l2;
        cnt_lock_set++;
      end
    end
    lk_l2      = lk_l1;
    lk_line_l2 = lk_line_l1;
    lk_met_l2  = 1'b0;
    if (lk_l1) begin
      int w;
      w = find_way(lk_line_l1);
      lk_met_l2 = (w >= 0) && stp_st_we_s1 && stp_st_set_s1 == set_of(lk_line_l1) &&
          int'(stp_st_way_s1) == w;
    end
  endtask

  // ===========================================================================
  // One cycle
  // ===========================================================================
  task automatic cycle();
    @(posedge clk);
    #0.2;
    now++;

    // writeback lines whose ReleaseAck came back
    for (int k = wb_lines.size() - 1; k >= 0; k--) begin
      if (wb_until[k] <= now) begin
        wb_lines.delete(k);
        wb_until.delete(k);
      end
    end
    foreach (wq[k]) if (wq[k].phase == WQ_WAIT) wq[k].phase = WQ_FOLDED;

    if (random_traffic) load_miss();
    drive_drain();
    drive_probe();
    drive_locks();
    drive_mshr_requests();
    drive_tags();
    drive_rdata();
    drive_load_lines();

    #0.3;
    drive_matchers();
    #0.3;
    drive_alloc();

    #0.4;
    if (trace) begin
      $display(
          "TRACE %0d ready %b valid %b s1 %0d wq_req %b w %b bank %0d row %0d gnt %b busy %b model %0d",
          now, l1dr_req_ready, l1dr_req_valid, st1.kind, stp_wq_req, stp_wq_write, stp_wq_bank,
          stp_wq_row, data_wq_gnt, stp_wq_busy, wq.size());
      foreach (wq[k])
      $display(
          "TRACE   entry %0d bank %0d row %0d phase %0d pushed %0d",
          k,
          wq[k].bank,
          wq[k].row,
          wq[k].phase,
          wq[k].push_cycle
      );
    end
    wq_resync();
    check_ready();
    check_s0();
    check_s1();
    check_s2();
    check_wq();
    update_locks();

    // copy-2 read of this cycle, for next cycle's S1
    rd_pending = (stp_rd_s0 === 1'b1);
    rd_set     = stp_set_s0;
    for (int w = 0; w < DC_WAYS; w++) rd_tags[w] = t_tag[stp_set_s0][w];

    st2 = st1;
    st1 = st0;
  endtask

  // Every cycle runs from this one process, and scripts wait for its end, so
  // that the cycle body exists once in a compiled model.
  event cycle_done;
  bit   running;

  initial begin
    running = 1'b0;
    wait (running);
    forever begin
      cycle();
      ->cycle_done;
    end
  end

  task automatic step();
    running = 1'b1;
    @(cycle_done);
  endtask

  // ===========================================================================
  // Setup
  // ===========================================================================
  task automatic reset_model();
    for (int s = 0; s < DC_SETS; s++) begin
      for (int w = 0; w < DC_WAYS; w++) begin
        t_tag[s][w]    = '0;
        t_valid[s][w]  = 1'b0;
        t_unique[s][w] = 1'b0;
        t_dirty[s][w]  = 1'b0;
      end
    end
    for (int b = 0; b < DC_BANKS; b++) begin
      rdata_set[b] = 1'b0;
      for (int r = 0; r < DC_ROWS; r++) begin
        bank_mem[b][r] = random_row();
        ref_mem[b][r]  = bank_mem[b][r];
      end
    end
    for (int i = 0; i < DC_MSHRS; i++) m[i] = '{default: 0};
    for (int t = 0; t < DC_THREADS; t++) win_end[t] = NEVER;
    wq.delete();
    merge_alt = -1;
    merge_cycle = -10;
    last_wr_cycle = -10;
    wb_lines.delete();
    wb_until.delete();
    st0            = empty_op();
    st1            = empty_op();
    st2            = empty_op();
    ev_cur         = -1;
    fl_cur         = -1;
    dr_on          = 1'b0;
    pr_on          = 1'b0;
    pr_busy        = 1'b0;
    pr_next        = 0;
    lock_valid     = 1'b0;
    lk_l1          = 1'b0;
    lk_l2          = 1'b0;
    unlock_sent    = 1'b0;
    rd_pending     = 1'b0;
    rd_set         = '0;
    last_accept    = -10;
    prev_accept    = -10;
    meas_start     = NEVER;
    dr_forced_only = 1'b0;
    pr_forced_only = 1'b0;
  endtask

  task automatic clear_inputs();
    dc_run              = 1'b0;
    l1dr_req_valid      = 1'b0;
    l1dr_req_thread     = '0;
    l1dr_req_kind       = '0;
    l1dr_req_addr       = '0;
    l1dr_req_data       = '0;
    l1dr_req_mask       = '0;
    tag_tags_s1         = '0;
    tag_valid_s1        = '0;
    tag_unique_s1       = '0;
    tag_dirty_s1        = '0;
    tag_lock_valid      = 1'b0;
    tag_lock_line       = '0;
    ldp0_locked_l1      = 1'b0;
    ldp0_locked_l2      = 1'b0;
    ldp0_locked_line_l1 = '0;
    ldp0_locked_line_l2 = '0;
    mshr_match_s1       = 1'b0;
    mshr_match_id_s1    = '0;
    mshr_match_upg_s1   = 1'b0;
    mshr_leaving_s1     = '0;
    wb_match_s1         = 1'b0;
    mshr_alloc_gnt_s1   = 1'b0;
    mshr_alloc_id_s1    = '0;
    mshr_alloc_cause_s1 = '0;
    prb_req             = 1'b0;
    prb_req_line        = '0;
    prb_req_cap         = 1'b0;
    mshr_ev_req         = 1'b0;
    mshr_ev_id          = '0;
    mshr_ev_set         = '0;
    mshr_ev_way         = '0;
    mshr_ev_line        = '0;
    mshr_ev_wb          = '0;
    mshr_fl_req         = 1'b0;
    mshr_fl_id          = '0;
    mshr_fl_set         = '0;
    mshr_fl_way         = '0;
    mshr_fl_tag         = '0;
    mshr_fl_unique      = 1'b0;
    mshr_fl_wtag        = 1'b0;
    ldp_line_l1         = '0;
    ldp_half_l1         = '0;
    data_wq_gnt         = 1'b0;
    data_rdata          = '0;
  endtask

  // pool sets with lines in every state
  task automatic seed_tags(input int valid_pct);
    for (int s = 0; s < num_sets; s++) begin
      bit [DC_SET_W-1:0] set;
      int order[$];
      set = set_pool[s];
      for (int k = 1; k <= POOL_TAGS; k++) order.push_back(k);
      order.shuffle();
      for (int w = 0; w < DC_WAYS; w++) begin
        t_tag[set][w]    = DC_TAG_W'(44'h0c3_0000_0000 + order[w]);
        t_valid[set][w]  = ($urandom_range(0, 99) < valid_pct);
        t_unique[set][w] = 1'($urandom);
        t_dirty[set][w]  = t_unique[set][w] && 1'($urandom);
      end
    end
  endtask

  task automatic set_line(input bit [DC_LINE_W-1:0] line, input int way, input bit valid,
                          input bit uniq, input bit dirty);
    t_tag[set_of(line)][way]    = tag_of(line);
    t_valid[set_of(line)][way]  = valid;
    t_unique[set_of(line)][way] = uniq;
    t_dirty[set_of(line)][way]  = dirty;
  endtask

  task automatic configure();
    run_cycles     = 4000;
    drain_pct      = 40;
    sc_pct         = 10;
    thread1_pct    = 40;
    wq_gnt_pct     = 70;
    probe_pct      = 4;
    miss_pct       = 3;
    alloc_ok_pct   = 80;
    grant_delay    = 20;
    lock_pct       = 5;
    num_sets       = 4;
    random_traffic = 1'b1;
    ev_hold        = 1'b0;
    lock_take      = 1'b1;
    set_pool[0]    = 6'd9;
    set_pool[1]    = 6'd10;
    set_pool[2]    = 6'd41;
    set_pool[3]    = 6'd58;
    case (test_name)
      "random": begin
        drain_pct  = $urandom_range(20, 90);
        wq_gnt_pct = $urandom_range(30, 100);
        probe_pct  = $urandom_range(2, 10);
        lock_pct   = $urandom_range(2, 10);
        num_sets   = $urandom_range(1, 4);
      end
      default: ;
    endcase
  endtask

  // ===========================================================================
  // Directed scripts
  // ===========================================================================
  function automatic drain_t make_drain(input bit thread, input bit [DC_KIND_W-1:0] kind,
                                        input bit [DC_LINE_W-1:0] line, input int word);
    drain_t d;
    d.thread = thread;
    d.kind   = kind;
    d.addr   = {line, 3'(word), 3'b000};
    d.data   = {$urandom, $urandom};
    d.mask   = DC_MASK_W'($urandom_range(1, 255));
    return d;
  endfunction

  task automatic quiet();
    random_traffic = 1'b0;
    dr_forced_only = 1'b1;
    pr_forced_only = 1'b1;
    lock_pct       = 0;
  endtask

  task automatic wait_idle(input int limit);
    for (int c = 0; c < limit; c++) begin
      bit busy;
      busy = dr_on || dr_forced.size() != 0 || pr_on || pr_busy || pr_forced.size() != 0 ||
             st1.kind != OP_NONE || st2.kind != OP_NONE;
      for (int i = 0; i < DC_MSHRS; i++) if (m[i].valid) busy = 1'b1;
      if (!busy) return;
      step();
    end
    fail("script did not settle");
  endtask

  // Stores to E or M lines with the data unit always granting
  task automatic test_drain_hit();
    bit [DC_LINE_W-1:0] lines[8];
    real rate;
    quiet();
    wq_gnt_pct = 100;
    for (int k = 0; k < 8; k++) begin
      // lines of sets 9 and 10 cover all four banks with both halves
      lines[k] = line_of(DC_TAG_W'(44'h0d0_0000_0000 + k), set_pool[k%2]);
      set_line(lines[k], k, 1'b1, 1'b1, 1'b0);
    end
    for (int scenario = 0; scenario < 3; scenario++) begin
      wait_idle(200);
      repeat (20) step();
      meas_start   = now + 1;
      meas_accepts = 0;
      for (int n = 0; n < 200; n++) begin
        drain_t d;
        case (scenario)
          // one row: same line, same half
          0: d = make_drain(0, DC_KIND_STORE, lines[0], $urandom_range(0, 3));
          // rows of different banks in turn: set 9 and 10 lines, both halves
          1: d = make_drain(0, DC_KIND_STORE, lines[n%2], ((n / 2) % 2) * 4 + $urandom_range(0, 3));
          // two rows of one bank in turn: two lines of one set, same half
          default: d = make_drain(0, DC_KIND_STORE, lines[(n%2)*2], $urandom_range(0, 3));
        endcase
        dr_forced.push_back(d);
      end
      while (dr_forced.size() != 0 || dr_on) step();
      rate = real'(meas_accepts) / real'(now - meas_start + 1);
      case (scenario)
        0: begin
          $display("FIGURE drain_one_row %0.3f drains per cycle", rate);
          if (rate < RATE_FULL) fail($sformatf("stores to one row: %0.3f drains per cycle", rate));
        end
        1: begin
          $display("FIGURE drain_bank_rotation %0.3f drains per cycle", rate);
          if (rate < RATE_FULL)
            fail($sformatf("stores to rows of different banks: %0.3f drains per cycle", rate));
        end
        default: begin
          $display("FIGURE drain_two_rows_one_bank %0.3f drains per cycle", rate);
          if (rate < RATE_HALF)
            fail($sformatf("stores alternating two rows of one bank: %0.3f drains per cycle", rate
                 ));
        end
      endcase
      meas_start = NEVER;
    end
    wait_idle(200);
  endtask

  // A miss of thread 0 with two more of its drains in flight, then the resend
  task automatic test_window();
    bit [DC_LINE_W-1:0] hit_line;
    bit [DC_LINE_W-1:0] miss_line;
    bit [DC_LINE_W-1:0] leave_line;
    quiet();
    wq_gnt_pct = 100;
    hit_line   = line_of(DC_TAG_W'(44'h0e0_0000_0001), set_pool[0]);
    miss_line  = line_of(DC_TAG_W'(44'h0e0_0000_0002), set_pool[0]);
    set_line(hit_line, 0, 1'b1, 1'b1, 1'b0);
    for (int w = 1; w < DC_WAYS; w++) t_valid[set_pool[0]][w] = 1'b0;
    for (int round = 0; round < 4; round++) begin
      wait_idle(200);
      repeat (4) step();
      // two drains of thread 0 behind its miss are refused, the third is the
      // resend; every other round a drain of thread 1 is mixed in
      dr_forced.push_back(make_drain(0, DC_KIND_STORE, miss_line, 0));
      if (round % 2 != 0) dr_forced.push_back(make_drain(1, DC_KIND_STORE, hit_line, 2));
      dr_forced.push_back(make_drain(0, DC_KIND_STORE, hit_line, 1));
      dr_forced.push_back(make_drain(0, DC_KIND_STORE, hit_line, 3));
      dr_forced.push_back(make_drain(0, DC_KIND_STORE, hit_line, 0));
      dr_forced.push_back(make_drain(1, DC_KIND_STORE, hit_line, 1));
      wait_idle(200);
      miss_line = line_of(tag_of(miss_line) + 1, set_pool[0]);
    end

    // a retry (leaving) opens a window too
    leave_line = line_of(DC_TAG_W'(44'h0e0_0000_0100), set_pool[1]);
    for (int w = 0; w < DC_WAYS; w++)
      set_line(line_of(DC_TAG_W'(44'h0e0_0000_0100 + w), set_pool[1]), w, 1'b1, 1'b1, 1'b0);
    ev_hold = 1'b1;
    model_alloc(free_id(), line_of(DC_TAG_W'(44'h0e0_0000_0200), set_pool[1]), DC_GROW_NTOS, 0);
    dr_forced.push_back(make_drain(1, DC_KIND_STORE, leave_line, 0));
    dr_forced.push_back(make_drain(1, DC_KIND_STORE, hit_line, 0));
    dr_forced.push_back(make_drain(1, DC_KIND_STORE, hit_line, 1));
    while (dr_on || dr_forced.size() != 0) step();
    repeat (3) step();
    dr_forced.push_back(make_drain(1, DC_KIND_STORE, hit_line, 2));
    ev_hold = 1'b0;
    wait_idle(300);
  endtask

  // toS and toN of lines in I, S, E and M
  task automatic test_probe();
    bit [DC_SET_W-1:0] set;
    quiet();
    set = set_pool[2];
    for (int k = 0; k < 16; k++) begin
      bit [DC_LINE_W-1:0] line;
      int state;
      probe_t p;
      state = k % 4;
      line  = line_of(DC_TAG_W'(44'h0f0_0000_0000 + k), set);
      set_line(line, k % DC_WAYS, state != 0, state >= 2, state == 3);
      if (state == 3) begin
        // a store first, so that the probe reads data from the write queue's row
        dr_forced.push_back(make_drain(0, DC_KIND_STORE, line, k % 8));
        dr_forced.push_back(make_drain(1, DC_KIND_STORE, line, (k + 3) % 8));
      end
      p.line = line;
      p.cap  = 1'((k / 4) % 2);
      pr_forced.push_back(p);
      wait_idle(300);
    end
    random_traffic = 1'b1;
    pr_forced_only = 1'b0;
    dr_forced_only = 1'b0;
    probe_pct      = 25;
    repeat (run_cycles / 2) step();
  endtask

  // evictions of clean, dirty and vanished victims
  task automatic test_evict();
    miss_pct  = 20;
    probe_pct = 8;
    repeat (run_cycles) step();
  endtask

  // A store, then a probe and a fill that put a new line into the same way,
  // then a store to the new line's row: the queue must read the row again.
  task automatic fill_after_store(input int round);
    bit [DC_SET_W-1:0] set;
    bit [DC_LINE_W-1:0] old_line;
    bit [DC_LINE_W-1:0] new_line;
    bit [DC_LINE_W-1:0] other_line;
    int way;
    probe_t p;
    set        = set_pool[round%num_sets];
    way        = round % DC_WAYS;
    old_line   = line_of(DC_TAG_W'(44'h0b0_0000_0000 + 2 * round), set);
    new_line   = line_of(DC_TAG_W'(44'h0b0_0000_0001 + 2 * round), set);
    other_line = line_of(DC_TAG_W'(44'h0b2_0000_0000), set ^ 6'd1);
    for (int w = 0; w < DC_WAYS; w++) begin
      set_line(line_of(DC_TAG_W'(44'h0b1_0000_0000 + 8 * round + w), set), w, 1'b1, 1'b0, 1'b0);
    end
    set_line(old_line, way, 1'b1, 1'b1, 1'b0);
    dr_forced.push_back(make_drain(0, DC_KIND_STORE, old_line, round % 4));
    wait_idle(300);

    // stores to other rows move the queue's entry pointer round
    set_line(other_line, 7, 1'b1, 1'b1, 1'b1);
    for (int k = 0; k < round % DC_WQ_ENTRIES; k++) begin
      dr_forced.push_back(make_drain(0, DC_KIND_STORE, other_line, 4 * (k % 2)));
      wait_idle(300);
    end
    p.line = old_line;
    p.cap  = DC_CAP_TON;
    pr_forced.push_back(p);
    wait_idle(300);
    model_alloc(free_id(), new_line, DC_GROW_NTOU, way);
    wait_idle(300);
    dr_forced.push_back(make_drain(1, DC_KIND_STORE, new_line, (round + 1) % 4));
    wait_idle(300);
  endtask

  // fills with and without a tag write
  task automatic test_fill();
    quiet();
    for (int round = 0; round < 16; round++) fill_after_store(round);
    random_traffic = 1'b1;
    dr_forced_only = 1'b0;
    pr_forced_only = 1'b0;
    lock_pct       = 5;
    miss_pct       = 15;
    drain_pct      = 70;
    repeat (run_cycles) step();
  endtask

  // probes of a locked line and of lines under a locked load
  task automatic test_c1();
    bit [DC_LINE_W-1:0] line;
    probe_t p;
    quiet();
    line = line_of(DC_TAG_W'(44'h0a0_0000_0001), set_pool[0]);
    set_line(line, 3, 1'b1, 1'b1, 1'b1);
    for (int k = 0; k < 6; k++) begin
      longint lock_from;
      // locked load reaches L2 and takes the lock
      lk_l1      = 1'b0;
      lock_valid = 1'b1;
      lock_line  = line;
      cnt_lock_set++;
      p.line = line;
      p.cap  = 1'(k % 2);
      pr_forced.push_back(p);
      lock_from = now;
      repeat (10 + 3 * k) begin
        step();
        if (pr_busy) fail("probe of the locked line granted");
      end
      if (pr_on) cnt_c1_block++;

      // the unlocking drain must get through while the probe keeps asking
      dr_forced.push_back(make_drain(1'(k % 2), DC_KIND_UNLOCK, line, k % 8));
      for (int c = 0; c < 100 && (dr_on || dr_forced.size() != 0); c++) step();
      if (dr_on) fail("unlocking drain not accepted while a probe of the locked line waits");
      else cnt_unlock_blocked++;
      wait_idle(300);
      set_line(line, 3, 1'b1, 1'b1, 1'b1);
    end

    // locked loads of a line in L1 and L2 while its probe asks
    lock_pct  = 60;
    lock_take = 1'b0;
    for (int k = 0; k < 40; k++) begin
      p.line = pool_line();
      p.cap  = 1'($urandom);
      pr_forced.push_back(p);
      repeat (3) step();
      wait_idle(300);
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    configure();
    trace = $test$plusargs("trace");
    wq_strict = $test$plusargs("wq_strict");
    notes = 0;
    if (!$value$plusargs("max_print=%d", max_print)) max_print = 30;
    errors = 0;
    now    = 0;
    reset_model();
    clear_inputs();

    rst_n = 1'b0;
    repeat (RESET_LEN) @(negedge clk);
    #0.4;
    if (l1dr_req_ready !== 1'b0 || l1dr_resp_valid !== 1'b0 || prb_gnt_s0 !== 1'b0 ||
        mshr_ev_gnt_s0 !== 1'b0 || mshr_fl_gnt_s0 !== 1'b0 || stp_wq_req !== 1'b0) begin
      fail("an output is active in reset");
    end
    rst_n = 1'b1;
    seed_tags(test_name == "drain_hit" ? 0 : 75);
    repeat (RUN_DELAY) step();
    dc_run = 1'b1;

    case (test_name)
      "drain_hit": test_drain_hit();
      "window":    test_window();
      "probe":     test_probe();
      "evict":     test_evict();
      "fill":      test_fill();
      "c1":        test_c1();
      "random":    repeat (run_cycles) step();
      default:     fail($sformatf("unknown test %s", test_name));
    endcase

    // wind down: no new work, the queue drains, MSHRs complete
    random_traffic = 1'b0;
    dr_forced_only = 1'b1;
    pr_forced_only = 1'b1;
    lock_pct       = 0;
    wq_gnt_pct     = 100;
    dr_forced.delete();
    pr_forced.delete();
    begin
      int idle;
      bit busy;
      idle = 0;
      do begin
        if (lock_valid && !unlock_sent && !dr_on)
          dr_forced.push_back(make_drain(0, DC_KIND_UNLOCK, lock_line, 0));
        step();
        idle++;
        busy = dr_on || pr_on || pr_busy || wq.size() != 0 || st1.kind != OP_NONE || st2.kind != OP_NONE;
        for (int i = 0; i < DC_MSHRS; i++) if (m[i].valid) busy = 1'b1;
        if (idle > WATCHDOG) begin
          fail($sformatf(
               "watchdog: work left after %0d cycles (queue %0d entries)", WATCHDOG, wq.size()));
          break;
        end
      end while (busy);
    end
    repeat (4) step();

    // bank contents against the reference
    begin
      int bad;
      bad = 0;
      for (int b = 0; b < DC_BANKS; b++) begin
        for (int r = 0; r < DC_ROWS; r++) begin
          if (bank_mem[b][r] != ref_mem[b][r]) begin
            bad++;
            if (bad <= 4)
              fail($sformatf(
                   "bank %0d row %0d: bytes %h differ from the reference",
                   b,
                   r,
                   byte_diff(
                       bank_mem[b][r], ref_mem[b][r]
                   )
                   ));
          end
        end
      end
      if (bad > 4) fail($sformatf("%0d rows differ in all", bad));
    end

    // scenario coverage
    case (test_name)
      "drain_hit": begin
        require("acks", cnt_ack);
        require("merges", cnt_merge);
      end
      "window": begin
        require("misses", cnt_miss);
        require("WINDOW retries", cnt_window_retry);
        require("LEAVING retries", cnt_cause[DC_CAUSE_LEAVING]);
      end
      "probe": begin
        for (int h = 0; h < 3; h++) begin
          for (int c = 0; c < 2; c++)
          require($sformatf("probe %s of held %0d", (c != 0) ? "toN" : "toS", h),
                  cnt_probe_held[h][c]);
        end
        require("probes of dirty lines", cnt_probe_dirty);
      end
      "evict": begin
        require("evictions", cnt_evict);
        require("evictions of dirty lines", cnt_evict_dirty);
        require("evictions that found the victim gone", cnt_evict_gone);
      end
      "fill": begin
        require("fills with a tag write", cnt_fill_tag);
        require("upgrade fills", cnt_fill_upg);
        require("misses", cnt_miss);
      end
      "c1": begin
        require("probes held off by the lock", cnt_c1_block);
        require("unlocks with a probe waiting", cnt_unlock_blocked);
      end
      "random": begin
        require("acks", cnt_ack);
        require("misses", cnt_miss);
        require("WINDOW retries", cnt_window_retry);
        require("probes", cnt_probe);
        require("evictions", cnt_evict);
        require("fills", cnt_fill);
        require("unlocks", cnt_unlock);
      end
      default: ;
    endcase

    $display(
        "test %s seed %0d: %0d cycles, drains %0d: ack %0d (SC %0d, unlock %0d), miss %0d, retry %0d",
        test_name, seed, now, cnt_drain, cnt_ack, cnt_sc_ack, cnt_unlock, cnt_miss, cnt_retry);
    $display(
        "  retries WINDOW %0d LEAVING %0d WB_LINE %0d MSHR_FULL %0d NO_VICTIM %0d WB_FULL %0d ALLOC %0d",
        cnt_cause[DC_CAUSE_WINDOW], cnt_cause[DC_CAUSE_LEAVING], cnt_cause[DC_CAUSE_WB_LINE],
        cnt_cause[DC_CAUSE_MSHR_FULL], cnt_cause[DC_CAUSE_NO_VICTIM], cnt_cause[DC_CAUSE_WB_FULL],
        cnt_cause[DC_CAUSE_ALLOC]);
    $display(
        "  write queue: merges %0d, row writes %0d, reads ahead of the head %0d; allocations %0d",
        cnt_merge, cnt_wq_write, cnt_read_ahead, cnt_alloc);
    $display(
        "  probes %0d (dirty %0d, upgrades lost %0d), evictions %0d (dirty %0d, gone %0d), fills %0d (tag %0d, upgrade %0d)",
        cnt_probe, cnt_probe_dirty, cnt_upg_lost, cnt_evict, cnt_evict_dirty, cnt_evict_gone,
        cnt_fill, cnt_fill_tag, cnt_fill_upg);
    $display("  locks %0d, probes held by a lock %0d", cnt_lock_set, cnt_c1_block);
    $display(
        "  write-queue scheduling notes %0d: out of order %0d, merges into an older entry %0d, writes without a read %0d",
        notes, cnt_wq_order, cnt_merge_older, cnt_merge_writing);
    if (errors != 0) begin
      $display("TEST FAILED: %s, %0d errors", test_name, errors);
      $fatal(1);
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule

