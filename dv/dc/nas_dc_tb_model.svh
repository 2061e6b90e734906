// =============================================================================
// nas_dc_tb_model.svh : line state, reference values and cache checks
// =============================================================================

typedef class nas_dc_txn;

localparam int M_FREE = 0;
localparam int M_NAMED = 1;
localparam int M_FILLED = 2;

// ===========================================================================
// One line: home directory, memory, peers and the cache's copy
// ===========================================================================
class nas_dc_line;
  line_t     line;

  // home
  ldata_t    mem;
  int        dir          [AGENTS];
  ldata_t    peer_data    [AGENTS];
  bit        peer_dirty   [AGENTS];
  nas_dc_txn txn;
  nas_dc_txn waiting      [     $];

  // the cache's copy as seen from the link
  ldata_t    copy;
  bit        dirty;
  bit        hit_ok;
  bit        present;
  bit        named;
  longint    u_start;
  longint    u_end;
  longint    prev_u_start;
  longint    prev_u_end;
  longint    last_inv;
  longint    last_giveup;
  int        probes_out;
  longint    probes_seen;
  longint    hold_fill;
  int        upgrade_mshr;

  function new(line_t l);
    line = l;
    mem  = init_line(l);
    reset_cache_view();
  endfunction

  function void reset_cache_view();
    foreach (dir[a]) dir[a] = PERM_N;
    foreach (peer_dirty[a]) peer_dirty[a] = 1'b0;
    txn = null;
    waiting.delete();
    dirty        = 1'b0;
    hit_ok       = 1'b0;
    present      = 1'b0;
    named        = 1'b0;
    u_start      = NEVER;
    u_end        = NEVER;
    prev_u_start = NEVER;
    prev_u_end   = NEVER;
    last_inv     = -100;
    last_giveup  = -100;
    hold_fill    = -1000;
    probes_out   = 0;
    upgrade_mshr = -1;
  endfunction

  // Write permission at acceptance cycle a: after the unique Grant's last
  // beat and before the invalidation or the first C cycle that gives it up.
  function bit unique_at(longint a);
    if (u_start != NEVER && a > u_start && a < u_end) return 1'b1;
    if (prev_u_start != NEVER && a > prev_u_start && a < prev_u_end) return 1'b1;
    return 1'b0;
  endfunction

  function void open_unique(longint at);
    prev_u_start = u_start;
    prev_u_end   = u_end;
    u_start      = at;
    u_end        = NEVER;
  endfunction

  function void close_unique(longint at);
    if (u_start != NEVER && u_end == NEVER) u_end = at;
  endfunction

  function bit busy();
    return txn != null;
  endfunction
endclass

// ===========================================================================
// Acked write, kept a few cycles for late application
// ===========================================================================
class nas_dc_write;
  longint        acc;
  addr_t         addr;
  bit     [63:0] data;
  bit     [ 7:0] mask;
endclass

// ===========================================================================
// Model of the cache at its ports
// ===========================================================================
class nas_dc_model;
  nas_dc_stats stats;
  nas_dc_line  lines            [    line_t];
  nas_dc_write writes           [         $];

  // MSHRs as named on the core side
  int          mshr_state       [  DC_MSHRS];
  line_t       mshr_line        [  DC_MSHRS];
  bit          mshr_has_line    [  DC_MSHRS];
  longint      mshr_fill_at     [  DC_MSHRS];
  bit          mshr_acq_out     [  DC_MSHRS];
  bit          mshr_free_on_fill[  DC_MSHRS];
  bit          mshr_for_write   [  DC_MSHRS];
  bit          mshr_mixed       [  DC_MSHRS];
  longint      mshr_named_at    [  DC_MSHRS];
  int          mshr_grow        [  DC_MSHRS];
  bit          mshr_granted     [  DC_MSHRS];
  longint      mshr_granted_at  [  DC_MSHRS];
  longint      fills_seen;

  // refusal windows per thread: acceptances in (lo, hi] are retried
  longint      win_lo           [DC_THREADS];
  longint      win_hi           [DC_THREADS];

  // lock of the locked load
  bit          lock_active;
  line_t       lock_line;
  longint      lock_from;

  // hit latency figure
  int          hit_latency_max;

  function new(nas_dc_stats s);
    stats = s;
    reset();
  endfunction

  function void reset();
    foreach (lines[l]) lines[l].reset_cache_view();
    writes.delete();
    for (int m = 0; m < DC_MSHRS; m++) free_mshr(m);
    for (int t = 0; t < DC_THREADS; t++) begin
      win_lo[t] = -100;
      win_hi[t] = -100;
    end
    lock_active = 1'b0;
  endfunction

  function void free_mshr(int m);
    mshr_state[m]        = M_FREE;
    mshr_has_line[m]     = 1'b0;
    mshr_fill_at[m]      = -100;
    mshr_acq_out[m]      = 1'b0;
    mshr_free_on_fill[m] = 1'b0;
    mshr_for_write[m]    = 1'b0;
    mshr_mixed[m]        = 1'b0;
    mshr_named_at[m]     = -100;
    mshr_granted[m]      = 1'b0;
    mshr_granted_at[m]   = -100;
  endfunction

  function nas_dc_line get(line_t l);
    if (!lines.exists(l)) lines[l] = new(l);
    return lines[l];
  endfunction

  // An MSHR of the line has not filled yet.
  function bit line_pending(line_t l);
    for (int m = 0; m < DC_MSHRS; m++)
    if (mshr_has_line[m] && mshr_line[m] == l && (mshr_state[m] == M_NAMED || mshr_acq_out[m]))
      return 1'b1;
    return 1'b0;
  endfunction

  function int mshrs_named();
    int n = 0;
    for (int m = 0; m < DC_MSHRS; m++) n += (mshr_state[m] != M_FREE);
    return n;
  endfunction

  // =========================================================================
  // Values
  // =========================================================================
  function bit [63:0] copy_word(addr_t addr);
    nas_dc_line ln = get(line_of(addr));
    return ln.copy[word_of(addr)*64+:64];
  endfunction

  // Acked writes accepted in cycle acc to the given word or line.
  function bit [63:0] late_word(bit [63:0] word, addr_t addr, longint acc);
    foreach (writes[i])
    if (writes[i].acc == acc && writes[i].addr[DC_PA_W-1:3] == addr[DC_PA_W-1:3])
      word = merge_word(word, writes[i].data, writes[i].mask);
    return word;
  endfunction

  function void late_line(ref ldata_t data, ref bit dirty, input line_t line, input longint acc);
    foreach (writes[i])
    if (writes[i].acc == acc && line_of(writes[i].addr) == line) begin
      data[word_of(writes[i].addr)*64+:64] =
          merge_word(data[word_of(writes[i].addr)*64+:64], writes[i].data, writes[i].mask);
      dirty = 1'b1;
    end
  endfunction

  function void apply_write(longint acc, addr_t addr, bit [63:0] data, bit [7:0] mask);
    nas_dc_write w = new();
    nas_dc_line  ln = get(line_of(addr));
    w.acc  = acc;
    w.addr = addr;
    w.data = data;
    w.mask = mask;
    writes.push_back(w);
    if (ln.dir[0] != PERM_N || ln.hit_ok) begin
      ln.copy[word_of(addr)*64+:64] = merge_word(ln.copy[word_of(addr)*64+:64], data, mask);
      ln.dirty = 1'b1;
    end
  endfunction

  function void prune_writes();
    while (writes.size() != 0 && writes[0].acc < cycle - 8) void'(writes.pop_front());
  endfunction

  // =========================================================================
  // Invalidation port
  // =========================================================================
  function void on_invalidate(line_t l);
    nas_dc_line ln = get(l);
    stats.bump("invalidations");
    if (!ln.hit_ok || ln.named)
      fail($sformatf(
           "invalidation names line %h, which the cache does not hold or already lost (held %s, named %0d)",
           l,
           perm_name(
               ln.dir[0]
           ),
           ln.named
           ));
    if (lock_active && lock_line == l)
      fail($sformatf("invalidation names line %h while it is locked", l));
    ln.hit_ok   = 1'b0;
    ln.present  = 1'b0;
    ln.named    = 1'b1;
    ln.last_inv = cycle;
    ln.close_unique(cycle);
  endfunction

  // =========================================================================
  // MSHR names on the core side
  // =========================================================================
  function void on_miss_name(int m4, line_t l, string who, bit for_write);
    int m;
    if (m4 >= DC_MSHRS) begin
      fail($sformatf("%s miss names MSHR %0d, outside 0..%0d", who, m4, DC_MSHRS - 1));
      return;
    end
    m = m4;
    if (mshr_state[m] == M_FILLED && mshr_fill_at[m] != cycle) begin
      fail($sformatf(
           "%s miss names MSHR %0d for line %h after its fill in cycle %0d",
           who,
           m,
           l,
           mshr_fill_at[m]
           ));
      return;
    end
    // Two misses may name a new MSHR in one cycle, and then which of them
    // allocated it is not known.
    if (mshr_state[m] == M_NAMED && mshr_named_at[m] == cycle && mshr_for_write[m] != for_write)
      mshr_mixed[m] = 1'b1;
    if (mshr_state[m] == M_FREE) begin
      mshr_state[m]     = M_NAMED;
      mshr_named_at[m]  = cycle;
      mshr_for_write[m] = for_write;
      if (!mshr_has_line[m]) begin
        mshr_line[m]     = l;
        mshr_has_line[m] = 1'b1;
      end
    end
    if (mshr_has_line[m] && mshr_line[m] != l)
      fail(
          $sformatf(
          "%s miss names MSHR %0d for line %h, but that MSHR holds line %h", who, m, l, mshr_line[m]
          ));
  endfunction

  function void on_fill(int m4);
    int         m;
    nas_dc_line ln;
    fills_seen++;
    if (m4 >= DC_MSHRS) begin
      fail($sformatf("fill names MSHR %0d, outside 0..%0d", m4, DC_MSHRS - 1));
      return;
    end
    m = m4;
    if (mshr_state[m] != M_NAMED) begin
      fail($sformatf("fill names MSHR %0d, which no miss named since its last fill", m));
      return;
    end
    if (!mshr_granted[m] || mshr_granted_at[m] >= cycle)
      fail($sformatf("fill names MSHR %0d before the last beat of its Grant", m));
    if (!mshr_mixed[m] && !mshr_for_write[m] && mshr_grow[m] != GROW_NTOS)
      fail($sformatf("MSHR %0d, allocated by a plain load, acquired with grow %0d", m, mshr_grow[m]
           ));
    if (!mshr_mixed[m] && mshr_for_write[m] && mshr_grow[m] == GROW_NTOS)
      fail($sformatf("MSHR %0d, allocated by a store or locked load, acquired with NtoS", m));
    mshr_state[m]   = M_FILLED;
    mshr_fill_at[m] = cycle;
    if (mshr_has_line[m]) begin
      ln = get(mshr_line[m]);
      if (ln.hit_ok) ln.present = 1'b1;
      if (mshr_for_write[m] && !mshr_mixed[m]) ln.hold_fill = cycle;
    end
    if (mshr_free_on_fill[m]) free_mshr(m);
  endfunction

  function bit filled_by(int m4, longint at);
    if (m4 >= DC_MSHRS) return 1'b1;
    return mshr_state[m4] == M_FILLED && mshr_fill_at[m4] <= at || mshr_state[m4] == M_FREE;
  endfunction

  // =========================================================================
  // Lock
  // =========================================================================
  function void on_locked_hit(line_t l, longint req);
    nas_dc_line ln = get(l);
    if (lock_active) fail($sformatf("locked hit on line %h while line %h is locked", l, lock_line));
    if (ln.last_inv > req)
      fail($sformatf(
           "line %h invalidated in cycle %0d, after the locked hit's request", l, ln.last_inv));
    if (ln.last_giveup > req)
      fail($sformatf(
           "line %h given up on C in cycle %0d, after the locked hit's request", l, ln.last_giveup
           ));
    lock_active = 1'b1;
    lock_line   = l;
    lock_from   = req;
  endfunction

  function void on_unlock(longint acc);
    lock_active = 1'b0;
  endfunction
endclass
