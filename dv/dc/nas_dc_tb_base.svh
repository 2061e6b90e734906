// =============================================================================
// nas_dc_tb_base.svh : sizes, encodings, counters and error reporting
// =============================================================================

`include "nas_dc_params.vh"

// ===========================================================================
// Testbench sizes
// ===========================================================================
localparam int PEERS = 2;
localparam int AGENTS = PEERS + 1;
localparam int SINKS = 16;
localparam int CAUSES = 13;
// tries of one load or drain before the run fails as starved
localparam int TRIES_MAX = 200;

localparam longint NEVER = 64'sh7fff_ffff_ffff;

localparam int PERM_N = 0;
localparam int PERM_S = 1;
localparam int PERM_U = 2;
localparam int GROW_NTOS = 0;
localparam int GROW_NTOU = 1;
localparam int GROW_STOU = 2;

localparam int ST_HIT = 0;
localparam int ST_MISS = 1;
localparam int ST_REPLAY = 2;
localparam int DR_ACK = 0;
localparam int DR_MISS = 1;
localparam int DR_RETRY = 2;

typedef bit [DC_LINE_W-1:0] line_t;
typedef bit [DC_PA_W-1:0] addr_t;
typedef bit [DC_LINE_BITS-1:0] ldata_t;

// ===========================================================================
// Run state and error reporting
// ===========================================================================
longint cycle;
bit trace;
bit keep_going;
bit failed;
string first_error;
int error_count;

function automatic void fail(string msg);
  error_count++;
  if (!failed) begin
    failed      = 1'b1;
    first_error = $sformatf("cycle %0d: %s", cycle, msg);
  end
  if (error_count <= 30) $display("ERROR cycle %0d: %s", cycle, msg);
endfunction

function automatic void log(string msg);
  if (trace) $display("TRACE %0d: %s", cycle, msg);
endfunction

function automatic void note(string msg);
  $display("NOTE  cycle %0d: %s", cycle, msg);
endfunction

// ===========================================================================
// Common functions
// ===========================================================================
function automatic bit pct(int chance);
  return $urandom_range(99, 0) < chance;
endfunction

function automatic int draw(int lo, int hi);
  if (hi <= lo) return lo;
  return lo + int'($urandom_range(hi - lo, 0));
endfunction

function automatic longint later(int lo, int hi);
  return cycle + longint'(draw(lo, hi));
endfunction

function automatic bit [63:0] rand64();
  return {$urandom(), $urandom()};
endfunction

function automatic line_t line_of(addr_t addr);
  return addr[DC_PA_W-1:DC_LINE_LSB];
endfunction

function automatic int word_of(addr_t addr);
  return int'(addr[DC_LINE_LSB-1:3]);
endfunction

function automatic int bank_of(addr_t addr);
  return int'(addr[6:5]);
endfunction

function automatic int set_of(line_t line);
  return int'(line[DC_SET_W-1:0]);
endfunction

// Memory that no agent has written reads as a hash of the line address.
function automatic ldata_t init_line(line_t line);
  ldata_t    value;
  bit [63:0] h;
  for (int w = 0; w < 8; w++) begin
    h = {11'h0, line, 3'(w)} * 64'h9e37_79b9_7f4a_7c15;
    h = h ^ (h >> 29);
    h = h * 64'hbf58_476d_1ce4_e5b9;
    value[w*64+:64] = h ^ (h >> 32);
  end
  return value;
endfunction

function automatic bit [63:0] merge_word(bit [63:0] old, bit [63:0] data, bit [7:0] mask);
  bit [63:0] result;
  result = old;
  for (int b = 0; b < 8; b++) if (mask[b]) result[b*8+:8] = data[b*8+:8];
  return result;
endfunction

function automatic string perm_name(int perm);
  case (perm)
    PERM_N:  return "N";
    PERM_S:  return "S";
    PERM_U:  return "U";
    default: return "?";
  endcase
endfunction

function automatic string cause_name(int cause);
  case (cause)
    0:       return "NONE";
    1:       return "TAG_WRITE";
    2:       return "BANK";
    3:       return "WQ_ROW";
    4:       return "MSHR_FULL";
    5:       return "NO_VICTIM";
    6:       return "WB_FULL";
    7:       return "WB_LINE";
    8:       return "ALLOC";
    9:       return "LEAVING";
    10:      return "LOCK_HIT";
    11:      return "LOCK_BUSY";
    12:      return "WINDOW";
    default: return $sformatf("CAUSE%0d", cause);
  endcase
endfunction

// ===========================================================================
// Counters
// ===========================================================================
class nas_dc_stats;
  longint count[string];
  longint ld_cause[DC_LD_PORTS][CAUSES];
  longint dr_cause[CAUSES];

  function void bump(string name, longint by = 1);
    if (!count.exists(name)) count[name] = 0;
    count[name] += by;
  endfunction

  function longint get(string name);
    return count.exists(name) ? count[name] : 0;
  endfunction

  function void clear();
    count.delete();
    foreach (ld_cause[p, c]) ld_cause[p][c] = 0;
    foreach (dr_cause[c]) dr_cause[c] = 0;
  endfunction

  function void print();
    string line;
    foreach (count[name]) $display("COUNT %s %0d", name, count[name]);
    for (int p = 0; p < DC_LD_PORTS; p++) begin
      line = "";
      for (int c = 1; c < CAUSES; c++)
      line = {line, $sformatf(" %s=%0d", cause_name(c), ld_cause[p][c])};
      $display("CAUSES load%0d:%s", p, line);
    end
    line = "";
    for (int c = 1; c < CAUSES; c++)
    line = {line, $sformatf(" %s=%0d", cause_name(c), dr_cause[c])};
    $display("CAUSES drain:%s", line);
  endfunction
endclass

// ===========================================================================
// Knobs
// ===========================================================================
class nas_dc_knobs;
  // core side
  int ld_rate[DC_LD_PORTS];
  int ld_outstanding;
  int dr_rate;
  int dr_sc_pct;
  int amo_rate;
  int unlock_delay_min;
  int unlock_delay_max;
  int hot_lines;
  // home side
  int a_ready_pct;
  int b_gap_max;
  int c_ready_pct;
  int d_beat_gap_pct;
  int e_ready_pct;
  int grant_delay_min;
  int grant_delay_max;
  int rack_delay_max;
  int peer_rate;
  int peer_write_pct;
  int grant_u_pct;

  function new();
    ld_rate          = '{50, 50};
    ld_outstanding   = 8;
    dr_rate          = 40;
    dr_sc_pct        = 10;
    amo_rate         = 2;
    unlock_delay_min = 1;
    unlock_delay_max = 6;
    hot_lines        = 0;
    a_ready_pct      = 70;
    b_gap_max        = 6;
    c_ready_pct      = 70;
    d_beat_gap_pct   = 20;
    e_ready_pct      = 70;
    grant_delay_min  = 2;
    grant_delay_max  = 12;
    rack_delay_max   = 6;
    peer_rate        = 4;
    peer_write_pct   = 60;
    grant_u_pct      = 30;
  endfunction

  function void quiet();
    ld_rate         = '{0, 0};
    dr_rate         = 0;
    amo_rate        = 0;
    peer_rate       = 0;
    a_ready_pct     = 100;
    c_ready_pct     = 100;
    e_ready_pct     = 100;
    b_gap_max       = 0;
    d_beat_gap_pct  = 0;
    grant_delay_min = 2;
    grant_delay_max = 2;
    rack_delay_max  = 0;
  endfunction
endclass
