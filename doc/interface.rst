==========================================
Nasturtium-LSU Interface Specification
==========================================

1. Overview
===========

Nasturtium-LSU (``nas_lsu``) is the load-store unit of a two-thread RV64 core
under the RISC-V weak memory model (RVWMO). It takes up to two memory ops per
cycle from dispatch, receives their operands out of order, executes loads on
two load pipes and store addresses on one store-address pipe, writes load
values back, reports store completion, and drains committed stores to the L1
data cache in program order per thread. Store-to-load forwarding is steered
by a learned predictor. A load whose predicted store was wrong is detected by
the block and reported to the ROB as an ordering-flush request.

All neighbours are inside the core: dispatch and the ROB, the L1 data cache,
and a register port. This document specifies what is seen at the ports of
``nas_lsu``. It is complete enough to build a reference model and tests from.

The sizes in the following table are fixed.

=======================================  =====================================
Item                                     Value
=======================================  =====================================
Threads                                  2
Load queue (LQ) entries                  64, at least 16 per thread
Store queue (SQ) entries                 48, at least 12 per thread
Loads or stores held by one thread       at most 48 loads, at most 36 stores
Dispatch slots, commit slots             2, 2
Load pipes, store-address pipes          2, 1
Physical address                         56 bits
Data path                                64 bits (8-byte word)
L1 line                                  64 bytes
ROB tag                                  8 bits, compared within a thread
MSHR id                                  4 bits
=======================================  =====================================

2. Clock and reset
==================

The block has one clock ``clk`` (400 MHz) and one active-low reset
``rst_n``, asserted asynchronously. Internally the release of ``rst_n`` is
synchronized by two flops, so the block leaves reset on the second rising
edge of ``clk`` after ``rst_n`` rises.

While the block is in reset, no port accepts a transfer and every valid and
ready output is low: ``disp_ready``, ``disp_resp_valid``, ``wb_valid``,
``cmpl_valid``, ``ordf_valid``, ``l1ld_req_valid``, ``l1dr_req_valid``,
``reg_req_ready`` and ``reg_resp_valid``. Inputs received in reset have no
effect. ``disp_ready`` and ``reg_req_ready`` rise in the third cycle after
``rst_n`` rises (counting the first rising edge with ``rst_n`` high as edge
one, they are high after edge three). The first cycle in which they are high
accepts a dispatch or a register request like any later cycle.

After reset the queues are empty, the predictor holds no valid entry, all
counters are zero and the registers hold their reset values. The contents of
the predictor's SRAM are never used after reset.

The L1 data cache is reset whenever the block is. Both run on the one core
clock, and some L1 state ends only with a later request of the block, such
as the lock between an AMO's locked hit and its unlocking write, or a
thread's refusal of drains until the refused store is sent again.

3. Conventions
==============

Multi-slot ports are packed vectors. Slot or pipe ``n`` of a field ``W`` bits
wide is ``[n*W +: W]``. A single-bit field per slot is bit ``n``.

ROB tags are 8-bit counters per thread. Tag ``a`` is older than tag ``b`` of
the same thread when ``(a - b) mod 256`` is 128 or more. "Younger or equal"
means not older.

Op kinds on ``disp_kind`` are: 0 load, 1 store, 2 LR, 3 SC, 4 AMO, 5 FENCE.
Sizes on ``disp_size`` are log2 of the byte count (0 byte, 1 half, 2 word,
3 double). An access of size ``n`` must be aligned to ``2**n`` bytes.

Trap causes use the RISC-V exception codes in the following table.

=====  ======================================================================
Code   Use
=====  ======================================================================
4      Load address misaligned
5      Load access fault (any of address bits 63 to 56 set)
6      Store or AMO address misaligned (also LR, SC and AMO)
7      Store access fault (any of address bits 63 to 56 set)
=====  ======================================================================

An access that is both misaligned and out of range reports the misaligned
cause.

4. Ports
========

4.1 Dispatch
------------

The dispatch port carries up to two ops per cycle. Each slot has its own
thread. When both slots are of one thread, slot 0 is the older op.

=======================  ===  =======  ======================================
Port                     Dir  Width    Meaning
=======================  ===  =======  ======================================
``disp_valid``           in   2        Slot holds an op
``disp_thread``          in   2x1      Thread of the op
``disp_kind``            in   2x3      Op kind
``disp_size``            in   2x2      Access size
``disp_signed``          in   2x1      Load value is sign-extended
``disp_pc``              in   2x64     PC of the op
``disp_rob_tag``         in   2x8      ROB tag of the op
``disp_amo_op``          in   2x4      AMO operation
``disp_aq``              in   2x1      Acquire bit of LR, SC and AMO
``disp_rl``              in   2x1      Release bit of LR, SC and AMO
``disp_fence_pred``      in   2x4      FENCE predecessor set {I,O,R,W}
``disp_fence_succ``      in   2x4      FENCE successor set {I,O,R,W}
``disp_ready``           out  2x1      Per thread: ops of the thread are
                                       accepted this cycle, within its room
``disp_lq_room``         out  2x2      Per thread: LQ entries the thread may
                                       take this cycle (0 none, 1 one, 2 two
                                       or more)
``disp_sq_room``         out  2x2      Per thread: SQ entries the thread may
                                       take this cycle, coded as above
``disp_resp_valid``      out  2        Slot was accepted in the previous
                                       cycle
``disp_resp_lq_idx``     out  2x6      LQ index of an accepted load
``disp_resp_sq_idx``     out  2x6      SQ index of an accepted store
=======================  ===  =======  ======================================

A slot is accepted when ``disp_valid`` is set and ``disp_ready`` of its
thread is high, unless a flush of the same thread is presented on the flush
port in the same cycle. In that case the op is dropped, is not answered on
``disp_resp_valid``, and must be dispatched again after the flush. Ready and
room are flop outputs. In one cycle the dispatcher must not present more
loads of a thread than its ``disp_lq_room``, nor more stores of a thread
than its ``disp_sq_room``. The block may assume this and does not check it
at run time. Any set of ops within the room of each thread is accepted
together. A thread whose share is full never holds back the other thread.

Room is worked out for both threads together, so that ops presented by both
threads within their rooms always fit. Room 1 or 2 is offered from the
thread's unused minimum first and from the shared pool after it. The pool
entries offered to the two threads in one cycle never exceed the free pool
entries beyond both threads' unused minimums. When fewer than four such
entries are free, they are split between the threads, and the thread that
gets the odd entry alternates from one such split to the next. A thread can
therefore reach exactly its minimum plus whatever the pool holds for it, one
op at a time or two. Room may be lower than the free entries for a cycle
after entries are taken or returned.

A thread contends for a queue in a cycle when, in one of the 128 cycles
before, one of its ops that takes an entry of that queue was accepted and the
thread held at least its minimum less one (15 LQ or 11 SQ entries) in the
cycle after that acceptance. While a thread contends for a queue and holds
fewer than half of the queue's entries (32 LQ or 24 SQ entries), the other
thread is offered no pool entry of that queue when it holds half of them or
more, and the contending thread is offered the free pool entries, up to a room
of two, unless its ready is low or it is flushed in that cycle. For this rule
and the split above, a thread holds an entry from the cycle after its
acceptance up to and including the cycle after its return (commit of a load,
drain ack of a store, or the cycle after the flush that removes the op, while
an SC or AMO returns its entry through the drain path after its commit,
Section 4.9). A thread whose stores drain slowly therefore cannot keep more
than about half of the SQ from a thread that keeps dispatching stores. A
thread that has not taken an entry of a queue near its minimum for 128 cycles
does not hold the other thread back from its maximum.

``disp_ready[t]`` is low in the cycle after the flush port carries a flush of
thread ``t``, and for a few cycles while the predictor is trained (both
threads). After an ordering-flush request of thread ``t``, ``disp_ready[t]``
stays low until the training of that violation is written or dropped, so the
re-executed load is dispatched with its new prediction. A wait hint (Section
5.2) never lowers ``disp_ready`` and never changes ``disp_lq_room`` or
``disp_sq_room``. Dispatch must not depend on ready rising at a given time.

``disp_resp_valid[s]`` is high in the cycle after slot ``s`` was accepted.
For a load it carries the LQ index, for a store the SQ index. The index is
used on the operand ports. An LR takes an LQ entry and counts as a load for
``disp_lq_room``. An SC or AMO takes an SQ entry and counts as a store for
``disp_sq_room``. A FENCE takes no queue entry and its index fields are
zero. LR, SC and AMO have size 2 (word) or 3 (doubleword). Each thread has
two FENCE trackers, and ``disp_ready[t]`` is low while both trackers of
thread ``t`` are busy.

4.2 Load operands
-----------------

Two load-operand ports deliver the base register value and immediate of
loads, in any order and from the cycle of the dispatch response on, once per
load. Either port may carry any LQ index, but the two ports must not carry
the same index in one cycle. There is no backpressure.

=================  ===  =======  ============================================
Port               Dir  Width    Meaning
=================  ===  =======  ============================================
``ldop_valid``     in   2        Operand transfer
``ldop_lq_idx``    in   2x6      LQ index from the dispatch response
``ldop_thread``    in   2x1      Thread of the load
``ldop_rob_tag``   in   2x8      ROB tag of the load
``ldop_base``      in   2x64     Base register value
``ldop_imm``       in   2x12     Immediate, sign-extended to 64 bits
=================  ===  =======  ============================================

The address is ``base + imm``. A transfer whose LQ entry is not allocated to
a load of that thread and ROB tag is dropped. This covers operands of a
flushed load that were already in flight. Operands of a flushed op may arrive
in any later cycle, as long as the same thread has not dispatched a new op
with the same ROB tag into the same entry.

4.3 Store operands and store data
---------------------------------

One store-operand port and one store-data port deliver the address operands
and the data of stores, independently and in either order, once per store.

===================  ===  ======  ============================================
Port                 Dir  Width   Meaning
===================  ===  ======  ============================================
``stop_valid``       in   1       Address operand transfer
``stop_sq_idx``      in   6       SQ index from the dispatch response
``stop_thread``      in   1       Thread of the store
``stop_rob_tag``     in   8       ROB tag of the store
``stop_base``        in   64      Base register value
``stop_imm``         in   12      Immediate, sign-extended
``stdata_valid``     in   1       Data transfer
``stdata_sq_idx``    in   6       SQ index
``stdata_thread``    in   1       Thread
``stdata_rob_tag``   in   8       ROB tag
``stdata_data``      in   64      Register value. The low ``2**size`` bytes
                                  are stored.
===================  ===  ======  ============================================

The drop rule of the load operands applies to both ports.

4.4 Load writeback
------------------

Each load pipe has a writeback port. A load writes back exactly once per
execution, either its value or a trap.

=================  ===  =======  ============================================
Port               Dir  Width    Meaning
=================  ===  =======  ============================================
``wb_valid``       out  2        Writeback
``wb_thread``      out  2x1      Thread
``wb_rob_tag``     out  2x8      ROB tag of the load
``wb_data``        out  2x64     Value, sign- or zero-extended from its size
``wb_trap``        out  2x1      The load traps, ``wb_data`` is zero
``wb_cause``       out  2x4      Trap cause
=================  ===  =======  ============================================

An LR writes back on this port like a load, its trap included. A load is
complete when it writes back. The value written back is final
unless the block later requests an ordering flush for the load, in which case
the ROB flushes it and the load executes again.

4.5 Completion
--------------

The completion port reports stores, SC, AMO and FENCE, and their traps.
There is no backpressure. Ops wait in the block until the port is free.

=================  ===  =====  ==============================================
Port               Dir  Width  Meaning
=================  ===  =====  ==============================================
``cmpl_valid``     out  1      Completion
``cmpl_thread``    out  1      Thread
``cmpl_rob_tag``   out  8      ROB tag
``cmpl_trap``      out  1      The op traps
``cmpl_cause``     out  4      Trap cause
``cmpl_data``      out  64     Result: 0 for an SC that succeeded and 1
                                for one that failed, the old memory value
                                for an AMO (sign-extended from 32 bits for
                                a word), zero otherwise. Zero whenever
                                ``cmpl_trap`` is set, also for an SC or
                                AMO.
=================  ===  =====  ==============================================

A store is reported once its address and data are present and its
pre-commit ordering check has finished. Any ordering-flush request caused by
the store is raised no later than the cycle in which the store is reported.
When the thread's request is held low after a transfer in that cycle
(Section 4.7), the request is raised no later than the cycle after the
answering flush instead, unless that flush removes the flagged load.
The ROB must not commit a store before it is reported.

4.6 ROB head, commit and flush
------------------------------

=================  ===  =====  ==============================================
Port               Dir  Width  Meaning
=================  ===  =====  ==============================================
``head_valid``     in   2x1    Per thread: the ROB head is valid
``head_rob_tag``   in   2x8    Per thread: ROB tag at the head
``cmt_valid``      in   2      Commit slot
``cmt_thread``     in   2x1    Thread of the committed op
``cmt_rob_tag``    in   2x8    ROB tag of the committed op
``flush_valid``    in   1      Flush
``flush_thread``   in   1      Thread to flush
``flush_rob_tag``  in   8      First ROB tag to remove
=================  ===  =====  ==============================================

The ROB commits memory ops of each thread in program order, at most two per
cycle and at most one store per cycle. A commit slot names the thread's
oldest uncommitted memory op. If both slots name one thread, slot 0 is the
older. A load or LR may be committed only after its writeback, and a store,
SC, AMO or FENCE only after its completion. Committing an op the block
answered with a trap is not allowed. ``head_valid`` and ``head_rob_tag`` name
the oldest uncommitted op of each thread, which LR, SC and AMO wait for
(Section 7).

A flush removes every uncommitted op of the thread whose ROB tag equals the
flush tag or is younger. Flushed ops produce no writeback, completion or
ordering-flush request from the cycle after the flush on. Their LQ and SQ
entries are free again two cycles after the flush. Committed stores are never
flushed and always drain. The ROB may flush at any time, including in the
cycle of a transfer on any other port.

4.7 Ordering-flush request
--------------------------

When the block finds that a load read a stale value, it asks the ROB to
re-execute the load and everything younger of its thread.

=================  ===  =====  ==============================================
Port               Dir  Width  Meaning
=================  ===  =====  ==============================================
``ordf_valid``     out  2x1    Per thread: a request is pending
``ordf_rob_tag``   out  2x8    ROB tag of the oldest load to re-execute
``ordf_ready``     in   2x1    The ROB takes the request
=================  ===  =====  ==============================================

A transfer is ``ordf_valid`` and ``ordf_ready`` high in the same cycle. Unlike
an ordinary valid/ready channel, the tag may change to an older load while
the request waits, and the request may drop when its load is flushed. The ROB
answers a transfer with a flush of the thread from ``ordf_rob_tag`` or an
older tag, in the cycle of the transfer or later. After a transfer, the
request of the thread stays low until that flush has been received. While a
request is valid, the ROB commits neither the named load nor any younger op
of the thread. From the cycle after a transfer up to and including the cycle
in which the ROB presents the answering flush, the ROB commits no op of that
thread at all, because an older load of the thread may have been flagged in
the meantime and cannot be requested before the flush.

4.8 L1 load ports
-----------------

Each load pipe has one L1 request port. A request is made in cycle ``t`` and
answered in cycle ``t+2``.

=====================  ===  ======  =========================================
Port                   Dir  Width   Meaning
=====================  ===  ======  =========================================
``l1ld_req_valid``     out  2       Load request
``l1ld_req_addr``      out  2x56    Physical address of the 8-byte word, bits
                                    2 to 0 zero
``l1ld_req_thread``    out  2x1     Thread of the load
``l1ld_req_lock``      out  2x1     Locked load of an AMO
``l1ld_resp_valid``    in   2       Response, exactly two cycles after each
                                    request
``l1ld_resp_status``   in   2x2     0 hit, 1 miss, 2 replay
``l1ld_resp_data``     in   2x64    The 8-byte word, for a hit
``l1ld_resp_mshr``     in   2x4     MSHR id, for a miss
=====================  ===  ======  =========================================

A hit returns the word as it is after every drain accepted before cycle
``t``. The L1 may answer any request with a replay, for example when both
ports address one bank in the same cycle. The block then retries the load
three or more cycles later. A request whose load was flushed meanwhile is
still answered, and the answer is ignored.

A miss names an MSHR whose fill will be signalled later on the fill port.

=================  ===  =====  ==============================================
Port               Dir  Width  Meaning
=================  ===  =====  ==============================================
``l1fill_valid``   in   1      Fill done
``l1fill_mshr``    in   4      MSHR id
=================  ===  =====  ==============================================

A miss response never names an MSHR whose fill has already been signalled.
A miss and a fill of the same MSHR in the same cycle leave the load ready to
retry. After the fill the block retries the load, which may hit, miss again
or replay.

4.9 L1 drain
------------

Committed stores drain to the L1 in program order per thread.

=====================  ===  =====  ==========================================
Port                   Dir  Width  Meaning
=====================  ===  =====  ==========================================
``l1dr_req_valid``     out  1      Drain request
``l1dr_req_ready``     in   1      The L1 accepts the request
``l1dr_req_thread``    out  1      Thread of the store
``l1dr_req_kind``      out  2      0 store, 1 SC, 2 unlocking write of an
                                   AMO
``l1dr_req_addr``      out  56     Physical address of the 8-byte word, bits
                                   2 to 0 zero
``l1dr_req_data``      out  64     Data in byte lanes of the word
``l1dr_req_mask``      out  8      Byte enables
``l1dr_resp_valid``    in   1      Response, exactly two cycles after each
                                   acceptance
``l1dr_resp_status``   in   2      0 ack, 1 miss, 2 retry
``l1dr_resp_mshr``     in   4      MSHR id, for a miss
=====================  ===  =====  ==========================================

The request follows valid/ready rules: once valid, it is held with the same
payload until accepted, unless the thread is rewound by a response in the
meantime. An ack means the write took place at acceptance. A miss or retry
means it did not. After a miss or retry of thread ``t``, the L1 answers every
later drain of ``t`` with retry until the refused store is sent again, and
the block sends the refused store again: after a retry at once, after a miss
once the fill of its MSHR is signalled. Drains are pipelined, so a new
request may be sent before earlier ones are answered. When both threads have
stores to drain, they take turns, and a thread that waits for a fill does not
hold the port. A drain to a line that the L1 invalidates in the same or an
earlier cycle gets a miss.

A store has drained from the cycle in which the ack of its drain arrives.
The SQ entry of an ordinary store is returned at that ack. The entry of an
SC or AMO stays after the op's outcome until its commit, and then leaves
through the drain path in its thread's drain order without a request on the
port. Until then it counts against the thread's ``disp_sq_room``.

4.10 L1 invalidation
--------------------

===================  ===  =====  ============================================
Port                 Dir  Width  Meaning
===================  ===  =====  ============================================
``l1inv_valid``      in   1      The L1 loses a line (snoop or eviction)
``l1inv_line``       in   50     Physical address bits 55 to 6 of the line
===================  ===  =====  ============================================

An invalidation may arrive in any cycle, at most one per cycle. The
coherence rule of Section 5.3 applies to it.

4.11 Register port
------------------

===================  ===  =====  ============================================
Port                 Dir  Width  Meaning
===================  ===  =====  ============================================
``reg_req_valid``    in   1      Register request
``reg_req_ready``    out  1      The request is accepted (a flop, high out
                                 of reset)
``reg_req_write``    in   1      Write, else read
``reg_req_addr``     in   8      Byte offset, a multiple of 8
``reg_req_wdata``    in   64     Write data
``reg_resp_valid``   out  1      Response, one cycle after an accepted
                                 request (reads and writes)
``reg_resp_rdata``   out  64     Read data, zero for writes
===================  ===  =====  ============================================

5. Behaviour
============

5.1 Load values
---------------

Every load that is committed returns, byte for byte, the value of the
youngest older store of its own thread to that byte, or where there is none,
the value of memory. More exactly, the byte is the store's when the store
had not been acknowledged on the drain port before the cycle of the load's
last L1 request, nor in it. When the store was acknowledged before that
cycle, the byte is the L1's byte as returned to that request, which includes
every drain accepted before it. When the store was acknowledged in the cycle
of the request itself, the byte is either the store's or the L1's byte of
that request. A load never returns
data of the other thread's stores before they are written to the L1, and
never forwards from another thread. Values written back for a load that is
later flushed are not checked.

The block may write back a load before older stores of the thread have their
addresses. When such a store turns out to write bytes of the load, the block
raises an ordering-flush request for the load (or an older load) within the
time given in Section 4.5.

5.2 Latency
-----------

The L1 request of a load is made one cycle after the load is selected for
issue. Latency is counted from the first select of an execution. A load that
fixes its value writes back in one of the latency classes of the following
table.

===========================================  ================================
Load                                         Writeback after the first select
===========================================  ================================
Hits in the L1                               4 cycles
Takes all its bytes from its first           4 cycles
predicted store
Takes all its bytes from the store           5 cycles
compared in its second slot
===========================================  ================================

A load whose bytes are only partly written by the older store it reads waits
until that store has drained and then executes again. A load that misses
waits for its fill.

A load may have a second predicted store, the next older one that its
prediction names. Such a load takes two comparison slots of its pipe, so the
pipe selects no load in the cycle after its select. When the first predicted
store is completed and writes none of the load's bytes, a second store is
compared in the next cycle. When that store writes all of the load's bytes,
the load forwards from it, and when it writes only some, the load waits for
it to drain. Otherwise the L1 value is written back in the usual cycle. No
third store is compared.

The store compared in the second slot is chosen by address where the block
can. Each thread has a store index table of 32 buckets with four ways each.
A way holds one store of the thread whose address has resolved and which has
not drained, with its byte mask and a partial tag of its 8-byte word. SC,
AMO and trapped stores are never held. For the word address ``w`` (physical
address bits 55 to 3), the bucket and the partial tag are given in the
following table.

=============  ==============================================================
Item           Definition
=============  ==============================================================
Filter bucket  ``f`` (7 bits), the XOR of ``w[6:0]``, ``w[13:7]`` and every
               further 7-bit slice of ``w``, the last one padded with zeros
Table bucket   ``f[4:0] ^ {3'b000, f[6:5]}`` (5 bits)
Partial tag    ``w[20:5] ^ w[36:21] ^ w[52:37]`` (16 bits)
=============  ==============================================================

Stores of one word therefore share a bucket and a partial tag. Two words of
one aligned 16 MiB region never share both, because equal partial tags give
them equal bits ``w[20:5]``, and their table buckets then differ by the XOR
of their bits ``w[4:0]``. Words further apart can share both.

A bucket holds the four youngest such stores. A store leaves the table when
its drain is acknowledged or a flush removes it. The table takes the address
of a store in the third cycle after its transfer on the store-operand port,
in the order of the transfers, and treats a store whose drain is
acknowledged in the same cycle as no longer held. A load whose L1 request is
in a later cycle sees the result. When the bucket of the store holds four
stores and at least one of them is older than it, the store is held and the
oldest of the four is dropped. When all four are younger, the store itself
is dropped. A store that would be older than every store its bucket holds is
left out when a store of its bucket that was dropped or left out before is
younger than it and has not drained.

Each thread has a floor for every table bucket and one word floor. A store
that is dropped or left out goes to the word floor of its thread when that
floor is free or holds the store's bucket and partial tag, and to the floor
of its bucket otherwise. The word floor is free before it takes its first
store, and again from the cycle after every store it has taken has drained.
It holds the bucket and partial tag of the store that it takes while free.
In these rules a store that a flush removed is taken as younger than the
store that takes its place in program order, and as not drained until that
store has drained.

The second compared store is the youngest store of the load's bucket that is
older than the load, is not the first predicted store, has the load's
partial tag and writes at least one of the load's bytes. Where there is
none, it is the second predicted store. Two words of one bucket with equal
partial tags, which lie in different 16 MiB regions, are not told apart, so
the store chosen can be at another word. It is then compared like any other
store, and the load reads the L1. A store drained before the cycle of the
load's L1 request, one removed by a flush, an SC and an AMO are never chosen
by address.

A load may also find that older stores of its thread which have finished
their ordering check, but have not drained, may write its word. The block
counts such stores per filter bucket (128 buckets per thread). The load then
writes nothing back, waits until those stores have drained, and executes
again. A load that took all its bytes from a store, in either comparison
slot, does not wait in cases 1 to 4 below, and a load that took none of its
bytes from a store does not wait in case 5:

1. No store after that store had finished its ordering check at the load's
   select.
2. That store is the last store of its thread before the load.
3. That store is the only counted store of the load's filter bucket.
4. That store is held by the load's table bucket, no other store held by
   the bucket that lies between it and the load has the load's partial tag
   and writes one of the load's bytes, and the thread has no SC or AMO in
   the SQ.
5. No store held by the load's table bucket that is older than the load has
   the load's partial tag and writes one of the load's bytes, no store that
   went to the floor of that bucket, or to the word floor of the thread with
   the load's bucket and partial tag, still counts, and the thread has no SC
   or AMO in the SQ.

Case 5 is judged on the table as it stands in the cycle of the load's L1
request, also for a load that compares a second store. A dropped or left-out
store counts there from the cycle after the table drops it or leaves it out
up to and including the cycle after its drain ack. For a store that a flush
removed, the drain ack of the store of its thread that takes its place in
program order is taken instead.

A load that waits for the filter names the youngest store of its table bucket
that is older than the load, has the load's partial tag, writes one of its
bytes and is not the store of the compare that decided its outcome (the first
predicted store, or the store of its second slot). When that store is neither
its first nor its second predicted store, the load leaves a wait hint, which
teaches the predictor the distance to that store, so that later instances of
the load compare it and forward. Each thread holds at most one pending hint,
and a newer hint of the thread replaces it. A hint is written into the
predictor only in a cycle in which no dispatch slot reads the predictor, and
never ahead of the training of a violation. It never lowers ``disp_ready``
and never changes either thread's room. A hint may be dropped, so a load can
wait for the filter in more than one instance.

Each load pipe makes at most one store-queue address comparison per cycle,
in either slot. The table's partial-tag matches are not store-queue address
comparisons. A load's partial tag is matched against the up to four stores
of its table bucket and against the word floor of its thread, and the
matches choose the second compared store, the stores that count for cases 4
and 5 above and the hint. They never decide a forward, and
``ldp_sq_cmp_event``, ``CNT_SQ_CMP0`` and ``CNT_SQ_CMP1`` do not count them.

5.3 Coherence
-------------

For each thread, an issued load to a line that is invalidated, or to a line
that the other thread's drain writes, is executed again through an
ordering-flush request when an older load of the same thread has not yet
fixed its value and has either no address yet or an address in the same
line.

A load fixes its value three cycles after its select, when it hits or
forwards from its first predicted store, and four cycles after it when it
forwards from the store compared in its second slot.

5.4 Threads
-----------

The 64 LQ and 48 SQ entries are shared. Each thread is guaranteed 16 LQ and
12 SQ entries, and the remaining 32 LQ and 24 SQ entries form a pool that a
thread may use while the pool has room beyond the other thread's unused
minimum (Section 4.1 gives the room rule). When both threads have loads
ready on one pipe, the pipe serves them in turn. Drains alternate between the
threads, and a thread whose oldest undrained store waits for a fill does not
hold the drain port.

The oldest load of a thread is selected at the latest in the fourth cycle in
which it is ready for issue. Ready means that its address is known and that
it waits on no store, fill, replay delay or drain.

5.5 Meeting cases
-----------------

The following table gives the outcome wherever two requests can meet on one
op, address or resource.

==========================================  ================================
Case                                        Outcome
==========================================  ================================
Flush and dispatch of one thread in one     The dispatched ops of that
cycle                                       thread are dropped
Flush and dispatch of the other thread      The other thread's ops are
                                            accepted
Flush and a store resolution that would     No request names a flushed
flag a violation                            load. A violating load that
                                            survives the flush is still
                                            requested.
Operand or data transfer for a flushed op   Dropped (Section 4.2)
Column clear and row write (a predicted     The store does not delay the
store completes while the load is           load
dispatched)
Miss response and fill of one MSHR in one   The load is ready to retry
cycle
Drain acceptance and invalidation of one    The L1 answers the drain with a
line in one cycle                           miss, the store is sent again
                                            after the fill
Two loads on one L1 bank in one cycle       Either may get a replay and is
                                            retried
Commit and flush in one cycle               Commits are of older ops, both
                                            take effect
Ordering-flush transfer and flush in one    The flush may be the answer to
cycle                                       the transfer
==========================================  ================================

5.6 L1 rules settled by the protocol models
-------------------------------------------

The protocol models (see the protocol model document) required the
following rules of the L1, which the testbench's L1 model follows.

1. Within one cycle the L1 takes a load read first, then an invalidation,
   then a drain write. A load request in the cycle in which its line is
   invalidated may hit with the old data.
2. A drain's answer is fixed when it is accepted. A refused drain starts the
   refuse-until-resent period of its thread at acceptance, and only the
   resend of that same store ends it.
3. A miss names the MSHR that holds the line in the response cycle. If that
   MSHR has already signalled its fill, the answer is a replay for a load or
   a retry for a drain instead.
4. A miss and a fill of the same MSHR in one cycle leave a drain ready to be
   sent again, as they do a load.
5. Every drain of the thread that is still in flight when a refusal is
   answered, including one accepted in that cycle, is answered with retry.

6. Registers
============

All registers are 64 bits wide. Counters count from reset, wrap at
``2**64`` and ignore writes.

======  ====================  ======  =======================================
Offset  Name                  Access  Meaning
======  ====================  ======  =======================================
0x00    ``CONTROL``           RW      Bit 0 training enable (reset 1),
                                      written by every write. While it is
                                      0, wait hints are dropped too. Bit 1
                                      clear-now: writing 1 clears the
                                      predictor, reads 0. Bits 63 to 2
                                      read as zero and ignore writes.
0x08    ``EPOCH_INTERVAL``    RW      Bits 31 to 0: cycles between
                                      predictor clears, 0 never (reset 0).
                                      Any clear restarts the interval. No
                                      cycles elapse while it is 0, so a
                                      write from 0 starts the count. Bits
                                      63 to 32 read as zero and ignore
                                      writes.
0x10    ``EPOCH_COUNT``       RO      Bits 31 to 0: predictor clears since
                                      reset
0x18    ``CNT_FORWARD``       RO      Loads that forwarded from a store
0x20    ``CNT_ORD_FLUSH``     RO      Ordering-flush transfers
0x28    ``CNT_COH_REPLAY``    RO      Coherence re-executions
0x30    ``CNT_SQ_CMP0``       RO      SQ address comparisons of pipe 0
0x38    ``CNT_SQ_CMP1``       RO      SQ address comparisons of pipe 1
0x40    ``CNT_TRAIN``         RO      Predictor training writes after
                                      violations. Wait hints are not
                                      counted.
0x48    ``CNT_TRAIN_DROP``    RO      Trainings after violations dropped
======  ====================  ======  =======================================

Other offsets read as zero and ignore writes. A counter read shows the
events up to two cycles before the cycle in which the request is accepted. A
new ``EPOCH_INTERVAL`` is compared with the elapsed cycles from the second
cycle after the write is accepted. A write while the count runs does not
restart it, and when the elapsed cycles already reach the new value, the
clear follows as soon as the new value applies. The C header
``include/nas_lsu_regs.h`` gives the same map.

7. Atomics and fences
=====================

7.1 LR and SC
-------------

An LR executes once it is the oldest uncommitted op of its thread on the
head ports and every older store of the thread has drained. It reads the L1
like a load, writes back on the load writeback port, and sets the thread's
reservation on the 8-byte granule of its address in the cycle of its L1
request. An LR with ``aq`` set is written back before any younger load of
its thread is selected.

An SC executes once it is at the head, its address and data are present and
every older store of the thread has drained. It is sent on the drain port
with kind 1 only in a cycle in which the thread's reservation is valid and
holds the SC's granule, and it succeeds exactly when that drain is acked.
The cycle that counts is the one in which the request is first presented.
From then on the request is held until accepted like any drain (Section
4.9), and the L1 answers an SC whose line it invalidated while the SC waited
with a miss. A miss or retry makes it check the reservation again: if the
reservation is still valid the SC is sent again (after the fill for a miss),
otherwise it fails without being sent. An SC that finds no valid reservation
at the start fails without being sent. The SC is then reported on the
completion port with ``cmpl_data`` 0 for success or 1 for failure, and
clears the reservation. The L1 never answers later drains of the thread with
retry because an SC was refused, and the thread's later stores drain
normally. No load takes its value from an SC. A load whose predicted store is
an SC waits until the SC has drained or failed, then executes and reads the
L1. It makes no L1 request while it waits. An SC with ``aq`` set is reported
before any younger load of its thread is selected.

The reservation of a thread is cleared in the cycle in which the other
thread's drain (any kind) to the same granule is accepted, or in which the
line is invalidated. A clear beats a set in the same cycle. Clears after an
SC's drain is accepted do not change its outcome.

7.2 AMO
-------

An AMO executes once it is at the head, its address and data are present and
every older store of the thread has drained. It reads the word with a
locked load (``l1ld_req_lock`` high) on an L1 load port, retrying after a
miss or replay as a load does. From the locked hit until its unlocking drain
(kind 2) is accepted, the L1 defers invalidations of the line, and the block
sends no other drain. The new value is the AMO operation applied to the old
value and the store data, in the AMO's size, and the unlocking drain writes
it. The L1 acks every unlocking drain. The old value, sign-extended from 32
bits for a word, is reported on the completion port. No load of the thread
younger than the AMO is selected before the unlocking drain is accepted. A
load whose predicted store is an AMO waits for it as for an SC.

The locked load takes the request slot of L1 load port 0 in a cycle after
one in which load pipe 0 selects no load. That cycle of pipe 0 does not
count towards the bound of Section 5.4.

=======  ========  ===============================================
Code     Name      New value
=======  ========  ===============================================
0        SWAP      Store data
1        ADD       Old value plus store data
2        AND       Bitwise and
3        OR        Bitwise or
4        XOR       Bitwise exclusive or
5        MIN       Signed minimum
6        MAX       Signed maximum
7        MINU      Unsigned minimum
8        MAXU      Unsigned maximum
=======  ========  ===============================================

7.3 Flushes and traps
---------------------

While an AMO or SC of a thread is at the head, the ROB sends no flush of that
op or older for that thread until the op has completed and been committed,
except for the op's own trap. A misaligned LR, SC or AMO traps with cause 6
(store or AMO misaligned) before any L1 access, an LR on the writeback port
and an SC or AMO on the completion port. An address beyond the physical
range traps as for loads and stores.

7.4 FENCE
---------

A FENCE is reported on the completion port without waiting, and orders the
ops of its own thread only. A load younger than the FENCE, with R in the
successor set, is not selected before every older load of the thread has
fixed its value, when R is in the predecessor set, and every older store of
the thread has drained, when W is in the predecessor set. Stores drain after
commit and in program order, so W in the successor set needs nothing more.
FENCE.TSO is treated as RW,RW, and the I and O bits count as R and W.

A tracker is busy from the dispatch of its FENCE until the FENCE has been
reported and, when its successor set holds R and its predecessor set R or W,
until the condition above holds. A FENCE without such sets orders nothing
but still takes a tracker until it is reported. Two FENCEs of one thread in
one dispatch group share one tracker with the union of their sets.

A load that waits for a FENCE, for an AMO, for an older LR or SC with
``aq``, or an LR that waits for the head, is not ready in the sense of
Section 5.4.

8. Observation points
=====================

Tests may read the following nets of ``nas_lsu`` by hierarchical reference.
They are not ports and carry no protocol.

========================  =====  ============================================
Net                       Width  Meaning
========================  =====  ============================================
``ldp_sq_cmp_event``      2      Bit ``p`` is high in a cycle in which load
                                 pipe ``p`` makes a store-queue address
                                 comparison
``ldp_fwd_event``         2      Bit ``p`` is high in the cycle in which a
                                 load on pipe ``p`` takes its value from a
                                 store
``lsm_sel_valid_c0``      2      Bit ``p`` is high in a cycle in which a load
                                 is selected for pipe ``p``
``ldp_walk_event``        2      Bit ``p`` is high in a cycle in which load
                                 pipe ``p`` compares the store of a load's
                                 second slot (chosen by address or its
                                 second predicted store)
``ldp_hint_event``        2      Bit ``p`` is high in a cycle in which load
                                 pipe ``p`` compares a load's second store
                                 chosen by address (a subset of
                                 ``ldp_walk_event``)
========================  =====  ============================================
