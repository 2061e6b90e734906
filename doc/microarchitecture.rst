=====================================
Nasturtium-LSU Microarchitecture
=====================================

1. Design
=========

Nasturtium-LSU is the load-store unit of a two-thread RV64 core. It holds a
64-entry load queue (LQ) and a 48-entry store queue (SQ) shared by both
threads, issues loads to two load pipes, resolves store addresses in one
store-address pipe and drains committed stores to the L1 data cache.
Store-to-load forwarding follows the store-vector scheme of "A Scalable Low
Power Store Queue for Large Instruction Window Processors" (Sections 2.1 and
3). A predictor indexed by PC and thread gives each load a store-distance
vector at dispatch. The vector becomes the load's row in the load scheduling
matrix (LSM) and a one-hot forwarding prediction (FP). At issue a load reads
exactly one SQ entry through its FP and makes one address comparison. There
is no SQ address CAM. Ordering is guaranteed by two LQ searches per store that
apply the forwarding-store-tag rule of the same paper (Section 3).

The block runs on one clock with one active-low asynchronous reset, which is
released synchronously by ``nas_rst_sync``. Every unit is reset by the
synchronized reset.

2. Units
========

The top ``nas_lsu`` holds the units in the following table and only wires
between them.

=================  ==========================================================
Unit               Contents
=================  ==========================================================
``nas_alloc``      LQ and SQ free lists, per-thread counts and tags, dispatch
                   acceptance and response, commit matching, registered
                   flush and reclamation
``nas_pred``       Predictor table (two copies behind ``nas_pred_ram``), PC
                   and thread hash, valid flops, epoch timer, FP distance,
                   rotation, LSM row and FP generation, training
``nas_csr``        Register port, control and epoch registers, counters
``nas_lsm``        64 x 48 scheduling matrix, load age matrix, ready and
                   oldest-ready select per pipe with thread round robin
``nas_lq``         LQ entries, issue read ports, ordering checker
                   (resolution and pre-commit searches, recheck marks),
                   coherence search, ordering-flush requests, training
                   requests and the dispatch hold while they train
``nas_ldpipe``     Load AG, issue stages c1 to c4, L1 request, FP read and
                   single compare, FP1 compare of the forwarding walk,
                   merge, alignment, writeback (two instances,
                   ``PIPE_ID`` 0 and 1)
``nas_sq``         SQ entries, store-address pipe, store data, FP read ports,
                   completion, pre-commit search order, commit marking,
                   drain, searched-store filter
``nas_amo``        LR/SC, AMO and FENCE sequencing, drain and completion
                   port ownership
=================  ==========================================================

3. Common rules
===============

3.1 Tags
--------

Each thread numbers its loads and stores with 7-bit tags (a 6-bit index and a
wrap bit) that count up at allocation. Tag ``a`` is older than tag ``b`` of
the same thread when ``(a - b) mod 128`` is 64 or more. A load carries its
*store tail*, the tag that the next store of its thread would have received
when the load was allocated, so a store ``s`` is older than a load ``l``
exactly when ``s`` is older than the load's store tail. ROB tags are 8 bits
and are compared the same way within a thread, with 256 in place of 128.

3.2 Registered flush
--------------------

``nas_alloc`` registers the flush port. In the cycle after the flush
(``alloc_flush_f1``), every unit cancels the ops of that thread whose ROB tag
equals the flush tag or is younger: LQ and SQ entries assert their bit in
``lq_flush_kill`` and ``sq_flush_kill`` and clear their valid flop at the end
of that cycle, in-flight loads and pending searches, completions and training
of those ops are dropped, and no port names them from that cycle on.
Committed stores are never killed. ``nas_alloc`` returns the killed entries
to its free lists and rolls the thread's tails back in the same cycle.

3.3 Dispatch stages
-------------------

In D0 ``nas_alloc`` accepts up to two ops (``alloc_accept_d0``), takes free
entries and tags, and the LQ and SQ write the new entries at the end of D0.
``nas_pred`` presents each load's hash to its table copy in D0 (slot 0 reads
copy 0, slot 1 copy 1), reads the word in D1, and writes the LSM row and FP in
D2 (``pred_row_wr_d2``). A load is not ready before its row is written.

3.4 Issue stages
----------------

The issue stages follow one load selected in c0.

=====  ======================================================================
Stage  Work
=====  ======================================================================
c0     ``nas_lsm`` selects the oldest ready load per pipe (``lsm_sel_c0``),
       and the LQ marks it issued and forward-pending at the end of c0
c1     LQ read through the registered grant (``lsm_grant_c1``), L1 request,
       filter read, FP and FP1 registered
c2     SQ entry read through the FP, one address comparison, forward
       outcome to the LQ (``ldp_fwd_*_c2``) unless the load walks
c3     L1 response, outcome to the LQ (``ldp_res_*_c3``), merge, shift and
       sign extension, registered for writeback
c4     Writeback port
=====  ======================================================================

3.5 Forwarding walk
-------------------

A load with an FP1 walks when its FP store is valid, of its thread,
completed, and either at another 8-byte word or without a common byte with
the load. ``nas_lsm`` selected nothing on the pipe in the cycle after the
load's select, so c1 is empty when the load is in c2, and the c2 registers
still hold the load one cycle later. The pipe loads the FP1 one-hot into the
register that drives ``ldp_fp_c2`` and compares the FP1 store with the same
comparator in that cycle. The pipe does not walk when its c1 holds a load,
which the skip rules out. No deeper candidate is compared. The following
table gives the cycles of a walking load selected in cycle t.

=====  ======================================================================
Cycle  Work
=====  ======================================================================
t      Select. The pipe selects nothing in t+1.
t+1    c1 as for any load, FP and FP1 read from the LQ
t+2    FP compare. No forward outcome goes to the LQ.
t+3    FP1 compare on the same SQ read port (``ldp_walk_event``), forward
       outcome of the FP1 compare and the load's outcome to the LQ, both in
       this cycle. An L1 hit without an FP1 match is written into c4 as
       usual.
t+4    Writeback of the L1 value, cancelled from a register when the FP1
       compare matched. A forward from FP1 passes c3 a second time, without
       an outcome to the LQ.
t+5    Writeback of a forward from FP1
=====  ======================================================================

An FP1 store that covers the load forwards (``RES_BOUND``). One that writes
only some of its bytes makes the load wait for its drain
(``RES_WAIT_STORE``). Otherwise the L1 response decides, as for any load. A
filter wait set at the FP compare stays unless the load forwards from FP1
under the exemption of Section 6. The filter count is read in c1, so the FP1
compare uses the count registered at the FP compare. The write into c4 in
t+3 follows the registered outcome of the FP compare only, which keeps the
FP1 compare off the writeback enable. Each pipe makes at most one SQ address
comparison per cycle, and ``ldp_sq_cmp_event`` counts the FP1 compare as
well.

4. Interfaces between units
===========================

Signals are listed by their producer. Vectors over entries are indexed by the
physical entry number. Vectors over slots or pipes are packed, slot or pipe
``n`` at ``[n*W +: W]``.

4.1 nas_alloc
-------------

============================  ===============================================
Signal                        Meaning
============================  ===============================================
``alloc_accept_d0[s]``        Slot ``s`` is accepted this cycle (any kind)
``alloc_lq_wr_d0[s]``         Slot ``s`` is a load and takes LQ entry
                              ``alloc_lq_idx_d0[s]`` with load tag
                              ``alloc_load_tag_d0[s]``
``alloc_sq_wr_d0[s]``         Slot ``s`` is a store and takes SQ entry
                              ``alloc_sq_idx_d0[s]``
``alloc_store_tag_d0[s]``     A store's own tag, or a load's store tail. A
                              store in slot 0 of the same thread is older than
                              a load in slot 1.
``alloc_store_count_d0[s]``   For a load, the number of older stores of its
                              thread still in the SQ (at most 36)
``alloc_lq_commit[s]``        LQ entry ``alloc_lq_commit_idx[s]`` commits and
                              is freed at the end of the cycle
``alloc_sq_commit``           SQ entry ``alloc_sq_commit_idx`` commits (at most
                              one store per cycle)
``alloc_sq_head_tag[t]``      Tag of the oldest store of thread ``t`` still in
                              the SQ, or its store tail when it has none
``alloc_flush_*_f1``          Registered flush (Section 3.2)
``alloc_hold_ack``            No dispatch is accepted in this cycle because
                              ``pred_hold_req`` held both threads' ready low
============================  ===============================================

Ready is a flop per thread. It is high only when the thread can take two more
loads and two more stores within its share (Section 5), so any two ops
accepted in one cycle fit. It is low in the cycle after a flush of the
thread, while ``pred_hold_req`` is high, in the cycle after one in which
``pred_train_pending`` of the thread is high, and while ``amo_disp_ready`` of
the thread is low. The top drives ``pred_train_pending`` from
``lq_train_hold``. LR, SC, AMO and FENCE take no LQ or SQ entry in this
release.

Commit slot ``s`` of thread ``t`` with ROB tag ``r`` frees the thread's
oldest uncommitted load if its ROB tag is ``r``, or marks the oldest
uncommitted store if its ROB tag is ``r``, and otherwise does nothing (a
fence or an op without an entry). Two slots of one thread commit in slot
order.

4.2 nas_pred
------------

============================  ===============================================
Signal                        Meaning
============================  ===============================================
``pred_hash_d0[s]``           Predictor index of slot ``s`` (hash of PC and
                              thread), stored in the LQ entry for training
``pred_row_wr_d2[s]``         Writes LSM row ``pred_row_d2[s]``, one-hot
                              FP ``pred_fp_d2[s]``, one-hot FP1
                              ``pred_fp1_d2[s]`` and the walk flag
                              ``pred_walk_d2[s]`` of LQ entry
                              ``pred_row_lq_idx_d2[s]``. Each one-hot has zero
                              or one bit.
``pred_walk_d2[s]``           ``pred_fp1_d2[s]`` has a bit
``pred_hold_req``             Asks ``nas_alloc`` to hold dispatch so that the
                              table can be trained. The table is accessed for
                              training only in cycles with ``alloc_hold_ack``.
``pred_train_ready``          A training request is taken this cycle
``pred_train_pending[t]``     A training request of thread ``t`` is on the
                              request port or with the trainer
``pred_epoch_count``          Number of epoch bumps since reset
============================  ===============================================

The row holds bit ``e`` for every SQ entry ``e`` that is valid, of the load's
thread, older than the load, not completed, and whose distance
``(store tail - 1 - tag) mod 64`` is a set bit of the vector. The FP is the
entry at the FP distance, the lowest set vector bit below
``alloc_store_count_d0``, when that entry is still valid with the expected
tag. FP1 is the entry at the FP1 distance, the next set bit above the FP
distance and below the same count, under the same conditions. FP1 therefore
names an older store than the FP, and never the same entry. Either may point
to a completed store, and either is zero when its store has left the SQ by
D2. Row writes to an entry killed in the same cycle are ignored by the LQ and
LSM.

``pred_train_pending[t]`` is high from the first cycle in which a request of
thread ``t`` is on the request port until the cycle of its write to copy 1,
or until it is dropped or withdrawn. It is formed from ``lq_train_valid``,
``lq_train_thread`` and the trainer's state flops, so ``nas_alloc`` can hold
the thread's ready from it. A request of ``t`` waiting behind the other
thread's training keeps it high. A request still queued in the LQ behind the
request on the port is not seen by the predictor.

4.3 nas_lsm
-----------

============================  ===============================================
Signal                        Meaning
============================  ===============================================
``lsm_sel_c0[p]``             One-hot over 64 LQ entries, the load selected
                              for pipe ``p`` this cycle (combinational), valid
                              with ``lsm_sel_valid_c0[p]``
``lsm_grant_c1[p]``           ``lsm_sel_c0[p]`` registered
``lsm_older``                 Age matrix, bit ``i*64 + j`` set when entry
                              ``j`` is a valid load of the same thread older
                              than entry ``i``
============================  ===============================================

A load is ready when ``lq_issue_ok`` is set and its row has no bit left. Pipe
``p`` serves LQ entries with index parity ``p``. A column is cleared in every
cycle in which its SQ entry is not valid or is completed. The clear takes
priority over a row write in the same cycle.

Each entry keeps the walk flag written with its row. A load with the flag
compares its FP1 store in the cycle after its FP compare, so the cycle after
its select on pipe ``p`` is left empty on that pipe. A skip flop per pipe is
set at such a select and masks every ready bit of the pipe in the next
cycle. An empty cycle leaves the round robin as it was. The oldest ready
load of a thread is selected within four cycles: a skip, a walk load of the
other thread, a second skip, then the load.

4.4 nas_lq
----------

============================  ===============================================
Signal                        Meaning
============================  ===============================================
``lq_valid``, ``lq_thread``,  Per-entry state for allocation, age and the
``lq_rob_tag``, ``lq_size``   AG check
``lq_flush_kill``             Entries killed by the registered flush
``lq_issue_ok``               Entry is valid, its row is written, its address
                              (or trap) is present, and it is not issued,
                              bound or waiting
``lq_rd_*_c1[p]``             Fields of the entry granted to pipe ``p``, read
                              through ``lsm_grant_c1[p]``, FP and FP1
                              included. ``lq_rd_valid_c1`` is low when the
                              entry was killed.
``lq_psearch_done``           The pre-commit search of store
                              ``lq_psearch_done_tag`` of thread
                              ``lq_psearch_done_thread`` has reported, recheck
                              marks included: any violation it found is
                              already on ``ordf_valid``
``lq_train_*``                Training request (thread, predictor index,
                              distance), the head of a four-entry queue, held
                              until ``pred_train_ready``
``lq_train_hold[t]``          ``pred_train_pending[t]`` is high, or a training
                              request of thread ``t`` waits in the queue
============================  ===============================================

4.5 nas_ldpipe
--------------

============================  ===============================================
Signal                        Meaning
============================  ===============================================
``ldp_ag_wr_a2``              Writes address, byte mask and trap of LQ entry
                              ``ldp_ag_idx_a2``. Only sent when the entry is
                              still allocated to the operand's thread and ROB
                              tag.
``ldp_filt_*_c1``             Filter read (thread, 8-byte word address)
``ldp_fp_c2``                 One-hot FP of the load in c2, or its FP1 in the
                              cycle after a walking load's FP compare (zero
                              when none)
``ldp_fwd_*_c2``              Forward outcome of LQ entry ``ldp_fwd_idx_c2``
                              from the compare that decides: the FP compare,
                              or the FP1 compare of a walking load.
                              ``ldp_fwd_hit_c2`` when it forwards in full from
                              the store with tag ``ldp_fwd_tag_c2``, or when
                              it waits for a partly overlapping store, with
                              the tag of the store just before its store tail
``ldp_res_*_c3``              Outcome of LQ entry ``ldp_res_idx_c3``, for a
                              walking load with the FP1 compare of the same
                              cycle, one of
                              ``RES_BOUND`` (value fixed, written back in c4,
                              or in the next cycle after a forward from FP1),
                              ``RES_TRAP``, ``RES_MISS`` (waits for the fill
                              of ``ldp_res_mshr_c3``), ``RES_REPLAY`` (retries
                              after ``REPLAY_DELAY`` cycles),
                              ``RES_WAIT_STORE`` and ``RES_WAIT_DRAIN`` (wait
                              until ``alloc_sq_head_tag`` of the thread is not
                              older than ``ldp_res_wait_tag_c3``)
``ldp_sq_cmp_event``          One SQ address comparison made this cycle
``ldp_fwd_event``             One load forwarded this cycle (the cycle of its
                              outcome)
``ldp_walk_event``            The comparison of this cycle is an FP1 compare
============================  ===============================================

4.6 nas_sq
----------

============================  ===============================================
Signal                        Meaning
============================  ===============================================
``sq_valid``, ``sq_thread``   Per-entry state for rows, columns, FP checks and
                              allocation, with ``sq_tag``, ``sq_completed``
                              and ``sq_rob_tag``
``sq_fp_*_c2[p]``             Fields of the entry named by ``ldp_fp_c2[p]``,
                              read by an AND-OR over the one-hot with no
                              decoder: valid, thread, tag, word address, byte
                              mask, byte-lane data, completed, searched
``sq_filt_cnt_c2[p]``         Filter count of the bucket read in c1
``sq_search_ptr[t]``          Tag of the next store of thread ``t`` to be
                              pre-commit searched
``sq_rsearch_*``              Resolution search (thread, tag, word address,
                              byte mask), one cycle after the address write
``sq_psearch_*``              Pre-commit search, in program order per thread
``sq_dr_*``                   Drain request towards ``nas_amo``
``sq_free``                   SQ entry ``sq_free_idx`` of ``sq_free_thread``
                              is freed (drain ack)
``sq_cmpl_*``                 Completion offer (stores, traps), valid until
                              ``amo_sq_cmpl_ready``
============================  ===============================================

The store-address pipe registers the operands in the cycle they arrive (a0),
adds base and immediate and checks the range in a1, and in a2 checks
alignment, writes the entry and registers the resolution search, which is
seen in a3. Store data is written at the end of the cycle after it arrives.
Both ports check the entry against the transfer's thread and ROB tag on
arrival and again when they write it, and the registered flush removes a
transfer in any stage.

4.7 nas_amo
-----------

``nas_amo`` owns the L1 drain port and the completion port. It passes SQ
drains to the L1 and returns their responses on ``amo_dr_resp_*``. It merges
SQ completions with its own. In this release LR, SC, AMO and FENCE ops are
accepted and reported on the completion port with an illegal-instruction
trap. ``amo_disp_ready`` is low for a thread while ``nas_amo`` cannot take
two more such ops.

5. Allocation
=============

Each thread is guaranteed 16 LQ and 12 SQ entries, and the remaining 32 LQ
and 24 SQ entries form a shared pool. A thread may take an entry while its
count is below its minimum, or while the pool has room beyond the other
thread's unused minimum. The pool check is done for two entries in advance,
so ready stays a flop. LQ entries are taken so that each thread alternates
index parity, which balances the two pipes.

6. Ordering
===========

A store searches the LQ twice, once one cycle after its address is written
(resolution) and once before it is reported complete (pre-commit, in program
order per thread, at most ``SEARCH_AHEAD`` stores ahead of the oldest
uncommitted store). A load is flagged by a search when it is valid, of the
same thread, younger than the store, issued, overlaps the store's bytes in
the same 8-byte word, and its saved forwarding-store tag is invalid or older
than the store's tag. A search that hits a load from c0 up to its deciding
compare leaves a recheck mark holding the youngest such store tag. The
deciding compare is the FP compare in c2, or the FP1 compare one cycle later
for a walking load. The mark turns into a flag at that compare unless the
load forwarded from that store or a younger one, so a forward from FP1
covers the mark of FP1's own search. A load that waits for a partly
overlapping store reports a forward from the store just before its store
tail, so no mark or search flags an issue that fixes no value. A load that
waits for the filter is still flagged, because that flag is often the only
training of a load without a prediction.

The oldest flagged load of each thread is offered as an ordering-flush
request in the cycle after it is picked, whatever the trainer is doing. The
predictor is trained with the distance from the load's store tail to the
youngest store that flagged it (``store tail - 1 - tag``). The training
request is pushed into the LQ's training queue in the cycle the load is
picked, so with an empty queue it is on ``lq_train_*`` in the cycle its
ordering-flush request is raised. A younger store flagging the requested
load pushes a second request, and a load killed in its pick cycle pushes
none. While a request of a thread waits in the queue or is with the
predictor, ``lq_train_hold`` keeps the thread's dispatch ready low, so the
re-executed load sees its own training. A push into a full queue is dropped.

Loads that issue after a store's pre-commit search and before its drain are
covered by the searched-store filter of the thread, a counter per bucket of
a hash of the 8-byte word address. A store is counted from its pre-commit
search until its drain ack or its flush. A load that reads a non-zero count
while older stores of its thread are still in the SQ waits until
``alloc_sq_head_tag`` reaches the smaller of its store tail and the search
pointer, then re-issues. A load that forwarded in full does not wait when its
store is not yet searched, or when the count is one and its store is
searched. The same exemption applies to a forward from FP1, with FP1's
searched state.

6.1 Search timing
-----------------

A search in cycle S compares thread, word address, byte overlap and age and
registers the hits. In S+1 the hits are qualified by the entry's issued,
forward-pending and forwarding-tag state as it is in S+1, so a load selected
in S receives a recheck mark. A direct flag is visible on ``ordf_valid`` in
S+3. A flag through a recheck mark is visible in S+4, or in S+5 on a walking
load selected in S, whose deciding compare is in S+3. ``lq_psearch_done`` is
raised in S+5 (``PSEARCH_DONE_LAT``) for every pre-commit search, so every
violation that the search finds is requested no later than its report. The
coherence search registers the invalidation or drain, compares in the next
cycle, and its request is visible three cycles after the event.

7. Predictor details
====================

The index is ``PC[11:2] ^ PC[21:12] ^ (PC[1] << 9)``, further XORed with
``0x2B5`` for thread 1. The table word is ``{thread, vector[35:0]}``. A
training takes four dispatch cycles: the hold request, the read of copy 0,
the write of copy 0 and the write of copy 1, after which the valid flop is
set. An epoch bump before the keep-or-drop decision of a training leaves a
single-bit word, and a bump after it leaves the entry invalid.

7.1 Dispatch stages
-------------------

The stages of one load in the predictor are given in the following table.

=====  ======================================================================
Stage  Work
=====  ======================================================================
D0     Hash of PC and thread, read of the slot's table copy
D1     Valid flop and thread check of the word. The candidate bits are the
       vector bits below ``alloc_store_count_d0``. The FP distance is the
       lowest candidate. The FP1 distance is the candidate at which a prefix
       count of candidates reaches two, and the FP1 tag
       (``store tail - 1 - distance``) is formed from it. The FP distance,
       the FP1 tag and the vector are registered.
D2     Vector rotation by the store tail into tag positions, FP tag, row, FP
       and FP1 compared with every SQ entry, walk flag as the OR of the FP1
       bits
=====  ======================================================================

The FP1 prefix has six levels over the 36 candidate bits (``PREFIX_LEVELS``,
from ``VEC_W``). Each level keeps, for every position, whether one or more
and whether two or more candidates sit at or below it, so the FP1 search does
not wait for the FP. The prefix reads the word before the valid-flop and
thread check, which only gates the FP1-found bit. The FP1 chain in D1 is
therefore shorter than the FP's, which leaves room for the tag add, and the
walk flag in D2 is an entry compare and an OR with no add in front.
