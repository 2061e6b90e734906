-- =============================================================================
-- dc_messages.m
-- Data cache link protocol, two caches and the home
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------

-- Two lines of one set and one way per set, so that a miss to one line
-- evicts the other. One MSHR and one writeback entry per cache. B holds the
-- two-entry probe queue, the other channels one message each.
const
  CACHES         : 2;
  LINES          : 2;
  VALUES         : 2;
  ACCESSES       : 3;
  DEPTH          : 2;
  DEPTH_A        : 1;
  DEPTH_B        : 2;
  DEPTH_C        : 1;
  DEPTH_D        : 1;
  DEPTH_E        : 1;

type
  cache_t        : scalarset(CACHES);
  line_t         : scalarset(LINES);
  value_t        : 0..VALUES-1;
  count_t        : 0..DEPTH;
  budget_t       : 0..ACCESSES;
  slot_t         : 0..DEPTH-1;

  state_t        : enum { ST_I, ST_S, ST_E, ST_M };
  held_t         : enum { HELD_N, HELD_S, HELD_U };
  grow_t         : enum { NTOS, NTOU, STOU };
  cap_t          : enum { TO_S, TO_N };
  access_t       : enum { AC_NONE, AC_LOAD, AC_STORE, AC_AMO };
  op_phase_t     : enum { OP_ISSUE, OP_WAIT, OP_LOCKED };
  mshr_phase_t   : enum { MS_EVICT, MS_ACQUIRE, MS_GRANT, MS_ACK };

  -- link messages, one transfer each (beats are not modelled)
  a_msg_t        : record
                     line     : line_t;
                     grow     : grow_t;
                   end;
  b_msg_t        : record
                     line     : line_t;
                     cap      : cap_t;
                   end;
  c_msg_t        : record
                     release  : boolean;
                     line     : line_t;
                     held     : held_t;
                     left     : held_t;
                     has_data : boolean;
                     data     : value_t;
                   end;
  d_msg_t        : record
                     release_ack : boolean;
                     unique   : boolean;
                     has_data : boolean;
                     data     : value_t;
                   end;
  e_msg_t        : record
                     line     : line_t;
                   end;

  a_fifo_t       : record count : count_t; msg : array [slot_t] of a_msg_t; end;
  b_fifo_t       : record count : count_t; msg : array [slot_t] of b_msg_t; end;
  c_fifo_t       : record count : count_t; msg : array [slot_t] of c_msg_t; end;
  d_fifo_t       : record count : count_t; msg : array [slot_t] of d_msg_t; end;
  e_fifo_t       : record count : count_t; msg : array [slot_t] of e_msg_t; end;

  cache_rec_t    : record
                     -- the one way of the set
                     state       : state_t;
                     tag         : line_t;
                     data        : value_t;
                     lock        : boolean;

                     -- MSHR
                     mshr_valid  : boolean;
                     mshr_line   : line_t;
                     mshr_grow   : grow_t;
                     mshr_phase  : mshr_phase_t;
                     mshr_victim : boolean;
                     mshr_hold   : boolean;
                     mshr_lost   : boolean;

                     -- writeback buffer
                     wb_valid    : boolean;
                     wb_filled   : boolean;
                     wb_line     : line_t;
                     wb_held     : held_t;
                     wb_dirty    : boolean;
                     wb_data     : value_t;
                     wb_sent     : boolean;

                     -- probe hold after a fill for a store or locked load
                     hold_valid  : boolean;
                     hold_line   : line_t;

                     -- the core's access, retried until it finishes
                     op_kind     : access_t;
                     op_line     : line_t;
                     op_phase    : op_phase_t;
                     op_filled   : boolean;
                     issued      : budget_t;
                   end;

  txn_t          : record
                     busy        : boolean;
                     req         : cache_t;
                     grow        : grow_t;
                     cap         : cap_t;
                     probe_todo  : array [cache_t] of boolean;
                     ack_wait    : array [cache_t] of boolean;
                     granted     : boolean;
                   end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------

var
  cache          : array [cache_t] of cache_rec_t;
  chan_a         : array [cache_t] of a_fifo_t;
  chan_b         : array [cache_t] of b_fifo_t;
  chan_c         : array [cache_t] of c_fifo_t;
  chan_d         : array [cache_t] of d_fifo_t;
  chan_e         : array [cache_t] of e_fifo_t;

  -- home agent
  dir            : array [line_t] of array [cache_t] of held_t;
  mem            : array [line_t] of value_t;
  txn            : array [line_t] of txn_t;

  -- value of the latest acked store per line
  latest         : array [line_t] of value_t;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

function held_of(s : state_t) : held_t;
begin
  switch s
    case ST_I: return HELD_N;
    case ST_S: return HELD_S;
  endswitch;
  return HELD_U;
end;

function holds(c : cache_t; l : line_t) : boolean;
begin
  return cache[c].state != ST_I & cache[c].tag = l;
end;

function unique_at(c : cache_t; l : line_t) : boolean;
begin
  return holds(c, l) & (cache[c].state = ST_E | cache[c].state = ST_M);
end;

-- the way is the victim of the MSHR and not yet evicted
function leaving(c : cache_t) : boolean;
begin
  return cache[c].mshr_valid & cache[c].mshr_phase = MS_EVICT
       & cache[c].mshr_victim;
end;

-- an MSHR matches its line until its fill
function pending(c : cache_t; l : line_t) : boolean;
begin
  return cache[c].mshr_valid & cache[c].mshr_line = l
       & cache[c].mshr_phase != MS_ACK;
end;

function next_value(v : value_t) : value_t;
begin
  return (v + 1) % VALUES;
end;

-- no message, writeback entry or transaction of the line anywhere
function quiet(l : line_t) : boolean;
begin
  return !txn[l].busy
       & forall c : cache_t do
           !(cache[c].wb_valid & cache[c].wb_line = l)
           & !(cache[c].mshr_valid & cache[c].mshr_line = l)
           & chan_b[c].count = 0 & chan_c[c].count = 0
           & chan_d[c].count = 0 & chan_e[c].count = 0
         end;
end;

-- -----------------------------------------------------------------------------
-- FIFOs
-- -----------------------------------------------------------------------------

procedure push_a(c : cache_t; m : a_msg_t);
begin
  chan_a[c].msg[chan_a[c].count] := m;
  chan_a[c].count := chan_a[c].count + 1;
end;

procedure pop_a(c : cache_t);
begin
  for i : slot_t do
    if i + 1 < chan_a[c].count then
      chan_a[c].msg[i] := chan_a[c].msg[i + 1];
    endif;
  endfor;
  chan_a[c].count := chan_a[c].count - 1;
  undefine chan_a[c].msg[chan_a[c].count];
end;

procedure push_b(c : cache_t; m : b_msg_t);
begin
  chan_b[c].msg[chan_b[c].count] := m;
  chan_b[c].count := chan_b[c].count + 1;
end;

procedure pop_b(c : cache_t);
begin
  for i : slot_t do
    if i + 1 < chan_b[c].count then
      chan_b[c].msg[i] := chan_b[c].msg[i + 1];
    endif;
  endfor;
  chan_b[c].count := chan_b[c].count - 1;
  undefine chan_b[c].msg[chan_b[c].count];
end;

procedure push_c(c : cache_t; m : c_msg_t);
begin
  chan_c[c].msg[chan_c[c].count] := m;
  chan_c[c].count := chan_c[c].count + 1;
end;

procedure pop_c(c : cache_t);
begin
  for i : slot_t do
    if i + 1 < chan_c[c].count then
      chan_c[c].msg[i] := chan_c[c].msg[i + 1];
    endif;
  endfor;
  chan_c[c].count := chan_c[c].count - 1;
  undefine chan_c[c].msg[chan_c[c].count];
end;

procedure push_d(c : cache_t; m : d_msg_t);
begin
  chan_d[c].msg[chan_d[c].count] := m;
  chan_d[c].count := chan_d[c].count + 1;
end;

procedure pop_d(c : cache_t);
begin
  for i : slot_t do
    if i + 1 < chan_d[c].count then
      chan_d[c].msg[i] := chan_d[c].msg[i + 1];
    endif;
  endfor;
  chan_d[c].count := chan_d[c].count - 1;
  undefine chan_d[c].msg[chan_d[c].count];
end;

procedure push_e(c : cache_t; m : e_msg_t);
begin
  chan_e[c].msg[chan_e[c].count] := m;
  chan_e[c].count := chan_e[c].count + 1;
end;

procedure pop_e(c : cache_t);
begin
  for i : slot_t do
    if i + 1 < chan_e[c].count then
      chan_e[c].msg[i] := chan_e[c].msg[i + 1];
    endif;
  endfor;
  chan_e[c].count := chan_e[c].count - 1;
  undefine chan_e[c].msg[chan_e[c].count];
end;

-- -----------------------------------------------------------------------------
-- Cache steps
-- -----------------------------------------------------------------------------

procedure finish_op(c : cache_t);
begin
  cache[c].op_kind := AC_NONE;
  undefine cache[c].op_line;
  undefine cache[c].op_phase;
  cache[c].op_filled := false;
end;

procedure free_mshr(c : cache_t);
begin
  cache[c].mshr_valid := false;
  undefine cache[c].mshr_line;
  undefine cache[c].mshr_grow;
  undefine cache[c].mshr_phase;
  cache[c].mshr_victim := false;
  cache[c].mshr_hold := false;
  cache[c].mshr_lost := false;
end;

procedure free_wb(c : cache_t);
begin
  cache[c].wb_valid := false;
  cache[c].wb_filled := false;
  undefine cache[c].wb_line;
  undefine cache[c].wb_held;
  cache[c].wb_dirty := false;
  undefine cache[c].wb_data;
  cache[c].wb_sent := false;
end;

procedure invalidate(c : cache_t);
begin
  cache[c].state := ST_I;
  undefine cache[c].tag;
  undefine cache[c].data;
end;

procedure allocate(c : cache_t; l : line_t; g : grow_t; hold : boolean);
begin
  cache[c].mshr_valid := true;
  cache[c].mshr_line := l;
  cache[c].mshr_grow := g;
  cache[c].mshr_hold := hold;
  cache[c].mshr_lost := false;
  if g != STOU & cache[c].state != ST_I then
    -- valid victim, writeback entry reserved
    cache[c].mshr_victim := true;
    cache[c].mshr_phase := MS_EVICT;
    cache[c].wb_valid := true;
    cache[c].wb_filled := false;
    cache[c].wb_line := cache[c].tag;
  else
    cache[c].mshr_victim := false;
    cache[c].mshr_phase := MS_ACQUIRE;
  endif;
  cache[c].op_phase := OP_WAIT;
end;

-- store or locked load to a line that may need an MSHR
procedure miss_for_unique(c : cache_t; l : line_t);
begin
  if cache[c].wb_valid & cache[c].wb_line = l then
    -- retry WB_LINE
  elsif pending(c, l) then
    cache[c].op_phase := OP_WAIT;
  elsif cache[c].mshr_valid then
    -- retry MSHR_FULL
  elsif holds(c, l) & cache[c].state = ST_S then
    allocate(c, l, STOU, true);
  elsif cache[c].state != ST_I & cache[c].wb_valid then
    -- retry WB_FULL
  else
    allocate(c, l, NTOU, true);
  endif;
end;

-- -----------------------------------------------------------------------------
-- Reset
-- -----------------------------------------------------------------------------

startstate "reset"
begin
  for c : cache_t do
    undefine cache[c];
    invalidate(c);
    cache[c].lock := false;
    free_mshr(c);
    free_wb(c);
    cache[c].hold_valid := false;
    finish_op(c);
    cache[c].issued := 0;
    undefine chan_a[c];
    chan_a[c].count := 0;
    undefine chan_b[c];
    chan_b[c].count := 0;
    undefine chan_c[c];
    chan_c[c].count := 0;
    undefine chan_d[c];
    chan_d[c].count := 0;
    undefine chan_e[c];
    chan_e[c].count := 0;
  endfor;
  for l : line_t do
    for c : cache_t do
      dir[l][c] := HELD_N;
    endfor;
    mem[l] := 0;
    latest[l] := 0;
    undefine txn[l];
    txn[l].busy := false;
  endfor;
end;

-- -----------------------------------------------------------------------------
-- Core side
-- -----------------------------------------------------------------------------

ruleset c : cache_t; k : access_t; l : line_t do
  rule "core issues an access"
    k != AC_NONE & cache[c].op_kind = AC_NONE & cache[c].issued < ACCESSES
  ==>
  begin
    cache[c].issued := cache[c].issued + 1;
    cache[c].op_kind := k;
    cache[c].op_line := l;
    cache[c].op_phase := OP_ISSUE;
    cache[c].op_filled := false;
  end;
end;

ruleset c : cache_t do
  rule "access tries the cache"
    cache[c].op_kind != AC_NONE & cache[c].op_phase = OP_ISSUE
  ==>
  var
    l     : line_t;
    ready : boolean;
  begin
    l := cache[c].op_line;
    ready := unique_at(c, l) & !leaving(c);

    -- a store or locked load retried after its fill finds its line
    if cache[c].op_filled & cache[c].op_kind != AC_LOAD then
      assert ready "store or locked load missed again after its fill";
    endif;
    if cache[c].hold_valid & cache[c].hold_line = l then
      cache[c].hold_valid := false;
      undefine cache[c].hold_line;
    endif;
    cache[c].op_filled := false;

    switch cache[c].op_kind
      case AC_LOAD:
        if holds(c, l) then
          assert cache[c].data = latest[l] "load read a stale value";
          finish_op(c);
        elsif pending(c, l) then
          cache[c].op_phase := OP_WAIT;
        elsif cache[c].wb_valid & cache[c].wb_line = l then
          -- replay WB_LINE
        elsif cache[c].mshr_valid then
          -- replay MSHR_FULL
        elsif cache[c].state != ST_I & cache[c].wb_valid then
          -- replay WB_FULL
        else
          allocate(c, l, NTOS, false);
        endif;

      case AC_STORE:
        if ready then
          latest[l] := next_value(latest[l]);
          cache[c].data := latest[l];
          cache[c].state := ST_M;
          finish_op(c);
        elsif holds(c, l) & leaving(c) then
          -- retry LEAVING
        else
          miss_for_unique(c, l);
        endif;

      case AC_AMO:
        if ready then
          cache[c].lock := true;
          cache[c].op_phase := OP_LOCKED;
        elsif holds(c, l) & leaving(c) then
          -- replay LEAVING
        else
          miss_for_unique(c, l);
        endif;
    endswitch;
  end;

  rule "unlocking write"
    cache[c].op_kind = AC_AMO & cache[c].op_phase = OP_LOCKED
  ==>
  var
    l : line_t;
  begin
    l := cache[c].op_line;
    assert cache[c].lock & unique_at(c, l) "unlocking write lost its line";
    latest[l] := next_value(latest[l]);
    cache[c].data := latest[l];
    cache[c].state := ST_M;
    cache[c].lock := false;
    finish_op(c);
  end;

-- -----------------------------------------------------------------------------
-- Cache, link side
-- -----------------------------------------------------------------------------

  rule "eviction"
    cache[c].mshr_valid & cache[c].mshr_phase = MS_EVICT
  ==>
  begin
    assert !cache[c].lock "eviction of a locked line";
    assert cache[c].wb_valid & !cache[c].wb_filled "eviction without its writeback entry";
    if cache[c].state != ST_I & cache[c].tag = cache[c].wb_line then
      cache[c].wb_filled := true;
      cache[c].wb_held := held_of(cache[c].state);
      cache[c].wb_dirty := cache[c].state = ST_M;
      cache[c].wb_data := cache[c].data;
      invalidate(c);
    else
      -- a probe took the victim first
      free_wb(c);
    endif;
    cache[c].mshr_victim := false;
    cache[c].mshr_phase := MS_ACQUIRE;
  end;

  rule "Release on C"
    cache[c].wb_valid & cache[c].wb_filled & !cache[c].wb_sent
    & chan_c[c].count < DEPTH_C
  ==>
  var
    m : c_msg_t;
  begin
    m.release := true;
    m.line := cache[c].wb_line;
    m.held := cache[c].wb_held;
    m.left := HELD_N;
    m.has_data := cache[c].wb_dirty;
    if m.has_data then
      m.data := cache[c].wb_data;
    else
      undefine m.data;
    endif;
    push_c(c, m);
    cache[c].wb_sent := true;
  end;

  rule "Acquire on A"
    cache[c].mshr_valid & cache[c].mshr_phase = MS_ACQUIRE
    & !(cache[c].wb_valid & cache[c].wb_line = cache[c].mshr_line)
    & chan_a[c].count < DEPTH_A
  ==>
  var
    m : a_msg_t;
  begin
    m.line := cache[c].mshr_line;
    m.grow := cache[c].mshr_grow;
    push_a(c, m);
    cache[c].mshr_phase := MS_GRANT;
  end;

  rule "probe answered"
    chan_b[c].count > 0
    & !(cache[c].lock & holds(c, chan_b[c].msg[0].line))
    & !(cache[c].wb_valid & cache[c].wb_filled & !cache[c].wb_sent
        & cache[c].wb_line = chan_b[c].msg[0].line)
    & !(cache[c].hold_valid & cache[c].hold_line = chan_b[c].msg[0].line)
    & chan_c[c].count < DEPTH_C
  ==>
  var
    p : b_msg_t;
    m : c_msg_t;
  begin
    p := chan_b[c].msg[0];
    assert !(cache[c].mshr_valid & cache[c].mshr_line = p.line
             & cache[c].mshr_phase = MS_ACK) "probe between Grant and GrantAck";
    assert !(cache[c].lock & holds(c, p.line)) "probe took a locked line";
    m.release := false;
    m.line := p.line;
    m.has_data := false;
    undefine m.data;
    if holds(c, p.line) then
      m.held := held_of(cache[c].state);
      if cache[c].state = ST_M then
        m.has_data := true;
        m.data := cache[c].data;
      endif;
      if p.cap = TO_N then
        m.left := HELD_N;
        if cache[c].state = ST_S & cache[c].mshr_valid
           & cache[c].mshr_line = p.line & cache[c].mshr_grow = STOU then
          cache[c].mshr_lost := true;
        endif;
        invalidate(c);
      else
        m.left := HELD_S;
        cache[c].state := ST_S;
      endif;
    else
      m.held := HELD_N;
      m.left := HELD_N;
    endif;
    push_c(c, m);
    pop_b(c);
  end;

  rule "D received"
    chan_d[c].count > 0
  ==>
  var
    m : d_msg_t;
    l : line_t;
  begin
    m := chan_d[c].msg[0];
    pop_d(c);
    if m.release_ack then
      assert cache[c].wb_valid & cache[c].wb_sent "ReleaseAck to an empty buffer entry";
      free_wb(c);
    else
      assert cache[c].mshr_valid & cache[c].mshr_phase = MS_GRANT "Grant to an idle MSHR";
      l := cache[c].mshr_line;
      assert cache[c].mshr_grow = NTOS | m.unique "upgrade granted S";
      if m.has_data then
        cache[c].data := m.data;
      else
        assert cache[c].mshr_grow = STOU & !cache[c].mshr_lost
               & holds(c, l) & cache[c].state = ST_S
               "Grant without data for a line not held in S";
      endif;
      cache[c].tag := l;
      cache[c].state := (m.unique ? ST_E : ST_S);
      cache[c].mshr_phase := MS_ACK;

      -- fill signal, the waiting access retries
      if cache[c].op_kind != AC_NONE & cache[c].op_phase = OP_WAIT
         & cache[c].op_line = l then
        cache[c].op_phase := OP_ISSUE;
        cache[c].op_filled := true;
      endif;
      if cache[c].mshr_hold then
        cache[c].hold_valid := true;
        cache[c].hold_line := l;
      endif;
    endif;
  end;

  rule "GrantAck on E"
    cache[c].mshr_valid & cache[c].mshr_phase = MS_ACK & chan_e[c].count < DEPTH_E
  ==>
  var
    m : e_msg_t;
  begin
    m.line := cache[c].mshr_line;
    push_e(c, m);
    free_mshr(c);
  end;

-- -----------------------------------------------------------------------------
-- Home agent
-- -----------------------------------------------------------------------------

  rule "home takes an Acquire"
    chan_a[c].count > 0 & !txn[chan_a[c].msg[0].line].busy
  ==>
  var
    m : a_msg_t;
    l : line_t;
  begin
    m := chan_a[c].msg[0];
    l := m.line;
    pop_a(c);
    if m.grow = STOU then
      assert dir[l][c] != HELD_U "StoU from a unique holder";
    else
      assert dir[l][c] = HELD_N "Acquire from a cache the directory lists";
    endif;
    txn[l].busy := true;
    txn[l].req := c;
    txn[l].grow := m.grow;
    txn[l].cap := (m.grow = NTOS ? TO_S : TO_N);
    txn[l].granted := false;
    for d : cache_t do
      txn[l].probe_todo[d] := d != c & dir[l][d] != HELD_N
                              & (m.grow != NTOS | dir[l][d] = HELD_U);
      txn[l].ack_wait[d] := txn[l].probe_todo[d];
    endfor;
  end;

  rule "home takes C"
    chan_c[c].count > 0
    & (!chan_c[c].msg[0].release | chan_d[c].count < DEPTH_D)
  ==>
  var
    m  : c_msg_t;
    l  : line_t;
    r  : d_msg_t;
  begin
    m := chan_c[c].msg[0];
    l := m.line;
    pop_c(c);
    assert m.held = dir[l][c] "held state differs from the directory";
    assert !m.has_data | m.held = HELD_U "data from a line not held unique";
    if m.has_data then
      mem[l] := m.data;
    endif;
    if m.release then
      assert m.held != HELD_N "Release of a line not held";
      dir[l][c] := HELD_N;
      undefine r;
      r.release_ack := true;
      r.unique := false;
      r.has_data := false;
      push_d(c, r);
    else
      assert txn[l].busy & txn[l].ack_wait[c] & !txn[l].probe_todo[c]
             "ProbeAck without a probe";
      if txn[l].cap = TO_N then
        assert m.left = HELD_N "toN left a copy";
      else
        assert m.left = (m.held = HELD_N ? HELD_N : HELD_S) "toS report";
      endif;
      dir[l][c] := m.left;
      txn[l].ack_wait[c] := false;
    endif;
  end;

  rule "home sends a Probe"
    exists l : line_t do txn[l].busy & txn[l].probe_todo[c] end
    & chan_b[c].count < DEPTH_B
  ==>
  var
    m : b_msg_t;
  begin
    for l : line_t do
      if txn[l].busy & txn[l].probe_todo[c] & chan_b[c].count < DEPTH_B then
        m.line := l;
        m.cap := txn[l].cap;
        push_b(c, m);
        txn[l].probe_todo[c] := false;
      endif;
    endfor;
  end;

  rule "home sends the Grant"
    exists l : line_t do
      txn[l].busy & txn[l].req = c & !txn[l].granted
      & forall d : cache_t do !txn[l].ack_wait[d] end
    end
    & chan_d[c].count < DEPTH_D
  ==>
  var
    m : d_msg_t;
  begin
    for l : line_t do
      if txn[l].busy & txn[l].req = c & !txn[l].granted
         & (forall d : cache_t do !txn[l].ack_wait[d] end)
         & chan_d[c].count < DEPTH_D then
        m.release_ack := false;
        m.unique := txn[l].grow != NTOS
                    | forall d : cache_t do d = c | dir[l][d] = HELD_N end;
        m.has_data := !(txn[l].grow = STOU & dir[l][c] = HELD_S);
        if m.has_data then
          m.data := mem[l];
        else
          undefine m.data;
        endif;
        dir[l][c] := (m.unique ? HELD_U : HELD_S);
        txn[l].granted := true;
        push_d(c, m);
      endif;
    endfor;
  end;

  rule "home takes a GrantAck"
    chan_e[c].count > 0
  ==>
  var
    l : line_t;
  begin
    l := chan_e[c].msg[0].line;
    pop_e(c);
    assert txn[l].busy & txn[l].granted & txn[l].req = c "GrantAck without a Grant";
    undefine txn[l];
    txn[l].busy := false;
  end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "single writer"
  forall l : line_t do
    forall c : cache_t do
      unique_at(c, l) -> forall d : cache_t do d = c | !holds(d, l) end
    end
  end;

invariant "every readable copy holds the latest value"
  forall c : cache_t do
    cache[c].state != ST_I -> cache[c].data = latest[cache[c].tag]
  end;

invariant "directory covers every copy"
  forall c : cache_t do
    cache[c].state != ST_I
    -> (dir[cache[c].tag][c] = HELD_U
        | (cache[c].state = ST_S & dir[cache[c].tag][c] = HELD_S))
  end;

invariant "directory exact on a quiet line"
  forall l : line_t do
    quiet(l) -> forall c : cache_t do
                  dir[l][c] = (holds(c, l) ? held_of(cache[c].state) : HELD_N)
                end
  end;

invariant "memory current on a quiet line without a dirty copy"
  forall l : line_t do
    quiet(l) & (forall c : cache_t do !(holds(c, l) & cache[c].state = ST_M) end)
    -> mem[l] = latest[l]
  end;

invariant "lock only on a unique line"
  forall c : cache_t do
    cache[c].lock -> cache[c].state = ST_E | cache[c].state = ST_M
  end;

liveness "every access finishes"
  forall c : cache_t do
    cache[c].op_kind = AC_NONE & cache[c].issued = ACCESSES
  end;

cover "dirty victim released with data"
  exists c : cache_t do
    chan_c[c].count > 0 & chan_c[c].msg[0].release & chan_c[c].msg[0].has_data
  end;

cover "probe waits for the Release of its line"
  exists c : cache_t do
    chan_b[c].count > 0 & cache[c].wb_valid & cache[c].wb_filled
    & !cache[c].wb_sent & cache[c].wb_line = chan_b[c].msg[0].line
  end;

cover "probe waits for the lock"
  exists c : cache_t do
    chan_b[c].count > 0 & cache[c].lock & holds(c, chan_b[c].msg[0].line)
  end;

cover "probe waits for the hold after a fill"
  exists c : cache_t do
    chan_b[c].count > 0 & cache[c].hold_valid
    & cache[c].hold_line = chan_b[c].msg[0].line
  end;

cover "upgrade loses its S copy"
  exists c : cache_t do cache[c].mshr_lost end;

cover "Grant without data"
  exists c : cache_t do
    chan_d[c].count > 0 & !chan_d[c].msg[0].release_ack
    & !chan_d[c].msg[0].has_data
  end;

cover "ProbeAck with data"
  exists c : cache_t do
    chan_c[c].count > 0 & !chan_c[c].msg[0].release & chan_c[c].msg[0].has_data
  end;

cover "probe of a leaving victim"
  exists c : cache_t do
    chan_b[c].count > 0 & leaving(c) & holds(c, chan_b[c].msg[0].line)
  end;
