===============
Protocol Models
===============

.. sectnum::

Design
======

Two Murphi models check the protocols that the load-store unit shares with the
L1 data cache and the ordering rules of its load pipe before the RTL of those
parts is written. Both run at the smallest size at which requests collide, one
clock cycle per transition, and both are checked with rumur, whose generated C
is compiled with ``gcc -O2 -mcx16``. ``make model`` builds and runs them (the
rules are in ``model/model.mk`` and work alone with
``make -f model/model.mk model`` from the repository root). The target fails
when a model reports an error, when a run passes 300 s, or when the checker or
compiler is missing. Build products go to ``$(BUILD_DIR)/model``, where
``BUILD_DIR`` defaults to the ``BUILD`` folder of the top Makefile
(``build``). The checker's thread count is fixed when its C is generated and
is taken from ``MODEL_THREADS``, by default the number of cores that make may
use (``nproc``, which follows ``taskset``).

The files are listed below.

==============================  ================================================
File                            Contents
==============================  ================================================
``model/l1_messages.m``         Messages between the load-store unit, the L1
                                and a second core: loads, fills, drains,
                                invalidations, LR/SC reservation
``model/ordering_pipe.m``       Dispatch, scheduling matrix, load pipe c0 to
                                c4 with the forwarding walk, resolution and
                                pre-commit searches, searched-store filter,
                                drain, commit and flush, cycle by cycle
``model/model.mk``              Make rules for the runs of Sections 5 and 7
``model/run_model.sh``          Runs one checker binary with a time limit and
                                judges its log
``model/alternative_rules.py``  Writes a copy of a model with one rule
                                changed, for the runs of Section 5
==============================  ================================================

Every message that arrives in a state that does not expect it stops the check
with an ``assert`` naming the message. Deadlock is checked by a ``liveness``
property in each model: from every reachable state a state must be reachable in
which all operations have finished. Each model also carries ``cover``
statements for the cases it is meant to reach, and a cover that is never hit
fails the run, so a model that quietly stops exploring cannot pass.

L1 message model
================

Contents
--------

The model holds two threads, one L1 line that contains the reserved granule,
two MSHR ids, one load port and one drain port. Thread 0 runs a store, LR, SC
and a second store to the granule in program order. The SC executes once the LR
is done and the older store is acked. Thread 1 runs a load and three stores to
the same granule, so that up to two of its drains are in flight behind a third.
The second core appears only through invalidations, and each invalidation is
taken to be followed by a write of the second core. The line may start present
or absent.

The messages and the rules that the model enforces are listed below.

=====================  ==============  =========================================
Message                Timing          Rule in the model
=====================  ==============  =========================================
Load request           cycle t         One per cycle. An LR request sets the
                                       reservation.
Load response          t + 2           Hit only if the line was present at t.
                                       Miss names the MSHR pending for the line.
                                       Replay at any time.
Fill                   any cycle       Only for a pending MSHR. Wakes every
                                       load and store waiting on that id.
Drain request          cycle t         Carries thread, SQ index and SC bit.
                                       Answer fixed at t.
Drain response         t + 2           Ack, miss or retry (Section 4.1).
Invalidation           any cycle       Only for a present line. Clears the
                                       reservation.
=====================  ==============  =========================================

The L1 side chooses freely among the answers the rules allow. The load-store
unit side follows the rules of Section 4.1. Ghost state records whether anyone
other than thread 0 wrote the granule since the LR read it, and an SC ack with
such a write in between is an error.

The model checks the following properties.

=========================================  =====================================
Property                                   Form
=========================================  =====================================
Load response only for a load in flight    assert
Drain response only for a store in flight  assert (also catches a second ack)
Stale drain copy never acked               assert
Drains of a thread acked in order          assert
Miss names an MSHR not yet filled          assert
SC ack with no foreign write since the LR  assert
MSHR pending only for an absent line       invariant
Every load and store finishes              liveness
=========================================  =====================================

The switch ``SC_EXEMPT`` (default ``true``) selects the SC exemption of
Section 4.1. With ``SC_EXEMPT = false`` the model shows the deadlock of test
case T1. ``make model`` runs both settings and requires the second one to
report the violation.

What it leaves out
------------------

The second load port, AMOs with their line lock and deferred invalidations,
more than one line, an LR/SC sequence in thread 1, store data values and drain
backpressure are left out. A thread that does not send in a cycle stands for a
busy port, and the choice of thread on the drain port is free rather than
alternating, which allows every order that alternation allows. A replay makes
the load ready in the next cycle.

Ordering pipe model
===================

Contents
--------

The model holds four ops, two stores S0 and S1 and two loads L0 and L1, each
with its own queue entry, and two words A and B whose halves (low and high
4 bytes) stand for byte masks. Loads are 8 bytes wide. Stores write the whole
word or its low half. Each program fixes the order and operands of the ops,
and the model checks the six programs below together.

=======  ===============  ======================================================
Program  Order            Operands (word A unless noted)
=======  ===============  ======================================================
0        S0 L0 S1 L1      Full words
1        S0 S1 L0 L1      S1 writes the low half
2        S0 L0 S1 L1      S0 writes the low half
3        S0 S1 L0 L1      S1 to word B
4        S0 L0 L1 S1      Full words
5        S0 L0 S1 L1      L1 to word B
=======  ===============  ======================================================

With ``THREADS = 2`` thread 0 runs S0 L0 L1 or L0 S0 L1 and thread 1 runs S1,
dispatched first or last, which gives four programs. All ops go to word A.
``FILTER_ALIAS`` (default ``true``) puts A and B in one filter bucket.

With ``WALK_PROGRAMS = true`` the model holds three stores S0, S1 and S2 and
one load L0 of one thread instead, in the three programs below. The load's
vector can name any two of the stores, so each program has walks in which the
third store writes the load's word and lies between the two predicted stores
or after them.

=======  ===============  ======================================================
Program  Order            Operands (word A unless noted)
=======  ===============  ======================================================
0        S0 S1 S2 L0      S2 to word B
1        S0 S1 S2 L0      S1 to word B
2        S0 S1 S2 L0      S1 writes the low half, S2 to word B
=======  ===============  ======================================================

The pipeline follows the architecture cycle by cycle, as listed below.

=============  =================================================================
Stage          Model
=============  =================================================================
D0             Allocation. The predictor vector is a free choice over the
               load's older stores of its thread.
D1             FP is the youngest predicted store still in the SQ, FP1 the
               next older predicted store still in the SQ.
D2             Row written from the vector, masked by valid and not completed.
               A column clear in the same cycle wins. FP1 is cleared when its
               store has left the SQ.
Ready          Row empty, address written, no wait pending.
c0             Selected, counted as issued.
c1             L1 read of the word, filter count read.
c2             One SQ entry read through the FP, one compare. Forward when the
               store is valid, same thread, older, completed, same word and
               covering the load. Partial overlap waits for that store's ack.
               Recheck marks resolved. Filter wait decided. A load whose FP
               store writes none of its bytes walks instead (Section 3.2).
c3             L1 answer: hit, or miss or replay (the load waits until a wake
               the checker chooses). Bound on a hit or a forward.
c4             Writeback, four cycles after select.
=============  =================================================================

A store's address write is followed one cycle later by its resolution search.
The pre-commit search takes the oldest completed, unsearched store of the
thread in any cycle after completion, and may wait any number of cycles
(standing for the SEARCH_AHEAD limit). A store is reported to the ROB once it
has been searched and no load holds a recheck mark from it or a younger store.
Commit takes up to two ops a cycle with at most one store, in order, and stops
at the load named by a pending ordering-flush request. Committed stores drain
in order, pipelined, with the write at acceptance and the SQ entry freed at the
ack two cycles later. A refused drain (miss or retry) arms the L1's
refuse-until-resent state for its thread, and rule L5 marks the later drains in
flight as stale. The ROB takes an ordering-flush request at once and flushes
the load and every younger op of its thread. A new request starts a training,
which holds dispatch of the thread for four cycles from the cycle in which the
request is raised (``TRAIN_CYCLES``).

With two threads, a drain accepted from one thread enters the coherence search
of the other thread's loads in the acceptance cycle.

The model checks the following properties.

==================================================  ============================
Property                                            Form
==================================================  ============================
Committed load returns, for each half, its          assert at commit
youngest older same-thread store or memory
No load commits with a violation flagged            assert at commit
No load commits before an older store's search      assert
Forwarding only within a thread                     assert
Drains acked in order, each store written once      assert
Stale drain copy never acked                        assert
Filter count equals the searched, undrained stores  invariant
Nothing left behind when every op is done           invariant
Two threads: a value from the other thread is       assert at commit
coherence-later than the own youngest store, and
same-address loads read in coherence order
Every op commits and every store drains             liveness
==================================================  ============================

Forwarding walk
---------------

A load whose FP1 is set walks when its FP store is valid, of its thread,
completed and at another word. Its c2 then gives no outcome, and in the next
cycle the same compare is made with the FP1 store, together with the L1
answer of that cycle. The cycles of a walking load selected in cycle t are
listed below.

=====  =========================================================================
Cycle  Model
=====  =========================================================================
t      Select, counted as issued. A search leaves a recheck mark.
t+1    c1: L1 read of the word, filter count read.
t+2    FP compare, no outcome. Marks of this cycle and earlier are kept.
t+3    FP1 compare and L1 answer. A full match forwards, a partial match
       waits for the FP1 store's ack, otherwise the L1 answer decides as in
       c3. Marks, including one left by a search in this cycle, are resolved
       against the outcome, and the filter wait is decided.
t+4    Writeback of the L1 value, or a second c3 of a forward from FP1,
       which is bound from this cycle.
t+5    Writeback of a forward from FP1.
=====  =========================================================================

Covers require that a load compares its FP1 store, forwards from it, forwards
from it while holding the mark of FP1's own search (the case of the design
review's row W3), and, in the walk programs, forwards from it while holding
the mark of a younger store, and meets an FP1 store that writes only the low
half. A further cover requires a dispatch held for a training.

What it leaves out
------------------

The model leaves out the predictor table and the epoch clear (the vector is a
free choice at every dispatch, which includes every trained or cleared
content). Training appears only as the four-cycle dispatch hold that follows
each new ordering-flush request. A training that is dropped, which ends the
hold sooner, and one that waits behind the other thread's training are not
modelled, because every load of the model belongs to thread 0. The model also
leaves out AMOs, LR/SC, fences, traps, L1 invalidations and MSHR ids (the L1
message model covers them), and register access. Each load owns one pipe, so
the oldest-ready select and the thread round robin are not exercised, and
neither is the skip of the select after a walking load's select, which keeps
its pipe's c1 empty for the FP1 compare. One compare per pipe and cycle holds
by construction. Dispatch is as fast as allowed, with at most one load in a
group. At most one operand (load address, store address or store data) is
written per cycle. A flush takes effect at the end of the cycle it is taken,
with dispatch held for one cycle, instead of through the registered flush.
Drain miss and retry are one refusal followed by a resend at any later cycle.
Queue entries are fixed per op, so free lists, wrap bits and entry reuse are
not modelled.

Loads are 8 bytes wide, so a store that writes none of the load's bytes is
always at the other word. With ``FILTER_ALIAS`` a store to the other word
and one to other bytes of the load's word act the same in every rule of the
model (search overlap, filter bucket and compare), so the case is not
modelled apart. FP1 is cleared at D2 also when the FP store is at the load's
word, and FP and FP1 are undefined once the load is bound, because a load in
either state never compares them again. This removes idle state only.

The walk programs hold one load, so two loads never walk against three
stores, and the six programs walk with two stores only (programs 3 and 5).
The two-thread programs do not walk, because thread 0 has one store there.
``MISPREDICT_FLUSH`` runs with the six programs only.

The dispatch hold of a training is fixed at four cycles to keep the base run
within its limit. With a hold of any length from one cycle on, ended at a
cycle chosen by the checker, the base run reached 1,210,771 states and took
303 s on two cores, past the 300 s limit. That variant is not kept, and its
figures come from its checker binary run directly under ``taskset -c 0,1``,
not from a make target. With the fixed hold the base run has 1,114,958 states
(Section 7).

Flushes at any uncommitted op (branch mispredictions) are enabled by
``MISPREDICT_FLUSH``. They are off in ``make model`` because that run takes
longer than the 300 s limit, so only ordering flushes are checked there, and a
flush in the same cycle as a search is reached only through them. The run with
``MISPREDICT_FLUSH`` is the separate target ``model-ordering-pipe-mispredict``
(limit 900 s) and is reported in Section 7.

Decided rules
=============

The models needed the rules below beyond what the architecture states. Each is
written as it should appear in the interface specification.

L1 interface
------------

The L1 and drain-port rules are listed below.

====  ==========================================================================
Rule  Text
====  ==========================================================================
L1    Within one cycle the L1 orders a load read before an invalidation and
      an invalidation before a drain write. A load accepted in the cycle of an
      invalidation of its line may hit with the data from before it.
L2    The L1 fixes a drain's answer in its acceptance cycle. A drain that will
      be refused arms the refuse-until-resent state at acceptance, naming the
      thread and SQ index. While armed, every other drain of that thread is
      answered retry, whatever the line state, and does not move the arming.
      A drain that carries the armed index disarms it and is answered afresh.
L3    A miss response names the MSHR that the line holds in the response
      cycle. When the line holds none, because the fill of the MSHR it had
      at acceptance was signalled before the response cycle, the answer is
      replay (load) or retry (drain).
L4    A miss with a fill of the same MSHR in the same cycle leaves a waiting
      drain ready, as it does a load.
L5    A miss or retry response marks as stale every later drain of the same
      thread still in flight, including one sent in the response cycle. The
      response of a stale drain is ignored, and an ack there is a protocol
      error. The thread rewinds to the refused store, once.
L6    The drain port carries an SC bit. A refused SC drain does not arm the
      refuse-until-resent state.
L7    A refused SC checks the reservation in its response cycle. If it is
      clear the SC fails at once without waiting for a fill, frees its SQ
      entry, and the drain pointer moves past it. An SC waiting at the head of
      drain fails in the first cycle it finds the reservation clear.
L8    Every L1 request of an LR sets the reservation, so the request that
      finally hits is the one that counts. A clear beats a set in the same
      cycle. A drain of the other thread to the granule clears it at
      acceptance, whatever its answer.
====  ==========================================================================

Ordering checker and pipe
-------------------------

The pipe, search and filter rules are listed below.

====  ==========================================================================
Rule  Text
====  ==========================================================================
O1    A load keeps one recheck mark, the youngest store tag among the searches
      that hit it in c0 to c2.
O2    A search that hits a load in its c2 cycle is resolved in that cycle with
      that cycle's forwarding result.
O3    The saved forwarding-store tag is written at every c2 (the store's tag
      on a forward, invalid otherwise) and is used only for loads past c2.
O4    At c2 a load waits on the filter when the count read at c1 was
      non-zero, an older store of its thread that has been searched (as of
      c2) is not yet acked, and the full-forward exemption does not apply. It
      waits for the ack of the youngest such store. The exemption uses the
      FP store's searched state at c2 and the count read at c1.
O5    The filter count is raised at the end of the pre-commit search cycle and
      lowered in the cycle of the drain ack or of the flush that removes the
      store.
O6    A partial overlap with the FP store waits for that store's ack. The
      wait fixes no value, so a recheck mark on such a load does not become
      a flag.
O7    The ordering-flush request is registered from the flags, names the
      oldest flagged load, and may move to an older load while pending. The
      ROB blocks commit of that load and younger ones from the first cycle the
      request is valid.
O8    The coherence search for a drain write of the other thread uses the
      load states of the acceptance cycle, whatever the answer of the drain.
O9    The LSM column clear is a pulse in the cycle a store completes, and it
      also masks the row written in that cycle.
O10   A walking load takes its L1 answer in the cycle of its FP1 compare, and
      its outcome (forward, wait for a partial FP1 store, filter wait, miss
      or the L1 value) is fixed in that cycle. A partial FP1 store is waited
      for as in O6, whatever the L1 answer.
O11   The recheck marks of a walking load are kept through c2 and resolved at
      its FP1 compare, together with a mark left by a search in that cycle
      (as O2 does at c2). A forward from FP1 covers marks of FP1 and of older
      stores only. A search after the FP1 compare judges the load by its
      saved forwarding-store tag, which names FP1 after a forward from it.
O12   The filter wait of a walking load is decided at its FP1 compare, with
      the count read in c1. The full-forward exemption of a forward from FP1
      uses FP1's searched state in that cycle, and the wait is for the ack of
      the youngest older store searched by that cycle.
O13   A forward from FP1 is bound from the cycle after the FP1 compare, so
      the coherence search counts it as bound from there.
O14   Each new ordering-flush request, and each move of the request to an
      older load, starts a training, which holds dispatch of the thread for
      four cycles from the cycle in which the request is raised. The request
      itself does not wait for the training (O7).
====  ==========================================================================

Rules O6 and O10 to O14 were settled with the forwarding walk. O6 first made
a recheck mark on a load waiting for a partly overlapping store a flag. The
microarchitecture now reports such a wait as a forward from the store just
before the load's store tail, so no mark flags it, and the model follows. O10
and O13 are what the microarchitecture gives for the walk. O11 and the four
cycles of O14 follow the microarchitecture too. The plan leaves open which
store a walking load's filter wait names, and the model takes the stores
searched by the FP1 compare (O12). A wait for a younger searched store only
lasts longer, and every store searched after the load's c1 also searches the
load, so the choice is safe either way. Whether a dropped training ends the
hold early is also open, and the model does not drop trainings.

Findings
========

L1 message model
----------------

With ``SC_EXEMPT = false`` the model finds the deadlock of T1. An SC that was
refused, and whose reservation was then cleared, fails and is never sent again,
so the refuse-until-resent state armed by its refusal retries every later drain
of the thread. The reservation can be lost by an invalidation or, as in T1, by
a drain of the other thread. Rules L6 and L7 remove it, and the model passes
with them.

A copy of the model without stale marks, which rewinds the thread to its oldest
unacknowledged store on every refusal, as the drain rule was first written,
fails with T2 (Section 5.2 gives the run). A retry of a later drain, arriving
in the cycle in which the refused store is sent again, rewinds past the new
copy, so one store is written twice. Rule L5 fixes it. Writing the model also
needed rules L2 and L3, because an L1 that fixed its answer only at the
response could not know which later drains to retry.

Ordering pipe model
-------------------

The model finds no error in the rules of Section 4.2, with the forwarding
walk, in the six programs (1,114,958 states, 214 s), the two-thread programs
(596,692 states, 185 s) and the walk programs (502,753 states, 106 s), each
measured on two cores by ``make model`` (Section 7). No counterexample of the
walk rules was found, so none of them needed a change of the plan or the
microarchitecture. The case
of the design review's row W3, a forward from FP1 holding the mark of FP1's
own search, is reached and passes without a flag.

To show that its checks can fail, ``make -f model/model.mk
model-alternatives`` runs copies of the models with one rule changed
(deliberate test changes made by ``model/alternative_rules.py``, never part of
the models) and requires each result below. The copies are built as
``alt_l1_NAME`` from the L1 message model and ``alt_pipe_NAME`` from the
ordering pipe model. The figures are from one run of that target on 8 cores.

==========================  ======  ===================  =========  =====  =====
Copy                        Rule    Result               States     Time   Test
==========================  ======  ===================  =========  =====  =====
``stale_marks_off``         L5      duplicate ack        12,219     0 s    T2
``mark_late``               O2      wrong load value     68,863     2 s    T3
``exempt_always``           O4      wrong load value     208,655    6 s    T4
``no_filter``               O4      wrong load value     139,949    4 s    T5
``no_precommit_search``     search  wrong load value     56,093     1 s    T6
``no_coherence``            O8      loads out of order   195,984    10 s   T7
``row_beats_clear``         O9      deadlock             379,216    97 s   T8
``report_ignores_marks``    report  pass                 1,160,686  178 s  none
``coherence_at_ack``        O8      pass                 580,638    142 s  none
``walk_mark_any``           O11     wrong load value     83,464     1 s    T9
``walk_exempt_fp``          O12     wrong load value     91,207     1 s    T9
``request_after_training``  O14     flagged load commit  144,186    1 s    T10
==========================  ======  ===================  =========  =====  =====

In ``mark_late`` a search in the cycle of the deciding compare leaves no mark.
In ``exempt_always`` a full forward never waits on the filter. In ``no_filter``
no load waits on the filter. In ``no_precommit_search`` the pre-commit search
counts its store in the filter but flags no load. ``no_coherence`` and
``coherence_at_ack`` run with two threads, without the coherence search of
drain writes and with it moved to the ack. ``row_beats_clear`` masks the row
with the completion state at the start of the D2 cycle and runs program 1 only,
with its covers made true because one program reaches few of them.
``report_ignores_marks`` reports a store to the ROB without waiting for its
recheck marks. ``walk_mark_any`` lets a forward from FP1 cover every mark, and
``walk_exempt_fp`` applies the filter exemption of a forward from FP1 with the
FP store's searched state. Both run the walk programs. In
``request_after_training`` the ordering-flush request is raised only when its
training has been written, as in the design review's row W4. The checker
searches with several threads, so the trace it prints for a failing copy can
differ from run to run. The tests of Section 6 each describe one such trace.

The report does not need to wait for recheck marks with the latencies of the
architecture. A marked load resolves its mark at c2, or at the FP1 compare a
cycle later, and its request is valid two cycles after that. This is no later
than the first cycle in which the load could commit, which O7 blocks. The wait
is kept as margin. The coherence search gives the same result
at acceptance and at the ack, because a load bound by the ack cycle made its L1
read before acceptance. Rule O8 keeps it at acceptance so that it does not
depend on the drain response latency.

Directed tests
==============

Each counterexample is written below as a directed test. Cycles are numbered
from the first dispatch. All addresses are one 8-byte word A unless noted.

T1, refused SC followed by later stores
---------------------------------------

Stimulus. Line A starts absent. Thread 0 runs a store to A, LR A, SC A and a
second store to A. Thread 1 stores to A. Thread 1's first drain misses in
cycle 0 and the line fills in cycle 2. In cycle 3 the LR is sent and hits, and
thread 0's first store is sent and acked. In cycle 6 the SC is sent with the
reservation valid and is refused with a retry. In cycle 7 thread 1's drain to A
is accepted, which clears the reservation. In cycle 8 the SC's retry arrives,
the SC finds the reservation clear and fails, and the second store commits.

Expected. The SC reports failure, and the second store of thread 0 is acked
once the L1 stops refusing it for its own reasons.

Seen without rules L6 and L7. From cycle 9 on the L1 answers retry to every
drain of thread 0, and the second store never drains.

T2, retry of a later drain in the cycle of a resend
---------------------------------------------------

Stimulus. Line A starts absent. Thread 1 sends store ST0 in cycle 0 and the
L1 answers miss in cycle 2. In cycle 2 thread 1 sends ST1, which the L1
retries because ST0 armed the refuse-until-resent state. The line fills in
cycle 3. ST0 is sent again in cycle 4 and acked, and ST1's retry arrives in
the same cycle.

Expected. ST1's copy sent in cycle 2 is stale, because it left in the cycle of
ST0's refusal, so its retry is ignored. ST0 is written once and ST1 after it.

Seen with a rewind on every refusal. ST1's retry in cycle 4 rewinds thread 1
to ST0 and drops the record of ST0's new copy. ST0's ack in cycle 6 arrives for
a store the unit has set back to unsent, and ST0 is sent and written a second
time.

T3, search in the c2 cycle of a load
------------------------------------

Stimulus. Program S0 L0 S1 L1. L0 has no predicted store. S0's data is written
in cycle 6 and L0 is selected in the same cycle. S0's address is written in
cycle 7 (L0 in c1). In cycle 8 S0's resolution search and pre-commit search
both run while L0 is in c2.

Expected. L0 is flagged, re-executed by an ordering flush and commits S0's
value.

Seen when a mark left in c2 is resolved only at a later c2. L0 commits the old
memory value.

T4, full forward from an older searched store
---------------------------------------------

Stimulus. Program S0 L0 S1 L1, L1 predicted to depend on S0 only. S0 and S1
are both resolved and searched before L1 is selected, and neither has
drained. L1 forwards in full from S0 (its FP store) with the filter count of A
at 2.

Expected. L1 waits on the filter until S1 is acked, re-issues and returns S1's
value.

Seen when a full forward never waits on the filter. L1 commits S0's value.

T5, load re-issued after an L1 miss
-----------------------------------

Stimulus. Program S0 L0 S1 L1, L0 with no predicted store. L0 issues, misses
in the L1 in cycle 7 and waits. S0 completes in cycle 7 and its resolution and
pre-commit searches run in cycle 8 while L0 is not issued. L0 wakes in cycle 8
and re-issues before S0 drains.

Expected. L0 hits the filter, waits for S0's ack and returns S0's value.

Seen without the filter wait. L0 commits the old memory value.

T6, load issued between the two searches
----------------------------------------

Stimulus. Program S0 L0 S1 L1, L1 with no predicted store. S1's address is
written in cycle 7 and its resolution search runs in cycle 8. L1's address is
written in cycle 8, L1 issues in cycle 9 and reads memory in cycle 10. S0's
pre-commit search runs in cycle 11 and S1's in cycle 12, while L1 is in c3.

Expected. S1's pre-commit search flags L1, which is re-executed and returns
S1's value.

Seen when the pre-commit search does not search. L1 commits the old memory
value.

T7, drain of the other thread between two loads
-----------------------------------------------

Stimulus. Thread 0 runs S0 A, L0 A, L1 A with L0's address late. Thread 1
runs S1 A. S0 drains in cycle 8. L1 reads A (S0's value) in cycle 10, the
cycle in which thread 1's drain of S1 is accepted. L0 reads A (S1's value) in
cycle 11.

Expected. L1 is re-executed by the coherence search (no predictor training),
so the committed values of L0 and L1 are in coherence order.

Seen without the coherence search of drain writes. L0 commits S1's value and
L1 commits S0's value.

T8, store completing in the row-write cycle
-------------------------------------------

Stimulus. Program S0 S1 L0 L1 with S1 writing the low half. L0 is predicted to
depend on S0 and S1. S0's address is written in cycle 3 and its data in
cycle 4, the D2 cycle of L0.

Expected. L0's row holds only S1's bit, and L0 issues after S1 completes.

Seen when the row write beats the column clear. L0 keeps S0's bit and never
issues.

T9, store of the load's word beside a walk
------------------------------------------

Stimulus. Walk program 0 (S0 A, S1 A, S2 B, L0 A), L0 predicted to depend on
S0 and S2, so FP is S2 and FP1 is S0. S1 is named by no prediction. In the
first trace S0 and S2 complete before L0 is selected in cycle 8, S1's address
is written in cycle 9 and its data in cycle 10, and S1's resolution search
in cycle 10 meets L0's FP compare. L0 forwards from S0 at its FP1 compare in
cycle 11. In the second trace S0 and S1 are both searched and undrained, with
a filter count of 2, when L0 reads the filter in c1, and S2 is completed but
not yet searched. L0 again forwards from S0 at its FP1 compare.

Expected. In the first trace S1's mark is younger than FP1, so L0 is flagged
and re-executed by an ordering flush. In the second L0 waits for S1's ack. In
both L0 commits S1's value.

Seen when a forward from FP1 covers every mark, or when the filter exemption
of a forward from FP1 uses the FP store's searched state. L0 commits S0's
value.

Test. ``walk_store_between`` (``make test``) teaches one load of each thread
the two predicted stores, with the store named by no prediction either
between them (part 0, as here) or after them (part 1, walk program 1), and
switches training off. The address of the unnamed store then comes from six
cycles before to twelve cycles after the load's operand, so that its searches
fall before, inside and after the walk. The reference model checks the
committed value. The test also requires that the first execution compared a
second store, and that the load either executed again, by an ordering flush
or after a wait, or forwarded from the unnamed store as the second store
chosen by address. It needs at least four flushes and four forwards chosen by
address in each part. Waits no longer occur here, because a store that the
filter counts is already in the store index table, which then names it.

T10, ordering-flush request after the training write
----------------------------------------------------

Stimulus. Program S0 L0 S1 L1, L1 predicted to depend on S0 only. L1 forwards
from S0 in its c2, the cycle of S1's address write. S1's data arrives in the
next cycle and its resolution search flags L1, which is past c2. S1's
pre-commit search follows in the next cycle, S1 is reported, and the ROB may
commit S1 and L1 two cycles after the flag.

Expected. The ordering-flush request is valid two cycles after the flag, so
the ROB commits neither L1 nor any younger op, and L1 is re-executed.

Seen when the request is raised only once the training is written. L1 commits
S0's value with its flag set.

Test. No new test was written. The design review's row W4 names the top-level
test ``violations_both_threads`` for this order. Whether its episodes reach
this exact trace was not checked here.

Results
=======

The figures below were measured with ``make model`` run under
``taskset -c 0,1``, so that make and the checkers had two cores of an 8-core
machine (``MODEL_THREADS`` was 2), with no other job running. The checker
uses its threads for the search and one thread for the final liveness pass,
which takes most of the time of the ordering runs. Times are the wall-clock
seconds of each run as printed by the target. The whole ``model`` target,
including generation and compilation, took 606 s. The last row was measured
with ``make -f model/model.mk model-ordering-pipe-mispredict`` on all 8 cores
(``MODEL_THREADS`` 8).

==================================  ==========  =========  ==========  =====
Run                                 Result      States     Rules       Time
==================================  ==========  =========  ==========  =====
``l1_messages``                     pass        39,423     401,894     20 s
``l1_messages_no_sc_exempt``        T1 found    41,216     414,968     25 s
``ordering_pipe``                   pass        1,114,958  2,189,227   214 s
``ordering_pipe_two_thread``        pass        596,692    1,245,406   185 s
``ordering_pipe_walk``              pass        502,753    1,044,492   106 s
``ordering_pipe_mispredict``        pass        4,346,622  11,024,914  611 s
==================================  ==========  =========  ==========  =====

Each run of ``make model`` finishes within its 300 s limit on two cores, the
longest (``ordering_pipe``) in 214 s. The liveness pass runs on one core
whatever the core count, so more cores shorten mainly the search. If a run
reaches the limit, the program lists of Section 3.1 are the part to shorten,
and this section must say so. The mispredict run is outside ``make model``
and has its own limit of 900 s, and on 8 cores it uses 611 s of it. It was not
run on two cores.
