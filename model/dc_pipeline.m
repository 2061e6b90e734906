-- =============================================================================
-- dc_pipeline.m
-- Data cache load and drain pipes, cycle by cycle
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------

-- One set of two ways (both in one tag row and one data bank), three lines
-- of that set, load port 0 with the lock. The budgets bound the requests of
-- one run. DRAIN_RUN gives the drain threads three drains and one load, for
-- the refusal windows.
const
  DRAIN_RUN      : false;
  WAYS           : 2;
  LINES          : 3;
  MSHRS          : 2;
  WQ_SIZE        : 2;
  VALUES         : 2;
  THREADS        : (DRAIN_RUN ? 2 : 1);
  LOAD_BUDGET    : (DRAIN_RUN ? 1 : 2);
  DRAIN_BUDGET   : (DRAIN_RUN ? 3 : 1);
  PROBE_BUDGET   : (DRAIN_RUN ? 0 : 1);

type
  way_t          : 0..WAYS-1;
  line_t         : 0..LINES-1;
  mshr_t         : 0..MSHRS-1;
  value_t        : 0..VALUES-1;
  thread_t       : 0..THREADS-1;
  wq_count_t     : 0..WQ_SIZE;
  wq_index_t     : 0..WQ_SIZE-1;
  window_t       : 0..2;
  load_budget_t  : 0..LOAD_BUDGET;
  drain_budget_t : 0..DRAIN_BUDGET;
  probe_budget_t : 0..PROBE_BUDGET;

  op_t           : enum { OP_NONE, OP_DRAIN, OP_PROBE, OP_EVICT, OP_FILL };
  grow_t         : enum { NTOS, NTOU, STOU };
  mshr_phase_t   : enum { MP_EVICT, MP_GRANT, MP_FILL, MP_ACK };
  status_t       : enum { RESP_HIT, RESP_MISS, RESP_REPLAY };
  cap_t          : enum { TO_S, TO_N };

  -- per-cycle choices
  load_pick_t    : 0..2*LINES;         -- 0 none, 1..3 plain, 4..6 locked
  drain_pick_t   : 0..THREADS*LINES+1; -- 0 none, last is the unlocking write
  env_pick_t     : 0..MSHRS*2+LINES*2+3;
  op_pick_t      : enum { PICK_FILL, PICK_EVICT, PICK_PROBE };

  row_t          : array [way_t] of line_t;

  load_stage_t   : record
                     valid    : boolean;
                     line     : line_t;
                     lock     : boolean;
                     tag_busy : boolean;
                     row      : row_t;
                     expect   : value_t;
                     status   : status_t;
                     way      : way_t;
                     mshr     : mshr_t;
                     data     : value_t;
                     met      : boolean;
                   end;

  s1_t           : record
                     op       : op_t;
                     line     : line_t;
                     thread   : thread_t;
                     unlock   : boolean;
                     resend   : boolean;
                     cap      : cap_t;
                     mshr     : mshr_t;
                     row      : row_t;
                   end;

  s2_t           : record
                     valid    : boolean;
                     thread   : thread_t;
                     opens    : boolean;
                   end;

  pending_t      : record
                     op       : op_t;
                     mshr     : mshr_t;
                   end;

  wq_entry_t     : record
                     way      : way_t;
                     line     : line_t;
                     data     : value_t;
                   end;

  mshr_rec_t     : record
                     valid    : boolean;
                     line     : line_t;
                     grow     : grow_t;
                     way      : way_t;
                     victim   : boolean;
                     vline    : line_t;
                     phase    : mshr_phase_t;
                     unique   : boolean;
                     wtag     : boolean;
                     lost     : boolean;
                     signalled: boolean;
                   end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------

var
  -- tag row (three copies written together) and state flops
  tag_row        : row_t;
  valid          : array [way_t] of boolean;
  unique         : array [way_t] of boolean;
  way_line       : array [way_t] of line_t;     -- line the way really holds
  bank           : array [way_t] of value_t;
  lock_valid     : boolean;
  lock_way       : way_t;
  lock_line      : line_t;

  -- load port 0
  l1             : load_stage_t;
  l2             : load_stage_t;

  -- drain and probe pipe
  ready          : boolean;
  pending        : pending_t;
  s1             : s1_t;
  s2             : s2_t;
  window         : array [thread_t] of window_t;
  resend_due     : array [thread_t] of boolean;
  wq_count       : wq_count_t;
  wq             : array [wq_index_t] of wq_entry_t;

  -- MSHRs, fill port, writeback buffer, probe queue
  mshr           : array [mshr_t] of mshr_rec_t;
  fill_valid     : boolean;
  fill_mshr      : mshr_t;
  wb_valid       : boolean;
  wb_filled      : boolean;
  wb_line        : line_t;
  wb_sent        : boolean;
  pq_valid       : boolean;
  pq_line        : line_t;
  pq_cap         : cap_t;

  -- value of the latest accepted drain per line
  latest         : array [line_t] of value_t;
  loads_left     : load_budget_t;
  drains_left    : drain_budget_t;
  probes_left    : probe_budget_t;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

function leaving(w : way_t) : boolean;
begin
  return exists m : mshr_t do
           mshr[m].valid & mshr[m].phase = MP_EVICT & mshr[m].victim
           & mshr[m].way = w
         end;
end;

function reserved(w : way_t) : boolean;
begin
  return exists m : mshr_t do mshr[m].valid & mshr[m].way = w end;
end;

function match_mshr(l : line_t) : boolean;
begin
  return exists m : mshr_t do
           mshr[m].valid & mshr[m].line = l & mshr[m].phase != MP_ACK
         end;
end;

function match_id(l : line_t) : mshr_t;
begin
  for m : mshr_t do
    if mshr[m].valid & mshr[m].line = l & mshr[m].phase != MP_ACK then
      return m;
    endif;
  endfor;
  error "no MSHR matches";
end;

function wq_holds_way(w : way_t) : boolean;
begin
  return exists i : wq_index_t do i < wq_count & wq[i].way = w end;
end;

function wq_holds_line(l : line_t) : boolean;
begin
  return exists i : wq_index_t do i < wq_count & wq[i].line = l end;
end;

function wb_holds(l : line_t) : boolean;
begin
  return wb_valid & wb_filled & wb_line = l;
end;

-- tag compare against a row read earlier and the current state flops
function row_hit(row : row_t; l : line_t) : boolean;
begin
  return exists w : way_t do valid[w] & !isundefined(row[w]) & row[w] = l end;
end;

function row_way(row : row_t; l : line_t) : way_t;
begin
  for w : way_t do
    if valid[w] & !isundefined(row[w]) & row[w] = l then
      return w;
    endif;
  endfor;
  error "no way hits";
end;

function locked_load_of(l : line_t) : boolean;
begin
  return (l1.valid & l1.lock & l1.line = l) | (l2.valid & l2.lock & l2.line = l);
end;

function lock_holds(l : line_t) : boolean;
begin
  return lock_valid & valid[lock_way] & way_line[lock_way] = l;
end;

function next_value(v : value_t) : value_t;
begin
  return (v + 1) % VALUES;
end;

function free_mshr_id() : mshr_t;
begin
  for m : mshr_t do
    if !mshr[m].valid then
      return m;
    endif;
  endfor;
  error "no free MSHR";
end;

-- eligible victim ways: not reserved by an MSHR, not locked, not the way of
-- a locked load in L1 or L2
function eligible(w : way_t) : boolean;
begin
  return !reserved(w) & !(lock_valid & lock_way = w)
       & !(l1.valid & l1.lock & row_hit(l1.row, l1.line)
           & row_way(l1.row, l1.line) = w)
       & !(l2.valid & l2.lock & l2.status = RESP_HIT & l2.way = w);
end;

-- events of the home that change something
function env_enabled(k : env_pick_t) : boolean;
var
  id : mshr_t;
  l  : line_t;
begin
  if k <= MSHRS*2 then
    id := (k - 1) / 2;
    return mshr[id].valid & mshr[id].phase = MP_GRANT
         & (k % 2 = 0 | mshr[id].grow = NTOS)
         & !(pq_valid & pq_line = mshr[id].line)
         & !(s1.op = OP_PROBE & s1.line = mshr[id].line);
  elsif k <= MSHRS*2 + LINES*2 then
    l := (k - MSHRS*2 - 1) / 2;
    return !pq_valid & probes_left > 0
         & !(exists m : mshr_t do
               mshr[m].valid & mshr[m].line = l
               & (mshr[m].phase = MP_FILL | mshr[m].phase = MP_ACK)
             end);
  elsif k = MSHRS*2 + LINES*2 + 1 then
    return wb_valid & wb_filled & !wb_sent;
  elsif k = MSHRS*2 + LINES*2 + 2 then
    return wb_valid & wb_sent;
  endif;
  return exists m : mshr_t do
           mshr[m].valid & mshr[m].phase = MP_ACK & mshr[m].signalled
         end;
end;

-- -----------------------------------------------------------------------------
-- Allocation
-- -----------------------------------------------------------------------------

-- Returns true when an MSHR is allocated. The victim is the first invalid
-- eligible way, else the chosen eligible way (pseudo-LRU is free here).
function can_allocate(grow : grow_t; vpick : way_t) : boolean;
begin
  if forall m : mshr_t do mshr[m].valid end then
    return false;
  endif;
  if grow = STOU then
    return true;
  endif;
  if exists w : way_t do eligible(w) & !valid[w] end then
    return true;
  endif;
  if !eligible(vpick) then
    return false;
  endif;
  return !wb_valid;
end;

procedure allocate(l : line_t; grow : grow_t; own : way_t; vpick : way_t;
                   var id : mshr_t);
var
  w     : way_t;
  found : boolean;
begin
  id := free_mshr_id();
  found := false;
  for v : way_t do
    if !found & eligible(v) & !valid[v] then
      w := v;
      found := true;
    endif;
  endfor;
  if !found then
    w := vpick;
  endif;
  mshr[id].valid := true;
  mshr[id].line := l;
  mshr[id].grow := grow;
  mshr[id].lost := false;
  mshr[id].signalled := false;
  undefine mshr[id].unique;
  undefine mshr[id].wtag;
  mshr[id].victim := false;
  undefine mshr[id].vline;
  if grow = STOU then
    mshr[id].way := own;
    mshr[id].phase := MP_GRANT;
  else
    mshr[id].way := w;
    if valid[w] then
      mshr[id].victim := true;
      mshr[id].vline := way_line[w];
      mshr[id].phase := MP_EVICT;
      wb_valid := true;
      wb_filled := false;
      wb_line := way_line[w];
      wb_sent := false;
    else
      mshr[id].phase := MP_GRANT;
    endif;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Reset
-- -----------------------------------------------------------------------------

-- Way 0 may start with line 0 and way 1 with line 1, each in S or E, so
-- that evictions come early.
ruleset start0 : 0..2; start1 : 0..2 do
  startstate "reset"
  begin
    for w : way_t do
      undefine tag_row[w];
      undefine way_line[w];
      undefine bank[w];
      valid[w] := false;
      unique[w] := false;
    endfor;
    for l : line_t do
      latest[l] := 0;
    endfor;
    if start0 != 0 then
      valid[0] := true;
      way_line[0] := 0;
      unique[0] := start0 = 2;
      tag_row[0] := 0;
      bank[0] := 0;
    endif;
    if start1 != 0 then
      valid[1] := true;
      way_line[1] := 1;
      unique[1] := start1 = 2;
      tag_row[1] := 1;
      bank[1] := 0;
    endif;
    lock_valid := false;
    undefine lock_way;
    undefine lock_line;
    undefine l1;
    l1.valid := false;
    undefine l2;
    l2.valid := false;
    ready := true;
    undefine pending;
    pending.op := OP_NONE;
    undefine s1;
    s1.op := OP_NONE;
    undefine s2;
    s2.valid := false;
    for t : thread_t do
      window[t] := 0;
      resend_due[t] := false;
    endfor;
    wq_count := 0;
    undefine wq;
    for m : mshr_t do
      undefine mshr[m];
      mshr[m].valid := false;
    endfor;
    fill_valid := false;
    undefine fill_mshr;
    wb_valid := false;
    wb_filled := false;
    undefine wb_line;
    wb_sent := false;
    pq_valid := false;
    undefine pq_line;
    undefine pq_cap;
    loads_left := LOAD_BUDGET;
    drains_left := DRAIN_BUDGET;
    probes_left := PROBE_BUDGET;
  end;
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------

-- Parameters are the free choices of one cycle: the load request, the drain
-- request and one event of the home (a Grant, a Probe, a Release or
-- ReleaseAck, a GrantAck taken). The pending register takes FILL, then
-- EVICT, then PROBE, and the victim is the lowest eligible way.
ruleset load_pick  : load_pick_t;
        drain_pick : drain_pick_t;
        env_pick   : env_pick_t
do
  rule "cycle"
    (load_pick != 0 -> loads_left > 0)
    & (drain_pick != 0 -> ready)
    & (drain_pick != 0 & drain_pick != THREADS*LINES+1 -> drains_left > 0)
    & (drain_pick = THREADS*LINES+1 -> lock_valid)
    & (drain_pick = THREADS*LINES+1 -> !(s1.op = OP_DRAIN & s1.unlock))
    & (env_pick != 0 -> env_enabled(env_pick))
  ==>
  var
    st_we      : boolean;
    st_way     : way_t;
    st_valid   : boolean;
    st_unique  : boolean;
    st_line    : line_t;
    row_next   : row_t;
    filled     : boolean;
    filled_id  : mshr_t;
    evicted    : boolean;
    evicted_id : mshr_t;
    ld_hit     : boolean;
    ld_way     : way_t;
    ld_match   : boolean;
    ld_match_id: mshr_t;
    ld_wb      : boolean;
    ld_wq      : boolean;
    tag_write  : boolean;
    alloc_done : boolean;
    id         : mshr_t;
    w          : way_t;
    l          : line_t;
    t          : thread_t;
    hit        : boolean;
    refuse     : boolean;
    in_window  : boolean;
    opens      : boolean;
    set_window : array [thread_t] of boolean;
    new_l1     : load_stage_t;
    new_s1     : s1_t;
    new_s2     : s2_t;
    next_pending : pending_t;
    granted_s0 : op_t;
    signal_now : boolean;
    signal_id  : mshr_t;
    k          : env_pick_t;
    wq_go      : boolean;
    op_pick    : op_pick_t;
    vpick      : way_t;
    wq_pushes  : wq_count_t;
  begin
    st_we := false;
    undefine st_way;
    undefine st_valid;
    undefine st_unique;
    undefine st_line;
    row_next := tag_row;
    filled := false;
    undefine filled_id;
    evicted := false;
    undefine evicted_id;
    tag_write := false;
    undefine ld_way;
    undefine ld_match_id;

    -- L1 lookups read the flops, MSHRs and write queue as they stand
    ld_hit := l1.valid & row_hit(l1.row, l1.line);
    if ld_hit then
      ld_way := row_way(l1.row, l1.line);
    endif;
    ld_match := l1.valid & match_mshr(l1.line);
    if ld_match then
      ld_match_id := match_id(l1.line);
    endif;
    ld_wb := l1.valid & wb_valid & wb_line = l1.line;
    ld_wq := ld_hit & wq_holds_way(ld_way);
    alloc_done := false;
    for u : thread_t do
      set_window[u] := false;
    endfor;
    undefine new_l1;
    new_l1.valid := false;
    undefine new_s1;
    new_s1.op := OP_NONE;
    undefine new_s2;
    new_s2.valid := false;
    granted_s0 := OP_NONE;

    -- the write-queue head takes the bank in a cycle without a load in L1
    wq_go := wq_count > 0 & !l1.valid;
    vpick := (eligible(0) ? 0 : 1);
    if exists m : mshr_t do mshr[m].valid & mshr[m].phase = MP_FILL end then
      op_pick := PICK_FILL;
    elsif exists m : mshr_t do mshr[m].valid & mshr[m].phase = MP_EVICT end then
      op_pick := PICK_EVICT;
    else
      op_pick := PICK_PROBE;
    endif;
    wq_pushes := 0;

    -- fill port, registered from last cycle's S1
    signal_now := fill_valid;
    if fill_valid then
      signal_id := fill_mshr;
      w := mshr[fill_mshr].way;
      assert valid[w] & way_line[w] = mshr[fill_mshr].line
             & tag_row[w] = mshr[fill_mshr].line
             "fill signalled before its line is readable";
      fill_valid := false;
      undefine fill_mshr;
    endif;

    -- ---------------------------------------------------------------------
    -- S1
    -- ---------------------------------------------------------------------

    switch s1.op
      case OP_DRAIN:
        t := s1.thread;
        l := s1.line;
        hit := row_hit(s1.row, l);
        if hit then
          w := row_way(s1.row, l);
        endif;
        in_window := window[t] > 0;
        refuse := true;
        opens := false;
        if s1.unlock then
          assert lock_valid & valid[lock_way] & unique[lock_way]
                 & way_line[lock_way] = l "unlocking write lost its line";
          w := lock_way;
          refuse := false;
          lock_valid := false;
          undefine lock_way;
          undefine lock_line;
        elsif in_window then
          -- retry WINDOW, opens no window
          assert !s1.resend "resend refused inside a window";
        elsif hit & unique[w] & !leaving(w) then
          refuse := false;
        elsif hit & leaving(w) then
          opens := true;
        elsif wb_holds(l) then
          opens := true;
        elsif match_mshr(l) then
          opens := true;
        else
          opens := true;
          if hit then
            if can_allocate(STOU, vpick) then
              allocate(l, STOU, w, vpick, id);
              alloc_done := true;
            endif;
          elsif can_allocate(NTOU, vpick) then
            allocate(l, NTOU, 0, vpick, id);
            alloc_done := true;
          endif;
        endif;
        if !refuse then
          -- ack: the write takes effect now, the bank is written later
          assert valid[w] & unique[w] & way_line[w] = l "drain acked without its line unique";
          latest[l] := next_value(latest[l]);
          wq[wq_count].way := w;
          wq[wq_count].line := l;
          wq[wq_count].data := latest[l];
          wq_count := wq_count + 1;
          wq_pushes := 1;
        endif;
        if opens then
          set_window[t] := true;
        endif;
        new_s2.valid := true;
        new_s2.thread := t;
        new_s2.opens := opens;

      case OP_PROBE:
        l := s1.line;
        assert !wq_holds_line(l) "line read with a write-queue entry of its line";
        if row_hit(s1.row, l) then
          w := row_way(s1.row, l);
          assert way_line[w] = l "probe hit a way holding another line";
          assert !(lock_valid & lock_way = w) "probe took a locked line";
          if s1.cap = TO_N then
            for m : mshr_t do
              if mshr[m].valid & mshr[m].grow = STOU & mshr[m].line = l
                 & mshr[m].phase = MP_GRANT & !unique[w] then
                mshr[m].lost := true;
              endif;
            endfor;
            st_we := true;
            st_way := w;
            st_valid := false;
            st_unique := false;
          elsif unique[w] then
            st_we := true;
            st_way := w;
            st_valid := true;
            st_unique := false;
            st_line := l;
          endif;
        endif;

      case OP_EVICT:
        id := s1.mshr;
        w := mshr[id].way;
        assert !(lock_valid & lock_way = w) "eviction of a locked line";
        assert !(exists m : mshr_t do
                   m != id & mshr[m].valid & mshr[m].grow = STOU & mshr[m].way = w
                 end) "eviction of a line an MSHR upgrades";
        assert !wq_holds_way(w) "line read with a write-queue entry of its line";
        if valid[w] & !isundefined(s1.row[w]) & s1.row[w] = mshr[id].vline then
          st_we := true;
          st_way := w;
          st_valid := false;
          st_unique := false;
          wb_filled := true;
        else
          -- a probe took the victim first
          wb_valid := false;
          wb_filled := false;
          undefine wb_line;
        endif;
        -- the victim stays leaving to the end of S1
        evicted := true;
        evicted_id := id;

      case OP_FILL:
        id := s1.mshr;
        w := mshr[id].way;
        assert !valid[w] | (mshr[id].grow = STOU & way_line[w] = mshr[id].line)
               "fill overwrote a valid line";
        if mshr[id].wtag then
          -- merge into the row read in S0, write the whole row
          row_next := s1.row;
          row_next[w] := mshr[id].line;
          tag_write := true;
        endif;
        st_we := true;
        st_way := w;
        st_valid := true;
        st_unique := mshr[id].unique;
        st_line := mshr[id].line;
        filled := true;
        filled_id := id;
    endswitch;

    -- ---------------------------------------------------------------------
    -- Load L2, response
    -- ---------------------------------------------------------------------

    if l2.valid then
      switch l2.status
        case RESP_HIT:
          if l2.lock & (l2.met | (st_we & st_way = l2.way)) then
            -- replay LOCK_HIT
          else
            assert l2.data = l2.expect "load returned a value other than the latest accepted drain";
            if l2.lock then
              assert !lock_valid "lock set twice";
              lock_valid := true;
              lock_way := l2.way;
              lock_line := l2.line;
            endif;
          endif;
        case RESP_MISS:
          assert !mshr[l2.mshr].signalled
                 "miss names an MSHR whose fill was signalled";
      endswitch;
    endif;

    -- ---------------------------------------------------------------------
    -- Write queue head
    -- ---------------------------------------------------------------------

    if wq_go then
      bank[wq[0].way] := wq[0].data;
    endif;

    -- ---------------------------------------------------------------------
    -- Load L1
    -- ---------------------------------------------------------------------

    if l1.valid then
      l := l1.line;
      hit := ld_hit;
      if hit then
        w := ld_way;
      endif;
      l1.met := st_we & hit & st_way = w;
      l1.status := RESP_REPLAY;
      if l1.tag_busy then
        -- replay TAG_WRITE
      elsif hit then
        assert way_line[w] = l "load hit a way holding another line";
        l1.way := w;
        if l1.lock & leaving(w) then
          -- replay LEAVING, ahead of the miss of a line in S
        elsif l1.lock & !unique[w] then
          -- S: miss, as a store would
          if ld_match then
            l1.status := RESP_MISS;
            l1.mshr := ld_match_id;
          elsif !alloc_done & can_allocate(STOU, vpick) then
            allocate(l, STOU, w, vpick, id);
            alloc_done := true;
            l1.status := RESP_MISS;
            l1.mshr := id;
          endif;
        elsif l1.lock & lock_valid then
          -- replay LOCK_BUSY
        elsif ld_wq then
          -- replay WQ_ROW
        else
          l1.status := RESP_HIT;
          l1.data := bank[w];
        endif;
      elsif ld_match then
        l1.status := RESP_MISS;
        l1.mshr := ld_match_id;
      elsif ld_wb then
        -- replay WB_LINE
      elsif !alloc_done & can_allocate((l1.lock ? NTOU : NTOS), vpick) then
        allocate(l, (l1.lock ? NTOU : NTOS), 0, vpick, id);
        alloc_done := true;
        l1.status := RESP_MISS;
        l1.mshr := id;
      endif;
    endif;

    -- the fill signal of this cycle marks its MSHR after the L2 check
    if signal_now then
      mshr[signal_id].signalled := true;
    endif;

    -- ---------------------------------------------------------------------
    -- S0: drain or internal op
    -- ---------------------------------------------------------------------

    next_pending := pending;
    if drain_pick != 0 then
      new_s1.op := OP_DRAIN;
      if drain_pick = THREADS*LINES+1 then
        new_s1.thread := 0;
        new_s1.unlock := true;
        new_s1.line := lock_line;
      else
        drains_left := drains_left - 1;
        new_s1.thread := (drain_pick - 1) / LINES;
        new_s1.unlock := false;
        new_s1.line := (drain_pick - 1) % LINES;
      endif;
      new_s1.resend := resend_due[new_s1.thread];
      resend_due[new_s1.thread] := false;
      new_s1.row := tag_row;
    elsif pending.op != OP_NONE & !ready & !tag_write then
      switch pending.op
        case OP_FILL:
          granted_s0 := OP_FILL;
          new_s1.op := OP_FILL;
          new_s1.mshr := pending.mshr;
          new_s1.row := tag_row;
          next_pending.op := OP_NONE;
          undefine next_pending.mshr;
        case OP_EVICT, OP_PROBE:
          if pending.op = OP_EVICT then
            l := mshr[pending.mshr].vline;
          else
            l := pq_line;
          endif;
          if s1.op != OP_DRAIN & !wq_holds_line(l) then
            if locked_load_of(l) | lock_holds(l) then
              -- C1: give the slot up so that the unlocking write can drain
              next_pending.op := OP_NONE;
              undefine next_pending.mshr;
            else
              granted_s0 := pending.op;
              new_s1.op := pending.op;
              new_s1.line := l;
              new_s1.row := tag_row;
              if pending.op = OP_EVICT then
                new_s1.mshr := pending.mshr;
              else
                new_s1.cap := pq_cap;
                pq_valid := false;
                undefine pq_line;
                undefine pq_cap;
              endif;
              next_pending.op := OP_NONE;
              undefine next_pending.mshr;
            endif;
          endif;
      endswitch;
    endif;

    -- pending register takes a request when free
    if next_pending.op = OP_NONE then
      switch op_pick
        case PICK_FILL:
          for m : mshr_t do
            if next_pending.op = OP_NONE & mshr[m].valid & mshr[m].phase = MP_FILL
               & !(granted_s0 = OP_FILL & pending.mshr = m)
               & !(s1.op = OP_FILL & s1.mshr = m) then
              next_pending.op := OP_FILL;
              next_pending.mshr := m;
            endif;
          endfor;
        case PICK_EVICT:
          for m : mshr_t do
            if next_pending.op = OP_NONE & mshr[m].valid & mshr[m].phase = MP_EVICT
               & !(granted_s0 = OP_EVICT & pending.mshr = m)
               & !(s1.op = OP_EVICT & s1.mshr = m) then
              next_pending.op := OP_EVICT;
              next_pending.mshr := m;
            endif;
          endfor;
        case PICK_PROBE:
          if pq_valid & !lock_holds(pq_line) & !(wb_holds(pq_line) & !wb_sent) then
            next_pending.op := OP_PROBE;
          endif;
      endswitch;
    endif;

    -- ---------------------------------------------------------------------
    -- Load L0
    -- ---------------------------------------------------------------------

    if load_pick != 0 then
      loads_left := loads_left - 1;
      new_l1.valid := true;
      new_l1.line := (load_pick - 1) % LINES;
      new_l1.lock := load_pick > LINES;
      new_l1.tag_busy := tag_write;
      new_l1.row := tag_row;
      new_l1.expect := latest[new_l1.line];
      new_l1.met := false;
      new_l1.status := RESP_REPLAY;
    endif;

    -- ---------------------------------------------------------------------
    -- Home and peer
    -- ---------------------------------------------------------------------

    k := env_pick;
    if k != 0 & k <= MSHRS*2 then
      -- Grant to MSHR (k-1)/2, unique when k is even
      id := (k - 1) / 2;
      if mshr[id].valid & mshr[id].phase = MP_GRANT
         & (k % 2 = 0 | mshr[id].grow = NTOS)
         & !(pq_valid & pq_line = mshr[id].line)
         & !(s1.op = OP_PROBE & s1.line = mshr[id].line) then
        mshr[id].unique := k % 2 = 0;
        -- data unless the home still lists the S copy
        mshr[id].wtag := !(mshr[id].grow = STOU & valid[mshr[id].way]
                           & way_line[mshr[id].way] = mshr[id].line);
        assert mshr[id].wtag | !mshr[id].lost
               "Grant without data after the S copy was lost";
        if mshr[id].wtag then
          bank[mshr[id].way] := latest[mshr[id].line];
        endif;
        mshr[id].phase := MP_FILL;
      endif;
    elsif k > MSHRS*2 & k <= MSHRS*2 + LINES*2 then
      -- Probe of line, toN when the index is odd
      l := (k - MSHRS*2 - 1) / 2;
      if !pq_valid & probes_left > 0
         & !(exists m : mshr_t do
               mshr[m].valid & mshr[m].line = l
               & (mshr[m].phase = MP_FILL | mshr[m].phase = MP_ACK)
             end) then
        probes_left := probes_left - 1;
        pq_valid := true;
        pq_line := l;
        pq_cap := ((k - MSHRS*2 - 1) % 2 = 1 ? TO_N : TO_S);
      endif;
    elsif k = MSHRS*2 + LINES*2 + 1 then
      if wb_valid & wb_filled & !wb_sent then
        wb_sent := true;
      endif;
    elsif k = MSHRS*2 + LINES*2 + 2 then
      if wb_valid & wb_sent then
        wb_valid := false;
        wb_filled := false;
        undefine wb_line;
        wb_sent := false;
      endif;
    elsif k = MSHRS*2 + LINES*2 + 3 then
      -- GrantAck taken, MSHR freed
      for m : mshr_t do
        if mshr[m].valid & mshr[m].phase = MP_ACK & mshr[m].signalled then
          undefine mshr[m];
          mshr[m].valid := false;
        endif;
      endfor;
    endif;

    -- ---------------------------------------------------------------------
    -- Registers advance
    -- ---------------------------------------------------------------------

    tag_row := row_next;
    if st_we then
      valid[st_way] := st_valid;
      unique[st_way] := st_unique;
      if st_valid then
        way_line[st_way] := st_line;
      else
        undefine way_line[st_way];
      endif;
    endif;
    if evicted then
      mshr[evicted_id].victim := false;
      undefine mshr[evicted_id].vline;
      mshr[evicted_id].phase := MP_GRANT;
    endif;
    if filled then
      mshr[filled_id].phase := MP_ACK;
      fill_valid := true;
      fill_mshr := filled_id;
    endif;

    if wq_go then
      for i : wq_index_t do
        if i + 1 < wq_count then
          wq[i] := wq[i + 1];
        endif;
      endfor;
      wq_count := wq_count - 1;
      undefine wq[wq_count];
    endif;

    -- refusal windows and the resend that follows a window
    if s2.valid & s2.opens then
      resend_due[s2.thread] := true;
    endif;
    for u : thread_t do
      if set_window[u] then
        window[u] := 2;
      elsif window[u] > 0 then
        window[u] := window[u] - 1;
      endif;
    endfor;

    pending := next_pending;
    ready := pending.op = OP_NONE & !(new_s1.op = OP_FILL & mshr[new_s1.mshr].wtag)
             & WQ_SIZE - wq_count >= 2;
    s2 := new_s2;
    s1 := new_s1;
    l2 := l1;
    l1 := new_l1;

    -- state checks, as asserts so that a changed copy names them
    for v : way_t do
      assert !valid[v] | (!isundefined(tag_row[v]) & tag_row[v] = way_line[v])
             "tag row holds the tag of every valid way";
    endfor;
    assert !lock_valid | (valid[lock_way] & unique[lock_way]
                          & way_line[lock_way] = lock_line)
           "lock only on a valid unique line";
    assert !(valid[0] & valid[1] & way_line[0] = way_line[1])
           "a line is held in one way at most";
    for m : mshr_t do
      for n : mshr_t do
        assert !(m != n & mshr[m].valid & mshr[n].valid
                 & mshr[m].phase != MP_ACK & mshr[n].phase != MP_ACK
                 & (mshr[m].way = mshr[n].way | mshr[m].line = mshr[n].line))
               "two MSHRs never share a way or a line";
      endfor;
    endfor;
  end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

cover "the cache returns to idle after work"
  (forall m : mshr_t do !mshr[m].valid end) & wq_count = 0
  & pending.op = OP_NONE & !pq_valid & !lock_valid & loads_left = 0;

cover "two fills to one tag row back to back"
  s1.op = OP_FILL & pending.op = OP_FILL;

-- the drain run sends no probes
cover "probe waits beside a locked load"
  DRAIN_RUN | pending.op = OP_PROBE & locked_load_of(pq_line);

cover "drain finds its line leaving"
  s1.op = OP_DRAIN & !s1.unlock & row_hit(s1.row, s1.line)
  & leaving(row_way(s1.row, s1.line));

cover "resend accepted after a window"
  s1.op = OP_DRAIN & s1.resend;

cover "locked load hit"
  lock_valid;

cover "upgrade loses its S copy"
  DRAIN_RUN | exists m : mshr_t do mshr[m].valid & mshr[m].lost end;

cover "load replayed for the write queue"
  l2.valid & l2.status = RESP_REPLAY & wq_count > 0;
