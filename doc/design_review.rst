===================================
Nasturtium-LSU Design Review Record
===================================

1. Scope
========

The architecture plan was reviewed before design work by reviewers who took
no part in it and who had only the requirements and the plan. They worked
concrete cases through the plan, recomputed its budgets and reported faults
they could show with a failing case. A second review of the plan added the
atomics and reservation cases of Section 3. Each fix is in the plan and in
the design, and each row names the test or run that covers it. A row whose
test does not exist yet says so.

2. First review
===============

The following table holds the findings of the first review.

====  ==========================================  ============  ====================================  ==========================================
Row   Failing case                                Severity      Fix                                   Covering test or run
====  ==========================================  ============  ====================================  ==========================================
R1    A store with data before its address        Target miss   A search that hits a load in c0 to    ``data_before_addr``,
      completes when its address is written. The                c2 leaves a recheck mark with the     ``search_after_select``, and the
      waiting load issues at once, and the                      store tag, resolved at c2 against     ``replay_late_data`` kernel (below the
      resolution search sees it issued before                   the forwarding outcome.               97 % target, a known issue).
      its forwarding tag is saved (c2), so it is
      flushed although it forwards correctly.
R2    Thread B holds a late-address load and a    Data          Drain writes of one thread enter the  ``coherence_other_drain``,
      younger load of the same address, the       corruption    coherence search for the other        ``rand_coherence``.
      younger reads 0. Thread A's store of 1                    thread's loads, beside L1
      drains without an invalidation, then the                  invalidations.
      older load reads 1.
R3    The older of two same-address loads is      Data          A load is issued from c0 and bound    ``rand_coherence`` (random). No
      counted as performed when selected, an      corruption    at c3. The older side of the          directed invalidation test with the
      invalidation then spares the younger, and                 coherence rule and FENCE release use  older load replayed yet, and FENCE is
      the older replays and reads the new value.                bound.                                not built.
R4    An SC drain is accepted, the reservation    Data          The SC is sent only while the         No test yet (atomics not built).
      is cleared before the ack, and the SC       corruption    reservation is valid and succeeds
      reports failure although memory changed.                  exactly when acked. Later clears do
                                                                not affect it.
R5    After an epoch bump, training of the other  Thread        Training an entry whose valid flop    Unit test ``tb_nas_pred`` (training
      thread reads the stale SRAM word and        isolation     is clear or whose thread tag differs  after a bump starts from zero, other
      merges its bits.                                          starts from a zero vector.            thread's entry not overwritten). No
                                                                                                      top-level test yet.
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
specification (Section 9) for the atomics work.

====  ==========================================  ============  ====================================  ==========================================
Row   Failing case                                Severity      Fix                                   Covering test or run
====  ==========================================  ============  ====================================  ==========================================
S1    An SC refused by the L1 and then failed     Hang          SC drains are marked on the port and  Not built yet. Test plan: SC refused in
      leaves the L1 refusing every later drain                  exempt from the refuse-until-resent   the cycle of an invalidation, later
      of its thread, which then hangs.                          rule. A failed SC releases its        stores of the thread must drain.
                                                                filter count.
S2    Loads younger than LR.aq bind before it,    Ordering      Younger loads stay not-ready until    Not built yet. Test plan: LR.aq lock
      so a lock does not protect its data.                      an older LR with aq is bound and an   handoff with the second core.
                                                                older SC with aq has finished.
S3    An AMO or SC flushed after its write is     Data          The ROB promises not to flush an      Not built yet. Test plan: the ROB model
      applied twice after re-execution.           corruption    AMO or SC at its head until it        asserts the promise, and an AMO
                                                                commits, except for its own trap.     increment counts exactly.
S4    A reservation misses the other thread's     Data          The reservation is set at the LR's    Not built yet. Test plan: other-thread
      store during the drain response window.     corruption    L1 request and cleared when the       drain placed in each cycle around the
                                                                other thread's drain is accepted.     LR's request and the SC's acceptance.
                                                                A clear beats a set.
S5    A load forwards from an SC that later       Data          No load forwards from an SC. A load   Not built yet. Test plan: LR, SC, load
      fails, returning a value never written.     corruption    that reads one through its FP waits   of the same word with an intervening
                                                                until the SC has drained or failed.   write by the second core.
====  ==========================================  ============  ====================================  ==========================================

4. Change review
================

A change to the dispatch room, the forwarding walk, the search window and the
training order was reviewed in the same way. The following table holds its
findings.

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
W6    The search window advances on commit, so a  Throughput    The window covers the loop from a     ``store_stream`` (completed and
      window as deep as the search-to-report                    store's search through its report     committed stores per cycle of each
      latency (8 stores) lets one thread                        and commit back to the window (about  thread, fails below 0.9).
      complete only about 8 stores in 10 cycles.                12 stores).
====  ==========================================  ============  ====================================  ==========================================
