===================================
Nasturtium-LSU Design Review Record
===================================

1. Scope
========

The architecture plan was reviewed before design work, apart from its
writing and with only the requirements and the plan at hand. Each review
worked concrete cases through the plan, recomputed its budgets and reported
the faults it could show with a failing case. A second review of the plan added the
atomics and reservation cases of Section 3, and the reviews of five later
changes to the plan the cases of Sections 4 to 6, 8 and 9. Sections 6, 8 and
9 also list the faults of test runs that led to their change. Each fix is in the plan and in
the design, and each row names the test or run that covers it. A row whose
test does not exist yet, or whose fix is open, says so.

2. First review
===============

The following table holds the findings of the first review.

====  ==========================================  ============  ====================================  ==========================================
Row   Failing case                                Severity      Fix                                   Covering test or run
====  ==========================================  ============  ====================================  ==========================================
R1    A store with data before its address        Target miss   A search that hits a load in c0 to    ``warm_data_first`` (a warm load whose
      completes when its address is written. The                c2 leaves a recheck mark with the     store has its data 1 to 8 cycles before
      waiting load issues at once, and the                      store tag, resolved at c2 against     its address forwards with no ordering
      resolution search sees it issued before                   the forwarding outcome.               flush), ``data_before_addr``,
      its forwarding tag is saved (c2), so it is                                                      ``search_after_select`` and the
      flushed although it forwards correctly.                                                         ``replay_late_data`` kernel.
R2    Thread B holds a late-address load and a    Data          Drain writes of one thread enter the  ``two_thread_same_word`` (the other
      younger load of the same address, the       corruption    coherence search for the other        thread's drain in each cycle after the
      younger reads 0. Thread A's store of 1                    thread's loads, beside L1             younger load's request, ``CNT_COH_REPLAY``
      drains without an invalidation, then the                  invalidations.                        at least the re-executions needed),
      older load reads 1.                                                                             ``coherence_other_drain`` and
                                                                                                      ``rand_coherence``, under the reference
                                                                                                      model's coherence-order check.
R3    The older of two same-address loads is      Data          A load is issued from c0 and bound    ``inval_older_replay`` (older load
      counted as performed when selected, an      corruption    at c3. The older side of the          answered replay or miss, invalidation with
      invalidation then spares the younger, and                 coherence rule and FENCE release use  a write of the other core from four cycles
      the older replays and reads the new value.                bound.                                before to five after its request) and
                                                                                                      ``rand_coherence``. FENCE is not built, so
                                                                                                      the FENCE R,R litmus test does not exist
                                                                                                      yet.
R4    An SC drain is accepted, the reservation    Data          The SC is sent only while the         ``lrsc_counter``: the other thread's
      is cleared before the ack, and the SC       corruption    reservation is valid and succeeds     drain and invalidations placed in each
      reports failure although memory changed.                  exactly when acked. Later clears do   cycle from the SC's acceptance to its
                                                                not affect it.                        ack, outcome and final counter checked.
                                                                                                      Passes in the simulator, stops on the
                                                                                                      reservation checker in Verilator (a
                                                                                                      known issue).
R5    After an epoch bump, training of the other  Thread        Training an entry whose valid flop    ``train_after_epoch`` (a pair of load PCs
      thread reads the stale SRAM word and        isolation     is clear or whose thread tag differs  of the two threads at one index, found
      merges its bits.                                          starts from a zero vector.            through ``CNT_TRAIN_DROP``; after the
                                                                                                      other thread's training and a clear,
                                                                                                      thread 1 waits only for its own store) and
                                                                                                      the unit test ``tb_nas_pred``.
R6    Store data of a flushed op arrives after    Data between  Operand and data ports carry thread   ``flush_operands``.
      its SQ entry was given to the other         threads       and ROB tag, and a transfer that
      thread, and is forwarded to that thread.                  does not match the entry is dropped.
R7    The planned dispatch stage (SRAM read,      Timing        The FP distance is computed in D1     No run yet. Planned: ``make synth``
      rotation, picks, write) is about 2.8 ns                   and registered, D2 rotates and        timing report.
      against 2.35 ns.                                          writes the row.
R8    A commit hold after each store commit       Throughput    Pre-commit search in program order    ``ld_st_loop`` (committed memory ops
      halves a load-store loop.                                 up to four stores ahead, with the     per cycle of the loop, one and two
                                                                searched-store filter.                threads) and ``fairness_store_miss``.
R9    A partial flush in one cycle is about 20    Timing        The flush is registered and entries   Flush tests; no synthesis run yet.
      gate levels before the port's input delay.                are reclaimed in the next cycle.
R10   LQ search comparators and one-hot FP        Area          None. The one-hot FP is required and  No run yet. Planned: ``make synth``
      storage are large.                                        the searches are what correctness     area by unit.
                                                                needs.
====  ==========================================  ============  ====================================  ==========================================

3. Second review
================

The second review covered the atomics and the reservation. Its cases hold for
the plan, and the rules that fix them are stated in the interface
specification (Section 7) for the atomics work.

====  ==========================================  ============  ====================================  ==========================================
Row   Failing case                                Severity      Fix                                   Covering test or run
====  ==========================================  ============  ====================================  ==========================================
S1    An SC refused by the L1 and then failed     Hang          SC drains are marked on the port and  ``lrsc_counter``: SC answered with a
      leaves the L1 refusing every later drain                  exempt from the refuse-until-resent   retry and cleared before the resend,
      of its thread, which then hangs.                          rule. A failed SC releases its        and with a miss in the cycle of an
                                                                filter count.                         invalidation; the thread's later store
                                                                                                      drains. Passes in the simulator, a
                                                                                                      known issue in Verilator.
S2    Loads younger than LR.aq bind before it,    Ordering      Younger loads stay not-ready until    ``atomic_order``: every L1 request of
      so a lock does not protect its data.                      an older LR with aq is bound and an   the younger loads after an LR with aq
                                                                older SC with aq has finished.        that misses and after an SC with aq.
S3    An AMO or SC flushed after its write is     Data          The ROB promises not to flush an      ``amo_flush``: the ROB model keeps the
      applied twice after re-execution.           corruption    AMO or SC at its head until it        promise under flushes in each cycle
                                                                commits, except for its own trap.     around the AMO and SC, and each AMO
                                                                                                      adds exactly one.
S4    A reservation misses the other thread's     Data          The reservation is set at the LR's    ``lrsc_counter``: the other thread's
      store during the drain response window.     corruption    L1 request and cleared when the       drain accepted from three cycles before
                                                                other thread's drain is accepted.     to three after the LR's request, and
                                                                A clear beats a set.                  after the SC's acceptance. Passes in
                                                                                                      the simulator, a known issue in
                                                                                                      Verilator.
S5    A load forwards from an SC that later       Data          No load forwards from an SC. A load   ``sc_forward``: LR, SC and a load of one
      fails, returning a value never written.     corruption    that reads one through its FP waits   word, the SC failing after a write of
                                                                until the SC has drained or failed.   the second core; the load waits for
                                                                                                      the SC once trained.
====  ==========================================  ============  ====================================  ==========================================

4. Change review
================

The plan was changed for the dispatch room, the forwarding walk, the search
window and the training order, and the change was reviewed in the same way.
The following table holds the findings.

====  ==========================================  ============  ====================================  ==========================================
Row   Failing case                                Severity      Fix                                   Covering test or run
====  ==========================================  ============  ====================================  ==========================================
W1    Thread A holds its 16-entry LQ minimum and  Data          Room is worked out for both threads   ``pool_corner`` (each thread reaches
      thread B holds 47 entries. One entry is     corruption    together. Pool entries offered in     its minimum with the other at its
      free and both room flops read one, so both  or deadlock   one cycle never exceed the free pool  maximum, one and two ops a cycle, then
      threads dispatch a load in one cycle for                  entries, and fewer than four are      contests for the last pool entries
      the one entry.                                            split between the threads with the    with flushes and commits on both), the
                                                                odd entry alternating.                room check of the dispatch model in
                                                                                                      every test, and the entry sweep at the
                                                                                                      end of every test.
W2    The FP store is at another word and the     Target miss   D2 forms a second one-hot candidate   ``fp1_forward`` (write-back five cycles
      load walks by issuing again. It forwards    (6 cycles)    (FP1). A load with FP1 takes two      after select, no select in the next cycle,
      at t+7 at best, past the six-cycle bound,                 compare slots, compares FP1 in the    one comparison per pipe and cycle, hits at
      and timing it from the issue that binds                   cycle after FP and forwards from it   four), ``fp1_partial`` and the latency
      would hide the miss.                                      five cycles after select.             check of every run.
                                                                Load-to-use counts from the first
                                                                select.
W3    The FP1 store completes as the load is      Target miss   Marks are judged at the compare that  ``fp1_search_window`` (FP1's address, and
      selected with FP at another word. Its       (97 %)        decides, so a forward from FP1        its report, in each cycle around the
      search leaves a recheck mark, the FP                      covers the mark of FP1's own search.  select), ``walk_clear_flush`` and the
      compare misses and the mark becomes a                                                           aliasing kernels.
      flag, so the load is flushed although FP1
      forwards, in every iteration.
W4    The ordering-flush request is raised only   Data          The request is raised as soon as the  ``violations_both_threads`` (both threads
      after the training write. The other         corruption    load is flagged. The flushed          in adjacent cycles with commit pressure)
      thread's training holds the trainer, the                  thread's dispatch room stays at none  and the dropped training at the other
      store is reported and the ROB commits it                  until its training write is done or   thread's index in ``train_after_epoch``.
      with the flagged load. With the index held                dropped.
      by the other thread no write happens and
      no request is raised.
W5    An AMO at the ROB head whose locked load    Data          The ROB never flushes a started AMO   ``amo_flush``: flushes of the thread in
      has issued is flushed by an interrupt. The  corruption,   or SC except for its own trap,        each cycle around the locked load and
      flush frees its SQ entry and filter count,  thread        raised before any L1 access. Only     the unlocking drain, and around an SC's
      then its unlocking drain's ack frees the    isolation     the drain response releases the SQ    drain, while the other thread takes the
      entry again, now another store's, and a                   entry and filter count of an AMO or   freed entries; no entry given while
      later load passes the filter with a stale                 SC.                                   held, and the end probe fills each
      line.                                                                                           thread's share.
W6    The search window advances on commit, so a  Throughput    The window covers the loop from a     ``store_stream`` (completed and
      window as deep as the search-to-report                    store's search through its report     committed stores per cycle of each
      latency (8 stores) lets one thread                        and commit back to the window (about  thread, fails below 0.9).
      complete only about 8 stores in 10 cycles.                12 stores).
====  ==========================================  ============  ====================================  ==========================================

5. Second change review
=======================

The plan was changed again to choose the second compared store of a walk by
address, from a store index table, and to widen the filter exemption. The
change was reviewed in the same way. H2 was already met by the design and is
kept as a test. The following table holds the findings.

====  ==========================================  ============  ====================================  ==========================================
Row   Failing case                                Severity      Fix                                   Covering test or run
====  ==========================================  ============  ====================================  ==========================================
H1    List reversal: the load forwards in full    Target miss   The exemption applies to the store    ``walk_address_hint`` (the reversal case),
      from the table's candidate, a store of the  (97 %, 6      that decided the forward, and also    ``replay_list_walk``, and the bound
      previous pass, but that store is counted    cycles)       when that store is a way of the       checker's ``a_outside_older`` in every
      in the filter together with the current                   load's bucket and the other way does  test. The table unit test fails its flush
      pass's store to the word, which is younger                not lie between it and the load. A    and random scenarios without the floor.
      than the load and searched before it                      per-thread floor keeps a store older
      issues. The only-one-counted exemption                    than an evicted one out of an
      fails, and the load waits for the drain                   emptied way, so the table invariant
      instead of forwarding.                                    holds after flushes.
H2    A stale way names an entry that now holds   Data          No compare forwards from an SC or     ``walk_address_hint`` (an SC whose
      an SC of the same thread with its address   corruption    AMO, whichever store it reads, and    reservation is lost and an AMO in a reused
      and data. A younger load forwards the SC's                the second compare requires the       entry), the ``reuse`` scenario of
      data, the SC then fails, and the load                     entry to hold the way's stored tag.   ``tb_nas_sq_sit`` and ``a_hint_way`` of
      commits a value memory never held.                                                              the load pipe checker.
H3    Two 4-byte stores of the previous pass to   Target miss   Each way keeps the store's byte       ``walk_address_hint`` (two sub-word stores
      one 8-byte word: the younger way, bytes 4   (97 %)        mask, and the candidate is the        with loads of each half),
      to 7, replaces a correct FP1 for a load of                younger qualifying way whose mask     ``replay_partial_overlap``, and the mask
      bytes 0 to 3 in every instance.                           shares a byte with the load's. No     check of ``tb_nas_sq_sit``.
                                                                address bits are kept.
H4    Ways kept as bare indices are aged by       Target miss   Each way keeps its store's tag, the   ``tb_nas_sq_sit`` (``reuse``, ``flush``,
      whatever store holds the entry now, so a    (97 %)        ways are ordered by the stored tags,  ``wrap``, ``drain`` and ``random``),
      drained and reused entry pushes out the                   the drain ack releases a way, and a   ``replay_list_walk``.
      right store.                                              flush releases the ways whose tags
                                                                its tail rollback passes.
H5    An update that reads the SQ entries to age  Timing        The address write is registered, and  ``make synth`` with the paths
      the ways needs about 24 gate levels in the                the next cycle reads only the         ``sit_update``, ``sit_read`` and
      address-write cycle, past 2.5 ns.                         bucket's two ways, orders the store   ``sit_choice``, and the ``b2b`` scenario
                                                                by the stored tags and writes the     of ``tb_nas_sq_sit``.
                                                                bucket back, so no bypass is needed.
                                                                The store is in the table before the
                                                                filter counts it.
====  ==========================================  ============  ====================================  ==========================================

6. Third change review
======================

The plan was changed a third time. The store index table keeps four ways per
bucket, each with a partial word tag, the filter exemption is judged by the
tag and bytes of every way between the forwarding store and the load, and
training from a filter wait became a hint that never holds dispatch. Test
runs showed the faults of the following table, which led to the change.

====  ==========================================  ============  ====================================  ==========================================
Row   Failing case                                Severity      Fix                                   Covering test or run
====  ==========================================  ============  ====================================  ==========================================
F1    A frame word is written by four stores of   Target miss   Four ways per bucket in age order,    ``frame_word_four_stores`` (every warm
      one pass (a word, a half and two bytes)     (97 %)        each with the store's byte mask and   load of the four fields forwards, with no
      and read back one by one. A bucket of two                 a partial word tag.                   drain wait and no ordering flush) and
      ways keeps only the two youngest, so a                                                          ``replay_spill_fill``. A simulator run of
      load of bytes that only an older store                                                          seed 1 on the two-way table fails, with
      wrote finds its store in no way. The load                                                       the loads of the two oldest fields waiting
      is not exempt, trains nothing and keeps                                                         for the drain.
      waiting for the filter (the load at
      ``0x800000d4`` of ``replay_spill_fill``).
F2    Training from a filter wait takes a way of  Throughput    Only a way with the load's partial    ``fairness_store_miss`` (the stream's solo
      any word in the load's bucket, so it                      tag raises a training, and the        rate), ``hint_fairness`` and
      trains distances to unrelated stores, and                 training became a wait hint that      ``train_from_filter_wait``.
      each training holds dispatch. The stream                  never holds dispatch (T4).
      of ``fairness_store_miss`` fell from 1.132
      to 0.976 committed loads per cycle alone
      (``make test``).
====  ==========================================  ============  ====================================  ==========================================

The change was reviewed in the same way. The following table holds the
findings.

====  ==========================================  ============  ====================================  ==========================================
Row   Failing case                                Severity      Fix                                   Covering test or run
====  ==========================================  ============  ====================================  ==========================================
T1    LR; F ``sd`` to x; SC ``sc.d`` to x; L      Data          An SC without ``aq`` holds no load    ``exempt_sc_between`` (L issued in each
      ``ld`` of x. If the SC were resolved,       corruption    and is searched and counted in the    cycle around the SC, the reservation held
      searched and undrained while L forwards                   filter before it executes, while F    and lost, and an AMO),
      from F, L would be exempt (F a way with no                is still in the SQ, so the plan's     ``exempt_sc_search_select`` (the SC
      way between) and would commit F's value                   reasoning from the order of           granted its search in the select cycle of
      although the SC succeeds.                                 execution does not cover it. A run    a walking L that forwards from F by the
                                                                of ``exempt_sc_between`` on the       count of one) and the bound checker's
                                                                design without a fix showed L         assertion that no exempt load has an SC or
                                                                committing F's value. The way         AMO of its thread between its forwarding
                                                                exemption is now not used while the   store and itself that writes one of its
                                                                load's thread has an SC or AMO in     bytes and was searched or performed by the
                                                                the SQ.                               load's select
                                                                                                      (``a_exempt_no_atomic_between``).
T2    S1 to word A is a way of its bucket. An     Data          The floor applies only to a store     The ``floor`` scenario of
      eviction in another bucket raises the       corruption    that would become the oldest valid    ``tb_nas_sq_sit`` (a floor raised in
      thread's floor above S2, a store to A                     way of its bucket. A store younger    another bucket, then a late store between
      younger than S1 that resolves late. A                     than some valid way enters in age     two ways) and the table invariant
      floor applied to every store refuses S2,                  order.                                ``a_outside_older`` in every test.
      which is then outside the ways and younger
      than S1, and a load that forwards from S1
      is wrongly exempt.
T3    A way is judged empty by the distance of    Data          A way is cleared by its store's       The ``retag`` scenario of
      its tag from the drain point. Tags of 7     corruption    drain ack, found by SQ index in the   ``tb_nas_sq_sit`` (a way drained, then
      bits repeat after 128 stores, so a drained                bucket of the store's address, and    more than 128 stores of the thread to
      way that was never rewritten looks live                   by a flush that removes its store.    other buckets before the same SQ entry and
      again and matches a new store at the same                 Emptiness is never inferred from tag  tag return).
      SQ index and tag.                                         distance. The floor is dropped once
                                                                the drain passes it, which is
                                                                checked in every cycle.
T4    Thread A's load waits for the filter in     Fairness      Training from a filter wait is a      ``hint_fairness`` (B's committed-load rate
      every instance behind a store of another    (85 %) and    hint. It is not raised when the way   with A running, against its solo rate) and
      word with the same bucket and partial tag.  starvation    is the load's FP or FP1 store, one    ``fairness_store_miss``.
      Each training from the wait held dispatch                 is pending per thread, and it is
      of both threads and queued ahead of thread                written only in a cycle in which no
      B's violation training, taking B's                        dispatch slot reads the predictor
      dispatch cycles.                                          and never ahead of a violation's
                                                                training. It never holds dispatch or
                                                                changes room.
T5    The partial-tag matches of the load pipe    Requirement   None in the design. The table is a    The comparison-count checks of
      could be taken for load-to-store address    (one          set-associative cache of store        ``make test`` (``ldp_sq_cmp_event`` and
      comparisons beyond the one allowed per      comparison)   indices outside the SQ. Its tag       ``CNT_SQ_CMP0`` and ``CNT_SQ_CMP1`` in
      pipe per cycle.                                           matches choose a candidate or rule a  every test) and the README's comparison
                                                                way out and never decide a forward,   row.
                                                                and the one SQ address comparison
                                                                per pipe per cycle stands. The
                                                                specification and the README give
                                                                the tag matches per load (up to
                                                                four) apart from the SQ comparison
                                                                count.
====  ==========================================  ============  ====================================  ==========================================

7. Change review: L1 data cache
===============================

The plan of the L1 data cache was reviewed before its RTL was written, with
only the requirements, the cache plan and the LSU's L1 interface at hand.
The review found the faults of the following table. Each fix is in the
cache's interface specification and in the design, and the protocol models
(see the cache's protocol model document) check each rule.

====  ==========================================  ============  ====================================  ==========================================
Row   Failing case                                Severity      Fix                                   Covering test or run
====  ==========================================  ============  ====================================  ==========================================
C1    A probe toN of line X takes the pipe while  Data          A locked load of the line in its      ``c1_probe_lock`` (a probe of the AMO's
      a locked load of X is in its second         corruption    second or third cycle counts as       line in each cycle around the locked
      cycle. The load sets the lock and hits,                   holding the lock when the probe asks  load) and the pipeline model.
      the probe then invalidates X, and the                     for the pipe. A locked load that
      unlocking write finds the line gone.                      meets a state write to its line in
                                                                those cycles replays.
C2    Victim V, held in S, is chosen for a miss   Data          The victim is leaving from the        ``c2_victim_store`` (a store and a
      to Y. A store to V then allocates an        corruption    allocation to its eviction. A         locked load to a chosen victim) and the
      upgrade that keeps V's way, the eviction                  drain, SC or locked load that finds   pipeline model.
      invalidates V, and both fills write the                   a leaving line is retried or
      way, so Y is lost with no Release.                        replayed.
C3    A tag row holds four ways and the macro     Data          A tag write reads the row from the    ``c3_tag_merge`` (two outstanding fills
      has no write mask. Two fills to one set     corruption    drain and probe copy in the cycle     to one tag row, completed in both
      write rows built from stale reads, so one                 before, merges the tag and writes     orders) and the pipeline model.
      overwrites the other's tag.                               the row to all three copies. Tag
                                                                writes go one at a time.
C4    Drains A and B to different rows of one     Data          Hits enter a four-entry write queue   ``c4_bank_rows`` (stores to page-aligned
      bank are accepted back to back, and A's     corruption    that merges stores to one row and     arrays in turn, values and throughput
      write and B's read need the one bank port   or budget     does its read-modify-write when the   checked) and ``drain_rate``.
      in the same cycle.                                        bank is free. Drain ready is low
                                                                with fewer than two entries free.
                                                                The one-drain-a-cycle target
                                                                excludes stores alternating between
                                                                two rows of one bank.
C5    A retry given inside a refusal window       Hang          Only a refusal outside a window, or   ``c5_window`` (writeback buffer full
      opens a new window, so each resend lands                  of the resend itself, opens a         with two drains in flight, then freed)
      in the previous retry's window and the                    window.                               and the pipeline model.
      thread never drains again.
C6    Two cores doing AMOs on one line take it    Hang          After the fill of an MSHR that a      ``c6_amo_pingpong`` (two cores in AMO
      from each other between each fill and the   (livelock)    store, SC or locked load allocated,   contention on one line, with a progress
      retried access.                                           probes of the line wait 32 cycles.    bound) and the message model.
====  ==========================================  ============  ====================================  ==========================================

8. Fourth change review
=======================

The plan was changed to exempt from the filter wait a load whose table
bucket holds no older store of its partial tag and bytes, while the floor of
its thread is clear and the thread has no SC or AMO in the SQ (case 5 of the
filter exemptions). The fairness run of the first row led to the change. The
change was then reviewed with only the requirements and the plan at hand,
and the review found the faults of the other rows.

====  ==========================================  ============  ====================================  ==========================================
Row   Failing case                                Severity      Fix                                   Covering test or run
====  ==========================================  ============  ====================================  ==========================================
B1    Thread B runs two doubleword loads, a word  Target miss   A load whose bucket holds no older    ``fairness_store_alias`` (each thread as
      load and a store over four arrays 4 KiB     (47 % of      way of its partial tag and bytes is   B, fails below 85 %), ``filter_other_word``
      apart while A fills its SQ share with       solo, target  exempt while the floor is clear and   (the load writes back four cycles after
      stores to missing lines. B's store words    85 %)         the thread has no SC or AMO in the    its select).
      share filter buckets with its loads of                    SQ. The floor is read and registered
      nearby iterations, and held to 12 SQ                      with the ways in c1.
      entries every store of B is searched
      before those loads issue, so each load
      waits for the drain of every searched
      store and commit, drain and re-execution
      run in series.
B2    A walking load is not exempt by the bucket  Hang          The bucket rule is decided at the FP  ``tb_nas_ldpipe``, which draws the floor
      rule at its FP compare, because the                       compare. At the FP1 compare only a    and the atomic bit in every cycle and
      atomic bit drops in the next cycle, and is                forward lifts a filter wait           models the rule. Its check that a bound
      exempt at its FP1 compare. It reports a                   (``c2_forward_exempt``).              load writes back fired on the version
      bound outcome, but the write into c4                                                            that lifted the wait at FP1.
      followed the FP compare, so it never
      writes back and its thread stops.
B3    The safety argument held that a load which  None (the     The microarchitecture covers the      ``a_bucket_exempt_no_counted_store`` of
      forwards fails the bucket rule. A load can  outcome is    case. No store between the            the bucket checker, in every test.
      forward in full from a store whose address  correct)      forwarding store and the load is
      was written too late to be a way at its                   counted, each such store flags the
      c1 read, and it passes the rule.                          load by its own search, and older
                                                                stores are hidden by the forwarded
                                                                bytes.
B4    The interface gave the table's contents     Ambiguity     Section 5.2 states the cycle at       ``filter_other_word`` (a dropped store
      only as stores that "may be left out", so                 which case 5 is judged, until when a  drains, then a load of another word of
      a test at the ports could not tell when                   dropped or left-out store counts,     the bucket must not wait),
      case 5 must apply.                                        and how a flushed one counts.         ``filter_dropped_store``.
====  ==========================================  ============  ====================================  ==========================================

The review also worked the following cases through the plan and found no
fault: the floor set against the count's increment and dropped against the
drain ack, a drain acked in the load's request cycle, flushes, stores refused
by the floor or a full bucket, two words of one partial tag, trapped stores,
SC, AMO and LR, the other thread, reset and a predictor clear.

9. Fifth change review
======================

The plan was changed in two ways. The partial tag of the store index table
became a 16-bit XOR fold of the word address from bit 5 up, and the floor of
each thread became a floor per table bucket and one word floor per thread,
which takes the dropped stores of one word (bucket and partial tag). The
fairness runs of the first two rows led to the change. It was then reviewed
twice with only the requirements, the plan and the specification at hand.
Both reviews modelled the table and its floors cycle by cycle with random
updates, drains and flushes, and found the rows below.

====  ==========================================  ============  ====================================  ==========================================
Row   Failing case                                Severity      Fix                                   Covering test or run
====  ==========================================  ============  ====================================  ==========================================
C1    Thread B runs ``ld; ld; lw; ld; ld; sd;     Target miss   A store dropped by the table goes to  ``fairness_store_total`` (each thread as
      sd`` while A fills its SQ share, the last   (55 % of      the word floor of its thread when     B, fails below 85 %), the ``word`` and
      store to one word in every iteration. The   solo, target  that floor is free or holds the       ``floors`` scenarios of
      word puts five or more undrained stores     85 %)         same bucket and partial tag, and to   ``tb_nas_sq_sit``.
      into one table bucket, so a store is                      its bucket's floor otherwise. A
      dropped in every iteration and the                        load reads the floor of its bucket
      thread's floor never clears. No load of                   and, when it holds the load's word,
      B is then exempt by case 5.                               the word floor.
C2    Thread B runs ``ld; ld; lw; sd; sd`` with   Target miss   The partial tag is a 16-bit fold of   ``fairness_store_pair`` (each thread as
      the stores at ``0x80183000 + 8j`` and       (67 % of      the word address. Words of one        B, fails below 85 %), ``hint_fairness``
      ``0x80190000 + 8j``. The load of            solo, target  aligned 16 MiB region that share a    (its stores share bucket and tag with the
      ``0x80180000 + 8j`` shares table bucket     85 %)         table bucket never share a tag.       load under the fold).
      and 6-bit tag with the store to
      ``0x80190000 + 8(j^2)``, whose way keeps
      case 5 off although it writes another
      word.
C3    The update evicts store E of word X in      Data          The floors are written at the same    ``a_outside_floor`` of the table checker
      cycle U. A floor written one cycle later    corruption    clock edge as the bucket, from the    (every resolved store outside the ways is
      than the bucket lets a load of X in c1 in   (if built)    registered update.                    covered by a floor) in every test, and
      cycle U+1 see neither a way nor a floor                                                         ``a_update_after_write``.
      for E, so it is exempt and reads the L1.
C4    A store older than every way of its bucket  Data          The entry check compares the word     The ``floors`` scenario of
      enters a free way when the word floor       corruption    floor by bucket alone.                ``tb_nas_sq_sit``, ``a_outside_older`` in
      holds its bucket with another partial tag   (if built)                                          every test.
      and a younger dropped store. That store
      is then outside the ways and younger than
      a way, which breaks the rule on which
      case 4 rests. A model that checked bucket
      and tag failed in 18 of 100 seeds.
C5    The specification still named one floor     Ambiguity     Section 5.2 of the interface states   ``fairness_store_total``,
      per thread, so a reference model would                    both floors, which store each takes,  ``filter_dropped_store``.
      expect a wait that the design no longer                   and from when until when a dropped
      makes.                                                    store counts.
C6    Two words stored over and over in           Performance   None. One word floor per thread       Listed in the README's known issues.
      different buckets: the second keeps its                   keeps the cost low. Loads of the
      bucket's floor set, so loads of that                      second bucket (about one in 32)
      bucket that meet a filter count wait.                     still wait.
C7    Words 16 MiB plus 256 bytes apart, such as  Performance   None. Such words are compared and     Listed in the README's known issues.
      ``0x80000000`` and ``0x81000100``, share                  read from the L1, or wait for the
      bucket and partial tag.                                   filter. A value is never wrong.
====  ==========================================  ============  ====================================  ==========================================

The reviews also worked the following cases through the plan and found no
fault: a floor set and passed in one cycle, tag wraps of the floors, a
flushed store held by a floor, both load pipes, a walking load, SC, AMO and
trapped stores, and the 16 MiB property of the tag, which a script checked
over all 2^21 - 1 differences of the low 21 word-address bits.

10. Sixth change review
=======================

The dispatch room was changed so that a thread whose entries drain slowly
cannot keep the shared pool from the other thread. A first plan served the
thread holding fewer entries first from a short pool. Two reviews and the
first runs against it found rows P2 to P4, and it was dropped. The plan
taken keeps the split of a short pool and adds a contention cap: while a
thread contends for a queue and holds fewer than half of it, a thread
holding half or more is offered no pool entry. Two further reviews modelled
the cap cycle by cycle. All reviews saw only the requirements and the plan,
and their figures come from their own simplified models of the room rule.

====  ==========================================  ============  ====================================  ==========================================
Row   Failing case                                Severity      Fix                                   Covering test or run
====  ==========================================  ============  ====================================  ==========================================
P1    Thread A stores to missing lines and holds  Target miss   A thread that contends for a queue    ``fairness_pair_late2``,
      36 SQ entries. Thread B runs ``ld; ld;      (84.7 % of    and holds fewer than half of it       ``fairness_pair_late4`` and
      lw; sd; sd`` with its operands 2 cycles     solo, target  caps the other thread at half: a      ``fairness_pair_drawn`` (each thread as
      after the dispatch response. Every entry    85 %)         thread holding half or more is        B, fail below 85 %), the room rule check
      that the turn gives A stays for a whole                   offered no pool entry of that queue.  of the dispatch model in every test.
      fill, so B is held to its 12 entries.
P2    First plan: a ready but idle thread at its  Corner case   Dropped. Contention lapses 128        ``pool_corner`` (each thread reaches its
      minimum is always served first, so the      lost          cycles after the thread's last        minimum with the other at its maximum
      other thread stops two entries short of                   counted take.                         after the lapse), the lapse rounds of
      its maximum.                                                                                    ``tb_nas_alloc``.
P3    First plan: B is flushed, blocked or two    Target miss   Dropped. Under the cap a thread that  ``a_room_cap`` of the room proof and
      below its minimum, so it lacks nothing.     (80 % with a  holds half or more takes nothing      checker, the room rule check.
      A takes the free pool at once and keeps     flush every   while the other contends, whatever
      it until its fills.                         200 cycles)   the other lacks.
P4    First plan: with equal counts the whole     Starvation    Dropped. The kept split offers one    Rounds with equal holdings of
      short pool goes to one thread, and the      until a       entry to each thread at equal         ``pool_corner``.
      turn moves in cycles with no free entry.    drain         counts.
      Dispatch out of phase leaves both threads
      without an entry.
P5    Window of 16 cycles: a pause of B of 17     Target miss   The window is 128 cycles.             Boundary rounds of ``tb_nas_alloc``
      cycles or more ends its contention, and A   (83.0 % with                                        (capped 128 cycles after the last
      takes the pool back up to 36.               20 cycles                                           counted take, offered room at 129), the
                                                  every 500)                                          room proof against windows of 127 and
                                                                                                      129.
P6    A thread far below its minimum takes an     Performance   Only a take after which the thread    Rounds of ``tb_nas_alloc`` with takes
      entry every 16 cycles and caps the other    (-32 % for    holds its minimum less one or more    below that level, the room proof
      at half, although it never needs the pool.  the capped    counts.                               against a copy without the condition.
                                                  thread)
P7    A reload of 16 beside the cycle's own take  Ambiguity     Section 4.1 states the cycles of      As P5.
      makes a 17-cycle window.                                  contention exactly. The countdown is
                                                                reloaded with the window less one.
P8    The specification offered the pool to a     Ambiguity     Section 4.1: such a thread is         The room rule check in every test.
      contending thread whose ready is low, and                 offered nothing and still holds the
      left open whether that thread still holds                 other thread back.
      the other back.
P9    The cycle in which a flushed op returns     Ambiguity     Section 4.1: the cycle after the      The room rule check, which models
      its entry, and so the holdings that the                   flush.                                holdings from that definition.
      cap compares, were not stated.
P10   A thread near its minimum takes and         Performance   None. The capped thread keeps half    Listed in the README's known issues.
      returns one entry every 100 cycles. It      (-31 % for    of the queue, and a credit counter
      never uses the pool but holds the other     the capped    that would shorten contention for
      thread at half.                             thread)       such a thread was not taken in this
                                                                change.
P11   B pauses for 116 to 127 cycles. Its         Performance   None. As P10.                         Listed in the README's known issues.
      contention ends before its new takes        (92.6 % with
      reach its minimum less one, and A retakes   120 cycles
      the pool.                                   every 1,000)
P12   B pauses for longer than the window, again  Target miss   None. A longer window holds the       Listed in the README's known issues.
      within about 600 cycles. A takes the pool   for that      other thread at half for longer
      in every pause and gives it back only at    traffic       after a thread really stops.
      its fill rate.                              (84.2 % with
                                                  150 cycles
                                                  every 600)
====  ==========================================  ============  ====================================  ==========================================

The reviews also worked the following cases through the plan and found no
fault: an entry offered that is not free, a thread taking the other's unused
minimum or passing its maximum (exhaustive checks of the rule's states and
millions of random cycles with flushes, resets and two takes in one cycle),
both threads near half, where a thread can end one entry above half, the
flush cycle, reset in mid-traffic, the commit order of each thread, and
timing, since every new term is a compare of the count flops prepared per
pair of takes. They put the motivating case at 99 % of solo, with B at 15
to 20 SQ entries within about 200 to 330 cycles of its start.
