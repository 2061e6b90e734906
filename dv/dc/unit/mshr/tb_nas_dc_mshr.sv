// =============================================================================
// tb_nas_dc_mshr.sv : miss status holding register unit test
// =============================================================================

module tb_nas_dc_mshr;

  `include "nas_dc_params.vh"

  localparam integer RESET_LEN = 4;
  localparam integer WATCHDOG = 6000;
  localparam integer REQS = 3;
  localparam integer REQ_STP = 2;
  localparam integer SINKS = 16;
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  // Victim walk of the tree bits. PLRU_HEAP: bit 0 is the root, node n has
  // children 2n+1 (lower ways) and 2n+2, and a bit of 1 sends the walk to the
  // upper child. PLRU_OPEN accepts any eligible way once no invalid one is left.
  localparam integer PLRU_OPEN = 0;
  localparam integer PLRU_HEAP = 1;
  localparam integer PLRU_HEAP_INV = 2;

  // ===========================================================================
  // Clock, reset and DUT nets
  // ===========================================================================
  logic                                    clk;
  logic                                    rst_n;

  logic [       DC_LD_PORTS*DC_LINE_W-1:0] ldp_line_l1;
  logic [                   DC_LINE_W-1:0] stp_line_s1;
  wire  [                 DC_LD_PORTS-1:0] mshr_match_l1;
  wire  [       DC_LD_PORTS*DC_MSHR_W-1:0] mshr_match_id_l1;
  wire                                     mshr_match_s1;
  wire  [                   DC_MSHR_W-1:0] mshr_match_id_s1;
  wire                                     mshr_match_upg_s1;
  wire  [         DC_LD_PORTS*DC_WAYS-1:0] mshr_leaving_l1;
  wire  [                     DC_WAYS-1:0] mshr_leaving_s1;

  logic [                 DC_LD_PORTS-1:0] ldp_alloc_req_l1;
  logic [       DC_LD_PORTS*DC_GROW_W-1:0] ldp_alloc_grow_l1;
  logic [        DC_LD_PORTS*DC_WAY_W-1:0] ldp_alloc_way_l1;
  logic [                 DC_LD_PORTS-1:0] ldp_alloc_hold_l1;
  logic [DC_LD_PORTS*DC_WAYS*DC_TAG_W-1:0] tag_tags_l1;
  logic [         DC_LD_PORTS*DC_WAYS-1:0] tag_valid_l1;
  logic [       DC_LD_PORTS*DC_PLRU_W-1:0] tag_plru_l1;
  logic                                    stp_alloc_req_s1;
  logic [                   DC_GROW_W-1:0] stp_alloc_grow_s1;
  logic [                    DC_WAY_W-1:0] stp_alloc_way_s1;
  logic                                    stp_alloc_hold_s1;
  logic [            DC_WAYS*DC_TAG_W-1:0] tag_tags_s1;
  logic [                     DC_WAYS-1:0] tag_valid_s1;
  logic [                   DC_PLRU_W-1:0] tag_plru_s1;
  wire  [                 DC_LD_PORTS-1:0] mshr_alloc_gnt_l1;
  wire  [       DC_LD_PORTS*DC_MSHR_W-1:0] mshr_alloc_id_l1;
  wire  [      DC_LD_PORTS*DC_CAUSE_W-1:0] mshr_alloc_cause_l1;
  wire                                     mshr_alloc_gnt_s1;
  wire  [                   DC_MSHR_W-1:0] mshr_alloc_id_s1;
  wire  [                  DC_CAUSE_W-1:0] mshr_alloc_cause_s1;

  logic                                    tag_lock_valid;
  logic [                    DC_SET_W-1:0] tag_lock_set;
  logic [                    DC_WAY_W-1:0] tag_lock_way;
  logic                                    ldp0_lockhit_l1;
  logic [                    DC_SET_W-1:0] ldp0_lockhit_set_l1;
  logic [                    DC_WAY_W-1:0] ldp0_lockhit_way_l1;
  logic                                    ldp0_lockhit_l2;
  logic [                    DC_SET_W-1:0] ldp0_lockhit_set_l2;
  logic [                    DC_WAY_W-1:0] ldp0_lockhit_way_l2;

  logic                                    wb_free;
  logic [                     DC_WB_W-1:0] wb_free_id;
  wire                                     mshr_wb_alloc;
  wire  [                   DC_LINE_W-1:0] mshr_wb_alloc_line;

  wire                                     mshr_ev_req;
  wire  [                   DC_MSHR_W-1:0] mshr_ev_id;
  wire  [                    DC_SET_W-1:0] mshr_ev_set;
  wire  [                    DC_WAY_W-1:0] mshr_ev_way;
  wire  [                   DC_LINE_W-1:0] mshr_ev_line;
  wire  [                     DC_WB_W-1:0] mshr_ev_wb;
  logic                                    mshr_ev_gnt_s0;
  logic                                    ev_done_s2;
  logic [                   DC_MSHR_W-1:0] ev_id_s2;
  logic                                    ev_present_s2;

  wire                                     link_a_valid;
  logic                                    link_a_ready;
  wire  [                   DC_LINE_W-1:0] link_a_line;
  wire  [                   DC_GROW_W-1:0] link_a_grow;
  wire  [                   DC_MSHR_W-1:0] link_a_mshr;
  logic                                    link_d_valid;
  logic                                    link_d_kind;
  logic [                   DC_MSHR_W-1:0] link_d_mshr;
  logic                                    link_d_unique;
  logic [                   DC_SINK_W-1:0] link_d_sink;
  logic                                    link_d_has_data;
  logic                                    link_d_beat;
  wire                                     mshr_d_ready;
  logic [                    DC_BANKS-1:0] data_hold_bank;
  wire                                     mshr_fwr;
  wire  [                   DC_BANK_W-1:0] mshr_fwr_bank;
  wire  [                    DC_ROW_W-1:0] mshr_fwr_row;

  wire                                     mshr_fl_req;
  wire  [                   DC_MSHR_W-1:0] mshr_fl_id;
  wire  [                    DC_SET_W-1:0] mshr_fl_set;
  wire  [                    DC_WAY_W-1:0] mshr_fl_way;
  wire  [                    DC_TAG_W-1:0] mshr_fl_tag;
  wire                                     mshr_fl_unique;
  wire                                     mshr_fl_wtag;
  logic                                    mshr_fl_gnt_s0;
  logic                                    stp_fill_s1;
  logic [                   DC_MSHR_W-1:0] stp_fill_id_s1;
  logic                                    stp_upg_lost_s1;
  logic [                   DC_MSHR_W-1:0] stp_upg_lost_id_s1;
  wire                                     l1fill_valid;
  wire  [              DC_MSHR_PORT_W-1:0] l1fill_mshr;
  wire                                     mshr_hold_fill;
  wire  [                   DC_LINE_W-1:0] mshr_hold_line;
  wire                                     link_e_valid;
  logic                                    link_e_ready;
  wire  [                   DC_SINK_W-1:0] link_e_sink;
  wire  [                    DC_MSHRS-1:0] mshr_busy;

  nas_dc_mshr dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ldp_line_l1        (ldp_line_l1),
      .stp_line_s1        (stp_line_s1),
      .mshr_match_l1      (mshr_match_l1),
      .mshr_match_id_l1   (mshr_match_id_l1),
      .mshr_match_s1      (mshr_match_s1),
      .mshr_match_id_s1   (mshr_match_id_s1),
      .mshr_match_upg_s1  (mshr_match_upg_s1),
      .mshr_leaving_l1    (mshr_leaving_l1),
      .mshr_leaving_s1    (mshr_leaving_s1),
      .ldp_alloc_req_l1   (ldp_alloc_req_l1),
      .ldp_alloc_grow_l1  (ldp_alloc_grow_l1),
      .ldp_alloc_way_l1   (ldp_alloc_way_l1),
      .ldp_alloc_hold_l1  (ldp_alloc_hold_l1),
      .tag_tags_l1        (tag_tags_l1),
      .tag_valid_l1       (tag_valid_l1),
      .tag_plru_l1        (tag_plru_l1),
      .stp_alloc_req_s1   (stp_alloc_req_s1),
      .stp_alloc_grow_s1  (stp_alloc_grow_s1),
      .stp_alloc_way_s1   (stp_alloc_way_s1),
      .stp_alloc_hold_s1  (stp_alloc_hold_s1),
      .tag_tags_s1        (tag_tags_s1),
      .tag_valid_s1       (tag_valid_s1),
      .tag_plru_s1        (tag_plru_s1),
      .mshr_alloc_gnt_l1  (mshr_alloc_gnt_l1),
      .mshr_alloc_id_l1   (mshr_alloc_id_l1),
      .mshr_alloc_cause_l1(mshr_alloc_cause_l1),
      .mshr_alloc_gnt_s1  (mshr_alloc_gnt_s1),
      .mshr_alloc_id_s1   (mshr_alloc_id_s1),
      .mshr_alloc_cause_s1(mshr_alloc_cause_s1),
      .tag_lock_valid     (tag_lock_valid),
      .tag_lock_set       (tag_lock_set),
      .tag_lock_way       (tag_lock_way),
      .ldp0_lockhit_l1    (ldp0_lockhit_l1),
      .ldp0_lockhit_set_l1(ldp0_lockhit_set_l1),
      .ldp0_lockhit_way_l1(ldp0_lockhit_way_l1),
      .ldp0_lockhit_l2    (ldp0_lockhit_l2),
      .ldp0_lockhit_set_l2(ldp0_lockhit_set_l2),
      .ldp0_lockhit_way_l2(ldp0_lockhit_way_l2),
      .wb_free            (wb_free),
      .wb_free_id         (wb_free_id),
      .mshr_wb_alloc      (mshr_wb_alloc),
      .mshr_wb_alloc_line (mshr_wb_alloc_line),
      .mshr_ev_req        (mshr_ev_req),
      .mshr_ev_id         (mshr_ev_id),
      .mshr_ev_set        (mshr_ev_set),
      .mshr_ev_way        (mshr_ev_way),
      .mshr_ev_line       (mshr_ev_line),
      .mshr_ev_wb         (mshr_ev_wb),
      .mshr_ev_gnt_s0     (mshr_ev_gnt_s0),
      .ev_done_s2         (ev_done_s2),
      .ev_id_s2           (ev_id_s2),
      .ev_present_s2      (ev_present_s2),
      .link_a_valid       (link_a_valid),
      .link_a_ready       (link_a_ready),
      .link_a_line        (link_a_line),
      .link_a_grow        (link_a_grow),
      .link_a_mshr        (link_a_mshr),
      .link_d_valid       (link_d_valid),
      .link_d_kind        (link_d_kind),
      .link_d_mshr        (link_d_mshr),
      .link_d_unique      (link_d_unique),
      .link_d_sink        (link_d_sink),
      .link_d_has_data    (link_d_has_data),
      .link_d_beat        (link_d_beat),
      .mshr_d_ready       (mshr_d_ready),
      .data_hold_bank     (data_hold_bank),
      .mshr_fwr           (mshr_fwr),
      .mshr_fwr_bank      (mshr_fwr_bank),
      .mshr_fwr_row       (mshr_fwr_row),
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
      .l1fill_valid       (l1fill_valid),
      .l1fill_mshr        (l1fill_mshr),
      .mshr_hold_fill     (mshr_hold_fill),
      .mshr_hold_line     (mshr_hold_line),
      .link_e_valid       (link_e_valid),
      .link_e_ready       (link_e_ready),
      .link_e_sink        (link_e_sink),
      .mshr_busy          (mshr_busy)
  );

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  // ===========================================================================
  // Scenario knobs
  // ===========================================================================
  string                test_name;
  int                   seed;
  int                   run_cycles;
  int                   req_pct;  // chance of a request per requester and cycle
  int                   upg_pct;  // chance that a request to a line in S is an upgrade
  int                   a_ready_pct;
  int                   e_ready_pct;
  int                   grant_delay;  // largest cycles from Acquire to Grant
  int                   beat_gap_pct;  // chance of an idle cycle before a beat
  int                   grant_u_pct;  // NtoS granted U
  int                   slot_pct;  // chance per cycle that the pipe model takes a request
  int                   present_pct;  // victim still held when its eviction reads it
  int                   probe_pct;  // chance per cycle of a probe of a held line
  int                   hold_pct;  // chance per cycle of a line read of a random set
  int                   rack_delay;  // largest cycles from eviction to ReleaseAck
  int                   lock_pct;  // chance per cycle of a lock or locked load hit
  int                   plru_mode;
  bit                   home_stall;  // home sends no Grant
  bit                   pipe_stall;  // pipe takes no internal op
  int                   num_sets;
  int                   num_tags;
  bit    [DC_SET_W-1:0] set_pool                                                          [4];

  // ===========================================================================
  // Reference model
  // ===========================================================================
  typedef struct {
    bit                 valid;
    bit [DC_LINE_W-1:0] line;
    bit [DC_GROW_W-1:0] grow;
    bit [DC_WAY_W-1:0]  way;
    bit                 hold;
    bit                 victim;
    bit [DC_LINE_W-1:0] victim_line;
    bit [DC_WB_W-1:0]   wb;
    bit                 leaving;
    longint             leave_open;     // first cycle the leaving bit may be 0
    bit                 ev_granted;
    bit                 ev_done;
    longint             ev_done_cycle;
    bit                 a_sent;
    bit                 needs_data;
    bit                 grant_started;
    bit                 granted;        // last beat or dataless Grant taken
    longint             grant_cycle;
    bit                 uniq;
    bit                 has_data;
    bit [DC_SINK_W-1:0] sink;
    bit                 fl_granted;
    bit                 filled;
    longint             fill_cycle;
    bit                 fill_seen;
    bit                 e_sent;
    longint             alloc_cycle;
  } mshr_t;

  mshr_t                  m        [     DC_MSHRS];
  longint                 now;
  int                     errors;

  // tag state seen by the requesters
  bit     [ DC_TAG_W-1:0] t_tag    [      DC_SETS] [DC_WAYS];
  bit                     t_valid  [      DC_SETS] [DC_WAYS];
  bit                     t_unique [      DC_SETS] [DC_WAYS];
  bit     [DC_PLRU_W-1:0] t_plru   [      DC_SETS];

  // writeback buffer model
  bit                     wb_used  [DC_WB_ENTRIES];
  bit     [DC_LINE_W-1:0] wb_line  [DC_WB_ENTRIES];
  longint                 wb_ack_at[DC_WB_ENTRIES];

  // requests driven this cycle
  typedef struct {
    bit                 show;
    bit [DC_LINE_W-1:0] line;
    bit                 alloc;
    bit [DC_GROW_W-1:0] grow;
    bit [DC_WAY_W-1:0]  way;
    bit                 hold;
  } req_t;
  req_t            rq        [REQS];
  req_t            forced    [REQS];
  bit              forced_on;

  // possible values of the allocation turn pointer
  bit   [REQS-1:0] turn_ptrs;

  // pipe model: one internal op in flight, S0 at slot_cycle
  typedef enum int {
    OP_NONE,
    OP_EVICT,
    OP_FILL,
    OP_PROBE
  } op_e;
  op_e                    op_kind    [3];  // S0, S1, S2
  int                     op_id      [3];
  bit     [DC_LINE_W-1:0] op_line    [3];
  bit                     op_present [3];
  longint                 last_slot;
  bit                     probe_want;
  bit     [DC_LINE_W-1:0] probe_line;

  // home model
  typedef struct {
    int     id;
    longint due;
  } grant_t;
  grant_t                                                     grant_q     [    $];
  bit                                                         d_busy;
  bit                                                         d_kind;
  int                                                         d_id;
  bit                                                         d_beat;
  bit                                                         d_data;
  bit                                                         d_unique;
  bit     [                                    DC_SINK_W-1:0] d_sink;
  bit     [                                      DC_WB_W-1:0] d_wb;
  bit                                                         sink_used   [SINKS];
  int                                                         sink_owner  [SINKS];

  // handshake stability
  bit                                                         a_was_valid;
  bit     [                DC_LINE_W+DC_GROW_W+DC_MSHR_W-1:0] a_was;
  bit                                                         e_was_valid;
  bit     [                                    DC_SINK_W-1:0] e_was;
  bit                                                         ev_was_req;
  bit     [DC_MSHR_W+DC_SET_W+DC_WAY_W+DC_LINE_W+DC_WB_W-1:0] ev_was;
  bit                                                         fl_was_req;
  bit     [         DC_MSHR_W+DC_SET_W+DC_WAY_W+DC_TAG_W+1:0] fl_was;

  // event counts
  int cnt_alloc, cnt_alloc_req, cnt_cause[16], cnt_victim_valid;
  int cnt_evict, cnt_evict_gone, cnt_acquire, cnt_grant_data, cnt_grant_dataless;
  int cnt_grant_s, cnt_grant_u, cnt_upg, cnt_upg_lost, cnt_beat, cnt_d_stall;
  int cnt_fill, cnt_hold_fill, cnt_ack, cnt_match, cnt_leaving, cnt_turn[REQS];
  int cnt_three, cnt_lock_excl, cnt_release_ack;

  // ===========================================================================
  // Utilities
  // ===========================================================================
  task automatic fail(input string what);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", now, what);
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

  function automatic string cause_name(input int cause);
    case (cause)
      0:       return "NONE";
      4:       return "MSHR_FULL";
      5:       return "NO_VICTIM";
      6:       return "WB_FULL";
      8:       return "ALLOC";
      default: return $sformatf("cause %0d", cause);
    endcase
  endfunction

  // way of the line in its set, or -1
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
      if (m[i].valid && m[i].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit wb_holds(input bit [DC_LINE_W-1:0] line);
    for (int e = 0; e < DC_WB_ENTRIES; e++) begin
      if (wb_used[e] && wb_line[e] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit leaving_way(input bit [DC_SET_W-1:0] set, input int way);
    for (int i = 0; i < DC_MSHRS; i++) begin
      if (m[i].valid && m[i].victim && m[i].leaving && set_of(
              m[i].victim_line
          ) == set && int'(m[i].way) == way) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int free_ids();
    int n;
    n = 0;
    for (int i = 0; i < DC_MSHRS; i++) if (!m[i].valid) n++;
    return n;
  endfunction

  function automatic bit model_wb_free();
    for (int e = 0; e < DC_WB_ENTRIES; e++) if (!wb_used[e]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int model_wb_free_id();
    for (int e = 0; e < DC_WB_ENTRIES; e++) if (!wb_used[e]) return e;
    return 0;
  endfunction

  // ways of the set that no MSHR reserves and no lock holds
  function automatic bit [DC_WAYS-1:0] eligible_ways(input bit [DC_SET_W-1:0] set);
    bit [DC_WAYS-1:0] ok;
    ok = '1;
    for (int i = 0; i < DC_MSHRS; i++) begin
      if (m[i].valid && set_of(m[i].line) == set) ok[m[i].way] = 1'b0;
    end
    if (tag_lock_valid && tag_lock_set == set) ok[tag_lock_way] = 1'b0;
    if (ldp0_lockhit_l1 && ldp0_lockhit_set_l1 == set) ok[ldp0_lockhit_way_l1] = 1'b0;
    if (ldp0_lockhit_l2 && ldp0_lockhit_set_l2 == set) ok[ldp0_lockhit_way_l2] = 1'b0;
    return ok;
  endfunction

  // Tree walk over the eligible ways. At each node the walk follows the bit
  // unless that side holds no eligible way.
  function automatic int plru_walk(input bit [DC_PLRU_W-1:0] bits, input bit [DC_WAYS-1:0] ok);
    int node;
    int lo;
    int span;
    node = 0;
    lo   = 0;
    span = DC_WAYS;
    while (span > 1) begin
      bit upper;
      bit [DC_WAYS-1:0] low_ok;
      bit [DC_WAYS-1:0] high_ok;
      upper   = (plru_mode == PLRU_HEAP_INV) ? !bits[node] : bits[node];
      low_ok  = '0;
      high_ok = '0;
      for (int w = lo; w < lo + span / 2; w++) low_ok[w] = ok[w];
      for (int w = lo + span / 2; w < lo + span; w++) high_ok[w] = ok[w];
      if (upper && high_ok == '0) upper = 1'b0;
      if (!upper && low_ok == '0) upper = 1'b1;
      node = 2 * node + 1 + int'(upper);
      if (upper) lo = lo + span / 2;
      span = span / 2;
    end
    return lo;
  endfunction

  // expected victim way, -1 when none
  function automatic int expect_way(input bit [DC_SET_W-1:0] set, input bit [DC_PLRU_W-1:0] plru,
                                    output bit any_valid_ok);
    bit [DC_WAYS-1:0] ok;
    ok = eligible_ways(set);
    any_valid_ok = 1'b0;
    if (ok == '0) return -1;
    for (int w = 0; w < DC_WAYS; w++) begin
      if (ok[w] && !t_valid[set][w]) return w;
    end
    if (plru_mode == PLRU_OPEN) begin
      any_valid_ok = 1'b1;
      for (int w = 0; w < DC_WAYS; w++) if (ok[w]) return w;
    end
    return plru_walk(plru, ok);
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  function automatic bit [DC_LINE_W-1:0] random_line();
    bit [DC_SET_W-1:0] set;
    bit [DC_TAG_W-1:0] tag;
    set = set_pool[$urandom_range(0, num_sets-1)];
    tag = DC_TAG_W'(44'h0a5_0000_0000 + $urandom_range(1, num_tags));
    return line_of(tag, set);
  endfunction

  // a legal request of requester r for a random line
  function automatic req_t random_req(input int r);
    req_t q;
    int   w;
    q.show  = 1'b1;
    q.line  = random_line();
    q.alloc = 1'b0;
    q.grow  = DC_GROW_NTOS;
    q.way   = '0;
    q.hold  = (r == REQ_STP);
    if ($urandom_range(0, 99) >= req_pct) return q;
    w = find_way(q.line);
    if (w >= 0) begin
      // upgrade of a line in S: locked load of port 0 or a store
      if (r == 1 || t_unique[set_of(
              q.line
          )][w] || leaving_way(
              set_of(q.line), w
          ) || line_busy(
              q.line
          ) || $urandom_range(
              0, 99
          ) >= upg_pct) begin
        return q;
      end
      q.alloc = 1'b1;
      q.grow  = DC_GROW_STOU;
      q.way   = DC_WAY_W'(w);
      q.hold  = 1'b1;
      return q;
    end
    if (match_id(q.line) >= 0 || wb_holds(q.line) || line_busy(q.line)) return q;
    q.alloc = 1'b1;
    if (r == REQ_STP) q.grow = DC_GROW_NTOU;
    else if (r == 0 && $urandom_range(0, 3) == 0) begin
      q.grow = DC_GROW_NTOU;
      q.hold = 1'b1;
    end
    return q;
  endfunction

  task automatic clear_inputs();
    ldp_line_l1         = '0;
    stp_line_s1         = '0;
    ldp_alloc_req_l1    = '0;
    ldp_alloc_grow_l1   = '0;
    ldp_alloc_way_l1    = '0;
    ldp_alloc_hold_l1   = '0;
    tag_tags_l1         = '0;
    tag_valid_l1        = '0;
    tag_plru_l1         = '0;
    stp_alloc_req_s1    = 1'b0;
    stp_alloc_grow_s1   = '0;
    stp_alloc_way_s1    = '0;
    stp_alloc_hold_s1   = 1'b0;
    tag_tags_s1         = '0;
    tag_valid_s1        = '0;
    tag_plru_s1         = '0;
    tag_lock_valid      = 1'b0;
    tag_lock_set        = '0;
    tag_lock_way        = '0;
    ldp0_lockhit_l1     = 1'b0;
    ldp0_lockhit_set_l1 = '0;
    ldp0_lockhit_way_l1 = '0;
    ldp0_lockhit_l2     = 1'b0;
    ldp0_lockhit_set_l2 = '0;
    ldp0_lockhit_way_l2 = '0;
    wb_free             = 1'b0;
    wb_free_id          = '0;
    mshr_ev_gnt_s0      = 1'b0;
    ev_done_s2          = 1'b0;
    ev_id_s2            = '0;
    ev_present_s2       = 1'b0;
    link_a_ready        = 1'b0;
    link_d_valid        = 1'b0;
    link_d_kind         = 1'b0;
    link_d_mshr         = '0;
    link_d_unique       = 1'b0;
    link_d_sink         = '0;
    link_d_has_data     = 1'b0;
    link_d_beat         = 1'b0;
    data_hold_bank      = '0;
    mshr_fl_gnt_s0      = 1'b0;
    stp_fill_s1         = 1'b0;
    stp_fill_id_s1      = '0;
    stp_upg_lost_s1     = 1'b0;
    stp_upg_lost_id_s1  = '0;
    link_e_ready        = 1'b0;
  endtask

  // tag view of requester r for the set of its line
  task automatic drive_tags(input int r, input bit [DC_LINE_W-1:0] line);
    bit [DC_SET_W-1:0] set;
    bit [DC_WAYS*DC_TAG_W-1:0] tags;
    bit [DC_WAYS-1:0] valid;
    set = set_of(line);
    for (int w = 0; w < DC_WAYS; w++) begin
      tags[w*DC_TAG_W+:DC_TAG_W] = t_tag[set][w];
      valid[w] = t_valid[set][w];
    end
    if (r == REQ_STP) begin
      stp_line_s1  = line;
      tag_tags_s1  = tags;
      tag_valid_s1 = valid;
      tag_plru_s1  = t_plru[set];
    end else begin
      ldp_line_l1[r*DC_LINE_W+:DC_LINE_W]               = line;
      tag_tags_l1[r*DC_WAYS*DC_TAG_W+:DC_WAYS*DC_TAG_W] = tags;
      tag_valid_l1[r*DC_WAYS+:DC_WAYS]                  = valid;
      tag_plru_l1[r*DC_PLRU_W+:DC_PLRU_W]               = t_plru[set];
    end
  endtask

  task automatic drive_requests();
    for (int r = 0; r < REQS; r++) begin
      if (forced_on) rq[r] = forced[r];
      else rq[r] = random_req(r);
      drive_tags(r, rq[r].line);
      if (r == REQ_STP) begin
        stp_alloc_req_s1  = rq[r].alloc;
        stp_alloc_grow_s1 = rq[r].grow;
        stp_alloc_way_s1  = rq[r].way;
        stp_alloc_hold_s1 = rq[r].hold;
      end else begin
        ldp_alloc_req_l1[r]                       = rq[r].alloc;
        ldp_alloc_grow_l1[r*DC_GROW_W+:DC_GROW_W] = rq[r].grow;
        ldp_alloc_way_l1[r*DC_WAY_W+:DC_WAY_W]    = rq[r].way;
        ldp_alloc_hold_l1[r]                      = rq[r].hold;
      end
    end
  endtask

  // lock and locked loads in flight, on ways that hold valid lines
  task automatic drive_locks();
    if (forced_on) return;
    tag_lock_valid  = 1'b0;
    ldp0_lockhit_l1 = 1'b0;
    ldp0_lockhit_l2 = 1'b0;
    if ($urandom_range(0, 99) < lock_pct) begin
      tag_lock_valid = 1'b1;
      tag_lock_set   = set_pool[$urandom_range(0, num_sets-1)];
      tag_lock_way   = DC_WAY_W'($urandom_range(0, DC_WAYS - 1));

      // often on the way that the tree would pick
      if ($urandom_range(0, 1) == 0 && plru_mode != PLRU_OPEN) begin
        tag_lock_valid = 1'b0;
        if (eligible_ways(tag_lock_set) != '0) begin
          tag_lock_way = DC_WAY_W'(plru_walk(t_plru[tag_lock_set], eligible_ways(tag_lock_set)));
        end
        tag_lock_valid = 1'b1;
      end
    end
    if ($urandom_range(0, 99) < lock_pct) begin
      ldp0_lockhit_l1     = 1'b1;
      ldp0_lockhit_set_l1 = set_pool[$urandom_range(0, num_sets-1)];
      ldp0_lockhit_way_l1 = DC_WAY_W'($urandom_range(0, DC_WAYS - 1));
    end
    if ($urandom_range(0, 99) < lock_pct) begin
      ldp0_lockhit_l2     = 1'b1;
      ldp0_lockhit_set_l2 = set_pool[$urandom_range(0, num_sets-1)];
      ldp0_lockhit_way_l2 = DC_WAY_W'($urandom_range(0, DC_WAYS - 1));
    end
  endtask

  // ===========================================================================
  // Home model: A, D and E
  // ===========================================================================
  function automatic int free_sink();
    int pick[$];
    for (int s = 0; s < SINKS; s++) if (!sink_used[s]) pick.push_back(s);
    return pick[$urandom_range(0, pick.size()-1)];
  endfunction

  function automatic bit grant_blocked(input int id);
    for (int i = 0; i < DC_MSHRS; i++) begin
      if (i != id && m[i].valid && m[i].line == m[id].line && m[i].grant_started && !m[i].e_sent) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // a probe of the line waits for its slot or is in the pipe
  function automatic bit probe_near(input bit [DC_LINE_W-1:0] line);
    if (probe_want && probe_line == line) return 1'b1;
    for (int k = 0; k < 3; k++) if (op_kind[k] == OP_PROBE && op_line[k] == line) return 1'b1;
    return 1'b0;
  endfunction

  task automatic drive_home();
    link_a_ready = ($urandom_range(0, 99) < a_ready_pct);
    link_e_ready = ($urandom_range(0, 99) < e_ready_pct);

    // next message on D
    if (!d_busy) begin
      int pick;
      pick = -1;
      for (int e = 0; e < DC_WB_ENTRIES; e++) begin
        if (wb_used[e] && wb_ack_at[e] <= now && pick < 0) begin
          d_busy = 1'b1;
          d_kind = DC_D_RELEASEACK;
          d_wb   = DC_WB_W'(e);
          pick   = e;
        end
      end
      if (pick < 0 && !home_stall) begin
        foreach (grant_q[k]) begin
          if (pick < 0 && grant_q[k].due <= now && !grant_blocked(
                  grant_q[k].id
              ) && !probe_near(
                  m[grant_q[k].id].line
              )) begin
            pick = k;
          end
        end
        if (pick >= 0) begin
          int id;
          id = grant_q[pick].id;
          grant_q.delete(pick);
          d_busy = 1'b1;
          d_kind = DC_D_GRANT;
          d_id = id;
          d_beat = 1'b0;
          d_data = (m[id].grow != DC_GROW_STOU) || m[id].needs_data;
          d_unique = (m[id].grow != DC_GROW_NTOS) || ($urandom_range(0, 99) < grant_u_pct);
          d_sink = DC_SINK_W'(free_sink());
          sink_used[d_sink] = 1'b1;
          sink_owner[d_sink] = id;
          m[id].grant_started = 1'b1;
        end
      end
    end

    link_d_valid = d_busy;
    if (d_busy && d_kind == DC_D_GRANT && d_beat && $urandom_range(0, 99) < beat_gap_pct) begin
      // idle cycle between the beats
      link_d_valid = 1'b0;
    end
    link_d_kind     = d_kind;
    link_d_mshr     = DC_MSHR_W'(d_id);
    link_d_unique   = d_unique;
    link_d_sink     = d_sink;
    link_d_has_data = d_data;
    link_d_beat     = d_beat;
    if (!d_busy || d_kind == DC_D_RELEASEACK) begin
      link_d_mshr     = DC_MSHR_W'($urandom);
      link_d_unique   = 1'($urandom);
      link_d_sink     = DC_SINK_W'($urandom);
      link_d_has_data = 1'($urandom);
      link_d_beat     = 1'b0;
    end
  endtask

  // ===========================================================================
  // Pipe model: slots, eviction reads, fills, probes
  // ===========================================================================
  task automatic drive_pipe_results();
    // S1
    stp_fill_s1     = 1'b0;
    stp_upg_lost_s1 = 1'b0;
    data_hold_bank  = '0;
    if (op_kind[1] == OP_FILL) begin
      stp_fill_s1    = 1'b1;
      stp_fill_id_s1 = DC_MSHR_W'(op_id[1]);
    end
    if (op_kind[1] == OP_EVICT || op_kind[1] == OP_PROBE) begin
      data_hold_bank = set_of(op_line[1]) [0] ? 4'b1100 : 4'b0011;
    end
    if (op_kind[1] == OP_PROBE) begin
      int id;
      id = match_id(op_line[1]);
      if (id >= 0 && m[id].grow == DC_GROW_STOU && find_way(op_line[1]) >= 0) begin
        stp_upg_lost_s1    = 1'b1;
        stp_upg_lost_id_s1 = DC_MSHR_W'(id);
      end
    end else if (op_kind[1] == OP_NONE && $urandom_range(0, 99) < hold_pct) begin
      data_hold_bank = ($urandom_range(0, 1) != 0) ? 4'b1100 : 4'b0011;
    end

    // S2
    ev_done_s2 = (op_kind[2] == OP_EVICT);
    ev_id_s2 = DC_MSHR_W'(op_id[2]);
    ev_present_s2 = op_present[2];
    if (op_kind[2] != OP_EVICT) begin
      ev_id_s2      = DC_MSHR_W'($urandom);
      ev_present_s2 = 1'($urandom);
    end
  endtask

  // A probe of a line held in the cache, never one whose Grant has started.
  task automatic pick_probe();
    bit [DC_LINE_W-1:0] line;
    int w;
    bit [DC_SET_W-1:0] set;
    if (probe_want || $urandom_range(0, 99) >= probe_pct) return;

    // often the line of an upgrade still waiting for its Grant
    for (int i = 0; i < DC_MSHRS; i++) begin
      if (m[i].valid && m[i].grow == DC_GROW_STOU && !m[i].grant_started && !m[i].needs_data &&
          $urandom_range(
              0, 1
          ) == 0) begin
        probe_want = 1'b1;
        probe_line = m[i].line;
        return;
      end
    end
    set = set_pool[$urandom_range(0, num_sets-1)];
    w   = $urandom_range(0, DC_WAYS - 1);
    if (!t_valid[set][w]) return;
    line = line_of(t_tag[set][w], set);
    for (int i = 0; i < DC_MSHRS; i++) begin
      if (m[i].valid && m[i].line == line && m[i].grant_started) return;
    end
    probe_want = 1'b1;
    probe_line = line;
  endtask

  // phase two: grants of internal requests, after the requests settle
  task automatic drive_slots();
    bit take_ev;
    bit take_fl;
    bit take_probe;
    mshr_ev_gnt_s0 = 1'b0;
    mshr_fl_gnt_s0 = 1'b0;
    op_kind[0]     = OP_NONE;
    if (pipe_stall || now < last_slot + 2 || $urandom_range(0, 99) >= slot_pct) return;
    take_ev    = (mshr_ev_req === 1'b1);
    take_fl    = (mshr_fl_req === 1'b1);
    take_probe = probe_want;
    if (!take_ev && !take_fl && !take_probe) return;
    begin
      int pick[$];
      if (take_fl) pick.push_back(OP_FILL);
      if (take_ev) pick.push_back(OP_EVICT);
      if (take_probe) pick.push_back(OP_PROBE);
      pick.shuffle();
      take_fl    = (pick[0] == OP_FILL);
      take_ev    = (pick[0] == OP_EVICT);
      take_probe = (pick[0] == OP_PROBE);
    end
    last_slot = now;
    if (take_fl) begin
      mshr_fl_gnt_s0 = 1'b1;
      op_kind[0]     = OP_FILL;
      op_id[0]       = int'(mshr_fl_id);
    end else if (take_ev) begin
      mshr_ev_gnt_s0 = 1'b1;
      op_kind[0]     = OP_EVICT;
      op_id[0]       = int'(mshr_ev_id);
      op_line[0]     = mshr_ev_line;
    end else begin
      op_kind[0] = OP_PROBE;
      op_line[0] = probe_line;
      probe_want = 1'b0;
    end
  endtask

  // ===========================================================================
  // Checks and model update, once the outputs settle
  // ===========================================================================
  function automatic bit [DC_MSHR_W-1:0] out_match_id(input int r);
    return (r == REQ_STP) ? mshr_match_id_s1 : mshr_match_id_l1[r*DC_MSHR_W+:DC_MSHR_W];
  endfunction

  function automatic bit out_match(input int r);
    return (r == REQ_STP) ? mshr_match_s1 : mshr_match_l1[r];
  endfunction

  function automatic bit [DC_WAYS-1:0] out_leaving(input int r);
    return (r == REQ_STP) ? mshr_leaving_s1 : mshr_leaving_l1[r*DC_WAYS+:DC_WAYS];
  endfunction

  function automatic bit out_gnt(input int r);
    return (r == REQ_STP) ? mshr_alloc_gnt_s1 : mshr_alloc_gnt_l1[r];
  endfunction

  function automatic int out_id(input int r);
    return (r == REQ_STP) ? int'(mshr_alloc_id_s1) : int'(mshr_alloc_id_l1[r*DC_MSHR_W+:DC_MSHR_W]);
  endfunction

  function automatic int out_cause(input int r);
    return (r == REQ_STP) ? int'(mshr_alloc_cause_s1) : int'(mshr_alloc_cause_l1[r*DC_CAUSE_W+:DC_CAUSE_W]);
  endfunction

  task automatic check_matches();
    for (int r = 0; r < REQS; r++) begin
      int id;
      bit [DC_WAYS-1:0] want;
      bit [DC_WAYS-1:0] care;
      bit [DC_SET_W-1:0] set;
      id = match_id(rq[r].line);
      if (out_match(r) !== (id >= 0)) begin
        fail($sformatf(
             "requester %0d line %h: match %b, expected %b", r, rq[r].line, out_match(r), id >= 0));
      end else if (id >= 0) begin
        cnt_match++;
        if (int'(out_match_id(r)) != id) begin
          fail($sformatf(
               "requester %0d line %h: match id %0d, expected %0d",
               r,
               rq[r].line,
               out_match_id(
                   r
               ),
               id
               ));
        end
        if (r == REQ_STP && mshr_match_upg_s1 !== (m[id].grow == DC_GROW_STOU)) begin
          fail($sformatf(
               "S1 line %h: upgrade flag %b, MSHR %0d grows %0d",
               rq[r].line,
               mshr_match_upg_s1,
               id,
               m[id].grow
               ));
        end
      end

      // leaving ways of the set; open between the slot and the eviction result
      set  = set_of(rq[r].line);
      want = '0;
      care = '1;
      for (int i = 0; i < DC_MSHRS; i++) begin
        if (m[i].valid && m[i].victim && set_of(m[i].line) == set) begin
          if (m[i].leaving) want[m[i].way] = 1'b1;
          if (m[i].leaving && now >= m[i].leave_open) care[m[i].way] = 1'b0;
        end
      end
      if (want != '0) cnt_leaving++;
      if (((out_leaving(r) ^ want) & care) != '0) begin
        fail($sformatf(
             "requester %0d set %0d: leaving %b, expected %b", r, set, out_leaving(r), want));
      end
    end
  endtask

  // allocation turns, choice and causes
  task automatic check_alloc();
    bit [REQS-1:0] reqs;
    int holder;
    int granted;
    bit [REQS-1:0] next_ptrs;

    reqs = '0;
    for (int r = 0; r < REQS; r++) reqs[r] = rq[r].alloc;
    if (reqs == '1) cnt_three++;
    granted = -1;
    holder  = -1;
    for (int r = 0; r < REQS; r++) begin
      if (out_gnt(r) === 1'b1) begin
        if (!reqs[r]) fail($sformatf("requester %0d granted an allocation it did not request", r));
        else if (granted >= 0) fail("two allocations in one cycle");
        else granted = r;
      end
    end
    if (reqs == '0) return;
    cnt_alloc_req++;

    // the turn holder is the granted requester or the one whose cause is not ALLOC
    if (granted >= 0) holder = granted;
    else begin
      for (int r = 0; r < REQS; r++) begin
        if (reqs[r] && out_cause(r) != int'(DC_CAUSE_ALLOC)) begin
          if (holder >= 0)
            fail($sformatf("requesters %0d and %0d both hold the allocation turn", holder, r));
          holder = r;
        end
      end
    end
    if (holder < 0) begin
      fail($sformatf("requests %b: every requester refused with ALLOC", reqs));
      return;
    end
    for (int r = 0; r < REQS; r++) begin
      if (reqs[r] && r != holder) begin
        cnt_cause[DC_CAUSE_ALLOC]++;
        if (out_gnt(r) !== 1'b0 || out_cause(r) != int'(DC_CAUSE_ALLOC)) begin
          fail($sformatf(
               "requester %0d lost the turn to %0d: gnt %b cause %s",
               r,
               holder,
               out_gnt(
                   r
               ),
               cause_name(
                   out_cause(r)
               )
               ));
        end
      end
    end

    // round-robin: first requester from the pointer
    next_ptrs = '0;
    for (int p = 0; p < REQS; p++) begin
      if (turn_ptrs[p]) begin
        int first;
        first = -1;
        for (int k = 0; k < REQS; k++) begin
          if (first < 0 && reqs[(p+k)%REQS]) first = (p + k) % REQS;
        end
        if (first == holder) next_ptrs[p] = 1'b1;
      end
    end
    if (next_ptrs == '0) begin
      fail($sformatf("requests %b: turn went to %0d, pointer candidates %b", reqs, holder, turn_ptrs
           ));
      next_ptrs = turn_ptrs;
    end
    cnt_turn[holder]++;

    // outcome of the holder
    begin
      int exp_cause;
      int way;
      bit open_way;
      bit [DC_SET_W-1:0] set;
      bit victim_valid;
      set          = set_of(rq[holder].line);
      exp_cause    = int'(DC_CAUSE_NONE);
      way          = -1;
      open_way     = 1'b0;
      victim_valid = 1'b0;
      if (free_ids() == 0) exp_cause = int'(DC_CAUSE_MSHR_FULL);
      else if (rq[holder].grow == DC_GROW_STOU) way = int'(rq[holder].way);
      else begin
        way = expect_way(set, t_plru[set], open_way);
        if (way < 0) exp_cause = int'(DC_CAUSE_NO_VICTIM);
        else begin
          victim_valid = t_valid[set][way];
          if (victim_valid && !wb_free) exp_cause = int'(DC_CAUSE_WB_FULL);
        end
      end

      if (exp_cause != int'(DC_CAUSE_NONE)) begin
        cnt_cause[exp_cause]++;
        if (granted >= 0 || out_cause(holder) != exp_cause) begin
          fail($sformatf(
               "requester %0d line %h: gnt %b cause %s, expected cause %s",
               holder,
               rq[holder].line,
               out_gnt(
                   holder
               ),
               cause_name(
                   out_cause(holder)
               ),
               cause_name(
                   exp_cause
               )
               ));
        end
        if (mshr_wb_alloc === 1'b1) fail("writeback entry reserved without an allocation");
        turn_ptrs = next_ptrs | REQS'(1 << ((holder + 1) % REQS));
        return;
      end
      if (granted < 0) begin
        fail($sformatf(
             "requester %0d line %h grow %0d: refused with %s, expected an allocation",
             holder,
             rq[holder].line,
             rq[holder].grow,
             cause_name(
                 out_cause(holder)
             )
             ));
        turn_ptrs = next_ptrs | REQS'(1 << ((holder + 1) % REQS));
        return;
      end
      turn_ptrs = REQS'(1 << ((holder + 1) % REQS));

      // the new entry
      begin
        int id;
        id = out_id(holder);
        if (m[id].valid) begin
          fail($sformatf("allocation of MSHR %0d, which is busy", id));
          return;
        end
        if (open_way) begin
          // any eligible valid way is right; the choice is read off the reservation
          for (int w = 0; w < DC_WAYS; w++) begin
            if (eligible_ways(
                    set
                ) [w] && t_valid[set][w] && mshr_wb_alloc === 1'b1 && mshr_wb_alloc_line == line_of(
                    t_tag[set][w], set
                )) begin
              way = w;
            end
          end
          victim_valid = 1'b1;
        end
        cnt_alloc++;
        m[id]               = '{default: 0};
        m[id].valid         = 1'b1;
        m[id].line          = rq[holder].line;
        m[id].grow          = rq[holder].grow;
        m[id].way           = DC_WAY_W'(way);
        m[id].hold          = rq[holder].hold;
        m[id].alloc_cycle   = now;
        m[id].ev_done_cycle = NEVER;
        m[id].grant_cycle   = NEVER;
        m[id].fill_cycle    = NEVER;
        m[id].leave_open    = NEVER;
        if (rq[holder].grow == DC_GROW_STOU) cnt_upg++;
        if (victim_valid) begin
          cnt_victim_valid++;
          m[id].victim      = 1'b1;
          m[id].victim_line = line_of(t_tag[set][way], set);
          m[id].leaving     = 1'b1;
          m[id].wb          = DC_WB_W'(wb_free_id);
          if (mshr_wb_alloc !== 1'b1)
            fail($sformatf("MSHR %0d: valid victim, no writeback reservation", id));
          else if (mshr_wb_alloc_line != m[id].victim_line) begin
            fail($sformatf(
                 "MSHR %0d set %0d: reserved victim line %h, expected way %0d line %h",
                 id,
                 set,
                 mshr_wb_alloc_line,
                 way,
                 m[id].victim_line
                 ));

            // follow the design's choice so that one wrong victim is reported once
            for (int w = 0; w < DC_WAYS; w++) begin
              if (t_valid[set][w] && mshr_wb_alloc_line == line_of(t_tag[set][w], set)) begin
                m[id].way         = DC_WAY_W'(w);
                m[id].victim_line = mshr_wb_alloc_line;
              end
            end
          end
          wb_used[wb_free_id]   = 1'b1;
          wb_line[wb_free_id]   = m[id].victim_line;
          wb_ack_at[wb_free_id] = NEVER;
        end else if (mshr_wb_alloc === 1'b1) begin
          fail($sformatf(
               "MSHR %0d: writeback reservation for victim way %0d, which is invalid", id, way));
        end
        // the walk without the lock exclusions would have picked a locked way
        if (victim_valid && plru_mode != PLRU_OPEN) begin
          bit [DC_WAYS-1:0] reserved_only;
          reserved_only = '1;
          for (int i = 0; i < DC_MSHRS; i++) begin
            if (m[i].valid && i != id && set_of(m[i].line) == set) reserved_only[m[i].way] = 1'b0;
          end
          if (plru_walk(t_plru[set], reserved_only) != way) cnt_lock_excl++;
        end
      end
    end
  endtask

  task automatic check_channels();
    // Acquire
    if (link_a_valid === 1'b1) begin
      int id;
      id = int'(link_a_mshr);
      if (a_was_valid && a_was != {link_a_line, link_a_grow, link_a_mshr})
        fail("A payload changed while valid");
      if (!m[id].valid || m[id].a_sent)
        fail($sformatf("Acquire from MSHR %0d, which has none to send", id));
      else begin
        if (m[id].victim && (!m[id].ev_done || m[id].ev_done_cycle >= now)) begin
          fail($sformatf("Acquire from MSHR %0d before its eviction read", id));
        end
        if (link_a_line != m[id].line || link_a_grow != m[id].grow) begin
          fail($sformatf(
               "Acquire from MSHR %0d: line %h grow %0d, expected %h %0d",
               id,
               link_a_line,
               link_a_grow,
               m[id].line,
               m[id].grow
               ));
        end
        if (link_a_ready) begin
          m[id].a_sent = 1'b1;
          cnt_acquire++;
          grant_q.push_back('{id: id, due: now + longint'($urandom_range(1, grant_delay))});
        end
      end
    end else if (a_was_valid) fail("A valid dropped before the transfer");
    a_was_valid = (link_a_valid === 1'b1) && !link_a_ready;
    a_was       = {link_a_line, link_a_grow, link_a_mshr};

    // D: ready, beat writes
    if (link_d_valid && link_d_kind == DC_D_GRANT) begin
      bit [DC_BANK_W-1:0] bank;
      bit exp_ready;
      bank      = {set_of(m[d_id].line) [0], d_beat};
      exp_ready = !(d_data && data_hold_bank[bank]);
      if (mshr_d_ready !== exp_ready) begin
        fail($sformatf(
             "Grant to MSHR %0d beat %0d, holds %b: D ready %b, expected %b",
             d_id,
             d_beat,
             data_hold_bank,
             mshr_d_ready,
             exp_ready
             ));
      end
      if (!exp_ready) cnt_d_stall++;
    end
    if (link_d_valid && link_d_kind == DC_D_GRANT && mshr_d_ready === 1'b1 && d_data) begin
      bit [DC_BANK_W-1:0] bank;
      bit [ DC_ROW_W-1:0] row;
      bit [ DC_SET_W-1:0] set;
      set  = set_of(m[d_id].line);
      bank = {set[0], d_beat};
      row  = {set[DC_SET_W-1:1], m[d_id].way};
      cnt_beat++;
      if (mshr_fwr !== 1'b1 || mshr_fwr_bank != bank || mshr_fwr_row != row) begin
        fail($sformatf(
             "beat %0d of MSHR %0d: write %b bank %0d row %0d, expected bank %0d row %0d",
             d_beat,
             d_id,
             mshr_fwr,
             mshr_fwr_bank,
             mshr_fwr_row,
             bank,
             row
             ));
      end
    end else if (mshr_fwr === 1'b1) begin
      fail("beat write without a Grant data beat");
    end

    // D transfer
    if (link_d_valid && (link_d_kind == DC_D_RELEASEACK || mshr_d_ready === 1'b1)) begin
      if (link_d_kind == DC_D_RELEASEACK) begin
        wb_used[d_wb] = 1'b0;
        cnt_release_ack++;
        d_busy = 1'b0;
      end else if (d_data && !d_beat) begin
        d_beat = 1'b1;
      end else begin
        d_busy              = 1'b0;
        m[d_id].granted     = 1'b1;
        m[d_id].grant_cycle = now;
        m[d_id].uniq        = d_unique;
        m[d_id].has_data    = d_data;
        m[d_id].sink        = d_sink;
        if (d_data) cnt_grant_data++;
        else cnt_grant_dataless++;
        if (d_unique) cnt_grant_u++;
        else cnt_grant_s++;
      end
    end

    // fill port, hold pulse
    if (l1fill_valid === 1'b1) begin
      int id;
      id = int'(l1fill_mshr[DC_MSHR_W-1:0]);
      if (l1fill_mshr[DC_MSHR_PORT_W-1] !== 1'b0) fail("fill MSHR id bit 3 set");
      if (!m[id].valid || !m[id].filled || m[id].fill_cycle != now - 1 || m[id].fill_seen) begin
        fail($sformatf("fill port names MSHR %0d, not filled in the cycle before", id));
      end else begin
        m[id].fill_seen = 1'b1;
        cnt_fill++;
      end
      if (mshr_hold_fill !== (m[id].valid && m[id].hold)) begin
        fail($sformatf("fill of MSHR %0d: hold pulse %b, hold %b", id, mshr_hold_fill, m[id].hold));
      end else if (mshr_hold_fill && mshr_hold_line != m[id].line) begin
        fail($sformatf("fill of MSHR %0d: hold line %h, expected %h", id, mshr_hold_line, m[id].line
             ));
      end
      if (mshr_hold_fill) cnt_hold_fill++;
    end else if (mshr_hold_fill === 1'b1) begin
      fail("hold pulse without a fill");
    end
    for (int i = 0; i < DC_MSHRS; i++) begin
      if (m[i].valid && m[i].filled && m[i].fill_cycle == now - 1 && !m[i].fill_seen) begin
        fail($sformatf(
             "MSHR %0d filled in the cycle before, fill port names %s",
             i,
             l1fill_valid ? $sformatf(
                 "%0d", l1fill_mshr
             ) : "none"
             ));
        m[i].fill_seen = 1'b1;
      end
    end

    // GrantAck
    if (link_e_valid === 1'b1) begin
      int id;
      if (e_was_valid && e_was != link_e_sink) fail("E payload changed while valid");
      id = sink_used[link_e_sink] ? sink_owner[link_e_sink] : -1;
      if (id < 0 || !m[id].valid || !m[id].filled || m[id].fill_cycle >= now || m[id].e_sent) begin
        fail($sformatf("GrantAck with sink %0d, no filled Grant owns it", link_e_sink));
      end else if (link_e_ready) begin
        m[id].e_sent = 1'b1;
        sink_used[link_e_sink] = 1'b0;
        cnt_ack++;
      end
    end else if (e_was_valid) fail("E valid dropped before the transfer");
    e_was_valid = (link_e_valid === 1'b1) && !link_e_ready;
    e_was       = link_e_sink;
  endtask

  task automatic check_slots();
    // eviction request
    if (mshr_ev_req === 1'b1) begin
      int id;
      id = int'(mshr_ev_id);
      if (ev_was_req && ev_was != {mshr_ev_id, mshr_ev_set, mshr_ev_way, mshr_ev_line, mshr_ev_wb}) begin
        fail("eviction request changed before its grant");
      end
      if (!m[id].valid || !m[id].victim || m[id].ev_granted || m[id].alloc_cycle >= now) begin
        fail($sformatf("eviction request from MSHR %0d, which has no eviction to make", id));
      end else if (mshr_ev_set != set_of(
              m[id].victim_line
          ) || mshr_ev_way != m[id].way || mshr_ev_line != m[id].victim_line ||
              mshr_ev_wb != m[id].wb) begin
        fail($sformatf(
             "eviction of MSHR %0d: set %0d way %0d line %h wb %0d, expected %0d %0d %h %0d",
             id,
             mshr_ev_set,
             mshr_ev_way,
             mshr_ev_line,
             mshr_ev_wb,
             set_of(
                 m[id].victim_line
             ),
             m[id].way,
             m[id].victim_line,
             m[id].wb
             ));

        // follow the design's way and line so that the error is reported once
        if (mshr_ev_set == set_of(
                m[id].line
            ) && mshr_ev_line == line_of(
                t_tag[mshr_ev_set][mshr_ev_way], mshr_ev_set
            )) begin
          m[id].way         = mshr_ev_way;
          m[id].victim_line = mshr_ev_line;
          wb_line[m[id].wb] = mshr_ev_line;
        end
      end
    end else if (ev_was_req) fail("eviction request dropped before its grant");
    if (mshr_ev_gnt_s0 && m[int'(mshr_ev_id)].valid) begin
      m[int'(mshr_ev_id)].ev_granted = 1'b1;
      m[int'(mshr_ev_id)].leave_open = now + 1;
    end
    ev_was_req = (mshr_ev_req === 1'b1) && !mshr_ev_gnt_s0;
    ev_was     = {mshr_ev_id, mshr_ev_set, mshr_ev_way, mshr_ev_line, mshr_ev_wb};

    // fill slot request
    if (mshr_fl_req === 1'b1) begin
      int id;
      id = int'(mshr_fl_id);
      if (fl_was_req && fl_was != {mshr_fl_id, mshr_fl_set, mshr_fl_way, mshr_fl_tag, mshr_fl_unique, mshr_fl_wtag}) begin
        fail("fill request changed before its grant");
      end
      if (!m[id].valid || !m[id].granted || m[id].grant_cycle >= now || m[id].fl_granted) begin
        fail($sformatf("fill request from MSHR %0d, which has no completed Grant to fill", id));
      end else if (mshr_fl_set != set_of(
              m[id].line
          ) || mshr_fl_way != m[id].way || mshr_fl_tag != tag_of(
              m[id].line
          ) || mshr_fl_unique != m[id].uniq || mshr_fl_wtag != m[id].has_data) begin
        fail($sformatf(
             "fill of MSHR %0d: set %0d way %0d tag %h unique %b wtag %b, expected %0d %0d %h %b %b",
             id,
             mshr_fl_set,
             mshr_fl_way,
             mshr_fl_tag,
             mshr_fl_unique,
             mshr_fl_wtag,
             set_of(
                 m[id].line
             ),
             m[id].way,
             tag_of(
                 m[id].line
             ),
             m[id].uniq,
             m[id].has_data
             ));
      end
    end else if (fl_was_req) fail("fill request dropped before its grant");
    if (mshr_fl_gnt_s0 && m[int'(mshr_fl_id)].valid) m[int'(mshr_fl_id)].fl_granted = 1'b1;
    fl_was_req = (mshr_fl_req === 1'b1) && !mshr_fl_gnt_s0;
    fl_was     = {mshr_fl_id, mshr_fl_set, mshr_fl_way, mshr_fl_tag, mshr_fl_unique, mshr_fl_wtag};
  endtask

  // effects of the pipe's S1 and S2 on the model
  task automatic update_pipe();
    if (op_kind[1] == OP_EVICT) begin
      int id;
      int w;
      id = op_id[1];
      w = find_way(op_line[1]);
      op_present[1] = (w >= 0) && (w == int'(m[id].way)) && ($urandom_range(0, 99) < present_pct);
      if (w >= 0 && !op_present[1]) begin
        // a probe took the victim just before the eviction
        t_valid[set_of(op_line[1])][w] = 1'b0;
        cnt_evict_gone++;
      end
      if (op_present[1]) t_valid[set_of(op_line[1])][w] = 1'b0;
    end
    if (op_kind[1] == OP_PROBE) begin
      int w;
      w = find_way(op_line[1]);
      if (stp_upg_lost_s1) begin
        m[int'(stp_upg_lost_id_s1)].needs_data = 1'b1;
        cnt_upg_lost++;
      end
      if (w >= 0) t_valid[set_of(op_line[1])][w] = 1'b0;
    end
    if (op_kind[1] == OP_FILL) begin
      int id;
      bit [DC_SET_W-1:0] set;
      id                       = op_id[1];
      set                      = set_of(m[id].line);
      t_tag[set][m[id].way]    = tag_of(m[id].line);
      t_valid[set][m[id].way]  = 1'b1;
      t_unique[set][m[id].way] = m[id].uniq;
      m[id].filled             = 1'b1;
      m[id].fill_cycle         = now;
    end
    if (op_kind[2] == OP_EVICT) begin
      int id;
      id                  = op_id[2];
      m[id].ev_done       = 1'b1;
      m[id].ev_done_cycle = now;
      m[id].leaving       = 1'b0;
      cnt_evict++;
      if (!op_present[2]) wb_used[m[id].wb] = 1'b0;
      else wb_ack_at[m[id].wb] = now + longint'($urandom_range(2, rack_delay));
    end
    op_kind[2]    = op_kind[1];
    op_id[2]      = op_id[1];
    op_line[2]    = op_line[1];
    op_present[2] = op_present[1];
    op_kind[1]    = op_kind[0];
    op_id[1]      = op_id[0];
    op_line[1]    = op_line[0];
  endtask

  task automatic check_busy();
    bit [DC_MSHRS-1:0] want;
    for (int i = 0; i < DC_MSHRS; i++) want[i] = m[i].valid;
    if (mshr_busy !== want) fail($sformatf("busy %b, expected %b", mshr_busy, want));
  endtask

  // ===========================================================================
  // One cycle
  // ===========================================================================
  task automatic cycle();
    @(posedge clk);
    #0.2;
    now++;

    // MSHRs freed by last cycle's GrantAck
    for (int i = 0; i < DC_MSHRS; i++) if (m[i].valid && m[i].e_sent) m[i].valid = 1'b0;

    // random PLRU state
    if (!forced_on) begin
      for (int s = 0; s < num_sets; s++) begin
        if ($urandom_range(0, 3) == 0) t_plru[set_pool[s]] = DC_PLRU_W'($urandom);
      end
    end
    drive_locks();
    wb_free    = model_wb_free();
    wb_free_id = DC_WB_W'(model_wb_free_id());
    drive_requests();
    drive_home();
    drive_pipe_results();
    pick_probe();

    #0.3;
    drive_slots();

    #0.5;
    check_busy();
    check_matches();
    check_alloc();
    check_channels();
    check_slots();
    update_pipe();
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
    for (int i = 0; i < DC_MSHRS; i++) m[i] = '{default: 0};
    for (int s = 0; s < DC_SETS; s++) begin
      t_plru[s] = '0;
      for (int w = 0; w < DC_WAYS; w++) begin
        t_tag[s][w]    = '0;
        t_valid[s][w]  = 1'b0;
        t_unique[s][w] = 1'b0;
      end
    end
    for (int e = 0; e < DC_WB_ENTRIES; e++) begin
      wb_used[e]   = 1'b0;
      wb_ack_at[e] = NEVER;
    end
    for (int s = 0; s < SINKS; s++) sink_used[s] = 1'b0;
    for (int k = 0; k < 3; k++) op_kind[k] = OP_NONE;
    grant_q.delete();
    d_busy      = 1'b0;
    probe_want  = 1'b0;
    last_slot   = -10;
    turn_ptrs   = 3'b001;
    a_was_valid = 1'b0;
    e_was_valid = 1'b0;
    ev_was_req  = 1'b0;
    fl_was_req  = 1'b0;
    forced_on   = 1'b0;
  endtask

  // fill the pool sets with random lines, states and tree bits
  task automatic seed_tags(input int valid_pct);
    for (int s = 0; s < num_sets; s++) begin
      bit [DC_SET_W-1:0] set;
      int order[$];
      set = set_pool[s];
      for (int k = 1; k <= num_tags; k++) order.push_back(k);
      order.shuffle();
      t_plru[set] = DC_PLRU_W'($urandom);
      for (int w = 0; w < DC_WAYS; w++) begin
        t_tag[set][w]    = DC_TAG_W'(44'h0a5_0000_0000 + order[w]);
        t_valid[set][w]  = ($urandom_range(0, 99) < valid_pct);
        t_unique[set][w] = 1'($urandom);
      end
    end
  endtask

  task automatic configure();
    run_cycles   = 3000;
    req_pct      = 30;
    upg_pct      = 30;
    a_ready_pct  = 70;
    e_ready_pct  = 70;
    grant_delay  = 12;
    beat_gap_pct = 30;
    grant_u_pct  = 40;
    slot_pct     = 50;
    present_pct  = 85;
    probe_pct    = 3;
    hold_pct     = 25;
    rack_delay   = 20;
    lock_pct     = 10;
    plru_mode    = PLRU_HEAP;
    home_stall   = 1'b0;
    pipe_stall   = 1'b0;
    num_sets     = 4;
    num_tags     = 14;
    set_pool[0]  = 6'd5;
    set_pool[1]  = 6'd6;
    set_pool[2]  = 6'd33;
    set_pool[3]  = 6'd62;
    case (test_name)
      "grant": begin
        upg_pct      = 80;
        probe_pct    = 8;
        hold_pct     = 45;
        beat_gap_pct = 50;
      end
      "random": begin
        req_pct     = $urandom_range(10, 60);
        a_ready_pct = $urandom_range(30, 100);
        e_ready_pct = $urandom_range(30, 100);
        slot_pct    = $urandom_range(20, 90);
        num_sets    = $urandom_range(1, 4);
      end
      default: ;
    endcase
    if ($test$plusargs("plru_open")) plru_mode = PLRU_OPEN;
  endtask

  // ===========================================================================
  // Directed scripts
  // ===========================================================================
  function automatic req_t idle_req(input int r);
    req_t q;
    q      = '{default: 0};
    q.show = 1'b1;
    q.line = line_of(DC_TAG_W'(44'h0ff_0000_0000 + r), set_pool[r%num_sets]);
    return q;
  endfunction

  function automatic req_t new_req(input int r, input bit [DC_TAG_W-1:0] tag,
                                   input bit [DC_SET_W-1:0] set);
    req_t q;
    q       = idle_req(r);
    q.line  = line_of(tag, set);
    q.alloc = 1'b1;
    q.grow  = (r == REQ_STP) ? DC_GROW_NTOU : DC_GROW_NTOS;
    q.hold  = (r == REQ_STP);
    return q;
  endfunction

  task automatic forced_idle();
    for (int r = 0; r < REQS; r++) forced[r] = idle_req(r);
  endtask

  task automatic settle(input int cycles);
    forced_idle();
    repeat (cycles) step();
  endtask

  // Eight allocations with the home stalled, then a ninth request
  task automatic test_alloc();
    forced_on  = 1'b1;
    home_stall = 1'b1;
    lock_pct   = 0;
    probe_pct  = 0;
    for (int k = 0; k < DC_MSHRS; k++) begin
      forced_idle();
      forced[k%REQS] = new_req(k % REQS, DC_TAG_W'(44'h123_0000_0000 + k), set_pool[k%num_sets]);
      step();
    end
    settle(4);
    if (mshr_busy !== '1) fail($sformatf("eight allocations made, busy %b", mshr_busy));
    for (int r = 0; r < REQS; r++) begin
      forced_idle();
      forced[r] = new_req(r, DC_TAG_W'(44'h124_0000_0000 + r), set_pool[0]);
      step();
    end
    forced_idle();
    for (int r = 0; r < REQS; r++)
      forced[r] = new_req(r, DC_TAG_W'(44'h125_0000_0000 + r), set_pool[1]);
    step();
    home_stall = 1'b0;
    settle(200);
    forced_idle();
    forced[1] = new_req(1, DC_TAG_W'(44'h126_0000_0000), set_pool[2]);
    step();
    settle(60);
  endtask

  // tree bits that walk to way w
  function automatic bit [DC_PLRU_W-1:0] plru_aim(input int w);
    bit [DC_PLRU_W-1:0] bits;
    int node;
    bits = DC_PLRU_W'($urandom);
    node = 0;
    for (int level = 2; level >= 0; level--) begin
      bit upper;
      upper      = 1'((w >> level) & 1);
      bits[node] = (plru_mode == PLRU_HEAP_INV) ? !upper : upper;
      node       = 2 * node + 1 + int'(upper);
    end
    return bits;
  endfunction

  // lowest or highest eligible way of the set, or -1
  function automatic int pick_eligible(input bit [DC_SET_W-1:0] set, input bit highest);
    bit [DC_WAYS-1:0] ok;
    int found;
    ok    = eligible_ways(set);
    found = -1;
    for (int w = 0; w < DC_WAYS; w++) begin
      if (ok[w] && (found < 0 || highest)) found = w;
    end
    return found;
  endfunction

  // A full writeback buffer, no victim, then exclusions against the tree. The
  // pipe is stalled in the first part, so reserved ways and writeback entries
  // stay taken.
  task automatic test_victim();
    bit [DC_SET_W-1:0] set;
    forced_on  = 1'b1;
    home_stall = 1'b1;
    pipe_stall = 1'b1;
    lock_pct   = 0;
    probe_pct  = 0;
    set        = set_pool[0];
    for (int w = 0; w < DC_WAYS; w++) t_valid[set][w] = 1'b1;

    // two valid victims take both writeback entries, a third is refused
    for (int k = 0; k < 3; k++) begin
      forced_idle();
      forced[k] = new_req(k, DC_TAG_W'(44'h201_0000_0000 + k), set);
      step();
    end

    // invalid ways need no entry; reserve all but three ways
    for (int k = 0; k < DC_WAYS && $countones(eligible_ways(set)) > 3; k++) begin
      t_valid[set][pick_eligible(set, 1'b1)] = 1'b0;
      forced_idle();
      forced[1] = new_req(1, DC_TAG_W'(44'h202_0000_0000 + k), set);
      step();
    end

    // the lock and both locked loads cover the rest: no victim
    tag_lock_set        = set;
    tag_lock_way        = DC_WAY_W'(pick_eligible(set, 1'b0));
    tag_lock_valid      = 1'b1;
    ldp0_lockhit_set_l1 = set;
    ldp0_lockhit_way_l1 = DC_WAY_W'(pick_eligible(set, 1'b0));
    ldp0_lockhit_l1     = 1'b1;
    ldp0_lockhit_set_l2 = set;
    ldp0_lockhit_way_l2 = DC_WAY_W'(pick_eligible(set, 1'b0));
    ldp0_lockhit_l2     = 1'b1;
    if (eligible_ways(set) != '0)
      fail($sformatf("victim script left ways %b eligible", eligible_ways(set)));
    forced_idle();
    forced[0] = new_req(0, DC_TAG_W'(44'h204_0000_0000), set);
    step();
    forced_idle();
    forced[2] = new_req(2, DC_TAG_W'(44'h205_0000_0000), set);
    step();

    // A script resumes before the clock edge that takes the request, so the
    // exclusions stay until one idle cycle has passed
    forced_idle();
    step();
    tag_lock_valid  = 1'b0;
    ldp0_lockhit_l1 = 1'b0;
    ldp0_lockhit_l2 = 1'b0;
    pipe_stall      = 1'b0;
    home_stall      = 1'b0;
    settle(300);

    // tree aimed at the locked way, then at each locked load's way, in a full set
    set = set_pool[1];
    for (int n = 0; n < 3 * REQS; n++) begin
      int k;
      int r;
      k = n % 3;
      r = n / 3;
      for (int w = 0; w < DC_WAYS; w++) t_valid[set][w] = 1'b1;
      forced_idle();
      tag_lock_valid      = 1'b1;
      tag_lock_set        = set;
      tag_lock_way        = DC_WAY_W'(k == 0 ? 2 : 6);
      ldp0_lockhit_l1     = 1'b1;
      ldp0_lockhit_set_l1 = set;
      ldp0_lockhit_way_l1 = DC_WAY_W'(k == 1 ? 5 : 3);
      ldp0_lockhit_l2     = 1'b1;
      ldp0_lockhit_set_l2 = set;
      ldp0_lockhit_way_l2 = DC_WAY_W'(k == 2 ? 0 : 7);
      t_plru[set]         = plru_aim(k == 0 ? 2 : (k == 1 ? 5 : 0));
      forced[r]           = new_req(r, DC_TAG_W'(44'h200_0000_0000 + n), set);
      step();
      forced_idle();
      step();
      tag_lock_valid  = 1'b0;
      ldp0_lockhit_l1 = 1'b0;
      ldp0_lockhit_l2 = 1'b0;
      settle(200);
    end
  endtask

  // Three requesters at once, every cycle, to free ways
  task automatic test_turns();
    forced_on = 1'b1;
    lock_pct  = 0;
    probe_pct = 0;
    for (int s = 0; s < num_sets; s++)
      for (int w = 0; w < DC_WAYS; w++) t_valid[set_pool[s]][w] = 1'b0;
    for (int k = 0; k < 60; k++) begin
      for (int r = 0; r < REQS; r++) begin
        bit [DC_LINE_W-1:0] line;
        line = line_of(DC_TAG_W'(44'h300_0000_0000 + 3 * k + r), set_pool[(k+r)%num_sets]);
        if (match_id(line) < 0) forced[r] = new_req(r, tag_of(line), set_of(line));
        else forced[r] = idle_req(r);
      end
      step();
      // free ways again so that choices stay open
      for (int s = 0; s < num_sets; s++) begin
        for (int w = 0; w < DC_WAYS; w++)
        if ($urandom_range(0, 3) == 0) t_valid[set_pool[s]][w] = 1'b0;
      end
    end
    settle(400);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    configure();
    errors = 0;
    now    = 0;
    reset_model();
    clear_inputs();

    rst_n = 1'b0;
    repeat (RESET_LEN) @(negedge clk);
    #0.4;
    if (mshr_busy !== '0 || link_a_valid !== 1'b0 || link_e_valid !== 1'b0 || mshr_ev_req !== 1'b0 ||
        mshr_fl_req !== 1'b0 || l1fill_valid !== 1'b0) begin
      fail("an output is active in reset");
    end
    rst_n = 1'b1;

    case (test_name)
      "alloc": begin
        seed_tags(0);
        test_alloc();
      end
      "victim": begin
        seed_tags(100);
        test_victim();
      end
      "turns": begin
        seed_tags(0);
        test_turns();
      end
      "grant", "random": begin
        seed_tags(70);
        repeat (run_cycles) step();
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase

    // wind down: no new requests, every MSHR completes
    forced_on   = 1'b1;
    home_stall  = 1'b0;
    pipe_stall  = 1'b0;
    probe_pct   = 0;
    a_ready_pct = 100;
    e_ready_pct = 100;
    forced_idle();
    begin
      int idle;
      idle = 0;
      while (free_ids() != DC_MSHRS || d_busy) begin
        step();
        idle++;
        if (idle > WATCHDOG) begin
          fail($sformatf(
               "watchdog: %0d MSHRs still busy after %0d cycles", DC_MSHRS - free_ids(), WATCHDOG));
          break;
        end
      end
    end
    settle(8);

    // scenario coverage
    case (test_name)
      "alloc": begin
        require("allocations", cnt_alloc);
        require("MSHR_FULL", cnt_cause[DC_CAUSE_MSHR_FULL]);
        require("ALLOC", cnt_cause[DC_CAUSE_ALLOC]);
      end
      "victim": begin
        require("NO_VICTIM", cnt_cause[DC_CAUSE_NO_VICTIM]);
        require("WB_FULL", cnt_cause[DC_CAUSE_WB_FULL]);
        require("tree walks", cnt_victim_valid);
        require("evictions", cnt_evict);
        require("victims turned away by a lock", cnt_lock_excl);
      end
      "turns": begin
        require("three requesters at once", cnt_three);
        for (int r = 0; r < REQS; r++) require($sformatf("turns of requester %0d", r), cnt_turn[r]);
      end
      "grant": begin
        require("Grants with data", cnt_grant_data);
        require("Grants without data", cnt_grant_dataless);
        require("Grants of S", cnt_grant_s);
        require("Grants of U", cnt_grant_u);
        require("upgrades", cnt_upg);
        require("upgrades that lost the S copy", cnt_upg_lost);
        require("D beats waiting for a held bank", cnt_d_stall);
      end
      "random": begin
        require("evictions", cnt_evict);
        require("evictions that found the victim gone", cnt_evict_gone);
        require("hold pulses", cnt_hold_fill);
        require("ReleaseAcks", cnt_release_ack);
        require("victims turned away by a lock", cnt_lock_excl);
      end
      default: ;
    endcase
    if (test_name != "victim" && test_name != "alloc") require("acquires", cnt_acquire);
    require("fills", cnt_fill);
    if (cnt_fill != cnt_alloc) fail($sformatf("%0d allocations, %0d fills", cnt_alloc, cnt_fill));
    if (cnt_ack != cnt_alloc) fail($sformatf("%0d allocations, %0d GrantAcks", cnt_alloc, cnt_ack));

    $display(
        "test %s seed %0d: %0d cycles, allocations %0d (requests %0d, three at once %0d, upgrades %0d)",
        test_name, seed, now, cnt_alloc, cnt_alloc_req, cnt_three, cnt_upg);
    $display("  refusals ALLOC %0d MSHR_FULL %0d NO_VICTIM %0d WB_FULL %0d, turns %0d/%0d/%0d",
             cnt_cause[DC_CAUSE_ALLOC], cnt_cause[DC_CAUSE_MSHR_FULL],
             cnt_cause[DC_CAUSE_NO_VICTIM], cnt_cause[DC_CAUSE_WB_FULL], cnt_turn[0], cnt_turn[1],
             cnt_turn[2]);
    $display("  valid victims by tree walk %0d, evictions %0d (victim gone %0d), acquires %0d",
             cnt_victim_valid, cnt_evict, cnt_evict_gone, cnt_acquire);
    $display("  Grants data %0d dataless %0d S %0d U %0d, lost S copies %0d, beats %0d (held %0d)",
             cnt_grant_data, cnt_grant_dataless, cnt_grant_s, cnt_grant_u, cnt_upg_lost, cnt_beat,
             cnt_d_stall);
    $display(
        "  fills %0d (hold %0d), GrantAcks %0d, ReleaseAcks %0d, matches %0d, leaving checks %0d",
        cnt_fill, cnt_hold_fill, cnt_ack, cnt_release_ack, cnt_match, cnt_leaving);
    $display("  victims that a lock or locked load turned away from the tree's way %0d",
             cnt_lock_excl);
    if (plru_mode == PLRU_OPEN) $display("  tree walk not checked: any eligible way accepted");
    if (errors != 0) begin
      $display("TEST FAILED: %s, %0d errors", test_name, errors);
      $fatal(1);
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
