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
R4    An SC drain is accepted, the reservation    Data          The SC is sent only while the         ``lrsc_counter``: the other thread's
      is cleared before the ack, and the SC       corruption    reservation is valid and succeeds     drain and invalidations placed in each
      reports failure although memory changed.                  exactly when acked. Later clears do   cycle from the SC's acceptance to its
                                                                not affect it.                        ack, outcome and final counter checked.
                                                                                                      Passes in the simulator, stops on the
                                                                                                      reservation checker in Verilator (a
                                                                                                      known issue).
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
R8    A commit hold after each store commit       Throughput    Pre-commit search in program order    No throughput test yet. The
      halves a load-store loop.                                 up to four stores ahead, with the     ``replay_rmw_loop`` kernel runs the
                                                                searched-store filter.                loop but prints no rate.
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

A later review of a change to the plan found the case below, among others
that this record does not list yet. Its fix is in the plan and in the
interface specification (Section 7.3).

====  ==========================================  ============  ====================================  ==========================================
Row   Failing case                                Severity      Fix                                   Covering test or run
====  ==========================================  ============  ====================================  ==========================================
W5    An AMO at the ROB head whose locked load    Data          The ROB never flushes a started AMO   ``amo_flush``: flushes of the thread in
      has issued is flushed by an interrupt. The  corruption,   or SC except for its own trap,        each cycle around the locked load and
      flush frees its SQ entry and filter count,  thread        raised before any L1 access. Only     the unlocking drain, and around an SC's
      then its unlocking drain's ack frees the    isolation     the drain response releases the SQ    drain, while the other thread takes the
      entry again, now another store's, and a                   entry and filter count of an AMO or   freed entries; no entry given while
      later load passes the filter with a stale                 SC.                                   held, and the end probe fills each
      line.                                                                                           thread's share.
====  ==========================================  ============  ====================================  ==========================================
