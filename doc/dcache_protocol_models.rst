==========================
Data Cache Protocol Models
==========================

.. sectnum::

Design
======

Two Murphi models check the coherence protocol of the L1 data cache
``nas_dc`` and the pipeline that reads and writes its state, before the RTL
is written. The link model holds two caches and the home agent and checks the
messages of the link (interface specification, Section 3.2). The pipeline
model holds one cache, cycle by cycle, with the load pipe, the drain and probe
pipe, the write queue, the MSHRs, the writeback buffer and the lock of the
microarchitecture document, against a home and peer that send probes and
grants within the link rules. Both are checked with rumur, whose generated C
is compiled with ``gcc -O2 -mcx16``, and both run through the rules of
``model/model.mk`` in the same way as the load-store unit's models
(``make model``, or ``make -f model/model.mk model-dc-messages`` from the
repository root). A run fails when the checker reports an error, when it
passes 300 s, or when the checker or compiler is missing.

The files are listed below.

============================  ==================================================
File                          Contents
============================  ==================================================
``model/dc_messages.m``       Link model: two caches, the home with directory
                              and memory, channels A to E
``model/dc_pipeline.m``       Pipeline model: load port 0 with the lock, the
                              S-pipe with PROBE, EVICT and FILL, write queue,
                              state port, MSHRs, writeback buffer, refusal
                              windows, cycle by cycle
``model/dc_alternatives.py``  Writes a copy of a model with one rule changed,
                              for the runs of Section 5
============================  ==================================================

A message that arrives in a state that does not expect it stops the check
with an ``assert`` naming the message. Deadlock is checked by a ``liveness``
property in the link model (from every reachable state a state must be
reachable in which all work has finished), so the checker's own stuttering
test is off. The pipeline model has none (Section 3.3).
Each model carries ``cover`` statements for the cases it is meant to reach,
and a cover that is never hit fails the run.

Link model
==========

Contents
--------

Two caches share two lines of one set, and each cache has one way for that
set, so a miss to one line evicts the other. Each cache has one MSHR, one
writeback entry, a lock and a core that issues three accesses, each a load,
a store or a locked AMO (locked load, then the unlocking write) to either
line. A refused access is retried, as the load-store unit does, until it
hits, is acked or waits for the fill of the MSHR it was told. Each line has
a value counter (two values) that every store and unlocking write advances.
The home agent keeps a directory entry (N, S or U) per line and cache, the
memory value and one transaction per line. The sizes are listed below.

===========================  =======  ==========================================
Item                         Size     Note
===========================  =======  ==========================================
Caches                       2        symmetric (scalarset)
Lines                        2        one set, symmetric
Ways per set                 1        forces evictions
MSHRs, writeback entries     1, 1     per cache
Accesses per cache           3        ``ACCESSES``
Line values                  2        counter modulo 2
Channel A, C, D, E depth     1        per cache and direction
Channel B depth              2        stands for the probe queue
===========================  =======  ==========================================

The messages and the rules the model applies are listed below. A message
with data is one transfer.

=================  ===========  ================================================
Message            Channel      Rule in the model
=================  ===========  ================================================
Acquire            A            NtoS for a load, NtoU for a store or locked
                                load of a line not held, StoU for one held
                                in S. Sent after the eviction, never while a
                                Release of the line waits for its ReleaseAck.
Probe              B            toS for an NtoS of a line held U elsewhere,
                                toN to every other holder for NtoU and StoU.
ProbeAck           C            Held and left as link rule 7, data exactly
                                when the line was M. Waits for the lock, for
                                the Release of a line in the writeback entry
                                and for the hold after a fill.
Release            C            Held S or U, left N, data only when M.
Grant              D            S or U (NtoS gets U when no other holder),
                                data unless StoU with the S copy listed.
ReleaseAck         D            Frees the writeback entry.
GrantAck           E            After the fill. Frees the MSHR. Ends the
                                transaction.
=================  ===========  ================================================

The hold after a fill (probe hold) is modelled without time. Probes of the
line wait until the access that waited for the fill has been retried once.
The RTL holds probes for a fixed 32 cycles instead, which covers the same
retry as long as the load-store unit retries within that time.

Checked properties
------------------

The model checks the following properties.

=================================================  =============================
Property                                           Form
=================================================  =============================
Single writer (one cache in U, none in S beside)   invariant
Every readable copy holds the latest value         invariant
Load reads the latest value                        assert
Directory covers every copy                        invariant
Directory exact on a quiet line                    invariant
Memory current on a quiet line with no M copy      invariant
Lock only on a unique line, never probed away      invariant, assert
Held state in ProbeAck and Release equals the      assert
directory
Data only from a line held U                       assert
ProbeAck only for a probe, left state per cap      assert
Grant only to a waiting MSHR, U for NtoU and StoU  assert
Grant without data only for a line held in S       assert
ReleaseAck only to a sent writeback entry          assert
No probe between Grant and GrantAck                assert
No eviction of a locked line                       assert
Acquire only from a cache the directory does not   assert
list (StoU: not listed U)
A store or locked load retried after its fill      assert
finds its line unique
Every access finishes                              liveness
=================================================  =============================

What it leaves out
------------------

Beats, the probe queue as a separate structure (channel B stands for it),
more than one MSHR or writeback entry per cache, more ways, plain loads
and drains in flight together in one cache, the pipeline timing (covered by
the pipeline model), and resets are left out. Messages of one channel keep
their order and every channel is a FIFO, so the model does not reorder
messages the link cannot reorder. ``ACCESSES = 4`` was not run to the end
inside the limit.

Pipeline model
==============

Contents
--------

The model holds one cache with one set of two ways, three lines of that set,
two MSHRs, a one-entry writeback buffer, a two-entry write queue, a one-entry
probe queue and the lock. Both ways sit in one tag row and one data bank, so
every write-queue write and every load read compete for one bank. The tag row
is stored as written by the fills (read-merge-write of the whole row), and the
valid and unique flops beside it, so that a stale tag row shows. The model
steps one clock cycle per transition. In each cycle the free choices are the
load request on port 0 (plain or locked, to any line), the drain request and
one event of the home (a Grant to a waiting MSHR, S or U, a Probe toS or toN,
the Release going out, a ReleaseAck, a GrantAck taken). The write-queue head
takes the bank in every cycle without a load in L1.

The order of work inside one cycle follows the microarchitecture document.
State writes of S1 (probe, eviction, fill) take effect at the end of the
cycle, so that the load pipe's L1 and the drain's S1 read the flops as they
stand, and a locked load flags a state write to its way in its L1 or L2
cycle.

The stages and tables in the model are listed below.

===================  ===========================================================
Part                 Behaviour in the model
===================  ===========================================================
Load L0              Tag row read (replay when a tag write happens in this
                     cycle). The expected value is the line's value after
                     every drain accepted before this cycle.
Load L1              Tag compare with the current flops. Plain load: replay
                     when the way is in the write queue, else bank read.
                     Locked load: replay
                     when leaving, then miss (StoU or merge) in S, replay
                     when the lock is held, else hit. Miss: merge into the
                     line's MSHR, replay on the writeback line, else allocate.
Load L2              Response. A locked hit that met a state write to its way
                     in L1 or L2 replays, else sets the lock.
S0                   Drain when ready, else the pending internal op: FILL at
                     once, PROBE and EVICT only with no drain in S1, no
                     write-queue entry of the line, and no locked load of the
                     line in L1 or L2 and no lock on it (else the op gives the
                     slot up). No S0 of an internal op in a tag-write cycle.
S1                   Drain answer of the interface specification, Section 4.3
                     (unlock, window, ack, leaving, writeback line, MSHR
                     match, allocate). Probe, eviction and fill state writes,
                     fill tag row merge.
S2                   Drain response, fill signal (next cycle of S1).
Drain ready          Flop, low while an op is pending, in the cycle after a
                     tag-writing FILL's S0, and with fewer than two free
                     write-queue entries.
Write queue          Two entries, pushed by an ack in S1, the head written to
                     the bank in a cycle without a load in L1.
MSHRs                Allocation at most once a cycle (S1 first, then L1).
                     Victim: first invalid eligible way, else the lowest
                     eligible way. Leaving from allocation to the end of the
                     eviction's S1.
Writeback buffer     Reserved at allocation, filled by the eviction, sent,
                     freed by the ReleaseAck.
Refusal windows      Per thread, opened by a refusal outside a window, covering
                     drains accepted up to the refusing response.
===================  ===========================================================

Two runs share the model. The ``DRAIN_RUN`` switch selects the requests of one
run, as listed below.

=======================  =======  ======  =======  ======  =====================
Run                      Threads  Loads   Drains   Probes  Start state
=======================  =======  ======  =======  ======  =====================
``dc_pipeline``          1        2       1        1       Way 0 holds line 0 and
                                                           way 1 holds line 1,
                                                           each I, S or E
``dc_pipeline_drains``   2        1       3        0       as above
=======================  =======  ======  =======  ======  =====================

The unlocking write is sent after a locked hit and is not counted. The two
covers that need a probe are off in the drain run.

Checked properties
------------------

The model checks the following properties, all as asserts in the cycle that
shows them, so that a changed copy names the failing check.

==================================================  ============================
Property                                            Stage
==================================================  ============================
A hit returns the value after every drain accepted  L2
before its request
An ack finds its line valid and unique              S1
A miss never names an MSHR whose fill was           L2
signalled
A fill is signalled when its line is readable       fill port
(tag row, valid, line)
The lock stays on a valid unique line, and the      every cycle, S1
unlocking write finds it
A probe never takes a locked line                   S1
No eviction of a locked line or of a line an MSHR   S1
upgrades
Probe and eviction line reads find no write-queue   S1
entry of their line
A fill never overwrites a valid line (other than    S1
its own S copy)
Two MSHRs never share a way or a line               every cycle
The tag row holds the tag of every valid way        every cycle
A line is held in one way at most                   every cycle
The resend after a refusal window is answered on    S1
its merit
==================================================  ============================

The invalidation port is named by the same state write that clears valid, so
"named exactly once per valid to invalid" holds by construction in the model.
What the model checks is that no other path clears a valid line (a fill over a
valid way fails).

What it leaves out
------------------

The pipeline model has no liveness property. With the property "the cache
returns to idle" the first run explored its states in about 230 s, and the
proof of the liveness property had not ended at 300 s, so the property was
turned into a cover. Deadlock and livelock of the pipeline are therefore not
checked. Progress of a refused drain is checked only through the refusal
window rule above, and the link model checks progress at message level.

Load port 1 and the bank conflicts between the two load ports, BANK replays
(loads always win the bank), the second data bank and the four-entry write queue with row merging and read-modify-write
(the queue has two entries, each write is one bank write), the starvation
counters of the bank arbiter, the D-channel beat stall on a held bank, more
than one set, PLRU (the victim is the lowest eligible way), the probe hold
after a fill (covered by the link model), dirty state and line data of
probes and evictions, and peer writes (the home's value is the cache's
latest value). Each run has a budget of requests, and the drain threads of
the first run are cut to one, so longer sequences are not explored. These
cuts keep each run under the five-minute limit.

Rules from the design review
============================

Each rule of the design review's rows C1 to C6 was removed from a copy of a
model (``model/dc_alternatives.py``), and the copy must fail with the named
check. ``make model-dc-alternatives`` runs them and also requires the copy
marked "passes" to pass, so that its result stays visible. The copies are
listed below.

=====  ==============================  =====================================  ==================================================
Row    Copy                            Change                                 Check that fails
=====  ==============================  =====================================  ==================================================
C1     ``alt_dcpipe_no_locked_``       Probe and eviction slot ignores a      none, passes (see below)
       ``load_check``                  locked load in L1 or L2
C1     ``alt_dcpipe_no_lock_hit_``     Locked hit sets the lock after a       lock only on a valid unique line
       ``replay``                      state write in L1 or L2
C1     ``alt_dcmsg_probe_ignores_``    Probe does not wait for the lock       probe took a locked line
       ``lock``
C2     ``alt_dcpipe_no_leaving``       Drain and locked load ignore the       two MSHRs never share a way or a line
                                       leaving mark
C2     ``alt_dcpipe_leaving_``         Leaving mark cleared during the        two MSHRs never share a way or a line
       ``clears_in_s1``                eviction's S1
C2     ``alt_dcpipe_locked_load_``     Locked load checks S before leaving    two MSHRs never share a way or a line
       ``s_first``
C3     ``alt_dcpipe_slot_in_tag_``     Internal op S0 allowed in the cycle    tag row holds the tag of every valid way
       ``write``                       of a fill's tag write
C4     none                            see below                              not shown
C5     ``alt_dcpipe_window_reopens``   A WINDOW retry opens a window          resend refused inside a window
C6     ``alt_dcmsg_no_probe_hold``     No probe hold after a fill             store or locked load missed again after its fill
=====  ==============================  =====================================  ==================================================

Two link rules were removed the same way. Without link rule 4
(``alt_dcmsg_probe_before_release``) a probe of a line in the writeback entry
is answered before the Release goes out, and the home sees a ProbeAck held N
for a line its directory lists U ("held state differs from the directory").
Without link rule 3 (``alt_dcmsg_acquire_before_release_ack``, which also
drops the WB_LINE refusal that keeps a new miss off a line in the writeback
buffer) the Acquire of the evicted line overtakes its Release on another
channel ("Acquire from a cache the directory lists").

The copy without the C1 slot check passes. The case it guards is a probe
that takes S0 in the L2 cycle of a locked hit, so that its state write comes
one cycle after the lock is set. The run did not reach it, and the cause (a
case the model cannot reach, or a second rule that covers it) was not found.
The slot check stays a rule of the microarchitecture document, and directed
test 3 covers the case in RTL.

C4 is not shown. Its hazard is a conflict for the single port of a data bank
between a drain's write and the next drain's read. The pipeline model gives
each bank access a whole cycle and does not model the read-modify-write, so
removing the write queue does not fail there. The write queue's load-side
rule (a load of a row in the queue replays) is checked by the load value
property.

Decisions
=========

The interface specification and the microarchitecture document leave the
following points open. The models take the choices below, and the RTL must
take the same ones.

1. A leaving victim stays leaving until the end of its eviction's S1. The
   microarchitecture document allows the mark to clear at S1, which Finding 2
   shows is wrong.
2. A locked load to a leaving line replays LEAVING before it looks at S. A
   leaving line in S does not allocate an StoU (Finding 1).
3. No internal op takes S0 in the cycle of a tag write, so the pending
   register may take a new op in the cycle of a FILL's S0 without a stale row
   read. The alternative (pending register held until the FILL's S1 ends) also
   meets the rule.
4. An MSHR matches its line only until its fill (S1). From the fill to the
   taken GrantAck the MSHR is busy but matches nothing, and an access to its
   line that misses allocates or waits for a free MSHR (Finding 3).
5. Allocation in one cycle goes to the S-pipe before the load port, and the
   loser is answered ALLOC. The interface specification's round-robin also
   meets every checked property, because the loser only retries.
6. The home's Grant for an StoU carries data exactly when its directory no
   longer lists the cache, which covers the probe toN that takes the S copy
   and the eviction of that copy.
7. Without time, the probe hold lasts until the waiting access has been
   retried once. The 32-cycle hold of the RTL relies on the load-store unit
   retrying within 32 cycles of the fill signal, which its replay timing must
   keep.

Findings
========

Each counterexample below was found by a run of the models, and each is kept
as a changed copy that must still fail (Section 5).

1. Locked load on a leaving line in S. Stimulus: line V in S is the victim of
   an MSHR for Y (allocated by a drain, not yet evicted). A locked load of V
   reaches L1. Expected: replay LEAVING. Seen: the locked load takes the S
   branch and allocates an StoU that keeps V's way, so two MSHRs own one way
   and the later fill overwrites the other line. Rule: the locked load checks
   leaving ahead of the line-in-S miss (Decision 2).
2. Leaving mark cleared in the eviction's S1. Stimulus: the eviction of V is
   in S1 in the L1 cycle of a locked load of V. Expected: replay. Seen: the
   state flops still show V valid in S, the mark is already clear, and the
   locked load allocates an StoU on the way being evicted. Rule: the mark
   holds to the end of S1 (Decision 1).
3. MSHR matched after its fill. Stimulus: a load misses to line X (NtoS),
   the Grant gives S and the line is filled, and before the GrantAck is
   taken a locked load (or store) to X finds X in S. Expected: a new StoU (or
   MSHR_FULL and a retry). Seen with the match kept until the MSHR is freed:
   the access is told to wait for the filled MSHR, whose fill never comes
   again, and the access never finishes (liveness). Rule: a match ends at the
   fill (Decision 4). This also follows from the interface specification's
   rule that a miss never names an MSHR whose fill was already signalled.
4. C1 with only the slot check. Stimulus: a probe toN of X takes S0 in the
   L0 cycle of a locked load of X. Expected: the locked load replays
   LOCK_HIT. Seen without the state-write check: the load reads the flops in
   L1 before the probe's write and sets the lock on an invalid line. Rule:
   both halves of C1 are needed (slot check for L1 and L2, state-write check
   for L0).
5. C3 back to back fills. Stimulus: two fills of one tag row, the second
   taking S0 in the first one's tag-write cycle. Expected: both tags in the
   row. Seen: the second merge uses the row from before the first write and
   writes the first way's old tag back. Rule: no S0 of an internal op in a
   tag-write cycle (Decision 3).

The following directed RTL tests follow from the findings and the changed
copies.

=====  =========================================================================
Test   Stimulus
=====  =========================================================================
1      Locked load to a line in S that is the victim of a pending miss, in
       every cycle from the allocation to two cycles after its eviction's S1
2      Locked load or store to a line whose MSHR has filled and whose GrantAck
       is held back by link_e_ready low
3      Probe toN of the AMO's line in each cycle from three cycles before to
       three cycles after the locked load's request
4      Two Grants to MSHRs of one set on consecutive D cycles, in both orders of
       the ways
5      Store refused (WB_FULL) with two more drains of the thread in flight,
       then the resend in the first cycle after the refusing response
6      Two caches doing AMOs on one line with the peer's probe sent in the
       cycle after each fill
7      Probe of a line whose Release waits in the writeback buffer with
       link_c_ready low
=====  =========================================================================

Run times
=========

The runs were measured with ``make MODEL_BUILD_DIR=build_model_dc`` and four
checker threads (``MODEL_THREADS=4``). The results are listed below.

============================================  ============  ======  =================
Run                                           States        Time    Result
============================================  ============  ======  =================
``model-dc-messages``                         3 240 830     269 s   pass
``model-dc-pipeline``                         2 543 338     191 s   pass
``model-dc-pipeline-drains``                  2 899 262     238 s   pass
``alt_dcmsg_no_probe_hold``                   18 389        0 s     fails as named
``alt_dcmsg_probe_ignores_lock``              7 677         0 s     fails as named
``alt_dcmsg_probe_before_release``            23 646        1 s     fails as named
``alt_dcmsg_acquire_before_release_ack``      43 931        1 s     fails as named
``alt_dcmsg_match_filled_mshr``               3 355 628     245 s   fails as named
``alt_dcpipe_no_locked_load_check``           2 569 823     132 s   passes
``alt_dcpipe_no_lock_hit_replay``             387 397       8 s     fails as named
``alt_dcpipe_no_leaving``                     111 842       1 s     fails as named
``alt_dcpipe_leaving_clears_in_s1``           441 991       10 s    fails as named
``alt_dcpipe_locked_load_s_first``            109 297       5 s     fails as named
``alt_dcpipe_slot_in_tag_write``              821 803       167 s   fails as named
``alt_dcpipe_window_reopens``                 179 310       9 s     fails as named
============================================  ============  ======  =================

Two runs shared the machine's eight cores during these measurements, and
the times vary by up to a factor of two between runs (``model-dc-pipeline``
took between 112 s and 191 s). With three runs of four threads on eight
cores both pipeline runs passed 300 s, so the runs must not be started more
than two at a time. The link model alone took 148 s. The link model,
``model-dc-pipeline-drains`` and ``alt_dcmsg_match_filled_mshr`` are the
closest to the 300 s limit. For the link model ``ACCESSES`` is the first size
to cut (``ACCESSES = 2`` runs in 10 s with 178 823 states), and for the
pipeline model the drain budget.
