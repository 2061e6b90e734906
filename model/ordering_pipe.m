-- =============================================================================
-- ordering_pipe.m
-- Load pipe, ordering checker and store drain, cycle by cycle
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Switches
-- -----------------------------------------------------------------------------

-- THREADS = 2 moves the second store to thread 1, so that its drain enters
-- the coherence search of thread 0's two loads. WALK_PROGRAMS replaces the
-- programs by three stores and one load, so that a store between or after
-- the two predicted stores can search a walking load. FILTER_ALIAS puts words
-- A and B in one filter bucket. MISPREDICT_FLUSH lets the ROB flush at any
-- uncommitted op as well as at an ordering-flush request.
const
  THREADS          : 1;
  WALK_PROGRAMS    : false;
  FILTER_ALIAS     : true;
  MISPREDICT_FLUSH : false;

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------

const
  OPS            : 4;
  STORES         : (WALK_PROGRAMS ? 3 : 2);
  LOADS          : OPS - STORES;
  NO_POS         : OPS;
  NO_STORE       : STORES;
  NO_LOAD        : LOADS;
  INIT_VALUE     : STORES;
  PROGRAMS       : (WALK_PROGRAMS ? 3 : (THREADS = 1 ? 6 : 4));
  VECTORS        : (WALK_PROGRAMS ? 8 : 4);
  MISS_SETS      : (WALK_PROGRAMS ? 2 : 4);
  TRAIN_CYCLES   : 4;

type
  pos_t          : 0..OPS-1;
  pos_opt_t      : 0..OPS;
  store_t        : 0..STORES-1;
  store_opt_t    : 0..STORES;
  load_t         : 0..LOADS-1;
  load_opt_t     : 0..LOADS;
  thread_t       : 0..1;
  half_t         : 0..1;
  value_t        : 0..STORES;
  count_t        : 0..STORES;
  bucket_t       : 0..1;
  vector_t       : 0..VECTORS-1;
  program_t      : 0..PROGRAMS-1;
  dispatch_n_t   : 0..2;
  train_count_t  : 0..TRAIN_CYCLES;
  drain_thread_t : 0..THREADS-1;
  search_set_t   : 0..(THREADS = 1 ? 1 : 3);
  flush_pick_t   : 0..(MISPREDICT_FLUSH ? OPS : 0);

  word_t         : enum { WORD_A, WORD_B };

  -- none, then each load address, each store address, each store data
  operand_t      : 0..LOADS+2*STORES;
  -- bit x: load x, in c3 or at its FP1 compare, misses or is replayed
  l1_answer_t    : 0..MISS_SETS-1;
  drain_act_t    : enum { DRAIN_NONE, DRAIN_ACK, DRAIN_REFUSE };

  store_state_t  : enum { SS_IDLE, SS_D0, SS_D1, SS_QUEUED, SS_FREED };
  -- LS_FP1 is the FP1 compare of a walking load, in the cycle after c2 and
  -- in place of its c3. LS_C3_AGAIN is the second c3 of a forward from FP1.
  load_state_t   : enum { LS_IDLE, LS_D0, LS_D1, LS_D2, LS_QUEUED,
                          LS_C1, LS_C2, LS_FP1, LS_C3, LS_C3_AGAIN, LS_C4,
                          LS_DONE, LS_COMMITTED };
  match_t        : enum { MATCH_NONE, MATCH_FULL, MATCH_PARTIAL };
  load_wait_t    : enum { WAIT_NONE, WAIT_L1, WAIT_STORE };

  store_entry_t  : record
                     state     : store_state_t;
                     addr      : boolean;
                     data      : boolean;
                     resolve   : boolean;  -- resolution search next cycle
                     searched  : boolean;
                     reported  : boolean;
                     committed : boolean;
                     sent      : boolean;
                     written   : boolean;
                   end;

  load_entry_t   : record
                     state     : load_state_t;
                     vector    : array [store_t] of boolean;
                     fp        : store_opt_t;
                     fp1       : store_opt_t;
                     row       : array [store_t] of boolean;
                     addr      : boolean;
                     wait      : load_wait_t;
                     wait_on   : store_t;
                     fwd       : store_opt_t;
                     mark      : store_opt_t;
                     flag      : boolean;
                     value     : array [half_t] of value_t;
                     filt_hit  : boolean;
                     filt_one  : boolean;
                   end;

  drain_req_t    : record
                     valid     : boolean;
                     store     : store_t;
                     ack       : boolean;
                     stale     : boolean;
                   end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------

var
  -- program, fixed at reset
  st_pos         : array [store_t] of pos_t;
  st_thread      : array [store_t] of thread_t;
  st_word        : array [store_t] of word_t;
  st_low         : array [store_t] of boolean;
  ld_pos         : array [load_t] of pos_t;
  ld_word        : array [load_t] of word_t;
  op_store       : array [pos_t] of store_opt_t;
  op_load        : array [pos_t] of load_opt_t;

  -- LSU
  st             : array [store_t] of store_entry_t;
  ld             : array [load_t] of load_entry_t;
  filt           : array [thread_t] of array [bucket_t] of count_t;
  request        : load_opt_t;
  dispatch_hold  : boolean;
  train_wait     : train_count_t;
  drain_c1       : drain_req_t;
  drain_c2       : drain_req_t;

  -- L1
  armed          : array [thread_t] of store_opt_t;
  mem            : array [word_t] of array [half_t] of value_t;

  -- choices of the current cycle, latched by the input step
  latched        : boolean;
  in_vector      : vector_t;
  in_operand     : operand_t;
  in_flush       : pos_opt_t;

  -- coherence rank of each store write, for the two-thread value check
  writes         : count_t;
  rank           : array [store_t] of count_t;
  done_value     : array [load_t] of array [half_t] of value_t;

-- -----------------------------------------------------------------------------
-- Program and age
-- -----------------------------------------------------------------------------

-- bit i of a vector or L1 answer
function has_bit(v : 0..7; i : 0..2) : boolean;
begin
  switch i
    case 0: return v % 2 = 1;
    case 1: return (v / 2) % 2 = 1;
  endswitch;
  return v / 4 = 1;
end;

-- loads belong to thread 0
function ld_thread(l : load_t) : thread_t;
begin
  return 0;
end;

function bucket(w : word_t) : bucket_t;
begin
  if w = WORD_A | FILTER_ALIAS then
    return 0;
  endif;
  return 1;
end;

function st_older_ld(s : store_t; l : load_t) : boolean;
begin
  return st_thread[s] = ld_thread(l) & st_pos[s] < ld_pos[l];
end;

function st_older_st(a : store_t; b : store_t) : boolean;
begin
  return st_thread[a] = st_thread[b] & st_pos[a] < st_pos[b];
end;

function ld_older_ld(a : load_t; b : load_t) : boolean;
begin
  return ld_pos[a] < ld_pos[b];
end;

-- a store whose mask covers half h
function covers(s : store_t; h : half_t) : boolean;
begin
  return h = 0 | !st_low[s];
end;

-- store tag a is a younger or equal store than b, for marks and forward tags
function at_least(a : store_t; b : store_t) : boolean;
begin
  return a = b | st_older_st(b, a);
end;

-- -----------------------------------------------------------------------------
-- Entry views
-- -----------------------------------------------------------------------------

function st_valid(s : store_t) : boolean;
begin
  return st[s].state != SS_IDLE & st[s].state != SS_FREED;
end;

function st_complete(s : store_t) : boolean;
begin
  return st[s].state = SS_QUEUED & st[s].addr & st[s].data;
end;

function ld_issued_state(l : load_t) : boolean;
begin
  return ld[l].state = LS_C1 | ld[l].state = LS_C2 | ld[l].state = LS_FP1
       | ld[l].state = LS_C3 | ld[l].state = LS_C3_AGAIN
       | ld[l].state = LS_C4 | ld[l].state = LS_DONE;
end;

-- c0 up to the compare that decides: a search leaves a recheck mark
function ld_mark_window(l : load_t) : boolean;
begin
  return ld[l].state = LS_C1 | ld[l].state = LS_C2 | ld[l].state = LS_FP1;
end;

-- selected this cycle (c0)
function ld_ready(l : load_t) : boolean;
begin
  return ld[l].state = LS_QUEUED & ld[l].addr & ld[l].wait = WAIT_NONE
       & (forall s : store_t do !ld[l].row[s] end);
end;

function ld_bound(l : load_t) : boolean;
begin
  return ld[l].state = LS_C3_AGAIN | ld[l].state = LS_C4
       | ld[l].state = LS_DONE | ld[l].state = LS_COMMITTED;
end;

function ld_in_flight(l : load_t) : boolean;
begin
  return ld[l].state != LS_IDLE & ld[l].state != LS_COMMITTED;
end;

-- youngest of two recheck mark tags
function youngest_tag(a : store_opt_t; b : store_opt_t) : store_opt_t;
begin
  if a = NO_STORE then
    return b;
  endif;
  if b != NO_STORE then
    if st_older_st(a, b) then
      return b;
    endif;
  endif;
  return a;
end;

-- one SQ entry read through a one-hot, one address compare
function fwd_match(x : load_t; f : store_opt_t) : match_t;
begin
  if f = NO_STORE then
    return MATCH_NONE;
  endif;
  if !(st_valid(f) & st_thread[f] = ld_thread(x) & st_older_ld(f, x)
       & st_complete(f) & st_word[f] = ld_word[x]) then
    return MATCH_NONE;
  endif;
  if covers(f, 0) & covers(f, 1) then
    return MATCH_FULL;
  endif;
  return MATCH_PARTIAL;
end;

-- a load in c2 whose FP store is completed, of its thread and writes none
-- of its bytes compares its FP1 store in the next cycle
function walks(x : load_t) : boolean;
var f : store_opt_t;
begin
  f := ld[x].fp;
  if ld[x].fp1 = NO_STORE | f = NO_STORE then
    return false;
  endif;
  return st_valid(f) & st_thread[f] = ld_thread(x) & st_complete(f)
       & st_word[f] != ld_word[x];
end;

-- store a load waits for at its deciding compare, f being the store it
-- forwarded from in full (searched-store filter)
function filter_target(x : load_t; f : store_opt_t) : store_opt_t;
var target : store_opt_t;
begin
  target := NO_STORE;
  if ld[x].filt_hit then
    for y : store_t do
      if st_older_ld(y, x) & st_valid(y) & st[y].searched then
        if target = NO_STORE then
          target := y;
        elsif st_older_st(target, y) then
          target := y;
        endif;
      endif;
    endfor;
    if f != NO_STORE then
      if !st[f].searched | ld[x].filt_one then
        target := NO_STORE;
      endif;
    endif;
  endif;
  return target;
end;

-- the L1 response of this cycle decides the load's value
function l1_decides(x : load_t) : boolean;
begin
  if ld[x].state = LS_C3 then
    return ld[x].fwd = NO_STORE;
  endif;
  if ld[x].state = LS_FP1 then
    return fwd_match(x, ld[x].fp1) = MATCH_NONE
         & filter_target(x, NO_STORE) = NO_STORE;
  endif;
  return false;
end;

-- oldest store of thread t not yet searched before commit
function search_next(t : thread_t) : store_opt_t;
var best : store_opt_t;
begin
  best := NO_STORE;
  for s : store_t do
    if st_thread[s] = t & st_valid(s) & !st[s].searched then
      if best = NO_STORE then
        best := s;
      elsif st_older_st(s, best) then
        best := s;
      endif;
    endif;
  endfor;
  return best;
end;

function search_ready(t : thread_t) : boolean;
var s : store_opt_t;
begin
  s := search_next(t);
  if s = NO_STORE then
    return false;
  endif;
  -- an older store of the thread not yet dispatched holds the search
  if exists o : store_t do
       o != s & st_older_st(o, s) & st[o].state = SS_IDLE
     end then
    return false;
  endif;
  return st_complete(s);
end;

-- next store of thread t to send to the L1
function drain_next(t : thread_t) : store_opt_t;
begin
  for s : store_t do
    if st_thread[s] = t & st_valid(s) & !st[s].sent
       & (forall o : store_t do
            (o != s & st_older_st(o, s))
            -> (st[o].state = SS_FREED | (st_valid(o) & st[o].sent))
          end) then
      if st[s].committed then
        return s;
      endif;
    endif;
  endfor;
  return NO_STORE;
end;

-- ops by dispatch position
function store_at(p : pos_t) : store_opt_t;
begin
  return op_store[p];
end;

function load_at(p : pos_t) : load_opt_t;
begin
  return op_load[p];
end;

function op_thread(p : pos_t) : thread_t;
var s : store_opt_t;
begin
  s := store_at(p);
  if s != NO_STORE then
    return st_thread[s];
  endif;
  return 0;
end;

function op_idle(p : pos_t) : boolean;
var s : store_opt_t; l : load_opt_t;
begin
  s := store_at(p);
  l := load_at(p);
  if s != NO_STORE then
    return st[s].state = SS_IDLE;
  endif;
  return ld[l].state = LS_IDLE;
end;

-- oldest idle position, dispatch runs in position order
function dispatch_first() : pos_opt_t;
begin
  for p : pos_t do
    if op_idle(p) then
      return p;
    endif;
  endfor;
  return NO_POS;
end;

function op_uncommitted(p : pos_t) : boolean;
var s : store_opt_t; l : load_opt_t;
begin
  s := store_at(p);
  l := load_at(p);
  if s != NO_STORE then
    return st_valid(s) & !st[s].committed;
  endif;
  return ld_in_flight(l);
end;

-- expected value of half h of load l: youngest older same-thread store
function expected(l : load_t; h : half_t) : value_t;
var best : store_opt_t;
begin
  best := NO_STORE;
  for s : store_t do
    if st_older_ld(s, l) & st_word[s] = ld_word[l] & covers(s, h) then
      if best = NO_STORE then
        best := s;
      elsif st_older_st(best, s) then
        best := s;
      endif;
    endif;
  endfor;
  if best = NO_STORE then
    return INIT_VALUE;
  endif;
  return best;
end;

-- coherence position of a value; a store not yet written comes last
function value_rank(v : value_t) : 0..STORES+1;
begin
  if v = INIT_VALUE then
    return 0;
  endif;
  if rank[v] = 0 then
    return STORES + 1;
  endif;
  return rank[v];
end;

function all_done() : boolean;
begin
  return (forall s : store_t do st[s].state = SS_FREED end)
       & (forall l : load_t do ld[l].state = LS_COMMITTED end);
end;

function searched_count(t : thread_t; b : bucket_t) : count_t;
var n : count_t;
begin
  n := 0;
  for s : store_t do
    if st_thread[s] = t & st_valid(s) & st[s].searched
       & bucket(st_word[s]) = b then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function filter_consistent() : boolean;
begin
  return forall t := 0 to THREADS - 1 do
           forall b : bucket_t do
             filt[t][b] = searched_count(t, b)
           end
         end;
end;

-- -----------------------------------------------------------------------------
-- Reset
-- -----------------------------------------------------------------------------

procedure clear_store(s : store_t);
begin
  undefine st[s];
  st[s].state := SS_IDLE;
end;

procedure clear_load(l : load_t);
begin
  undefine ld[l];
  ld[l].state := LS_IDLE;
end;

-- Programs. With one thread the four ops take the orders and operands below,
-- all to word A unless noted (B shares A's filter bucket when FILTER_ALIAS).
--   0  S0 L0 S1 L1
--   1  S0 S1 L0 L1   S1 writes the low half only
--   2  S0 L0 S1 L1   S0 writes the low half only
--   3  S0 S1 L0 L1   S1 to word B
--   4  S0 L0 L1 S1
--   5  S0 L0 S1 L1   L1 to word B
-- With two threads, thread 0 runs S0 L0 L1 (programs 0 and 1) or L0 S0 L1
-- (2 and 3), and thread 1's store S1 is dispatched first (even programs) or
-- last (odd programs). All four ops go to word A.
-- The walk programs run S0 S1 S2 L0 in one thread, word A unless noted.
--   0  S2 to word B       S1 lies between FP1 S0 and FP S2
--   1  S1 to word B       S2 lies after FP1 S0 and FP S1
--   2  S1 writes the low half only, S2 to word B
procedure set_program(p : program_t);
var k : 0..3;
begin
  for s : store_t do
    st_word[s] := WORD_A;
    st_low[s] := false;
    st_thread[s] := 0;
  endfor;
  for l : load_t do
    ld_word[l] := WORD_A;
  endfor;
  if THREADS = 2 then
    st_thread[1] := 1;
  endif;
  if WALK_PROGRAMS then
    for s : store_t do
      st_pos[s] := s;
    endfor;
    ld_pos[0] := STORES;
    switch p
      case 1:
        st_word[1] := WORD_B;
      case 2:
        st_low[1] := true;
        st_word[STORES - 1] := WORD_B;
      else
        st_word[STORES - 1] := WORD_B;
    endswitch;
  elsif THREADS = 1 then
    switch p
      case 1, 3:
        st_pos[0] := 0; st_pos[1] := 1; ld_pos[0] := 2; ld_pos[1] := 3;
      case 4:
        st_pos[0] := 0; ld_pos[0] := 1; ld_pos[1] := 2; st_pos[1] := 3;
      else
        st_pos[0] := 0; ld_pos[0] := 1; st_pos[1] := 2; ld_pos[1] := 3;
    endswitch;
    switch p
      case 1: st_low[1] := true;
      case 2: st_low[0] := true;
      case 3: st_word[1] := WORD_B;
      case 5: ld_word[1] := WORD_B;
      else
    endswitch;
  else
    k := (p % 2) * 3;
    st_pos[1] := k;
    if p < 2 then
      st_pos[0] := (k = 0 ? 1 : 0);
      ld_pos[0] := (k <= 1 ? 2 : 1);
    else
      ld_pos[0] := (k = 0 ? 1 : 0);
      st_pos[0] := (k <= 1 ? 2 : 1);
    endif;
    ld_pos[1] := (k <= 2 ? 3 : 2);
  endif;
end;

ruleset program : program_t do
  startstate "reset"
  begin
    set_program(program);
    for p : pos_t do
      op_store[p] := NO_STORE;
      op_load[p] := NO_LOAD;
    endfor;
    for s : store_t do
      op_store[st_pos[s]] := s;
    endfor;
    for l : load_t do
      op_load[ld_pos[l]] := l;
    endfor;
    for s : store_t do
      clear_store(s);
    endfor;
    for l : load_t do
      clear_load(l);
    endfor;
    for t : thread_t do
      for b : bucket_t do
        filt[t][b] := 0;
      endfor;
      armed[t] := NO_STORE;
    endfor;
    request := NO_LOAD;
    dispatch_hold := false;
    train_wait := 0;
    undefine drain_c1;
    drain_c1.valid := false;
    undefine drain_c2;
    drain_c2.valid := false;
    for w : word_t do
      for h : half_t do
        mem[w][h] := INIT_VALUE;
      endfor;
    endfor;
    writes := 0;
    for s : store_t do
      rank[s] := 0;
    endfor;
    undefine done_value;
    latched := false;
    undefine in_vector;
    undefine in_operand;
    undefine in_flush;
  end;
end;

-- -----------------------------------------------------------------------------
-- Guards
-- -----------------------------------------------------------------------------

-- the load, if any, among the next n ops to dispatch
function dispatched_load(n : dispatch_n_t) : load_opt_t;
var first : pos_opt_t;
    l     : load_opt_t;
begin
  first := dispatch_first();
  if n = 0 | first = NO_POS then
    return NO_LOAD;
  endif;
  for p : pos_t do
    if p >= first & p < first + n then
      l := load_at(p);
      if l != NO_LOAD then
        return l;
      endif;
    endif;
  endfor;
  return NO_LOAD;
end;

function dispatch_ok(n : dispatch_n_t) : boolean;
var first : pos_opt_t;
    loads : 0..2;
begin
  if n = 0 then
    return true;
  endif;
  first := dispatch_first();
  if dispatch_hold | train_wait > 0 | first = NO_POS | first + n > OPS then
    return false;
  endif;
  loads := 0;
  for p : pos_t do
    if p >= first & p < first + n then
      if !op_idle(p) then
        return false;
      endif;
      if load_at(p) != NO_LOAD then
        loads := loads + 1;
      endif;
    endif;
  endfor;
  return loads <= 1;
end;

-- dispatch takes every op it can, two a cycle and one load a group
function dispatch_count(flush_at : pos_opt_t) : dispatch_n_t;
begin
  if flush_at != NO_POS then
    return 0;
  endif;
  if dispatch_ok(2) then
    return 2;
  endif;
  if dispatch_ok(1) then
    return 1;
  endif;
  return 0;
end;

-- The ROB takes a pending ordering-flush request at once (pick 0). With
-- MISPREDICT_FLUSH it may instead flush at any uncommitted op (pick p + 1).
function flush_target(f : flush_pick_t) : pos_opt_t;
begin
  if f > 0 then
    return f - 1;
  endif;
  if request != NO_LOAD then
    return ld_pos[request];
  endif;
  return NO_POS;
end;

function flush_ok(f : flush_pick_t) : boolean;
begin
  return f = 0 | op_uncommitted(f - 1);
end;

-- predictor vector: any subset of the load's older stores
function vector_ok(n : dispatch_n_t; v : vector_t) : boolean;
var l : load_opt_t;
begin
  l := dispatched_load(n);
  if l = NO_LOAD then
    return v = 0;
  endif;
  return forall s : store_t do !has_bit(v, s) | st_older_ld(s, l) end;
end;

-- operand choices by number
function operand_load(e : operand_t) : load_opt_t;
begin
  if e >= 1 & e <= LOADS then
    return e - 1;
  endif;
  return NO_LOAD;
end;

function operand_store_addr(e : operand_t) : store_opt_t;
begin
  if e > LOADS & e <= LOADS + STORES then
    return e - LOADS - 1;
  endif;
  return NO_STORE;
end;

function operand_store_data(e : operand_t) : store_opt_t;
begin
  if e > LOADS + STORES then
    return e - LOADS - STORES - 1;
  endif;
  return NO_STORE;
end;

function operand_ok(e : operand_t) : boolean;
var l : load_opt_t;
    s : store_opt_t;
begin
  if e = 0 then
    return true;
  endif;
  l := operand_load(e);
  if l != NO_LOAD then
    return (ld[l].state = LS_D2 | ld[l].state = LS_QUEUED) & !ld[l].addr;
  endif;
  s := operand_store_addr(e);
  if s != NO_STORE then
    return st[s].state = SS_QUEUED & !st[s].addr;
  endif;
  s := operand_store_data(e);
  return st[s].state = SS_QUEUED & !st[s].data;
end;

function l1_ok(a : l1_answer_t) : boolean;
begin
  return forall x : load_t do !has_bit(a, x) | l1_decides(x) end;
end;

function drain_ok(a : drain_act_t; t : thread_t) : boolean;
var s : store_opt_t;
begin
  if a = DRAIN_NONE then
    return true;
  endif;
  s := drain_next(t);
  if s = NO_STORE then
    return false;
  endif;
  -- refuse-until-resent
  return armed[t] = NO_STORE | armed[t] = s | a = DRAIN_REFUSE;
end;

-- -----------------------------------------------------------------------------
-- Compare that decides
-- -----------------------------------------------------------------------------

-- The FP compare in c2, or the FP1 compare of a walking load, fixes the
-- forward outcome, resolves the recheck marks and decides the filter wait.
-- A walking load takes its L1 response in the cycle of its FP1 compare.
procedure decide(x        : load_t;
                 f        : store_opt_t;
                 held     : store_opt_t;
                 searched : store_opt_t;
                 walked   : boolean;
                 missed   : boolean;
                 var flagged : boolean);
var match  : match_t;
    mark   : store_opt_t;
    target : store_opt_t;
begin
  match := fwd_match(x, f);
  if match = MATCH_FULL then
    assert st_thread[f] = ld_thread(x) "data moved between threads";
    for h : half_t do
      ld[x].value[h] := f;
    endfor;
    ld[x].fwd := f;
  else
    ld[x].fwd := NO_STORE;
  endif;

  -- recheck mark, including one left by a search this cycle. A wait for a
  -- partly overlapping store fixes no value, so it is not flagged.
  mark := youngest_tag(held, searched);
  if mark != NO_STORE & match != MATCH_PARTIAL then
    if match != MATCH_FULL then
      flagged := true;
    elsif !at_least(f, mark) then
      flagged := true;
    endif;
  endif;
  ld[x].mark := NO_STORE;

  -- searched-store filter: wait for the searched older stores
  target := filter_target(x, (match = MATCH_FULL ? f : NO_STORE));

  if match = MATCH_PARTIAL then
    ld[x].state := LS_QUEUED;
    ld[x].wait := WAIT_STORE;
    ld[x].wait_on := f;
    undefine ld[x].fwd;
    undefine ld[x].value;
  elsif target != NO_STORE then
    ld[x].state := LS_QUEUED;
    ld[x].wait := WAIT_STORE;
    ld[x].wait_on := target;
    undefine ld[x].fwd;
    undefine ld[x].value;
  elsif !walked then
    ld[x].state := LS_C3;
  elsif match = MATCH_FULL then
    ld[x].state := LS_C3_AGAIN;
  elsif missed then
    ld[x].state := LS_QUEUED;
    ld[x].wait := WAIT_L1;
    undefine ld[x].fwd;
    undefine ld[x].value;
  else
    ld[x].state := LS_C4;
  endif;
  undefine ld[x].filt_hit;
  undefine ld[x].filt_one;
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------

-- The free choices of a cycle are made in two steps, so that the checker
-- tries two short lists of choices rather than their product. The input step
-- latches the predictor vector of a load dispatched in the cycle, one operand
-- write and a flush from the ROB. The clock step picks the L1 answers to
-- loads in c3, the end of one miss or replay wait, the drain port and the
-- pre-commit search timing, and changes all state. A choice that does not
-- apply is held at its first value so that each cycle is enumerated once.
ruleset vector       : vector_t;
        operand      : operand_t;
        flush_pick   : flush_pick_t
do
  rule "inputs"
    !latched
    & operand_ok(operand)
    & (flush_pick = 0 | flush_ok(flush_pick))
    & (vector = 0 | vector_ok(dispatch_count(flush_target(flush_pick)), vector))
  ==>
  begin
    latched := true;
    in_vector := vector;
    in_operand := operand;
    in_flush := flush_target(flush_pick);
  end;
end;

ruleset l1_answer    : l1_answer_t;
        wake         : load_opt_t;
        drain        : drain_act_t;
        drain_thread : drain_thread_t;
        search_set   : search_set_t
do
  rule "cycle"
    latched
    & (drain = DRAIN_NONE -> drain_thread = 0)
    & (wake = NO_LOAD | (ld[wake].state = LS_QUEUED & ld[wake].wait = WAIT_L1))
    & l1_ok(l1_answer)
    & (drain = DRAIN_NONE | drain_ok(drain, drain_thread))
    & (search_set % 2 = 0 | search_ready(0))
    & (search_set / 2 = 0 | search_ready(1))
  ==>
  var
    old_st       : array [store_t] of store_entry_t;
    old_mem      : array [word_t] of array [half_t] of value_t;
    old_ld       : array [load_t] of load_entry_t;
    selected     : array [load_t] of boolean;
    issued       : array [load_t] of boolean;
    new_mark     : array [load_t] of store_opt_t;
    new_flag     : array [load_t] of boolean;
    searching    : array [store_t] of boolean;
    precommit    : array [store_t] of boolean;
    freed        : array [store_t] of boolean;
    refused      : array [thread_t] of boolean;
    complete_end : array [store_t] of boolean;
    send_store   : store_opt_t;
    new_drain    : drain_req_t;
    commits      : 0..2;
    store_commits: 0..1;
    blocked      : boolean;
    first        : pos_opt_t;
    flush_thread : thread_t;
    oldest       : load_opt_t;
    s            : store_opt_t;
    l            : load_opt_t;
    u            : thread_t;
    v            : value_t;
    e            : value_t;
    in_dispatch  : dispatch_n_t;
  begin
    in_dispatch := dispatch_count(in_flush);
    old_st := st;
    old_ld := ld;
    old_mem := mem;
    for x : load_t do
      selected[x] := ld_ready(x);
      issued[x] := selected[x] | ld_issued_state(x);
      new_mark[x] := NO_STORE;
      new_flag[x] := false;
    endfor;
    for y : store_t do
      searching[y] := false;
      precommit[y] := false;
      freed[y] := false;
    endfor;
    for t : thread_t do
      refused[t] := false;
    endfor;
    if drain != DRAIN_NONE then
      send_store := drain_next(drain_thread);
    else
      send_store := NO_STORE;
    endif;

    -- search sources: resolution one cycle after the address write, and the
    -- pre-commit search of the oldest unsearched completed store
    for y : store_t do
      if st_valid(y) & st[y].resolve then
        searching[y] := true;
      endif;
    endfor;
    if search_set % 2 = 1 then
      precommit[search_next(0)] := true;
      searching[search_next(0)] := true;
    endif;
    if search_set / 2 = 1 then
      precommit[search_next(1)] := true;
      searching[search_next(1)] := true;
    endif;

    -- LQ searches
    for y : store_t do
      if searching[y] then
        for x : load_t do
          if st_older_ld(y, x) & ld_word[x] = st_word[y] then
            assert ld[x].state != LS_COMMITTED
              "load committed before an older store was searched";
            if issued[x] then
              if selected[x] | ld_mark_window(x) then
                -- c0 to the deciding compare: recheck mark, youngest kept
                new_mark[x] := youngest_tag(new_mark[x], y);
              elsif ld[x].fwd = NO_STORE then
                new_flag[x] := true;
              elsif st_older_st(ld[x].fwd, y) then
                new_flag[x] := true;
              endif;
            endif;
          endif;
        endfor;
      endif;
    endfor;

    -- drain response
    if drain_c2.valid then
      s := drain_c2.store;
      u := st_thread[s];
      if drain_c2.stale then
        assert !drain_c2.ack "stale drain copy acked";
      else
        assert st_valid(s) & st[s].sent "drain response for a store not in flight";
        if drain_c2.ack then
          assert forall o : store_t do
                   st_older_st(o, s) -> st[o].state = SS_FREED
                 end "drain acked out of order";
          freed[s] := true;
        else
          refused[u] := true;
          st[s].sent := false;
          for y : store_t do
            if st_older_st(s, y) & st_valid(y) then
              st[y].sent := false;
            endif;
          endfor;
          if drain_c1.valid then
            if st_thread[drain_c1.store] = u then
              drain_c1.stale := true;
            endif;
          endif;
        endif;
      endif;
    endif;

    -- drain request; an ack writes the L1 at acceptance
    undefine new_drain;
    new_drain.valid := false;
    if send_store != NO_STORE then
      s := send_store;
      u := drain_thread;
      new_drain.valid := true;
      new_drain.store := s;
      new_drain.ack := drain = DRAIN_ACK;
      new_drain.stale := refused[u];
      if !refused[u] then
        st[s].sent := true;
      endif;
      if armed[u] = s then
        armed[u] := NO_STORE;
      endif;
      if drain = DRAIN_REFUSE & armed[u] = NO_STORE then
        armed[u] := s;
      endif;
      if drain = DRAIN_ACK then
        assert !st[s].written "store written twice";
        st[s].written := true;
        writes := writes + 1;
        rank[s] := writes;
        for h : half_t do
          if covers(s, h) then
            mem[st_word[s]][h] := s;
          endif;
        endfor;
      endif;

      -- coherence search of the other thread's loads, at acceptance
      for x : load_t do
        if ld_thread(x) != u & issued[x] & ld_word[x] = st_word[s] then
          if exists o : load_t do
               ld_older_ld(o, x) & !ld_bound(o)
               & (!ld[o].addr | ld_word[o] = ld_word[x])
             end then
            new_flag[x] := true;
          endif;
        endif;
      endfor;
    endif;

    -- load pipes, stage by stage from the start-of-cycle state
    for x : load_t do
      switch old_ld[x].state
        case LS_QUEUED:
          if selected[x] then
            -- c0
            ld[x].state := LS_C1;
            ld[x].mark := new_mark[x];
            undefine ld[x].fwd;
            undefine ld[x].value;
          endif;

        case LS_C1:
          -- L1 request reads the line, filter read
          for h : half_t do
            ld[x].value[h] := old_mem[ld_word[x]][h];
          endfor;
          ld[x].filt_hit := filt[ld_thread(x)][bucket(ld_word[x])] > 0;
          ld[x].filt_one := filt[ld_thread(x)][bucket(ld_word[x])] = 1;
          ld[x].mark := youngest_tag(ld[x].mark, new_mark[x]);
          ld[x].state := LS_C2;

        case LS_C2:
          -- one SQ entry read through the FP, one compare
          if walks(x) then
            -- no outcome yet, the marks wait for the FP1 compare
            ld[x].mark := youngest_tag(ld[x].mark, new_mark[x]);
            ld[x].state := LS_FP1;
          else
            decide(x, ld[x].fp, ld[x].mark, new_mark[x], false, false,
                   new_flag[x]);
          endif;

        case LS_FP1:
          -- FP1 read through the same port, one compare, and the L1 response
          decide(x, ld[x].fp1, ld[x].mark, new_mark[x], true,
                 has_bit(l1_answer, x), new_flag[x]);

        case LS_C3:
          -- L1 response, bind
          if ld[x].fwd = NO_STORE & has_bit(l1_answer, x) then
            ld[x].state := LS_QUEUED;
            ld[x].wait := WAIT_L1;
            undefine ld[x].fwd;
            undefine ld[x].value;
          else
            ld[x].state := LS_C4;
          endif;

        case LS_C3_AGAIN:
          ld[x].state := LS_C4;

        case LS_C4:
          -- bound, never issued again without a flush
          ld[x].state := LS_DONE;
          undefine ld[x].fp;
          undefine ld[x].fp1;

        else
      endswitch;
      if new_flag[x] then
        assert old_ld[x].state != LS_IDLE & old_ld[x].state != LS_COMMITTED
          "flag on a load not in flight";
        ld[x].flag := true;
      endif;
    endfor;

    -- searches done: pre-commit searches count in the filter
    for y : store_t do
      if searching[y] then
        st[y].resolve := false;
      endif;
      if precommit[y] then
        st[y].searched := true;
        filt[st_thread[y]][bucket(st_word[y])]
          := filt[st_thread[y]][bucket(st_word[y])] + 1;
      endif;
    endfor;

    -- operands
    l := operand_load(in_operand);
    if l != NO_LOAD then
      ld[l].addr := true;
    endif;
    s := operand_store_addr(in_operand);
    if s != NO_STORE then
      st[s].addr := true;
      st[s].resolve := true;
    endif;
    s := operand_store_data(in_operand);
    if s != NO_STORE then
      st[s].data := true;
    endif;

    -- LSM column clear, a pulse in the cycle the store completes
    for y : store_t do
      complete_end[y] := st_complete(y);
      if complete_end[y]
         & !(old_st[y].state = SS_QUEUED & old_st[y].addr & old_st[y].data) then
        for x : load_t do
          if ld[x].state = LS_QUEUED | ld_issued_state(x) then
            ld[x].row[y] := false;
          endif;
        endfor;
      endif;
    endfor;

    -- dispatch stages
    for x : load_t do
      switch old_ld[x].state
        case LS_D0:
          ld[x].state := LS_D1;
        case LS_D1:
          -- FP: youngest predicted store still in the SQ, FP1 the next older
          ld[x].fp := NO_STORE;
          ld[x].fp1 := NO_STORE;
          for y : store_t do
            if ld[x].vector[y] & st_valid(y) then
              if ld[x].fp = NO_STORE then
                ld[x].fp := y;
              elsif st_older_st(ld[x].fp, y) then
                ld[x].fp1 := ld[x].fp;
                ld[x].fp := y;
              elsif ld[x].fp1 = NO_STORE then
                ld[x].fp1 := y;
              elsif st_older_st(ld[x].fp1, y) then
                ld[x].fp1 := y;
              endif;
            endif;
          endfor;
          ld[x].state := LS_D2;
        case LS_D2:
          -- row write; a column clear in the same cycle wins
          for y : store_t do
            ld[x].row[y] := ld[x].vector[y] & st_valid(y) & !complete_end[y]
                            & !freed[y];
          endfor;
          -- No walk when FP1 has left the SQ. FP1 is also dropped when the
          -- FP store is at the load's word, because such a load never
          -- compares it, to keep idle state out of the model.
          if ld[x].fp1 != NO_STORE then
            if !st_valid(ld[x].fp1) | freed[ld[x].fp1]
               | st_word[ld[x].fp] = ld_word[x] then
              ld[x].fp1 := NO_STORE;
            endif;
          endif;
          undefine ld[x].vector;
          ld[x].state := LS_QUEUED;
        else
      endswitch;
    endfor;
    for y : store_t do
      switch old_st[y].state
        case SS_D0: st[y].state := SS_D1;
        case SS_D1: st[y].state := SS_QUEUED;
        else
      endswitch;
    endfor;

    -- reports to the ROB, after the pre-commit search and its marks
    for y : store_t do
      if st_valid(y) & old_st[y].searched & !st[y].reported then
        if forall x : load_t do
             old_ld[x].state = LS_IDLE | old_ld[x].state = LS_COMMITTED
             | old_ld[x].mark = NO_STORE | !at_least(old_ld[x].mark, y)
           end then
          st[y].reported := true;
        endif;
      endif;
    endfor;

    -- commit: in order, two per cycle, one store, none at or past a
    -- pending ordering-flush request or the flush of this cycle
    commits := 0;
    store_commits := 0;
    for t := 0 to THREADS - 1 do
      blocked := false;
      for p : pos_t do
        if !blocked & op_thread(p) = t & commits < 2 then
          s := store_at(p);
          l := load_at(p);
          if in_flush != NO_POS & op_thread(in_flush) = t & p >= in_flush then
            blocked := true;
          elsif s != NO_STORE then
            if old_st[s].state = SS_FREED then
              -- already drained
            elsif old_st[s].state = SS_QUEUED & old_st[s].committed then
              -- already committed
            elsif old_st[s].state = SS_QUEUED & old_st[s].reported
                  & store_commits = 0 then
              st[s].committed := true;
              commits := commits + 1;
              store_commits := 1;
            else
              blocked := true;
            endif;
          elsif old_ld[l].state = LS_COMMITTED then
            -- already committed
          elsif old_ld[l].state = LS_DONE
                & !(request != NO_LOAD & ld_thread(request) = t
                    & ld_pos[request] <= p) then
            assert !old_ld[l].flag "load committed with a violation flagged";
            for h : half_t do
              if THREADS = 1 then
                assert old_ld[l].value[h] = expected(l, h)
                  "load returned a value other than its youngest older store";
              else
                -- own store, or a later write of the other thread
                v := old_ld[l].value[h];
                e := expected(l, h);
                if v = INIT_VALUE then
                  assert e = INIT_VALUE
                    "load returned memory older than its own store";
                elsif st_thread[v] = ld_thread(l) then
                  assert v = e
                    "load returned a value other than its youngest older store";
                else
                  assert rank[v] > 0 & (e = INIT_VALUE | (rank[e] > 0 & rank[e] < rank[v]))
                    "load returned a write older than its own store";
                endif;
                -- same-address loads in order, unless an own store lies
                -- between them
                for o : load_t do
                  if ld_older_ld(o, l) & ld_word[o] = ld_word[l]
                     & !(exists y : store_t do
                           st_thread[y] = ld_thread(l) & st_word[y] = ld_word[l]
                           & covers(y, h) & ld_pos[o] < st_pos[y]
                           & st_pos[y] < ld_pos[l]
                         end) then
                    assert value_rank(v) >= value_rank(done_value[o][h])
                      "same-address loads returned values out of order";
                  endif;
                endfor;
              endif;
            endfor;
            if THREADS = 2 then
              for h : half_t do
                done_value[l][h] := old_ld[l].value[h];
              endfor;
            endif;
            clear_load(l);
            ld[l].state := LS_COMMITTED;
            commits := commits + 1;
          else
            blocked := true;
          endif;
        endif;
      endfor;
    endfor;

    -- drain ack frees the entry and wakes loads waiting on it
    for y : store_t do
      if freed[y] then
        assert st[y].searched "drained store was never searched";
        filt[st_thread[y]][bucket(st_word[y])]
          := filt[st_thread[y]][bucket(st_word[y])] - 1;
        clear_store(y);
        st[y].state := SS_FREED;
        for x : load_t do
          if ld[x].state = LS_QUEUED & ld[x].wait = WAIT_STORE
             & ld[x].wait_on = y then
            ld[x].wait := WAIT_NONE;
            undefine ld[x].wait_on;
          endif;
        endfor;
      endif;
    endfor;

    -- miss or replay over
    if wake != NO_LOAD then
      ld[wake].wait := WAIT_NONE;
    endif;

    -- ordering-flush request, registered from the flags
    oldest := NO_LOAD;
    for x : load_t do
      if old_ld[x].state != LS_IDLE & old_ld[x].state != LS_COMMITTED then
        if old_ld[x].flag then
          if oldest = NO_LOAD then
            oldest := x;
          elsif ld_older_ld(x, oldest) then
            oldest := x;
          endif;
        endif;
      endif;
    endfor;
    -- A new request pushes a training, and the thread's dispatch stays held
    -- until the trainer has written both table copies.
    if train_wait > 0 then
      train_wait := train_wait - 1;
    endif;
    if oldest != NO_LOAD & oldest != request then
      train_wait := TRAIN_CYCLES;
    endif;
    request := oldest;

    -- new dispatch group
    first := dispatch_first();
    if in_dispatch > 0 then
      for p : pos_t do
        if p >= first & p < first + in_dispatch then
          s := store_at(p);
          l := load_at(p);
          if s != NO_STORE then
            undefine st[s];
            st[s].state := SS_D0;
            st[s].addr := false;
            st[s].data := false;
            st[s].resolve := false;
            st[s].searched := false;
            st[s].reported := false;
            st[s].committed := false;
            st[s].sent := false;
            st[s].written := false;
          else
            undefine ld[l];
            ld[l].state := LS_D0;
            for y : store_t do
              ld[l].vector[y] := has_bit(in_vector, y);
            endfor;
            ld[l].addr := false;
            ld[l].wait := WAIT_NONE;
            ld[l].mark := NO_STORE;
            ld[l].flag := false;
          endif;
        endif;
      endfor;
    endif;

    -- flush by tag: the op and everything younger of its thread
    dispatch_hold := false;
    if in_flush != NO_POS then
      flush_thread := op_thread(in_flush);
      for y : store_t do
        if st_thread[y] = flush_thread & st_pos[y] >= in_flush
           & st_valid(y) then
          assert !st[y].committed "committed store flushed";
          if st[y].searched then
            filt[st_thread[y]][bucket(st_word[y])]
              := filt[st_thread[y]][bucket(st_word[y])] - 1;
          endif;
          clear_store(y);
        endif;
      endfor;
      for x : load_t do
        if ld_thread(x) = flush_thread & ld_pos[x] >= in_flush
           & ld_in_flight(x) then
          clear_load(x);
        endif;
      endfor;
      if request != NO_LOAD then
        if ld[request].state = LS_IDLE then
          request := NO_LOAD;
        endif;
      endif;
      dispatch_hold := true;
    endif;

    -- pipes advance
    drain_c2 := drain_c1;
    drain_c1 := new_drain;

    latched := false;
    undefine in_vector;
    undefine in_operand;
    undefine in_flush;
  end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "filter counts the searched stores in the SQ"
  filter_consistent();

invariant "nothing left behind when every op is done"
  all_done()
  -> (request = NO_LOAD
      & (forall t : thread_t do
           armed[t] = NO_STORE
           & forall b : bucket_t do filt[t][b] = 0 end
         end));

liveness "every op commits and every store drains"
  all_done();

cover "load forwarded"
  exists x : load_t do
    (ld[x].state = LS_C4 | ld[x].state = LS_DONE) & ld[x].fwd != NO_STORE
  end;

cover "load waits on the filter"
  exists x : load_t do
    ld[x].state = LS_QUEUED & ld[x].wait = WAIT_STORE & ld[x].fp = NO_STORE
  end;

cover "load waits on a partial overlap"
  THREADS = 2 | exists x : load_t do
    ld[x].state = LS_QUEUED & ld[x].wait = WAIT_STORE & ld[x].fp != NO_STORE
    & st_valid(ld[x].fp) & st_low[ld[x].fp]
  end;

cover "recheck mark in c2"
  exists x : load_t do ld[x].state = LS_C2 & ld[x].mark != NO_STORE end;

cover "load compares its FP1 store"
  THREADS = 2 | exists x : load_t do ld[x].state = LS_FP1 end;

cover "load forwarded from FP1"
  THREADS = 2 | exists x : load_t do ld[x].state = LS_C3_AGAIN end;

cover "forward from FP1 with the mark of its own search"
  THREADS = 2 | exists x : load_t do
    ld[x].state = LS_FP1 & ld[x].mark != NO_STORE & ld[x].mark = ld[x].fp1
    & fwd_match(x, ld[x].fp1) = MATCH_FULL
  end;

cover "forward from FP1 with the mark of a younger store"
  !WALK_PROGRAMS | exists x : load_t do
    ld[x].state = LS_FP1 & ld[x].mark != NO_STORE
    & fwd_match(x, ld[x].fp1) = MATCH_FULL & !at_least(ld[x].fp1, ld[x].mark)
  end;

cover "FP1 store partly overlaps"
  !WALK_PROGRAMS | exists x : load_t do
    ld[x].state = LS_FP1 & fwd_match(x, ld[x].fp1) = MATCH_PARTIAL
  end;

cover "dispatch held for a training"
  train_wait > 0 & dispatch_first() != NO_POS;

cover "ordering-flush request"
  request != NO_LOAD;

cover "stale drain copy"
  THREADS = 2 | (drain_c2.valid & drain_c2.stale);

cover "everything done"
  all_done();
