============================================
Nasturtium L1 Data Cache Microarchitecture
============================================

1. Design
=========

The L1 data cache (``nas_dc``) sits behind the L1 ports of the load-store
unit and is a coherent client of a home agent. Its ports and behaviour are
given by the cache's interface specification. This document describes how
the units produce that behaviour.

Two load pipelines (L0 to L2) read their own copies of the tag array and
share four data banks. One drain and probe pipeline (S0 to S2) reads a third
tag copy and is the only path by which a line changes state: drains, probes,
evictions and the tag and state writes of fills all pass through its second
stage, one per cycle. Every change of a line's valid or unique bit is
therefore made by one state port, which also drives the invalidation port.
Stores that hit go from the pipeline into a four-entry write queue, which
merges stores to one bank row and performs the read-modify-write of its head
whenever the bank is free, because the data macros have no write mask.

The cache runs on one clock with one active-low asynchronous reset. The
release of the reset is synchronized by ``nas_rst_sync``, and one more flop
(``dc_run``) starts the ports a cycle later.

2. Units
========

The top ``nas_dc`` holds the units in the following table and only wires
between them.

=================  ==========================================================
Unit               Contents
=================  ==========================================================
``nas_dc_tag``     Three tag copies on two ``fakeram7_64x256`` macros each
                   (``nas_dc_tag_ram``), line state and pseudo-LRU flops,
                   state port and invalidation port, tag read-merge write,
                   the lock
``nas_dc_data``    Four data banks on ``fakeram7_256x256`` macros
                   (``nas_dc_data_ram``), bank arbiter with the starvation
                   counters
``nas_dc_ldpipe``  Load pipeline, one instance per port, the locked load on
                   port 0
``nas_dc_stpipe``  Drain and probe pipeline, slot arbiter of the internal
                   operations, write queue, refusal windows
``nas_dc_mshr``    Eight MSHRs, line matching, allocation with victim
                   choice, Acquire, Grant beats, fill port, GrantAck
``nas_dc_probe``   Probe queue, its waits and hold table, ProbeAck
``nas_dc_wb``      Writeback buffer, Release, ReleaseAck, C-channel arbiter
=================  ==========================================================

3. Tag arrays and line state
============================

Each of the three tag copies holds 64 sets of eight 44-bit tags on two macros
of 64 rows by 256 bits. A macro row holds four ways in 64-bit slots, ways 0 to
3 in the first macro and 4 to 7 in the second. Copy 0 belongs to load port 0,
copy 1 to load port 1 and copy 2 to the drain and probe pipeline. The set
index of a load request goes from the port to its copy's address through the
write multiplexer only, because the LSU's request address arrives late in the
cycle.

The macros have no write mask, so a fill's tag write reads the row from copy
2 in the cycle before (the fill's S0), merges the new tag into its slot and
writes the row into the same macro of all three copies in S1. Drain ready is
low in both cycles, and load requests of the S1 cycle lose their tag read and
replay. Tag writes go one at a time, so no two merges overlap.

The valid, unique and dirty bits of every line and the seven pseudo-LRU bits
of every set are flops. Each reader registers its set as a one-hot select in
the cycle of the tag read (L0 or S0), so the state and pseudo-LRU reads of L1
and S1 start from flops. The state port writes valid and unique of one line a
cycle and clears its dirty bit. A drain hit sets the dirty bit directly,
which cannot meet a state write of the same cycle because both come from S1.

The pseudo-LRU bits form a tree in heap order with bit 0 at the root, and a
set bit points to the upper half as the next victim. Touches by load hits and
by the pipeline are registered and applied one cycle later, in the order port
0, port 1, pipeline, which keeps the late bank grant and the fill path off the
pseudo-LRU flops. A victim chosen in the cycle after a touch does not see it.

4. Load pipeline
================

The load pipeline has the stages of the following table.

=====  ======================================================================
Stage  Work
=====  ======================================================================
L0     Request, tag copy read, tag-write collision noted
L1     Tag compare and state check, MSHR, writeback-buffer and write-queue
       matches, allocation request, bank request, answer chosen and
       registered
L2     Bank row read, word selected, response driven, lock set
=====  ======================================================================

The bank request of L1 is made only for a load that can hit. Its row is
formed from the one-hot hit way, so the path from the tag compare to the bank
address is an AND-OR of eight terms. The other replay causes come from flops
and are decided beside the compare.

A locked load on port 0 watches the state port in its L1 cycle. When the port
writes its line, the hit becomes a replay and the lock is not set. A state
write in its L2 cycle cannot occur, because a probe or eviction of the line
is refused at S0 while the locked load is in L1 or L2, and a fill never writes
a line held in E or M. The load pipeline's checker asserts this.

5. Drain and probe pipeline
===========================

5.1 Slots
---------

S0 is owned by an accepted drain or by one internal operation: a fill's tag
and state write, an eviction or a probe. An internal operation is taken into
a pending register in round-robin order, which lowers drain ready from the
next cycle. A fill uses the next slot and keeps ready low in its S1 too,
because copy 2 is written then. No internal operation is taken in a fill's
S1, so a second fill never reads a row that the first is writing. A probe or
an eviction waits until no drain is in S0 or S1 and the write queue holds no
unwritten bytes of its line, so every earlier drain's write is in the banks
before its line is read. At S0 it is checked once more against the lock and
against a locked load of its line in L1 or L2. If the check fails, the slot
is given back and ready rises, so that the unlocking write can pass. A
pending operation is also dropped when its requester withdraws it.

5.2 Stages
----------

S1 reads the eight tags of copy 2 and the state flops and decides the drain's
answer, the probe's report and state change, or the eviction's check. A
probe or eviction holds both banks of its set for this cycle and reads the
two half lines. S2 drives the drain response and hands the line data to the
probe unit or the writeback buffer.

5.3 Write queue
---------------

Each write-queue entry holds a bank row, its line address, 32 bytes of data
and a byte mask. A store that hits merges into the entry that holds its row,
also while that entry is writing, or takes a free entry. An entry reads its
row, folds the read data under its mask and then writes the full row. An
entry whose mask already covers the row skips the read. The queue makes one
bank request a cycle. Writes go before reads, entries are served in any
order, and a read waits for at most three writes.

After its write an entry stays as a clean copy of the row. A clean copy counts
as free and is not shown in ``dc_wq_busy``, and a later store to that row
needs only a write. Every probe, eviction or fill that takes the pipe drops
all clean copies, because only those operations let a bank row change outside
the queue (Grant beats write ways that an eviction or probe has emptied).
Loads replay only on rows that hold unwritten bytes.

5.4 Refusal windows
-------------------

Each thread has a window counter. A refused drain that is not inside a window
starts it, and it covers the drains of that thread accepted up to the
refusing response. The LSU resends the refused store first, so the drain
accepted after the window is answered on its merit.

6. MSHRs and writeback buffer
=============================

An MSHR moves through the phases of the following table.

=============  ==============================================================
Phase          Work
=============  ==============================================================
Evict          A valid victim waits for its eviction slot and the read of
               its line
Acquire        The Acquire waits for channel A
Grant          Beats are written into the banks as they arrive
Fill           The tag and state write waits for its slot
Ack            The fill port is signalled, then the GrantAck waits for E
=============  ==============================================================

The payload fields of an MSHR (line, grow, way, hold, victim tag and
writeback entry) follow the allocation inputs while the entry is idle, so
the allocation enable drives only the phase flops. No reader looks at an idle
entry. An MSHR stops matching from the cycle after its tag and state write,
and is busy but matches nothing until the GrantAck is taken. A victim stays
leaving until its eviction's S2.

Allocation takes one requester a cycle in round-robin order among load port
0, load port 1 and the drain pipeline. The victim of a set is chosen among
the ways that no MSHR reserves and that are neither locked nor the way of a
locked load in flight. An invalid way is taken first, and otherwise the
pseudo-LRU tree is walked, turning away from any subtree that holds no
eligible way. A valid victim reserves a writeback entry at allocation, so the
eviction never waits for one.

The writeback buffer holds a line from its eviction until the home's
ReleaseAck. The C-channel arbiter sends the ProbeAck first when both are
ready at a message boundary, and never interleaves the beats of two messages.
A probe can enter the pipe between an eviction's S1 and the cycle in which its
writeback entry is filled, and then reports the line as not held. So a
ProbeAck waits behind a Release of its own line that was ready before it, and
the home sees the Release first.

7. Data banks
=============

The bank arbiter serves, per bank, a probe or eviction line read first, then a
Grant beat, then loads, then the write queue. A line read holds both banks of
its set in its S1 cycle, decided from flops, so D ready and the arbiter do
not wait for a tag compare. Two loads of one row share the read. Two loads of
different rows of one bank take turns. A write-queue request that has waited 8
cycles goes ahead of loads, and a load port refused its bank 4 times in a row
keeps the write queue off that bank at its next request.

8. Probes
=========

Probes queue in arrival order. The head probe waits for the lock, for the
Release of its line to go out, and for the hold of a recent fill of its line
for a store, an SC or a locked load. It then asks the pipeline for a slot.
Only one probe is in flight, so its ProbeAck data needs one 512-bit buffer.
