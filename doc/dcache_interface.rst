================================================
Nasturtium L1 Data Cache Interface Specification
================================================

1. Overview
===========

The L1 data cache (``nas_dc``) is the companion of the load-store unit. It is
a 32 KiB, 8-way set-associative, physically indexed and tagged, write-back
and write-allocate cache with 64-byte lines and MESI states. Toward the core
it presents the L1 ports of ``nas_lsu`` exactly as the LSU's interface
specification defines them (Sections 4.8 to 4.10, 5.1, 5.3, 5.6 and 7): two
load ports that answer a hit two cycles after its request, the fill port, the
drain port and the invalidation port. Toward the memory system it is a
coherent client of a home agent on a five-channel link. This document
specifies what is seen at the ports of ``nas_dc``. It is complete enough to
build a reference model and tests from.

The cache is non-blocking. Eight miss status holding registers (MSHRs)
track outstanding lines, so loads hit under misses and further misses go out
while earlier ones wait. A two-entry writeback buffer holds evicted lines
until the home acknowledges them.

The sizes in the following table are fixed.

==================================  =========================================
Item                                Value
==================================  =========================================
Capacity, ways, sets, line          32 KiB, 8, 64, 64 bytes
Physical address                    56 bits
Line address                        PA[55:6], 50 bits
Set index, tag                      PA[11:6], PA[55:12] (44 bits)
Data banks                          4, bank = PA[6:5]
Bank row                            {PA[11:7], way}, 256 rows of 256 bits
MSHRs                               8, ids 0 to 7 on the 4-bit MSHR field
Writeback buffer                    2 lines
Write queue                         4 rows
Probe queue                         2 probes
Link data                           256-bit beats, two beats a line
==================================  =========================================

The state names used below are I (invalid), S (shared), E (exclusive clean)
and M (modified). U (unique) stands for E or M.

2. Clock and reset
==================

The cache has one clock ``clk`` (400 MHz) and one active-low reset
``rst_n``, asserted asynchronously. The release of ``rst_n`` is synchronized
by two flops, and one more flop starts the ports. Counting the first rising
edge with ``rst_n`` high as edge one, the ports work from the cycle after
edge three, which is the cycle in which the LSU's ``disp_ready`` first rises.

Until then no port accepts a transfer and every valid and ready output is
low: ``l1ld_resp_valid``, ``l1fill_valid``, ``l1dr_req_ready``,
``l1dr_resp_valid``, ``l1inv_valid``, ``link_a_valid``, ``link_b_ready``,
``link_c_valid``, ``link_d_ready`` and ``link_e_valid``. A load request made
before the ports work gets no response. In the first cycle in which they
work, a load request is answered two cycles later and a drain, a probe or a
grant can be accepted like in any later cycle.

Reset clears the line states, the pseudo-LRU bits, the lock, the MSHRs, the
writeback buffer, the write queue, the probe queue and the refusal state, so
the cache leaves reset empty. The contents of the tag and data RAMs are never
used after reset. The cache has no other reset. Because a cache reset
discards dirty lines, the home agent must be reset together with it. The core
side is reset with it too, and requests in flight at the reset are dropped.

3. Ports
========

3.1 Core side
-------------

The core-side ports carry the names and widths of ``nas_lsu``'s L1 ports,
seen from the cache. Per-port vectors place port ``p`` at bits
``[p*W +: W]``.

=====================  ===  =====  ==========================================
Port                   Dir  Width  Meaning
=====================  ===  =====  ==========================================
``clk``                in   1      Clock
``rst_n``              in   1      Reset, active low, asynchronous
``l1ld_req_valid``     in   2      Load request per port
``l1ld_req_addr``      in   2x56   Physical address of the 8-byte word, bits
                                   2 to 0 zero
``l1ld_req_thread``    in   2x1    Thread of the load (not used)
``l1ld_req_lock``      in   2x1    Locked load of an AMO, port 0 only; bit 1
                                   is ignored
``l1ld_resp_valid``    out  2      Response, exactly two cycles after each
                                   request
``l1ld_resp_status``   out  2x2    0 hit, 1 miss, 2 replay
``l1ld_resp_data``     out  2x64   The word, for a hit
``l1ld_resp_mshr``     out  2x4    MSHR id, for a miss (bit 3 is zero)
``l1fill_valid``       out  1      Fill done
``l1fill_mshr``        out  4      MSHR id of the fill
``l1dr_req_valid``     in   1      Drain request
``l1dr_req_ready``     out  1      The cache accepts the drain (a flop)
``l1dr_req_thread``    in   1      Thread of the drain
``l1dr_req_kind``      in   2      0 store, 1 SC, 2 unlocking write
``l1dr_req_addr``      in   56     Physical address of the word, bits 2 to 0
                                   zero
``l1dr_req_data``      in   64     Data in byte lanes of the word
``l1dr_req_mask``      in   8      Byte enables, at least one set
``l1dr_resp_valid``    out  1      Response, exactly two cycles after each
                                   acceptance
``l1dr_resp_status``   out  2      0 ack, 1 miss, 2 retry
``l1dr_resp_mshr``     out  4      MSHR id, for a miss
``l1inv_valid``        out  1      The cache loses a line
``l1inv_line``         out  50     Physical address bits 55 to 6 of the line
=====================  ===  =====  ==========================================

3.2 Link
--------

Every link channel is valid/ready. A transfer takes place in a cycle in which
valid and ready are both high. Once valid is high, the sender holds valid and
the payload until the transfer. Ready may depend on valid and on the payload,
and valid never depends on ready. A message with data takes two transfers
(beats) of 256 bits. Beat 0 holds bytes 0 to 31 of the line and beat 1 bytes
32 to 63. The two beats of one message are sent in order, and no other
message of that channel comes between them, although idle cycles may.

The following table lists the link ports.

===================  ===  =====  ============================================
Port                 Dir  Width  Meaning
===================  ===  =====  ============================================
``link_a_valid``     out  1      Acquire
``link_a_ready``     in   1
``link_a_line``      out  50     Line
``link_a_grow``      out  2      0 NtoS, 1 NtoU, 2 StoU
``link_a_mshr``      out  3      MSHR id, returned in the Grant
``link_b_valid``     in   1      Probe
``link_b_ready``     out  1
``link_b_line``      in   50     Line
``link_b_cap``       in   1      0 toS (keep at most S), 1 toN (keep
                                 nothing)
``link_c_valid``     out  1      ProbeAck or Release beat
``link_c_ready``     in   1
``link_c_kind``      out  1      0 ProbeAck, 1 Release
``link_c_line``      out  50     Line
``link_c_held``      out  2      State held before: 0 N, 1 S, 2 U
``link_c_left``      out  2      State kept: 0 N, 1 S (always N for a
                                 Release)
``link_c_has_data``  out  1      The message carries data (the line was M)
``link_c_beat``      out  1      Beat number, 0 for a message without data
``link_c_data``      out  256    Beat data
``link_c_wb``        out  1      Writeback buffer entry, for a Release
``link_d_valid``     in   1      Grant or ReleaseAck beat
``link_d_ready``     out  1
``link_d_kind``      in   1      0 Grant, 1 ReleaseAck
``link_d_mshr``      in   3      MSHR id, for a Grant
``link_d_wb``        in   1      Writeback buffer entry, for a ReleaseAck
``link_d_unique``    in   1      Grant: 0 grants S, 1 grants U (as E)
``link_d_sink``      in   4      Grant: sink id, returned in the GrantAck
``link_d_has_data``  in   1      Grant: the message carries data
``link_d_beat``      in   1      Beat number
``link_d_data``      in   256    Beat data
``link_e_valid``     out  1      GrantAck
``link_e_ready``     in   1
``link_e_sink``      out  4      Sink id of the Grant
===================  ===  =====  ============================================

4. Link protocol
================

4.1 Messages
------------

A miss sends an Acquire on A. The home answers with a Grant on D, which
carries the line unless the cache already holds it, and the cache answers
the Grant with a GrantAck on E. A probe from the home on B is answered with a
ProbeAck on C. An eviction sends a Release on C, which the home answers with
a ReleaseAck on D.

4.2 Rules
---------

Both sides keep the following rules. The protocol models check them, and the
testbench checks them at the ports.

1. The channels are ordered A < B < C < D < E. No side waits for a lower
   channel of the same agent to accept a message. The cache accepts B
   whenever its probe queue has room, a ReleaseAck at once, and a Grant beat
   in any cycle in which no probe or eviction read holds the beat's bank
   (Section 5.8). The home accepts C and E without waiting for a transfer on
   A or D.
2. The home runs one transaction per line at a time. It sends no probe of a
   line to a cache between its Grant of that line to that cache and the
   GrantAck.
3. The cache sends at most one Acquire per MSHR, none for a line while a
   Release of that line waits for its ReleaseAck, and never evicts a line
   that an MSHR is upgrading.
4. A probe of a line held in the writeback buffer is answered after that
   line's Release has gone out on C, and reports held N. C keeps its order,
   so the home sees the Release first. A ProbeAck never passes a Release of
   its own line that was waiting for C before the ProbeAck was ready.
5. NtoS may be granted S or U. NtoU and StoU are granted U. A Grant carries
   data unless the home's directory lists the cache as holding the line,
   which is the case only for an StoU whose S copy is still held. A Grant
   without data finds the line in S in the cache.
6. Dirty data leaves the cache only in a ProbeAck or a Release. A ProbeAck
   or Release carries data exactly when the line was M. A clean line is
   released without data, so the directory stays exact.
7. A ProbeAck reports what the cache held and keeps. For toN the state kept
   is N. For toS a line in U or S is kept in S, and a line not held reports
   N and N.
8. Each Grant is answered by exactly one GrantAck, after its last beat.

The cache has no error responses. A Grant to an idle MSHR, a ReleaseAck to
an entry whose Release has not gone out, a dataless Grant for a line not
held in S, or a Grant without data for an upgrade whose S copy a probe took
are protocol errors. The bound checkers assert them, and the RTL ignores
them.

5. Behaviour
============

5.1 Loads
---------

A load request in cycle ``t`` is answered in ``t+2``. The first of the
following cases that applies gives the answer.

======  ====================================================  ==============
Order   Case                                                  Answer
======  ====================================================  ==============
1       A fill with data writes the tag arrays in cycle       Replay
        ``t``, the cycle before its fill signal (an upgrade   (TAG_WRITE)
        granted without data writes only the state and
        replays no load, Section 5.2)
2       Line valid, plain load, the row is in the write       Replay
        queue                                                 (WQ_ROW)
3       Line valid, plain load, its bank not granted          Replay (BANK)
4       Line valid, plain load                                Hit
5       Line valid, locked load, the lock is held             Replay
                                                              (LOCK_BUSY)
6       Line valid, locked load, line chosen as a victim      Replay
                                                              (LEAVING)
7       Line in E or M, locked load, the row is in the write  Replay
        queue or its bank not granted                         (WQ_ROW or
                                                              BANK)
8       Line in E or M, locked load, a state write to the     Replay
        line in cycle ``t+1`` or ``t+2``                      (LOCK_HIT)
9       Line in E or M, locked load                           Hit, lock set
10      Line in S, locked load                                As cases 11
                                                              to 13, StoU
11      An MSHR not yet filled holds the line                 Miss, its id
12      The writeback buffer holds the line                   Replay
                                                              (WB_LINE)
13      Otherwise                                             Miss with a new
                                                              MSHR, or replay
                                                              (Section 5.5)
======  ====================================================  ==============

A plain load hits in S, E or M, also when the line is a chosen victim or an
MSHR upgrades it. Every state write that can meet a locked hit comes from a
probe or an eviction of its line, whose line read holds the load's bank in
the cycle of the write (Section 5.10), so such a load replays BANK and case 8
is not seen at the ports. The case is kept as a guard. A hit returns the word as it is after every drain accepted
before cycle ``t`` and every fill signalled up to cycle ``t``. A load request
in the cycle of an invalidation of its line, or in the cycle before it, may
hit with the old data.

Two loads in one cycle to different banks both proceed. Two loads to one
bank and the same row are served by one read. Two loads to one bank and
different rows cannot both be read, so one of them replays (BANK), and the
ports take turns.

5.2 Fills
---------

``l1fill_valid`` names an MSHR in the cycle after its fill writes the line's
state, and a load requested in the cycle of the fill signal or later hits or
misses on its own merit. A fill whose Grant carried data writes the tag in
the same cycle as the state, and a load requested in that cycle replays
(TAG_WRITE). An upgrade granted without data keeps its tag, writes only the
state and signals a fill like any other. A load requested in the cycle of
that state write is answered on the new state, in which a locked load of the
line can hit and set the lock (case 9 of Section 5.1). Every MSHR named in
a miss response is later named by exactly one fill, and a miss response never
names an MSHR whose fill was already signalled. A miss may be answered in the
same cycle as the fill of its MSHR, and the core then retries.

5.3 Drains
----------

``l1dr_req_ready`` is a flop. It is low in the following cycles:

- before the ports work (Section 2)
- when fewer than two write-queue entries will be free
- while a probe or an eviction waits for the write queue to hold no row of
  its line, and in the cycle in which it takes the pipe
- in the two cycles of a fill's tag and state write (its tag read and its
  write), also for an upgrade granted without data

A drain accepted in cycle ``a`` is answered in ``a+2``. The first of the
following cases that applies gives the answer, which is decided in ``a+1``.

======  ====================================================  ==============
Order   Case                                                  Answer
======  ====================================================  ==============
1       Unlocking write (kind 2)                              Ack, writes,
                                                              clears the
                                                              lock
2       The thread is inside a refusal window (Section 5.4)   Retry (WINDOW)
3       Line in E or M, not chosen as a victim                Ack, the line
                                                              becomes M
4       Line chosen as a victim                               Retry
                                                              (LEAVING)
5       The writeback buffer holds the line                   Retry
                                                              (WB_LINE)
6       An MSHR not yet filled holds the line                 Miss, its id
7       Otherwise                                             Miss with a new
                                                              MSHR (StoU for
                                                              a line in S,
                                                              NtoU for a line
                                                              not held), or
                                                              retry (Section
                                                              5.5)
======  ====================================================  ==============

An ack means the write took place at acceptance: a load requested in
``a+1`` or later returns it. An SC is acked exactly in case 3. A drain to a
line invalidated in the same or an earlier cycle gets a miss or a retry.
Drains of one thread are answered in order of acceptance.

5.4 Refusal windows
-------------------

A miss or retry of a drain of thread ``t`` that is not itself inside a window
of ``t`` opens a window. Every later drain of ``t`` accepted up to and
including the cycle of the refusing response is answered retry (WINDOW), and
those retries open no window. The first drain of ``t`` accepted after that
cycle is answered on its merit, because the LSU withdraws its offers at the
rewind and resends the refused store first. If the resend is refused, it
opens a new window. The other thread's drains are not affected.

5.5 Allocation
--------------

One MSHR is allocated a cycle for the whole cache. Load port 0, load port 1
and the drain take turns in round-robin order among those that need an
allocation in the cycle. A requester that does not get its turn replays or
retries (ALLOC). The requester that gets it replays or retries when no MSHR
is free (MSHR_FULL), when no way of the set can be a victim (NO_VICTIM), or
when the victim is valid and no writeback buffer entry is free (WB_FULL), in
that order of checks.

The turn moves on after every cycle in which any requester needs an
allocation, also when the requester on turn is refused, and a freed MSHR is
held for no requester. The turns therefore give no bound on the MSHRs that
loads can take while a drain waits for one, and none is specified. While both
load ports need an allocation in every cycle, they hold the turn alternately,
and a drain that needs one in the cycle after a turn of port 0 loses the turn
to port 1 without changing that order. A drain that tries at a fixed even
interval, such as a lone store resent in every fourth cycle, then holds the
turn at most once, and that turn is refused (MSHR_FULL) unless an MSHR is
free in its cycle. The drain's wait ends when one of its tries meets both the
turn and a free MSHR, which depends on the load traffic and on when MSHRs are
freed.

An MSHR for StoU keeps the line's own way. Any other MSHR chooses a victim
way among the ways of the set that no MSHR reserves, that are not locked and
that are not the way of a locked load in flight: the lowest invalid way if
there is one, else the pseudo-LRU choice. From the allocation until its
eviction the victim is leaving (cases 6 of Section 5.1 and 4 of Section
5.3).

The pseudo-LRU state of a set is a tree of seven bits in heap order. Bit 0 is
the root, node ``n`` has ways of lower number under child ``2n+1`` and ways of
higher number under child ``2n+2``, and bits 3 to 6 choose within the way
pairs 0-1, 2-3, 4-5 and 6-7. A bit points to the side of the next victim (0
lower, 1 upper). A touch points every node on the path of its way away from
that way. A load that hits with its bank granted touches its way in its
second cycle, an acked drain and the tag and state write of a fill touch in
the second pipe cycle, and touches of one set in one cycle apply in the order
load port 0, load port 1, pipe. A touch made in cycle ``c`` is seen by victim
choices from cycle ``c+2``. The victim choice walks the tree from the root,
following each bit unless the side it points to holds no eligible way.
Reset clears every bit.

5.6 Evictions and fills
-----------------------

A valid victim is evicted in order with the drains. Its state becomes
invalid (invalidation port), a dirty line is read, and the line is released
on C from the state held at that time. A probe in between may have taken the
line or left it in S. A clean line is released without data, and a line
that a probe took is not released. The Acquire goes out after the eviction
has read the line, or at once when the way was invalid.

Grant data beats are written into the banks as they arrive. After the last
beat the tag and the state are written, and after a Grant without data the
state alone. The fill port names the MSHR in the next cycle, GrantAck goes
out on E, and the MSHR is free again once E has taken the GrantAck.

5.7 Probes
----------

Probes are served in order of arrival, one at a time. A probe waits in the
probe queue while any of the following holds:

- its line is locked, or a locked load of the line is in its second or
  third cycle
- its line is in the writeback buffer and the Release has not gone out
- fewer than 32 cycles have passed since the fill signal of an MSHR of its
  line that a store, an SC or a locked load allocated
- the previous ProbeAck has not gone out

It then holds drain ready low until the write queue holds no row of its
line, takes the pipe, and answers on C by rule 7 of Section 4.2. A probe toN
of a held line names it on the invalidation port. A probe toS leaves a line in
E or M in S. A probe toN of a line in S that an MSHR upgrades takes the S
copy, and that MSHR's Grant then carries data.

5.8 Lock
--------

The hit of a locked load sets the lock on its line in the response cycle.
The unlocking write clears it in the cycle after its acceptance. While the
line is locked it is never a victim, probes of it wait in the probe queue
(so B can back up), and it is never named on the invalidation port.

5.9 Invalidation port
---------------------

``l1inv_valid`` names a line in the cycle in which its state becomes
invalid, for a probe toN of a held line or for the eviction of a valid
victim. The state reads invalid from the next cycle. At most one line is
named in a cycle, and every change of a line from valid to invalid is named
exactly once.

5.10 Banks
----------

Each bank has one port. In each cycle it serves the first of the following
users that asks for it:

1. A probe or eviction in its second pipe cycle, which holds both banks of
   its set for that cycle, whether or not it reads them.
2. A Grant beat (D ready is low for a beat whose bank such a read holds).
3. Loads.
4. The write queue (one read or write of a row a cycle).

No requester waits without bound. A write-queue request that has waited 8
cycles takes its bank ahead of loads. A load port that was refused its bank 4
times in a row keeps the write queue off that bank at its next request,
because the other thread's drains do not stop while this thread's load
waits.

The bounds are summarized in the following table.

===============================================  ============================
Bound                                            Value
===============================================  ============================
Write-queue head wait before it goes ahead of    8 cycles
loads
Bank refusals in a row before the write queue    4
yields a bank to a load port
Probe hold after a fill for a store, SC or       32 cycles
locked load
Grant beat wait on D                             1 cycle for each probe or
                                                 eviction read of its bank
===============================================  ============================

5.11 Throughput
---------------

Every hit is answered in ``t+2``. Two loads a cycle to different banks, or to
one row, hit without replay. One drain a cycle is accepted for stores to
lines held in E or M, sub-word stores included, when successive stores write
one row or rows of different banks. The write queue keeps a written row as a
clean copy until the next probe, eviction or fill takes the pipe, so a later
store to that row needs no read. A stream in which every store writes a row
that the queue does not hold (more than four rows in rotation) takes a read
and a write per row and drains at about half that rate.

5.12 Coherence order
--------------------

The coherence order of each line is the home's order of Grants and probes. An
acked store is in the cache's copy of its line from its acceptance. It
becomes visible to other caches when the line leaves in a ProbeAck or a
Release. At every cycle at most one cache holds a line in U, and no other
cache holds it at all while one does.

6. Observation points
=====================

Tests may read the following nets of ``nas_dc`` by hierarchical reference.
They are not ports and carry no protocol.

==================  =====  ==================================================
Net                 Width  Meaning
==================  =====  ==================================================
``dc_ld_cause``     2x4    Per load port, in the response cycle: the replay
                           cause, 0 when the answer is not a replay
``dc_dr_cause``     4      In the drain response cycle: the retry cause, 0
                           when the answer is not a retry
``dc_mshr_busy``    8      Bit ``i`` is high while MSHR ``i`` is in use
``dc_wq_busy``      4      Bit ``i`` is high while write-queue entry ``i``
                           holds a row
==================  =====  ==================================================

The cause codes are given in the following table.

=====  ===========  =========================================================
Code   Name         Cause
=====  ===========  =========================================================
1      TAG_WRITE    A fill wrote the tag arrays in the request cycle
2      BANK         The bank was taken by another user
3      WQ_ROW       The row is in the write queue
4      MSHR_FULL    No MSHR free
5      NO_VICTIM    No way of the set can be a victim
6      WB_FULL      The victim is valid and no writeback entry is free
7      WB_LINE      The line is in the writeback buffer
8      ALLOC        Another requester had the allocation turn
9      LEAVING      The line is a chosen victim
10     LOCK_HIT     A locked load met a state write to its line
11     LOCK_BUSY    The lock is held
12     WINDOW       The drain's thread is inside a refusal window
=====  ===========  =========================================================
