-- =============================================================================
-- l1_messages.m
-- LSU, L1 data cache and second-core message protocol
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Switches
-- -----------------------------------------------------------------------------

-- An SC drain is marked on the port and a refused SC does not arm the
-- refuse-until-resent state. Set to false to see the thread's later stores
-- retried forever after an SC that was refused and then failed.
const
  SC_EXEMPT      : true;

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------

const
  MSHR_COUNT     : 2;
  STORE_SLOTS    : 3;
  NO_SLOT        : STORE_SLOTS;
  SC_THREAD      : 0;
  SC_SLOT        : 1;

type
  thread_t       : 0..1;
  mshr_t         : 0..MSHR_COUNT-1;
  slot_t         : 0..STORE_SLOTS-1;
  slot_opt_t     : 0..STORE_SLOTS;

  pick_t         : enum { PICK_NONE, PICK_T0, PICK_T1 };
  load_answer_t  : enum { LOAD_HIT, LOAD_MISS, LOAD_REPLAY };
  drain_answer_t : enum { DRAIN_ACK, DRAIN_MISS, DRAIN_RETRY };

  load_state_t   : enum { LD_READY, LD_PIPE, LD_FILL, LD_DONE };
  store_state_t  : enum { ST_HOLD, ST_READY, ST_SENT, ST_FILL, ST_DONE,
                          ST_FAILED };

  load_entry_t   : record
                     state    : load_state_t;
                     mshr     : mshr_t;
                   end;

  store_entry_t  : record
                     state    : store_state_t;
                     mshr     : mshr_t;
                   end;

  -- L1 load request, response two cycles after acceptance
  load_req_t     : record
                     valid    : boolean;
                     thread   : thread_t;
                     present  : boolean;
                   end;

  -- drain request, answer fixed at acceptance
  drain_req_t    : record
                     valid    : boolean;
                     thread   : thread_t;
                     slot     : slot_t;
                     sc       : boolean;
                     answer   : drain_answer_t;
                     stale    : boolean;
                   end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------

var
  -- LSU: thread 0 runs a store, LR, SC and a store; thread 1 runs a load
  -- and three stores
  ld             : array [thread_t] of load_entry_t;
  sq             : array [thread_t] of array [slot_t] of store_entry_t;
  resv           : boolean;

  -- request pipes
  load_c1        : load_req_t;
  load_c2        : load_req_t;
  drain_c1       : drain_req_t;
  drain_c2       : drain_req_t;

  -- L1, one line holding the reserved granule
  present        : boolean;
  mshr_valid     : boolean;
  mshr           : mshr_t;
  armed          : array [thread_t] of boolean;
  armed_slot     : array [thread_t] of slot_t;

  -- no write by anyone else since the LR read the granule
  lr_clean       : boolean;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

function pick_thread(p : pick_t) : thread_t;
begin
  if p = PICK_T0 then
    return 0;
  endif;
  return 1;
end;

function is_sc(t : thread_t; s : slot_t) : boolean;
begin
  return t = SC_THREAD & s = SC_SLOT;
end;

-- oldest store not yet sent, if it may be sent
function next_send(t : thread_t) : slot_opt_t;
begin
  for s : slot_t do
    switch sq[t][s].state
      case ST_READY:
        return s;
      case ST_HOLD, ST_FILL:
        return NO_SLOT;
    endswitch;
  endfor;
  return NO_SLOT;
end;

function sc_fails_now() : boolean;
begin
  return next_send(SC_THREAD) = SC_SLOT & !resv;
end;

function can_drain(t : thread_t) : boolean;
begin
  return next_send(t) != NO_SLOT & !(t = SC_THREAD & sc_fails_now());
end;

function older_finished(t : thread_t; s : slot_t) : boolean;
begin
  return forall o : slot_t do
           o < s -> (sq[t][o].state = ST_DONE | sq[t][o].state = ST_FAILED)
         end;
end;

function all_done() : boolean;
begin
  return (forall t : thread_t do ld[t].state = LD_DONE end)
       & (forall t : thread_t do
            forall s : slot_t do
              sq[t][s].state = ST_DONE | sq[t][s].state = ST_FAILED
            end
          end);
end;

-- -----------------------------------------------------------------------------
-- Reset
-- -----------------------------------------------------------------------------

ruleset start_present : boolean do
  startstate "reset"
  begin
    for t : thread_t do
      ld[t].state := LD_READY;
      undefine ld[t].mshr;
      for s : slot_t do
        sq[t][s].state := (t = SC_THREAD & s >= SC_SLOT ? ST_HOLD : ST_READY);
        undefine sq[t][s].mshr;
      endfor;
      armed[t] := false;
      undefine armed_slot[t];
    endfor;
    resv := false;
    undefine load_c1;
    load_c1.valid := false;
    undefine load_c2;
    load_c2.valid := false;
    undefine drain_c1;
    drain_c1.valid := false;
    undefine drain_c2;
    drain_c2.valid := false;
    present := start_present;
    mshr_valid := false;
    undefine mshr;
    lr_clean := false;
  end;
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------

-- Parameters are the free choices of one cycle: which thread uses the load
-- port and the drain port, the L1 answers, a fill, an invalidation and the
-- MSHR taken by a new miss. A choice that does not apply is held at its
-- first value so that each cycle is enumerated once.
ruleset load_pick   : pick_t;
        drain_pick  : pick_t;
        load_answer : load_answer_t;
        drain_answer: drain_answer_t;
        fill        : boolean;
        inval       : boolean;
        alloc       : mshr_t
do
  rule "cycle"
    -- load port
    (load_pick = PICK_NONE
     | ld[pick_thread(load_pick)].state = LD_READY)
    -- drain port
    & (drain_pick = PICK_NONE | can_drain(pick_thread(drain_pick)))
    -- load answer, for the request accepted two cycles ago
    & (!load_c2.valid -> load_answer = LOAD_HIT)
    & (load_c2.valid & load_c2.present -> load_answer != LOAD_MISS)
    & (load_c2.valid & !load_c2.present
       -> (load_answer != LOAD_HIT & (load_answer = LOAD_MISS -> mshr_valid)))
    -- drain answer, for the drain accepted now
    & (drain_pick = PICK_NONE -> drain_answer = DRAIN_ACK)
    & (drain_pick != PICK_NONE
       & armed[pick_thread(drain_pick)]
       & armed_slot[pick_thread(drain_pick)]
         != next_send(pick_thread(drain_pick))
       -> drain_answer = DRAIN_RETRY)
    & (drain_pick != PICK_NONE & (!present | inval)
       -> drain_answer != DRAIN_ACK)
    & (drain_pick != PICK_NONE & present & !inval
       -> drain_answer != DRAIN_MISS)
    -- fill and invalidation
    & (fill -> mshr_valid)
    & (inval -> present)
    -- MSHR allocation
    & (alloc != 0
       -> (!mshr_valid
           & ((load_pick != PICK_NONE & !present)
              | drain_answer = DRAIN_MISS)))
  ==>
  var
    resv_set     : boolean;
    resv_clear   : boolean;
    sc_release   : boolean;
    refused      : array [thread_t] of boolean;
    new_load     : load_req_t;
    new_drain    : drain_req_t;
    t            : thread_t;
    s            : slot_t;
    m            : mshr_t;
    need_alloc   : boolean;
    send_slot    : slot_opt_t;
    sc_fail      : boolean;
  begin
    -- decisions taken on the state at the start of the cycle
    if drain_pick != PICK_NONE then
      send_slot := next_send(pick_thread(drain_pick));
    else
      send_slot := NO_SLOT;
    endif;
    sc_fail := sc_fails_now();

    resv_set := false;
    resv_clear := false;
    sc_release := false;
    need_alloc := false;
    for u : thread_t do
      refused[u] := false;
    endfor;
    undefine new_load;
    new_load.valid := false;
    undefine new_drain;
    new_drain.valid := false;

    -- fill wakes waiting loads and stores
    if fill then
      for u : thread_t do
        if ld[u].state = LD_FILL & ld[u].mshr = mshr then
          ld[u].state := LD_READY;
          undefine ld[u].mshr;
        endif;
        for v : slot_t do
          if sq[u][v].state = ST_FILL & sq[u][v].mshr = mshr then
            sq[u][v].state := ST_READY;
            undefine sq[u][v].mshr;
          endif;
        endfor;
      endfor;
    endif;

    -- load response
    if load_c2.valid then
      t := load_c2.thread;
      assert ld[t].state = LD_PIPE "load response without a load in flight";
      switch load_answer
        case LOAD_HIT:
          ld[t].state := LD_DONE;
        case LOAD_REPLAY:
          ld[t].state := LD_READY;
        case LOAD_MISS:
          assert mshr_valid "miss names an MSHR whose fill was signalled";
          if fill then
            ld[t].state := LD_READY;
          else
            ld[t].state := LD_FILL;
            ld[t].mshr := mshr;
          endif;
      endswitch;
    endif;

    -- drain response
    if drain_c2.valid then
      t := drain_c2.thread;
      s := drain_c2.slot;
      if drain_c2.stale then
        assert drain_c2.answer != DRAIN_ACK "stale drain copy acked";
      else
        assert sq[t][s].state = ST_SENT "drain response for a store not in flight";
        if drain_c2.answer = DRAIN_ACK then
          assert older_finished(t, s) "drain acked out of order";
          sq[t][s].state := ST_DONE;
          if is_sc(t, s) then
            resv_clear := true;
            sc_release := true;
          endif;
        else
          -- rewind: every later drain of the thread in flight is stale
          refused[t] := true;
          if drain_c1.valid & drain_c1.thread = t then
            drain_c1.stale := true;
          endif;
          for v : slot_t do
            if v > s & sq[t][v].state = ST_SENT then
              sq[t][v].state := ST_READY;
            endif;
          endfor;
          if drain_c2.answer = DRAIN_MISS & mshr_valid & !fill then
            sq[t][s].state := ST_FILL;
            sq[t][s].mshr := mshr;
          else
            sq[t][s].state := ST_READY;
          endif;
          -- refused SC checks its reservation again
          if is_sc(t, s) & !resv then
            sq[t][s].state := ST_FAILED;
            undefine sq[t][s].mshr;
            resv_clear := true;
            sc_release := true;
          endif;
        endif;
      endif;
    endif;

    -- SC at the drain head without a reservation fails
    if sc_fail then
      sq[SC_THREAD][SC_SLOT].state := ST_FAILED;
      resv_clear := true;
      sc_release := true;
    endif;

    -- load request
    if load_pick != PICK_NONE then
      t := pick_thread(load_pick);
      ld[t].state := LD_PIPE;
      new_load.valid := true;
      new_load.thread := t;
      new_load.present := present;
      if !present & !mshr_valid then
        need_alloc := true;
      endif;
      if t = SC_THREAD then
        -- LR reads the granule before this cycle's invalidation and drain
        resv_set := true;
        lr_clean := true;
      endif;
    endif;

    -- invalidation
    if inval then
      resv_clear := true;
      lr_clean := false;
    endif;

    -- drain request
    if drain_pick != PICK_NONE then
      t := pick_thread(drain_pick);
      s := send_slot;
      new_drain.valid := true;
      new_drain.thread := t;
      new_drain.slot := s;
      new_drain.sc := is_sc(t, s);
      new_drain.answer := drain_answer;
      new_drain.stale := refused[t];
      if !refused[t] then
        sq[t][s].state := ST_SENT;
      endif;

      -- L1 side
      if armed[t] & armed_slot[t] = s then
        armed[t] := false;
        undefine armed_slot[t];
      endif;
      if !armed[t] & drain_answer != DRAIN_ACK & !(new_drain.sc & SC_EXEMPT) then
        armed[t] := true;
        armed_slot[t] := s;
      endif;
      if drain_answer = DRAIN_MISS & !mshr_valid then
        need_alloc := true;
      endif;
      if drain_answer = DRAIN_ACK then
        if new_drain.sc then
          assert lr_clean "SC wrote after another write to its granule";
        else
          if t != SC_THREAD then
            lr_clean := false;
          endif;
        endif;
      endif;
      if t != SC_THREAD then
        resv_clear := true;
      endif;
    endif;

    -- SC finished, younger store commits
    if sc_release then
      assert sq[SC_THREAD][SC_SLOT + 1].state = ST_HOLD
        "store committed before the SC";
      sq[SC_THREAD][SC_SLOT + 1].state := ST_READY;
    endif;

    -- SC executes at the head once the LR is done and older stores drained
    if sq[SC_THREAD][SC_SLOT].state = ST_HOLD & ld[SC_THREAD].state = LD_DONE
       & older_finished(SC_THREAD, SC_SLOT) then
      sq[SC_THREAD][SC_SLOT].state := ST_READY;
    endif;

    -- reservation, clear beats set
    resv := (resv | resv_set) & !resv_clear;

    -- L1 line and MSHR
    assert (alloc != 0 -> need_alloc) "unused MSHR choice";
    if fill then
      present := true;
      mshr_valid := false;
      undefine mshr;
    endif;
    if inval then
      present := false;
    endif;
    if need_alloc then
      mshr_valid := true;
      mshr := alloc;
    endif;

    -- pipes advance
    load_c2 := load_c1;
    load_c1 := new_load;
    drain_c2 := drain_c1;
    drain_c1 := new_drain;
  end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "MSHR pending only for an absent line"
  mshr_valid -> !present;

invariant "reservation implies no foreign write since the LR"
  resv & ld[SC_THREAD].state = LD_DONE -> lr_clean;

liveness "every load and store finishes"
  all_done();

cover "SC succeeds"
  sq[SC_THREAD][SC_SLOT].state = ST_DONE;

cover "SC fails"
  sq[SC_THREAD][SC_SLOT].state = ST_FAILED;

cover "SC refused, then fails"
  drain_c2.valid & drain_c2.sc & drain_c2.answer != DRAIN_ACK & !resv;

cover "stale drain copy in flight"
  drain_c2.valid & drain_c2.stale;

cover "load miss answered while its MSHR is pending"
  load_c2.valid & !load_c2.present & mshr_valid;

cover "everything finished"
  all_done();
