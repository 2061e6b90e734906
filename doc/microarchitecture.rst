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
                   rotation, LSM row and FP generation, training, pending
                   wait hints and their writes (``nas_pred_hint``)
``nas_csr``        Register port, control and epoch registers, counters
``nas_lsm``        64 x 48 scheduling matrix, load age matrix, ready and
                   oldest-ready select per pipe with thread round robin
``nas_lq``         LQ entries, issue read ports, ordering checker
                   (resolution and pre-commit searches, recheck marks),
                   coherence search, ordering-flush requests, violation
                   training requests and the dispatch hold while they
                   train, wait hints passed on to the predictor
``nas_ldpipe``     Load AG (``nas_ldpipe_ag``), issue stages c1 to c4, L1
                   request, FP read and single compare, second compare of
                   the forwarding walk (the store index table's candidate
                   or FP1), filter wait and its exemptions, wait hints,
                   merge, alignment, writeback (two instances,
                   ``PIPE_ID`` 0 and 1)
``nas_sq``         SQ entries, store-address pipe, store data, FP read ports,
                   completion, pre-commit search order, commit marking,
                   drain, searched-store filter, store index table
``nas_amo``        LR/SC reservations, SC and AMO sequencer and ALU, FENCE
                   trackers, load holds, drain, completion and L1 load port
                   0 ownership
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
       filter and store index table read, FP and FP1 registered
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
still hold the load one cycle later. The pipe loads the one-hot of the
second store into the register that drives ``ldp_fp_c2`` and compares that
store with the same comparator in the next cycle. The second store is the
store index table's candidate when there is one (Section 3.6), otherwise
FP1. The pipe does not walk when its c1 holds a load, which the skip rules
out. The following table gives the cycles of a walking load selected in
cycle t. FP1 below stands for the second store, whichever chose it.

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

3.6 Store index table
---------------------

``nas_sq_sit`` keeps, for each thread, 32 buckets (``SIT_BUCKETS``) of four
ways (``SIT_WAYS``). The bucket is the filter hash of the 8-byte word address
folded to five bits (``SIT_IDX_W``), filter bit ``i`` XORed into table bit
``i mod 5``, so the stores of one word share a filter bucket and a table
bucket. Each way names one resolved, undrained plain store of the thread,
that is, a store that neither traps nor is an SC or AMO. The fields of a way
are given in the following table.

===========  =====  ==========================================================
Field        Bits   Meaning
===========  =====  ==========================================================
valid        1      The way names a store
index        6      SQ index of the store
tag          7      SQ tag of the store, with its wrap bit
mask         8      Byte mask of the store within its word
partial tag  16     XOR fold of the store's word address from bit 5 up,
                    ``w[20:5] ^ w[36:21] ^ w[52:37]`` (``sit_ptag``,
                    ``SIT_PTAG_LSB``, ``SIT_PTAG_W``)
===========  =====  ==========================================================

Stores of one word have the same bucket and the same partial tag, so two
ways of a bucket with different partial tags name stores of different words.
Two words of one aligned 16 MiB region with equal partial tags have equal
bits ``w[20:5]``, and their table buckets then differ by the XOR of their
bits ``w[4:0]``. Two ways of one bucket with equal partial tags therefore
name one word unless their words lie in different 16 MiB regions. The valid
ways of a bucket are in age order by their stored tags: of two valid ways,
the one with the lower number holds the younger store, so the youngest valid
way has the lowest number. Valid ways need not be packed, because a drain or
a flush can clear a way below a valid one. The 256 ways of the two threads
hold 9,728 flops. Each thread adds a copy of its store tail (7 bits), a
floor for each of its 32 buckets (valid and tag, 8 bits) and a word floor
(valid, bucket, partial tag and tag, 29 bits), 584 flops for both threads.

The table is written from the a2 address write of a plain store, whose
partial tag is folded from the word address in a2. The write is registered,
and in the next cycle the update reads the four ways of its own bucket,
counts a way released in the same cycle as empty, orders the store against
the valid ways by tag and writes the bucket back packed. It reads no SQ
entry. A store is therefore in the table two cycles after its address write,
and its pre-commit search counts it in the filter three cycles after the
write at the earliest. The update reads and writes its bucket in one cycle,
so two address writes to one bucket in consecutive cycles need no bypass.
The outcomes of an update are given in the following table.

=========================================  ===================================
Bucket before the update                   Outcome
=========================================  ===================================
The store is younger than at least one     The store enters at its age
valid way                                  position. When all four ways were
                                           valid, the oldest is evicted.
The store is older than every valid way,   The store enters as the oldest way
and a way is free                          when it is younger than the floor
                                           of its bucket and, while the word
                                           floor of its thread holds the
                                           bucket, younger than the word
                                           floor. It is refused otherwise.
All four ways are valid and the store is   The store is refused
older than each of them
=========================================  ===================================

A way is released when the drain acks its store (the ack carries the store's
filter bucket and SQ index), and in the cycle after a flush rolls the
thread's store tail back over the way's tag. A valid way always names an
undrained store, whose tag lies between the thread's drain point and its
store tail, so the compare with the rolled-back tail is exact. The table
never judges a way empty because the drain point has passed its tag. Tags of
7 bits repeat after 128 stores, so a drained way that was never rewritten
would look live again and match a new store at the same SQ index and tag.
The table keeps its own copy of each thread's store tail from the allocation
tags and the count of entries a flush removes, as ``nas_alloc`` does.

A store that the table evicts or refuses is dropped to a floor. Each thread
has a floor for every bucket and one word floor. A floor holds the tag of
the youngest store it took, and the word floor also holds the bucket and
partial tag of the store it took while free. A dropped store goes to the
word floor of its thread when that floor is free or holds the store's bucket
and partial tag, and to the floor of its bucket otherwise. An evicted store
is the oldest way, whose stored tag and partial tag are used. The thread's
drain point (``alloc_sq_head_tag``) is compared with every floor in every
cycle. A floor still reads as set in the cycle after the drain ack of its
youngest store and is clear from the next cycle unless a drop sets it again,
so its tag never wraps against live stores. The word floor is free when it
has never been set, and from the cycle after that ack. A store that a flush
removed keeps its floor until the store that takes its place in program
order has drained.

The floors apply only to a store that would become the oldest valid way of
its bucket. Such a store is checked against the floor of its bucket and,
while the word floor of its thread holds the bucket, against the word floor.
Every dropped store of the bucket that has not drained is no younger than
one of these two tags, because the word floor takes a store of another
bucket only when it is free. Without the check, a flush or a drain that
empties ways would let an older store enter below a younger store of the
bucket that was dropped before, and a load forwarding from the older one
could skip a filter wait it needs. A store younger than some valid way needs
no such check, because every store outside the ways is older than that way
and so older than the store. With these rules every resolved, undrained
plain store of a bucket outside its ways is older than every valid way of
the bucket, which the bound checker asserts in every test. The floors are
per bucket, so a store is refused by a floor only after a younger store of
its own bucket was dropped. The table then misses that store, which costs a
forward or an exemption and never a value.

While the floor of a bucket is set, no load of the bucket is exempt by the
bucket rule of Section 6, and while the word floor is set, no load of its
bucket and partial tag is. A word that is stored over and over in one bucket
goes to the word floor, so the loads of the other words of the bucket stay
exempt. A drop of another word while the word floor is taken sets the floor
of its bucket.

Each load pipe reads the four ways of its bucket in c1 with the filter read
(``ldp_filt_*_c1``) and registers them (``sq_sit_*_c2``), together with the
load's floor bit (``sq_sit_floor_c2``). The floor bit is set by the floor of
the load's bucket, or by the word floor of the load's thread when it holds
the load's bucket and the partial tag folded from the load's c1 address. The
registers hold while the pipe reads nothing, so a walking load keeps its
ways and floor bit for the second compare. The pipe folds the load's partial
tag from the same address and registers it (``c2_ptag_q``). In c2 each way
is judged against the load: valid, older than the load by its store tail,
the load's partial tag, a mask that shares a byte with the load's, and
whether it names the FP or FP1 entry. These are at most four 16-bit tag
matches and byte-lane ANDs on the table's own copy, and none of them is an
SQ address comparison. In the first c2 cycle of a walk the candidate is the
youngest way that is valid, older than the load, not the FP store, has the
load's partial tag and shares a byte with the load. Its one-hot index and
stored tag are registered, and with no such way the second compare takes
FP1. The second compare applies every check of the FP compare (thread, age,
completed, never an SC or AMO) and also requires the entry to hold the
stored tag, so a way whose entry was drained, flushed or reused costs only
the forward. The partial tags and masks only choose a candidate and rule
ways of other words or other bytes out. A forward is decided by the one SQ
address comparison alone. ``ldp_hint_event`` is high in the cycle of a
compare of a candidate from the table.

The update (path group ``sit_update``), the read from the c1 address
(``sit_read``) and the candidate choice with the exemption (``sit_choice``)
are named paths of ``make synth``, which prints their slack. The table's
cells and flops are counted with ``nas_sq`` in its figures by unit.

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

Ready and room are flops per thread (Section 5). Room limits the loads and
stores that dispatch presents, and ready does not depend on queue space. The
top drives the allocator's ``pred_train_pending`` from ``lq_train_hold``,
which adds the training requests still queued in the LQ to the predictor's
own.

An LR takes an LQ entry and counts as a load, an SC or AMO takes an SQ
entry and counts as a store, and they commit as such. A FENCE takes no
entry.

Commit slot ``s`` of thread ``t`` with ROB tag ``r`` frees the thread's
oldest uncommitted load if its ROB tag is ``r``, or marks the oldest
uncommitted store if its ROB tag is ``r``, and otherwise does nothing (a
fence or an op without an entry). Two slots of one thread commit in slot
order.

The allocator is built from the modules in the following table.

====================  =========================================================
Module                Contents
====================  =========================================================
``nas_alloc``         Dispatch acceptance and response, ready flops, hold
                      acknowledge, registered flush
``nas_alloc_free``    LQ and SQ free lists, entry picks, kill counts
``nas_alloc_pick``    Lowest and highest set bit of a free vector
``nas_alloc_tags``    Per-thread tags, counts, rings from tag to entry and
                      commit heads
``nas_alloc_commit``  Commit slots matched against the queue heads
``nas_alloc_room``    Dispatch room of one queue for both threads (Section 5.1)
``nas_alloc_count``   Adder-tree population count of a kill vector, also used
                      by ``nas_amo_hold`` and ``nas_sq_sit``
====================  =========================================================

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
                              table can be trained after a violation. The
                              table is accessed for such training only in
                              cycles with ``alloc_hold_ack``. A wait hint
                              never raises it.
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
                              than entry ``i``. In the D1 cycle of a new
                              entry its column reads zero and its row is not
                              defined (Section 4.3.1).
============================  ===============================================

A load is ready when ``lq_issue_ok`` is set, its row has no bit left and
``amo_load_hold`` of its entry is low. While ``amo_sel_block[p]`` is high,
pipe ``p`` selects nothing. Pipe ``p`` serves LQ entries with index parity
``p``. A column is cleared in every
cycle in which its SQ entry is not valid or is completed. The clear takes
priority over a row write in the same cycle.

Each entry keeps the walk flag written with its row. A load with the flag
compares its FP1 store in the cycle after its FP compare, so the cycle after
its select on pipe ``p`` is left empty on that pipe. A skip flop per pipe is
set at such a select and masks every ready bit of the pipe in the next
cycle. An empty cycle leaves the round robin as it was. The oldest ready
load of a thread is selected within four cycles: a skip, a walk load of the
other thread, a second skip, then the load.

4.3.1 Age matrix
~~~~~~~~~~~~~~~~

The age matrix holds one row per LQ entry, with a bit set for every valid
load of the same thread that is older than the entry. The select reads the
rows directly (``age_q``), and ``nas_lq`` reads them through ``lsm_older``,
which masks the bits of entries that are not valid.

A new entry's row is written at the end of D1, one cycle after the LQ entry.
The late write keeps the matrix off the path from the dispatch port through
the slot acceptance and the LQ pick. The allocation of each slot is
registered at the end of D0 in the registers of the following table.

======================  =====================================================
Register                Contents
======================  =====================================================
``age_wr_d1_q[s]``      Slot ``s`` took an LQ entry
``age_idx_d1_q[s]``     LQ index of slot ``s``
``age_thread_d1_q[s]``  Thread of slot ``s``
``slot0_older_d1_q``    Slot 0 took an LQ entry and both slots are of one
                        thread
======================  =====================================================

In D1 the new entries are already set in ``lq_valid``. Each new row is
therefore formed from the valid loads of its thread without the two new
entries, and the row of slot 1 adds the entry of slot 0 when
``slot0_older_d1_q`` is set. The row of slot 0 thus leaves out slot 1, and
neither row holds its own entry. The column of each new entry is cleared in
every row in the same cycle, because the new load is younger than all of
them. Loads of the next group, allocated in D1, are not yet valid and are
left out. Their own rows, written one cycle later, include this group.

The write one cycle late is safe for the select, because a load is not ready
before its scheduling row is written in D2. A new entry is not ready in D1,
so the select neither reads its row nor counts a bit of its column.

For ``nas_lq`` the following table gives what ``lsm_older`` shows for an
entry in its D1 cycle.

==============  ==========================  ==================================
Bits            Value in D1                 Use in ``nas_lq``
==============  ==========================  ==================================
Column (the     Zero, masked by the         A stale bit from the previous
new load as     registered allocation       occupant would show the new load
older)                                      as older than a younger, performed
                                            load of that thread. The coherence
                                            search counts a load without an
                                            address as open, so an
                                            invalidation or another thread's
                                            drain of the line would
                                            re-execute the performed load for
                                            nothing.
Row (loads      The previous occupant's     Read only for a flagged load (the
older than the  row, limited to valid       oldest-flag pick and the training
new load)       loads outside the group     that follows it) or a performed
                                            load (the coherence search). The
                                            LQ clears issue and flags at
                                            allocation, and issue waits for
                                            the D2 row, so a new entry is
                                            neither in D1.
==============  ==========================  ==================================

From D2 on the row and column of the new entry are exact.

A flush cannot remove a new entry in D1. A flush in D0 stops the slots of its
thread from being accepted, and the thread takes no entry in the next cycle.
A flush in D1 kills the new entries in D2, after their rows are written, and
the bits of a killed entry read as zero through ``lq_valid``. When the index
is taken again, its row and column are written in its own D1.

4.4 nas_lq
----------

============================  ===============================================
Signal                        Meaning
============================  ===============================================
``lq_valid``, ``lq_thread``,  Per-entry state for allocation, age and the
``lq_rob_tag``, ``lq_size``   AG check
``lq_flush_kill``             Entries killed by the registered flush
``lq_bound``                  Entries whose value is fixed (``RES_BOUND`` or
                              ``RES_TRAP`` at c3) until commit or flush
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
``lq_train_*``                Training request of a violation (thread,
                              predictor index, distance), the head of a
                              four-entry queue, held until
                              ``pred_train_ready``
``lq_train_hold[t]``          ``pred_train_pending[t]`` is high, or a training
                              request of thread ``t`` waits in the queue
``lq_wait_hint_*[p]``         Wait hint of pipe ``p`` (thread, predictor
                              index, distance), passed on in the cycle of
                              ``ldp_wait_hint_*_c4`` with the predictor index
                              read from the load's entry. Pipe 1's hint is
                              left out when pipe 0 has one of the same
                              thread. A hint never enters the training queue
                              and never counts in ``lq_train_hold``.
============================  ===============================================

The load queue is built from the modules in the following table.

====================  =========================================================
Module                Contents
====================  =========================================================
``nas_lq``            Entry vectors, issue read ports, wait hints passed on,
                      exports to the other units
``nas_lq_entry``      Entry state, waits and wake-ups
``nas_lq_search``     Resolution and pre-commit searches, recheck marks and
                      flags, search reports
``nas_lq_coh``        Coherence search for invalidations and drains
``nas_lq_ordf``       Oldest-flag pick, ordering-flush requests, training
                      queue and dispatch hold
====================  =========================================================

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
                              until ``amo_sq_drain_tag`` of the thread is not
                              older than ``ldp_res_wait_tag_c3``)
``ldp_wait_hint_*_c4``        Wait hint (LQ index, thread, distance) of the
                              load that reported ``RES_WAIT_DRAIN`` in the
                              previous cycle (Section 6). Low when a flush
                              kills the load in this cycle.
``ldp_sq_cmp_event``          One SQ address comparison made this cycle
``ldp_fwd_event``             One load forwarded this cycle (the cycle of its
                              outcome)
``ldp_walk_event``            The comparison of this cycle is the second
                              compare of a walk
``ldp_hint_event``            That second compare is of the store index
                              table's candidate
============================  ===============================================

A misaligned LR (``amo_lq_lr`` of its entry) traps with ``CAUSE_ST_MISALIGN``.
When the FP store is an SC or AMO (``amo_fp_atomic_c2``), the load neither
forwards nor waits and takes the L1 value, because such a store completes
only once it has written the L1.

4.6 nas_sq
----------

============================  ===============================================
Signal                        Meaning
============================  ===============================================
``sq_valid``, ``sq_thread``   Per-entry state for rows, columns, FP checks and
                              allocation, with ``sq_tag``, ``sq_completed``
                              and ``sq_rob_tag``
``sq_committed``              Per entry, the store is committed
``sq_done``                   Per entry, its pre-commit search has reported
``sq_word_addr``              Word address of every entry, read by
                              ``nas_amo``
``sq_data``                   Byte-lane data of every entry
``sq_mask``                   Byte mask of every entry
``sq_fp_*_c2[p]``             Fields of the entry named by ``ldp_fp_c2[p]``,
                              read by an AND-OR over the one-hot with no
                              decoder: valid, thread, tag, word address, byte
                              mask, byte-lane data, completed, searched
``sq_filt_cnt_c2[p]``         Filter count of the bucket read in c1
``sq_sit_*_c2[p]``            Valid, SQ index, tag, byte mask and partial
                              tag of the four ways of the store index
                              table's bucket read in c1, and the floor bit
                              of the load's bucket and word
                              (``sq_sit_floor_c2[p]``), held while the pipe
                              reads nothing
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
``sq_flush_busy[t]``          Asks ``nas_alloc`` to hold dispatch of thread
                              ``t`` after a flush. Low in this release
                              (Section 6.3).
============================  ===============================================

The store queue is built from the modules in the following table. Ports
between them are connected by name, and the entry flops are read by all of
them.

====================  =========================================================
Module                Contents
====================  =========================================================
``nas_sq``            Entry flops, flush kill, FP read ports, commit marking
``nas_sq_operand``    Store-address pipe, store data port, resolution search
``nas_sq_search``     Pre-commit search order, search window, flush rollback
``nas_sq_filter``     Searched-store filter counters and read ports
``nas_sq_cmpl``       Completion offer
``nas_sq_drain``      Drain order, offer and responses
``nas_sq_hash``       Filter bucket of a word address
``nas_sq_sit``        Store index table, its update, releases and read ports
====================  =========================================================

An SC or AMO entry (``amo_sq_atomic``) takes part in both searches and in
the filter like a store. It is completed (``sq_completed``) only once
``amo_sq_performed`` is set, so a load that predicts it waits in the matrix
until its write is in the L1. The SQ reports only its trap. Its filter
count is taken out when ``amo_sq_release`` names the entry, one cycle after
the unlocking drain of an AMO is accepted or an SC has its outcome. The
drain passes a committed, performed entry without an L1 request: its offer
is accepted at once and acks itself two cycles later, which frees the entry
in order. An entry that is atomic and not performed is not drained. Only
the ack of a drain request takes a store's count out of the filter.

The store-address pipe registers the operands in the cycle they arrive (a0),
adds base and immediate (``nas_ag_add``, as the load AG does) and checks the
range in a1, and in a2 checks alignment, writes the entry and registers the
resolution search, which is seen in a3. Store data is written at the end of
the cycle after it arrives. Both ports check the entry against the transfer's
thread and ROB tag on arrival and again when they write it, each through
``nas_own_match``, and the registered flush removes a transfer in any stage.

4.7 nas_amo
-----------

``nas_amo`` owns the L1 drain port, the completion port and the request
slot of L1 load port 0 (Section 9). Its outputs towards the other units are
listed in the following table.

============================  ===============================================
Signal                        Meaning
============================  ===============================================
``amo_disp_ready[t]``         Flop, low while both FENCE trackers of thread
                              ``t`` are busy
``amo_load_hold``             Flop per LQ entry, the load is not ready
``amo_sel_block[p]``          Pipe ``p`` selects nothing this cycle (pipe 0
                              only, one cycle before a locked load)
``amo_lq_lr``                 LQ entries that hold an LR
``amo_fp_atomic_c2[p]``       The FP of pipe ``p`` names an SC or AMO
``amo_sq_atomic``             SQ entries that hold an SC or AMO
``amo_sq_performed``          SC or AMO entries whose outcome is final
``amo_sq_release``            Flop, one-hot: the SQ takes the filter count of
                              this SC or AMO entry out
``amo_sq_drain_tag[t]``       ``alloc_sq_head_tag[t]``, plus one while the
                              oldest entry of thread ``t`` is a performed SC
                              or AMO. The load pipes, the LQ and the FENCE
                              trackers take it as the thread's drained point.
``amo_ld_resp_valid[p]``      L1 load response for the load pipe, with the
                              response to a locked load removed
``amo_dr_*``                  Drain handshake and responses of SQ drains
``amo_sq_cmpl_ready``         The SQ completion offer is taken
============================  ===============================================

5. Allocation
=============

Each thread is guaranteed 16 LQ and 12 SQ entries, and the remaining 32 LQ
and 24 SQ entries form a shared pool, so a thread holds at most 48 LQ and 36
SQ entries. Free entries are kept as one bit per entry, and per thread a count
and a ring from tag to entry. LQ entries are taken so that each thread
alternates index parity, which balances the two pipes.

5.1 Dispatch room
-----------------

Room is computed for both threads together by one ``nas_alloc_room`` per
queue and is held in flops that drive ``disp_lq_room`` and ``disp_sq_room``
(codes 0, 1 and 2, ``ROOM_NONE``, ``ROOM_ONE`` and ``ROOM_TWO``). The flops
are loaded from each thread's count after the allocations of the cycle.
Commits, drains and kills of the same cycle are left out, so room can lag the
free entries by one cycle but never offers an entry that is not free. An entry
returned by a commit or a drain in cycle ``n`` is counted in room from cycle
``n + 2``.

The quantities below are worked out per queue, with minimum ``M`` (16 or 12),
pool ``P`` (32 or 24), half the queue ``M + P/2`` (32 or 24), count ``c[t]``
of thread ``t`` after the cycle's allocations and ``o`` the other thread. A
take of thread ``t`` is counted when ``c[t]`` is at least ``M - 1`` (15 or 11)
after it.

=============  ==============================================================
Quantity       Value
=============  ==============================================================
``u[t]``       Unused minimum, ``max(M - c[t], 0)``
``F``          Free pool, ``P - max(c[0] - M, 0) - max(c[1] - M, 0)``
``d[t]``       Contention countdown flop, loaded with 127 at the end of a
               cycle in which the thread makes a counted take of the queue
               and lowered by one, down to 0, at the end of any other cycle
``con[t]``     Contends, ``d[t] > 0`` or the thread makes a counted take of
               the queue in the cycle
``cap[t]``     Capped, ``c[t] >= M + P/2`` and ``c[o] < M + P/2`` and
               ``con[o]``
``own[t]``     ``min(u[t], 2)``, or 0 when the thread is blocked
``lack[t]``    ``2 - own[t]``, or 0 when the thread is blocked or capped
``room[t]``    ``own[t] + pool[t]``
=============  ==============================================================

A thread contends in the room offered in each of the 128 cycles after a
cycle in which it made a counted take of the queue. A capped thread holds
more than its minimum and is offered no room at all, while the other thread
is offered the free pool up to its lack by the rules below. At most one
thread is capped. When the other thread stops taking entries near its
minimum, its contention and the cap end 128 cycles after its last counted
take. A thread far below its minimum needs no pool entry, and its takes do
not hold the other thread back.

The pool part ``pool[t]`` is chosen by the first rule of the following table
that applies, with ``H`` equal to ``F`` divided by two and rounded down.

======================================  =======================================
Case                                    Pool part
======================================  =======================================
``lack[0] + lack[1] <= F``              ``pool[t] = lack[t]``
``lack[t] <= H`` for one thread ``t``   ``pool[t] = lack[t]``, and the other
                                        thread gets ``F - lack[t]``
Both lack more than ``H``               ``H`` each, and when ``F`` is odd the
                                        thread named by the turn flop gets one
                                        more and the turn flips
======================================  =======================================

The pool parts never add up to more than ``F``, so ops that both threads
present within their rooms always fit, and neither thread takes the other's
unused minimum. Each queue has one turn flop, so the odd entry of a short
pool alternates between the threads from one split to the next. The turn
flips in every cycle in which the odd entry is given by turn, whether or not
an entry is taken. A thread is offered pool entries until it holds 48 LQ and
36 SQ entries while the other thread does not contend, and a thread below its
minimum is offered its own entries whatever the other holds.

The dispatch and flush ports arrive late in the cycle, so room is prepared
from the count flops for each of the six pairs of allocation counts (zero to
two per thread, at most two in all). Each pair gives the room of both threads
and the room of each thread alone, and both are subject to the cap. The
allocation counts select a pair, and a flush of one thread on the port selects
the other thread's room alone. The unused minimum is capped at four and the
free pool at six, so the prepared values are three bits wide. For the cap each
thread's count flop is compared with half the queue less zero, one and two,
and with ``M - 1`` less one and two for the counted take. A pair's own
counted takes stand in for the contention of that cycle, and the allocation
counts select the compare that reloads the countdown, so the cap adds no
adder and nothing behind the allocation counts beyond the existing select.
The countdown width and window are ``CONTEND_W`` and ``CONTEND_CYCLES`` (7
and 128).

5.2 Ready
---------

A thread is blocked for a cycle when its ready flop is low in that cycle.
A blocked thread is offered no room, and its share of a short pool goes to
the other thread. The cap of Section 5.1 lowers room only and never ready.
A blocked thread keeps contending while its countdown runs, so a thread that
it caps stays capped and neither thread is offered pool entries then.
Ready is lowered as the following table gives.

=============================  ================================================
Cause                          Ready of thread ``t`` is low
=============================  ================================================
Flush of ``t`` on the port     In the next cycle (through the flop)
``pred_hold_req``              In the next cycle, both threads
``pred_train_pending[t]``      In every cycle after one in which it is high
``sq_flush_busy[t]``           While it is high and in the next cycle, room
                               included
``amo_disp_ready[t]`` low      In the same cycle, room not included
=============================  ================================================

``sq_flush_busy`` and ``amo_disp_ready`` come from flops in ``nas_sq`` and
``nas_amo`` and gate the outputs behind the ready and room flops.
The allocator's ``pred_train_pending`` input is driven at the top by
``lq_train_hold``, the predictor's pending training of the thread together
with the requests still queued in the LQ. A pending wait hint is in neither,
so it never lowers ready or room.

5.3 Flush reclamation
---------------------

In the cycle after the flush (``alloc_flush_f1``) the kill vectors of the LQ
and SQ are counted by adder trees (``nas_alloc_count``). The counts are
subtracted from the thread's count and tail tag, and the killed entries
return to the free lists at the end of the cycle. The flushed thread takes no
entry in that cycle because its ready flop is low, so a kill and an
allocation never meet in one thread. Room for the cycle after it still counts
the killed entries, so they are offered again from the third cycle after the
flush port.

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
search until its drain ack or its flush, and an SC or AMO until its write or
SC outcome. A load that reads a non-zero count while older stores of its
thread are still undrained (behind ``amo_sq_drain_tag``) waits until
``amo_sq_drain_tag`` reaches the smaller of its store tail and the search
pointer, then re-issues. A load that forwarded in full does not wait when no
store after its own is searched, or when the count is one and its store is
searched. No store after the forwarding store is searched when that store's
tag is at or after the search pointer minus one, or when it is the store
just before the load's store tail. Searches run in program order, so every
counted store older than the load is then the forwarding store or older than
it and hidden by its bytes. The comparisons use the search pointer and the
load's store tail less one, both formed from registers, so the tag read
through the FP meets only an equality and an age compare. The same
exemption applies to a forward from FP1 or from the table's candidate, with
that store's tag and searched state.

A load that forwarded in full is also exempt when its store is a way of the
bucket it read in c1, matched by the one-hot of the compare and the way's
stored tag, and no other valid way that lies between that store and the load
has the load's partial tag and writes one of the load's bytes. A way lies
between when it is younger than the forwarding store and older than the load
by its store tail. A way of another partial tag is at another word, and a
way that writes none of the load's bytes cannot change its value, so a load
of one field can forward from an older way while younger stores to other
fields of the word are counted. The exemption is safe for plain stores for
the following reasons:

1. Stores of one word share a table bucket and a partial tag.
2. Every resolved, undrained plain store of the bucket outside its ways is
   older than every valid way (Section 3.6).
3. Every store counted in the filter was written into the table before it
   was counted, and drains are in order.

Every plain store of the load's word between the forwarding store and the
load is therefore a way and is judged by its bytes.

SC and AMO are never ways, so the rule does not see them. An SC without
``aq`` holds no load and is counted from its pre-commit search, which needs
only its address and data and can come before an older forwarding store
drains. A load that forwarded from that store by the way rule would then
commit a value older than the SC's. The way exemption is therefore not used
while the load's thread has an SC or AMO in the SQ (``amo_thread_atomic``,
registered from the SQ's valid and atomic flags, long before a younger load
reaches c2). The exemptions by search pointer and count need no such term.
A store between the forwarding store and the load that was searched by the
load's select is counted in the count that the load read in c1, and one
granted its search in the select cycle or later flags the load through its
own search (Section 6.1). The bound checker asserts for every exempt load
that no SC or AMO of its thread that writes one of the load's bytes, and was
searched or performed by the load's select, lies between its forwarding
store and itself.

The second compare of a walk uses the ways and the filter count read at the
FP compare.

A load is also exempt, whatever its compares found, when no valid way of the
bucket it read in c1 that is older than the load by its store tail has the
load's partial tag and writes one of its bytes, its floor bit is clear, and
the thread has no SC or AMO in the SQ. The floor bit is clear when the floor
of the load's bucket is clear and the word floor of its thread does not hold
the load's bucket and partial tag (Section 3.6). A load that forwards from a
way fails the first condition, so this bucket rule exempts mostly loads that
take the L1 value. A load can still forward in full from a store whose
address was written too late for the store to be a way at the load's c1
read. That store is not yet searched, and searches run in program order, so
no store between it and the load is counted. Such a store flags the load in
its own pre-commit search, because the load's forwarding tag is older, and
the stores older than the forwarding store are hidden by the forwarded
bytes, as for the exemption by search pointer. The rule is safe for the
following reasons:

1. Every store counted in the filter was written into the table before it
   was counted (rule 3 above). A trapped store is never searched or counted.
2. A plain store leaves the ways by its drain ack, by a flush that removes
   it, or by an eviction. An eviction or a refusal drops the store to a
   floor with its own bucket and partial tag, which for a store of the
   load's word are the load's.
3. A dropped store of the load's word goes either to the floor of the
   load's bucket or to the word floor. In the first case that floor holds a
   tag no older than the store's. In the second case the word floor holds
   the load's bucket and partial tag and a tag no older than the store's,
   and it takes a store of another bucket or partial tag only after the
   drain has passed that tag, and with it the store.
4. A floor is cleared only after the drain has passed its tag, so a floor
   that took an undrained store is set.
5. The floors are read in the same cycle as the ways, and an eviction
   clears the way and sets the floor at the same clock edge.

With the floor bit clear, every counted plain store of the thread that is
older than the load, has not drained and writes a byte of the load's word is
therefore a valid way of the load's bucket with the load's partial tag. A
store that a flush removes is younger than every load the flush leaves. SC
and AMO are never ways and are ruled out by the atomic term, as for the way
exemption. The bound checker asserts for every load exempt by the bucket
rule at its FP compare that no valid, searched plain store of its thread
that is older than the load and writes one of its bytes at its word was in
the SQ at its c1 read, and that no SC or AMO of the thread older than the
load is in the SQ.

The bucket rule makes no SQ address comparison and no table read of its own.
The floor bit is formed in c1 beside the ways, from the floor of the load's
bucket and a compare of the load's bucket and partial tag with the word
floor of its thread, and registered with them. ``amo_thread_atomic`` is a
register. In c2 the rule is the NOR of the four per-way judgements that
already choose the candidate and the hint, ANDed with those two registered
bits (``c2_bucket_exempt``). It joins the exemption beside the forward
compare, so nothing is added in series with the SQ address comparison. A
walking load has the same ways and floor bit at both compares, so the rule
is decided at its FP compare. A filter wait set there is lifted at the FP1
compare only by a forward, because the write into c4 follows the FP compare
and a wait lifted without a forward would leave the load with no value to
write back.

Each thread has 128 filter buckets (``FILTER_BUCKETS``). A load that meets a
count left by stores of other words or other bytes waits only where the
bucket rule does not apply, that is, when an older way of its table bucket
has its partial tag and writes one of its bytes, when its floor bit is set,
or when the thread has an SC or AMO in the SQ. The ``fairness_store_miss``
test of ``make test`` measures the committed-load rate of a load stream with
one store in five beside a thread that fills its SQ share with missing
stores.

A load whose store finished both searches before the load issued is flagged
by no search, so without another training it would wait for the filter in
every instance. A load that reports ``RES_WAIT_DRAIN`` therefore names the
youngest valid way of its bucket, read in c1, that is older than the load by
its store tail, has the load's partial tag, writes one of its bytes and is
not the store whose compare decided (the FP store, or the second store of a
walk). The named way gives the distance (``store tail - 1 - tag``) of a wait
hint. No hint is raised when the named way is the load's FP or FP1 store,
because its bit is already set in the load's vector. A way of another partial
tag is never named. The named way of a walking load and that of a load that
does not walk are both formed from registered state, and the walk decision
only selects between them. The pipe registers the hint and offers it in c4
(``ldp_wait_hint_*_c4``) unless a flush kills the load in that cycle. The
hint makes no SQ address comparison.

A wait hint is not a violation. It never enters the LQ's training queue,
never raises ``pred_hold_req`` and never changes either thread's ready or
room. The LQ reads the load's predictor index from the entry and passes the
hint on (``lq_wait_hint_*``). The predictor keeps at most one pending hint
per thread, and a newer hint of the thread replaces it. A pending hint is
written only in a cycle in which no dispatch slot reads the predictor, and
only while no violation training is active or waiting, so it never goes
ahead of a violation's training and takes no dispatch cycle from either
thread. The write sets the hint's bit in the entry as a training does
(Section 8), and never overwrites an entry of the other thread. The
``hint_fairness`` test of ``make test`` measures the committed-load rate of
one thread beside a stream of the other thread's hints against its solo
rate.

Four ways hold a frame word written by four stores of one pass (a word, a
half and two bytes) and read back one by one. With two ways the oldest of
these stores left the bucket, so a load of its bytes found no way, was not
exempt, raised no training and kept waiting for the filter (the load at PC
``0x800000d4`` of ``replay_spill_fill``). A word written by five or more
stores of one pass still loses its oldest.

Two words of one bucket with the same partial tag are taken as one word.
Such words lie in different aligned 16 MiB regions (Section 3.6). A way of
such a word can be chosen as the candidate or raise a hint towards an
unrelated store, and the next compare then finds another word, so the cost
is a lost forward or a useless hint and never a wrong value. Such a way, or
a word floor that holds the other word, can also deny the exemption, which
costs a filter wait.

6.1 Search timing
-----------------

A search in cycle S compares thread, word address, byte overlap and age and
registers the hits. In S+1 the hits are qualified by the entry's issued,
forward-pending and forwarding-tag state as it is in S+1, so a load selected
in S receives a recheck mark. A direct flag is visible on ``ordf_valid`` in
S+3. A flag through a recheck mark is visible in S+4, or in S+5 on a walking
load selected in S, whose deciding compare is in S+3. ``lq_psearch_done`` is
raised in S+5 (``PSEARCH_DONE_LAT``) for every pre-commit search, so every
violation that the search finds is requested no later than its report. When
the report falls while the thread's request is held low after a transfer
(``nas_lq_ordf``), the violation is requested no later than f1 of the
answering flush instead. The coherence search registers the invalidation or
drain, compares in the next cycle, and its request is visible three cycles
after the event.

6.2 Search window
-----------------

The window of a thread holds its searched, uncommitted stores, from the
commit pointer up to the search pointer. It advances on commit, so a store's
search can start only once the store ``SEARCH_AHEAD`` places older has
committed. The following table gives the loop of one store of a thread that
runs at full rate, with the ROB committing in the cycle after the report.

=====  ======================================================================
Cycle  Event
=====  ======================================================================
G      p0 grants the store at the search pointer, which advances
G+1    p1 reads its fields, counts it in the filter and fills its window slot
G+2    p2 drives ``sq_psearch_*`` (cycle S of Section 6.1)
G+6    ``lq_psearch_done``, and ``nas_sq_cmpl`` loads the store into its offer
G+7    ``cmpl_valid`` on the completion port
G+8    The ROB commits the store, and ``alloc_sq_commit`` advances the
       commit pointer at the end of the cycle
G+9    The window has room for the store ``SEARCH_AHEAD`` places younger
=====  ======================================================================

The loop takes 9 cycles, so one search per cycle needs ``SEARCH_AHEAD`` of 9
or more. It is 12, which leaves three cycles for a completion port turn taken
by ``nas_amo`` or a commit slot taken by another op. The stream scenario of
the store queue unit test (``make unit``, ``tb_nas_sq`` ``stream``) sends one
store per cycle of one thread with both operands in the cycle after dispatch
and reports 1.000 stores completed and committed per cycle. With the window
at 8 the same scenario gave 0.889, and at the earlier 4 it gave 0.445. The
top-level ``store_stream`` test (``make test``) reports 1.000 stores
completed and committed per cycle for each thread.

The window keeps the filter bucket and ROB tag of each searched store in 16
slots per thread, indexed by the store tag modulo 16, the power of two at or
above ``SEARCH_AHEAD``.

6.3 Flush of searched stores
----------------------------

A flush removes the searched stores of its thread whose ROB tag is at or
after the flush tag. They are the youngest part of the window. In f1 each
slot inside the window compares its ROB tag with the flush tag, and a store
in p1 is judged by its entry's kill bit instead, because its slot is not yet
filled. The marked slots are registered. In f2 the search pointer steps back
by their number, and the filter takes the counts of all of them, up to
``SEARCH_AHEAD`` in one cycle, out of their buckets. The store in p1 is left
out of the decrement because it was never counted. The thread grants no
search in f1 and f2, and when two flushes of one thread come in consecutive
cycles, the second leaves out the slots that the first has marked.

A store of the thread dispatched after the flush reaches p1 no earlier than
five cycles after f2, so the slots are never refilled before their decrement
and dispatch is not held. ``sq_flush_busy`` is therefore tied low. A filter
read in f2 still sees the old counts, which can only make a load wait for
older stores to drain. The ROB tag compare is exact because the ops of a
thread in flight span fewer than 128 ROB tags.

7. Store drain
==============

Each thread keeps a send pointer, an ack pointer and an epoch bit. A
committed store at the send pointer can be offered when the thread does not
wait for a fill, and the threads take turns when both can. The offer register
names its entry one-hot and keeps the thread's epoch, and the send pointer
advances when the offer is loaded. Drains are pipelined, so up to three
stores of a thread can be between the offer and their response.

An ack frees the entry and advances the ack pointer. A miss or retry rewinds
the send pointer to the ack pointer and flips the epoch, and the responses of
drains sent under the old epoch are ignored, because the L1 retries them. A
miss also makes the thread wait for the fill of its MSHR, or for nothing when
the fill comes in the same cycle. The following rules keep a waiting thread
off the port.

1. A thread is not eligible while it waits for its fill.
2. A thread is not picked in the cycle of its own rewind, whose pick would
   carry the old epoch.
3. An offer made before the rewind of its thread is withdrawn in the next
   cycle, as the drain port allows, and the other thread's store is offered
   in its place.

A store acked in the cycle of a load's L1 request may still forward to the
load (interface specification, Section 5.1), but its entry is freed at the
ack. The FP compare therefore also reads an entry drained in the previous
cycle, and the FP1 compare (``ldp_walk_event``) also one drained two cycles
before. The allocator takes a drained entry back into its free list one
cycle after its count, when room would first offer it anyway, so the entry
is unchanged while it is read.

The ``fill`` scenario of the store queue unit test (``make unit``) has thread
0 miss on most drains with fills up to 40 cycles late, while thread 1 keeps
committing stores that hit. Thread 1 drains 1,876 stores while thread 0
waits, and none of them takes more than 10 cycles from commit to ack.

8. Predictor details
====================

The index is ``PC[11:2] ^ PC[21:12] ^ (PC[1] << 9)``, further XORed with
``0x2B5`` for thread 1. The table word is ``{thread, vector[35:0]}``. A
training takes four dispatch cycles: the hold request, the read of copy 0,
the write of copy 0 and the write of copy 1, after which the valid flop is
set. An epoch bump before the keep-or-drop decision of a training leaves a
single-bit word, and a bump after it leaves the entry invalid.

8.1 Dispatch stages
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

8.2 Filter-wait hints
---------------------

Filter-wait hints are written by ``nas_pred_hint`` in table cycles that
dispatch and training leave free. The LQ passes on at most one hint per
thread and cycle on ``lq_wait_hint_*``, taking pipe 0's when both pipes
carry a hint of one thread and both when their threads differ. Each thread
has one pending hint, and a newer hint of the thread replaces it. A hint
that arrives with training disabled, with a distance of 36 or more, or in
the cycle of an epoch bump is dropped. The write is the read-modify-write of
a training. Copy 0 is read in a cycle in which slot 0 does not read it, the
word is decided in the next cycle, and both copies are written in the first
later cycle in which neither slot reads. Neither access is made while the
trainer is busy or a training request is on the port, so a hint never holds
dispatch, never changes ``pred_train_pending`` or the room, and never goes
ahead of a violation's training. A hint is dropped when its entry is valid
and of the other thread, and when an epoch bump or a training write to its
entry falls between its read and its write. Two pending hints are written in
turn. A flush leaves pending hints in place, because a hint is predictor
content and names no op. Hint writes are not counted in ``CNT_TRAIN``.

9. Atomics and fences
=====================

An LR runs through a load pipe as a load. Its LQ entry is held back from
issue until it is the oldest op of its thread and the older stores of the
thread have drained, and its L1 request sets the thread's reservation. An
SC or AMO lives in an SQ entry. Its address and data arrive on the store
ports, it is searched and counted in the filter like a store, and the
sequencer in ``nas_amo`` performs it once it reaches the ROB head. A FENCE
takes a tracker of its thread and is reported at once. ``nas_amo`` is built
from the modules in the following table.

=====================  ======================================================
Module                 Contents
=====================  ======================================================
``nas_amo``            SC and AMO entry flags, older-stores-drained per
                       thread, drain port and load port 0 multiplexers,
                       completion arbitration
``nas_amo_exec``       Sequencer of one SC or AMO at a time
``nas_amo_alu``        AMO operation on the locked word
``nas_amo_resv``       Reservation of each thread
``nas_amo_fence``      Two FENCE trackers per thread and the loads they hold
``nas_amo_hold``       Hold of every LQ entry, registered into
                       ``amo_load_hold``
=====================  ======================================================

9.1 Load holds
--------------

An AMO, an SC with ``aq`` and an LR with ``aq`` hold every younger load of
their thread. They end in program order at the head: an AMO when its
unlocking drain is accepted, an SC with ``aq`` when it is reported, and an
LR with ``aq`` at its c3 outcome. Each thread counts the hold ops it
dispatched and the ones that ended, in 7 bits (``HOLD_SEQ_W``), which cover
the 84 ops a thread can hold in its entries. A load keeps the dispatch count
of its thread as seen at its own dispatch and is held while the count of
ended ops is below it. A flush subtracts from the dispatch count the hold
ops it removes, counted over the LQ and SQ kill vectors.

A load also waits while it has a bit set for a blocking FENCE tracker of its
thread (Section 9.5), and an LR waits until its ROB tag is at the head and no
committed store of its thread is left in the SQ. The hold is registered, so
it applies two cycles after dispatch, one cycle before the load can first
be ready, and is lifted in the second cycle after the event that ends it.

9.2 LR and reservations
-----------------------

The reservation of a thread is a valid bit and an 8-byte word address. It is
set by an L1 request of pipe ``p`` whose LQ entry is an LR, and cleared by
an SC outcome of its thread, by an invalidation of its line and by the
other thread's accepted drain to its word. Every clear is compared with the
word held after the cycle, so a clear of the word being set beats the set.

9.3 SC and AMO sequencer
------------------------

A candidate is an SC or AMO entry whose ROB tag is at the head of its
thread, whose pre-commit search has reported and which is not performed.
The head compare is registered. The sequencer starts a candidate when no
committed store of its thread is left in the SQ, alternating between the
threads, and reads the entry's word address, data, mask and operation
through its one-hot. An SC of one thread waits while the sequencer serves
the other thread. The states are given in the following table.

=====================  ======================================================
State                  Work
=====================  ======================================================
``EXEC_IDLE``          Start. An SC whose thread holds no reservation of its
                       word fails here without a drain.
``EXEC_SC_SEND``       Drain of kind 1, first shown only while the
                       reservation holds the word and no SQ drain waits on
                       the port, then held until accepted. A reservation lost
                       before it is shown fails the SC.
``EXEC_SC_WAIT``       Response two cycles after acceptance: an ack succeeds,
                       a miss or retry fails when the reservation is lost
                       and otherwise sends again, after the fill for a miss
``EXEC_SC_FILL``       Wait for the fill of the miss
``EXEC_AMO_QUIET``     SQ drains are held back. Once no SQ drain waits on the
                       port, pipe 0 selects nothing for one cycle.
``EXEC_AMO_REQ``       Locked load on L1 load port 0
``EXEC_AMO_WAIT``      Locked load in flight
``EXEC_AMO_RESP``      A hit keeps the word. A miss waits for its fill and a
                       replay ``REPLAY_DELAY`` cycles, with SQ drains free
                       again, and both return to ``EXEC_AMO_QUIET``.
``EXEC_AMO_FILL``      Wait for the fill of the miss
``EXEC_AMO_REPLAY``    Wait before a new locked load
``EXEC_AMO_ALU``       ``nas_amo_alu`` result registered, the old value
                       sign-extended for a word
``EXEC_AMO_UNLOCK``    Drain of kind 2 with the new value. Its acceptance
                       ends the hold of the younger loads and lets SQ drains
                       go again.
``EXEC_AMO_ACK``       Ack of the unlocking drain
``EXEC_REPORT``        Result on the completion port: 0 or 1 for an SC, the
                       old value for an AMO
=====================  ======================================================

The outcome of an SC or AMO marks its entry performed, which completes it
(Section 4.6), and an SC outcome clears the reservation. The entry stays in
the SQ until its commit and leaves through the drain without a second
write, so only the drain path releases the entry. Its filter count is
released earlier, and ``amo_sq_drain_tag`` counts it as drained while it
waits for its commit, so that a younger load does not wait for a write that
is already in the L1. The
ROB sends no flush of a started SC or AMO, and the bound checker asserts it.
A trapped SC or AMO never starts and is reported by the SQ.

An AMO word takes its half by the mask and sign-extends both operands to 64
bits, so one adder and one signed and one unsigned comparator serve both
sizes. The word result is written to both lanes and the mask picks one.
Operation codes 9 to 15 are not sent by dispatch and act as SWAP.

9.4 Drain port and load port 0
------------------------------

A drain request that the L1 has not accepted is shown again in the next
cycle. An SQ drain is shown when it already waited on the port, or when the
sequencer neither gates the port nor shows its own drain. The gate is on
while an SC is to be shown, and from ``EXEC_AMO_QUIET`` to the acceptance of
the unlocking drain apart from the fill and replay waits, so no drain is
accepted in the cycle of a locked request or after it until the unlocking
drain. A drain accepted in that window would be missed by the locked read.
Responses two cycles after an acceptance of the sequencer go to the
sequencer, the others to the SQ.

The locked load takes port 0 in the cycle after ``amo_sel_block[0]``, when
pipe 0 has no c1 load. Its response, two cycles later, is removed from
``amo_ld_resp_valid[0]``, so the pipe sees no response without a request.

9.5 FENCE trackers
------------------

Each thread has two trackers (``FENCE_TRACKERS``). The FENCEs of a thread in
one dispatch group take one free tracker with the union of their sets, I
counted as R and O as W. A tracker keeps the ROB tags of up to two reports,
the store tail and a 64-bit mask of the LQ entries of the thread that are
not bound at dispatch, the slot 0 load of the group included. Bits drop as
entries bind or leave. A tracker blocks while its successor set holds R,
its predecessor set R or W, and a predecessor condition is open: a masked
load not bound for R, or the SQ head tag of the thread older than the saved
store tail for W.

A load dispatched while a tracker of its thread blocks keeps a bit for it,
and so does the slot 1 load of a group whose slot 0 is a blocking FENCE.
The bit drops with the block, so a tracker given to a later FENCE never
holds an older load. A tracker is free once its reports are sent and it no
longer blocks. A flush frees a tracker whose first FENCE it removes, unless
that FENCE has committed, and drops the report of a second FENCE that it
removes. The commit is kept in a flop, because a tracker can outlive
the ROB tag range.

9.6 Completion port
-------------------

An SC or AMO result is reported first, since its op is at the ROB head and
there is at most one. The SQ offer and the FENCE reports take turns, and a
FENCE report goes out within eight grants. No source names a flushed op.
