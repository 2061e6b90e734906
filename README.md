# Nasturtium-LSU

Nasturtium-LSU is the load-store unit of a two-thread RV64 core under the
RISC-V weak memory model, with its companion non-blocking coherent L1 data
cache (see [L1 data cache](#l1-data-cache)). It holds a 64-entry load queue and a 48-entry store
queue shared by both threads, issues loads to two load pipes, resolves store
addresses in one store-address pipe, and drains committed stores to the L1
data cache in program order per thread. Store-to-load forwarding is steered by
a learned store-vector predictor and a one-hot forwarding prediction, after
"A Scalable Low Power Store Queue for Large Instruction Window Processors"
(Sections 2.1 and 3), so there is no store-queue address CAM. The RTL is
Verilog-2005 for ASAP7 at 400 MHz.

```
 dispatch x2 ─►┌────────────┐ index ┌──────────────┐ row/FP ┌─────────────┐ select x2
               │ nas_alloc  │──────►│  nas_pred    │───────►│  nas_lsm    │────────┐
 commit/flush ►│ free lists │       │ 2 x 1024 RAM │        │ 64x48 + age │        │
               └────────────┘       └──────────────┘        └─────────────┘        ▼
 load operands x2 ─────────────────────────────────────────────────────► ┌───────────────┐ L1 load x2
                    ┌────────────────────────────┐  FP read, 1 compare   │ nas_ldpipe x2 │◄──────►
                    │ nas_lq  (LQ, ordering      │◄─────────────────────►│ AG, c0 to c4  │
                    │ checker, coherence search) │                       └───────┬───────┘
                    └─────────────▲──────────────┘                               │ writeback x2
 store operands ─►┌───────────────┴─────────────┐ drain ┌──────────────┐         ▼
 store data ─────►│ nas_sq (SQ, store-address   │──────►│ nas_amo      │  L1 drain, completion
                  │ pipe, drain, filter, index  │       │ ports        │◄──────►
                  │ table)                      │       │              │
                  └─────────────────────────────┘       └──────────────┘
```

## Contents

| Folder | Contents |
|---|---|
| `rtl/` | Units, include files (`rtl/include`), file lists `nas_lsu.f` (synthesis) and `nas_lsu_sim.f` (adds the RAM model), lint waivers; the cache's units `nas_dc*.v` with `nas_dc.f`, `nas_dc_sim.f` and `lint_dc.vlt` |
| `dv/` | Top-level testbench, bound checkers (`dv/sva`), unit smoke tests (`dv/unit`), reference programs (`dv/tests/cases`), mutants (`dv/mutants`); the cache's testbench, checkers and unit tests in `dv/dc` |
| `doc/` | `interface.rst` (ports and registers), `microarchitecture.rst`, `design_review.rst`, `protocol_models.rst`; for the cache `dcache_interface.rst`, `dcache_microarchitecture.rst`, `dcache_protocol_models.rst` |
| `model/` | Murphi models of the L1 messages and the ordering pipe, and of the cache's link messages and pipeline |
| `syn/` | Timing constraints, path groups, layout settings (`config.mk`), power grid, layout hooks and the layout summary script |
| `include/` | C register header `nas_lsu_regs.h` |
| `tools/` | Everything specific to the team's simulator, synthesis, router and equivalence checker, with versions (`tools/README.rst`) |

## Release 1.0

Release 1.0 of the block contains the features of the requirements listed
below, one line each.

- Dispatch of up to two memory ops per cycle, with per-thread ready and room
  and the allocated LQ or SQ index returned in the next cycle.
- A 64-entry LQ and a 48-entry SQ shared by two threads, with 16 LQ and 12
  SQ entries guaranteed to each thread. A thread that holds half of a queue
  is offered no pool entry of it while the other thread keeps taking entries
  near its minimum (`doc/interface.rst`, Section 4.1). This contention cap
  was added after the release.
- Load operands, store operands and store data accepted out of order, with
  transfers of flushed ops dropped.
- Two load pipes and one store-address pipe, with misaligned and
  out-of-range traps.
- Store-to-load forwarding steered by the store-vector predictor (1,024
  entries per copy on two SRAM macros, indexed by a hash of PC and thread),
  with at most one SQ address comparison per load pipe per cycle and no SQ
  address CAM.
- A 64 x 48 load scheduling matrix with oldest-ready select per pipe and
  the threads taking turns.
- A second compared store chosen by the per-thread store index table (32
  buckets of four ways with a 16-bit folded word tag, and floors per bucket
  and per word for the stores it drops), or else the second predicted
  store.
- Ordering checks by resolution and pre-commit searches of the LQ, a
  12-store pre-commit window and a searched-store filter of 128 buckets per
  thread, with ordering-flush requests per thread.
- Loads exempt from the filter wait by their forward or by their store index
  table bucket, which holds no older store of the load's word and bytes
  (cases 1 to 5 of `doc/interface.rst`, Section 5.2). The bucket exemption
  (case 5) was added after the release.
- Predictor training on ordering violations, wait hints from filter waits
  that never hold dispatch, and predictor clears by epoch and on request.
- Coherence search for L1 invalidations and for the other thread's drains.
- In-order, pipelined drain of committed stores per thread, with the threads
  taking turns and a rewind after a miss or retry.
- LR and SC with a reservation per thread, the nine AMO operations in word
  and doubleword, and FENCE with predecessor and successor sets.
- Flush by ROB tag, with the flushed entries reclaimed.
- Register port with predictor control, epoch interval and event counters.

The figures below were measured on this revision, which adds to the
release the bucket exemption, floors per bucket and word in the store index
table and its 16-bit partial tag, and the contention cap on the shared
pools, except the protocol models, which do not
read the RTL and were not run again. Targets are the requirements' figures, and each
row names the make target that measured it.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Load-to-use on an L1 hit, select to writeback | 4 cycles | 4 (min and max, every test) | `make test` |
| Load-to-use of a forwarded load | at most 6 cycles | 4 from the first predicted store, 5 from the second store, predicted or chosen by the store index table (min and max, every test) | `make test` |
| SQ address comparisons per load pipe per cycle | at most 1 | at most 1 (every test, by event and by counter). The store index table's partial-tag matches, up to four per load, are not SQ address comparisons and are not counted here | `make test` |
| Warm same-thread forwarding without an ordering flush, aliasing kernels (simulator and Verilator, seed 1) | at least 97 % each | `spill_fill` 98.4 % and 99.0 %, `rmw_loop` 98.9 % and 99.2 %, `list_walk` 93.0 % and 94.0 %, `late_data` 99.4 % and 99.3 %, `partial_overlap` 100 % in both, `store_distance` 28 of 28 cases in both | `make test` (`replay_*`) |
| Same figure, random `mixed` trace (not an aliasing kernel) | none | 84.8 % and 79.4 % | `make test` |
| Thread B's committed-load rate while A fills its SQ share with stores to missing lines; B runs eight loads walking one array and two stores to another in each iteration | at least 85 % of solo | 96.3 % and 96.1 % in the simulator, 95.5 % and 95.6 % in Verilator (each thread as B, 1.571 loads per cycle alone, A holding 34.2 to 34.3 SQ entries on average) | `make test` (`fairness_store_miss`) |
| Same, with B running `ld; ld; lw; sd` over four arrays 4 KiB apart, whose words share filter buckets with B's stores, over 6,000 cycles after 1,500 of warm-up | at least 85 % of solo | 98.9 % and 98.8 % in the simulator, 98.8 % and 98.7 % in Verilator (each thread as B, 1.500 loads per cycle alone, A holding 24.2 to 24.3 SQ entries on average) | `make test` (`fairness_store_alias`) |
| Same, with B running `ld; ld; lw; ld; ld; sd; sd`, the last store to one word in every iteration, as a running total kept in memory | at least 85 % of solo | 99.2 % and 99.0 % in the simulator, 99.0 % and 98.9 % in Verilator (each thread as B, 1.240 loads per cycle alone) | `make test` (`fairness_store_total`) |
| Same, with B running `ld; ld; lw; sd; sd`, the stores to two arrays, each op sending its address and data in the cycle after its dispatch response | at least 85 % of solo | 98.7 % and 98.7 % in the simulator, 99.0 % and 98.9 % in Verilator (each thread as B, 1.000 loads per cycle alone, A holding 23 to 24 SQ entries) | `make test` (`fairness_store_pair`) |
| Same loop with every address and data of B sent 2 cycles after the dispatch response | at least 85 % of solo | 99.1 % and 99.0 % in the simulator, 98.9 % and 99.0 % in Verilator | `make test` (`fairness_pair_late2`) |
| Same loop, 4 cycles after the dispatch response | at least 85 % of solo | 98.8 % and 98.7 % in the simulator, 98.8 % and 98.7 % in Verilator | `make test` (`fairness_pair_late4`) |
| Same loop, the address and the data of each op drawn 1 or 2 cycles after the dispatch response | at least 85 % of solo | 98.9 % and 98.8 % in the simulator, 99.0 % and 98.8 % in Verilator (seed 1) | `make test` (`fairness_pair_drawn`) |
| Thread B's committed-load rate beside A's load that leaves a wait hint in every instance; B runs 3,000 loads of its own words | at least 85 % of solo | 93.7 % and 93.6 % in the simulator, 93.5 % and 93.6 % in Verilator (each thread as B, 1.987 loads per cycle alone), B's `disp_ready` never low | `make test` (`hint_fairness`) |
| Completed and committed stores per cycle, one store a cycle | at least 0.9 | 1.000 and 1.000 on each thread | `make test` (`store_stream`) |
| Committed memory ops per cycle, `ld; sd; addi; addi; bne` | none | 0.285 on one thread, 0.567 on two (0.566 in Verilator) | `make test` (`ld_st_loop`) |
| Each thread reaches its minimum beside the other's maximum | 16 LQ, 12 SQ | reached in every episode, one and two ops a cycle, the other thread passing half of a queue 129 to 138 cycles after the last take near the minimum of the thread at its minimum | `make test` (`pool_corner`) |
| Room offered by the split of the pool and the contention cap (`doc/interface.rst`, Section 4.1) | as specified in every cycle the specification decides | held in every test (room check of the dispatch model), and proved for the room unit at both queue sizes | `make test`, `make formal` |
| Oldest load of a thread selected once ready | within 4 cycles | held in every test (top-level checker), proved at 8 LQ entries with the atomics' holds free | `make test`, `make formal` |
| RTL line and branch coverage | at least 90 % each | 99.7 % of lines, 94.4 % of branches (113 counted runs) | `make coverage` |
| Test-plan cover points | every point hit or listed as unreachable | 188 of 189 hit, 1 unreachable with its reason (`dv/README.rst`, Section 8) | `make coverage` |
| Worst setup slack, slow corner, 2.5 ns | 0 ps or more | +43.2 ps with the 5 % synthesis margin (the AMO ALU's add into its result register), +17.6 ps by the layout estimate | `make synth` |
| Cells, area, flops | none | 317,028 cells, 52,224 um2, 51,411 flops (10,662 of them in the store index table), 2 SRAM macros | `make synth` |
| Named paths: dispatch D2, select, c2 SQ read and compare, LQ search, flags, oldest-select, flush reclamation, index-table update, read and candidate choice | 0 ps or more | +428.5, +625.8, +327.8, +1137.9, +147.2, +205.3, +350.5, +191.5, +462.1, +553.5 ps | `make synth` |
| Layout at 400 MHz, slow (WC) and fast (BC) corners | every net routed, no router DRC violation, no negative setup or hold slack | 375,374 of 375,374 nets routed, 0 router DRC violations; setup +141.8 ps (WC) and +964.7 ps (BC), hold +54.7 ps (WC) and +18.6 ps (BC) | `make layout` (part of `make pnr`) |
| Reset tree built in layout | recovery and removal met at both corners | 906 buffers and inverters in 28 levels to 21,600 reset pins; recovery +991.0 and +1726.7 ps, removal +383.5 and +182.3 ps (WC and BC) | `make layout` |
| Layout area, cells, power | none | 57,337 um2 at 55 % utilization, 370,289 cells besides fill, decap and tap cells, 2 SRAM macros; 39.0 mW (WC) and 61.4 mW (BC) at the timer's default switching activity | `make layout` |
| Routed netlist equal to the RTL | proved | equivalent, 713 points compared (607 outputs, 106 macro pins), 171 s | `make equiv-routed` (part of `make pnr`) |
| Synthesized netlist, one test from X | passes, every control output known after reset | `rand_mix` seed 1 passes, no unknown control output in 1,693 samples after reset | `make gatesim` (part of `make pnr`) |
| Mutants killed | 30 one-line faults, each killed or at most two waived as equivalent | 35 of 36 killed, 1 waived as equivalent (30 in the first draw, 6 later on the store index table) | `make mutants` |
| Formal proofs | pass | 10 of 10 in 129 s on two cores, the allocator's free lists 89 s, the dispatch room 15 s | `make formal` |
| CI run (`.ci/run` on a clean clone, empty HOME, two cores) | about half an hour | passed in 2,220 s, pinned to two cores, on the RTL of this revision (the run's revision differs from this one in documents, in the recorded mutant results and in one include that the room checker and its proof now share); `make formal` 129 s and `make mutants` 74 s of it | `.ci/run` restricted to two cores |
| Protocol models | pass, each run under 5 minutes | all pass (the model without the SC exemption reproduces its counterexample), the longest run 252 s, 587 s of checking in all, on 4 cores | `make model` |

`make synth`, `make layout` and `make gatesim` ran on the revision before a
change to one generate branch of the room unit, which only minimums below
three elaborate, so the full-size design is the same. `make equiv-routed`
compared that routed netlist with the RTL of this revision.

Area and slack by unit are printed by `make synth` in
`build/synth/summary.txt`. The largest units are the store queue (123,102
cells) and the load queue (96,135 cells).

The known issues of the release, each with its reason, are listed under
[Known issues](#known-issues).

## L1 data cache

The L1 data cache (`nas_dc`) sits behind the LSU's L1 ports, unchanged, and is
a coherent client of a home agent on a five-channel link. It is 32 KiB,
8-way, with 64-byte lines and MESI states, eight MSHRs, a two-entry writeback
buffer and a four-entry write queue. Its ports and behaviour are specified in
`doc/dcache_interface.rst`, its units in `doc/dcache_microarchitecture.rst`.

```
 L1 load x2 ──►┌─────────────────┐ copies 0,1 ┌────────────┐
 (lock on 0) ◄─│ nas_dc_ldpipe x2│◄──────────►│ nas_dc_tag │ 3 tag copies, state,
               └────────┬────────┘            │            │ PLRU, lock, state port
 drain ───────►┌────────┴────────┐ copy 2     │            │──► invalidation
            ◄──│ nas_dc_stpipe   │◄──────────►└────────────┘
               │ S0-S2, write q. │ state port
               └──┬──────────▲───┘
     bank reqs    │   probes │ evictions, fills
               ┌──▼──────────┴───┐    ┌──────────────┐ A Acquire ──►
               │ nas_dc_data     │◄───│ nas_dc_mshr  │ D Grant ◄────
               │ 4 banks 256x256 │    │ 8 MSHRs      │ E GrantAck ──►
               └─────────────────┘    └──────────────┘
 fill ◄── MSHR                        ┌──────────────┐ B Probe ◄────
                                      │ nas_dc_probe │ C ProbeAck,
                                      │ nas_dc_wb    │   Release ──►
                                      └──────────────┘ D ReleaseAck ◄──
```

Its features, each run at the cache's top by `make test`:

- Two load ports answered exactly two cycles after each request (hit with
  the word, miss with an MSHR id, or replay), sharing one read for two loads
  of one row, and the AMO's locked load on port 0.
- The drain port with ready from a flop, responses two cycles after
  acceptance, stores and SCs acked only in E or M, unlocking writes always
  acked, and per-thread refusal windows.
- A four-entry write queue that merges stores to one bank row and performs
  the read-modify-write of the data macros, which have no write mask.
- Eight MSHRs with one allocation a cycle, merges of loads and drains into
  the line's MSHR, pseudo-LRU victim choice with its exclusions and the
  leaving mark of a chosen victim, evictions in order with the drains, and
  Acquire NtoS, NtoU and StoU.
- Grant beats written straight into the banks, tag writes by read-merge into
  all three tag copies, the fill port, GrantAck, and upgrades granted with or
  without data.
- A probe queue with the lock, writeback-buffer and post-fill hold waits,
  ProbeAck with data from a dirty line, and the invalidation port.
- A two-entry writeback buffer with Release (data only when dirty),
  ReleaseAck, and the C-channel arbiter.
- Bounded waits at the banks for the write queue and for each load port.

The following figures were measured by the make target named in each row.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Hit latency, request to response | 2 cycles (t+2) | 2 in every test, both simulators | `make test` (every cache test) |
| Two loads a cycle to different banks or to one row | no replay | 2.00 loads a cycle, 0 replays; ports take turns on a bank conflict | `make test` (`ld_pair`) |
| Drains a cycle, stores to one row / to rows of different banks / alternating rows of one bank | 1 / 1 / not a target | 1.00 / 0.96 / 1.00 (48 stores each) | `make test` (`drain_rate`) |
| Drains a cycle, stores alternating between page-aligned arrays in one bank | not a target | 1.00 on one thread and on two; 0.52 when every store writes a row the write queue does not hold; 0.94 to 0.98 with loads on the same banks | `make test` (`c4_bank_rows`) |
| MSHRs in use at once under a miss stream | 8 | 8 | `make test` (`mshr_stream`) |
| Replays by cause, `rand_busy` seed 1, simulator (port 0 / port 1 / drain retries) | printed | bank 3,760 / 3,738 / 0, tag write 1,901 / 1,942 / 0, writeback line 509 / 534 / 141, writeback full 206 / 253 / 38, row in write queue 189 / 206 / 0, allocation turn 134 / 158 / 66, MSHRs full 35 / 30 / 7, leaving 5 / 0 / 33, lock busy 10 / 0 / 0, refusal window 0 / 0 / 413 | `make test` (`rand_busy`) |
| Protocol models | pass, each run under 5 minutes | link messages 3.24 M states in 148 s; pipeline 2.54 M states in 112 s; pipeline with two threads' drains 2.90 M states in 163 s (4 threads each, alone on the machine) | `make model` |
| Worst setup slack, slow corner, 2.5 ns | 0 ps or more | +99.8 ps (MSHR eviction pick to the probe queue), +36.6 ps by the layout estimate | `make synth` (`build/synth_dc`) |
| Named paths: load request, tag compare to bank request, bank read to load response, write-queue merge, MSHR allocation, state port to invalidation | 0 ps or more | +231.8, +1035.3, +1340.4, +621.4, +268.4, +406.1 ps | `make synth` |
| Cells, area, flops, macros | none | 47,299 cells, 26,592 um2, 7,325 flops, 6 `fakeram7_64x256` and 4 `fakeram7_256x256` | `make synth` |
| RTL line and branch coverage of the cache, and its test-plan cover points | at least 90 % each; every point hit or listed as unreachable | 99.6 % of lines, 96.6 % of branches; 50 of 54 points hit, 4 unreachable with their reasons (`dv/dc/README.rst`, Section 8.3) | `make coverage` (`make coverage-dc`) |
| Mutants of the cache killed | 30 one-line faults, each killed or at most two waived as equivalent | 29 of 30 killed, 1 waived (m24, a lint sink with no load, proved equal on the load pipeline by the equivalence steps and by eqy) | `make mutants` (`make mutants-dc`) |

## Building and testing

The test command, run by `.ci/run`, is:

```
make lint test elab coverage formal mutants
```

`make lint` runs Verilator `-Wall` and slang on the RTL and testbench file
lists. `make test` runs the unit smoke tests in the simulator and every line of
`dv/tests.txt` in the simulator and in Verilator, with the bound checkers on.
`make elab` is the elaboration check of the whole design for latches,
combinational loops and undriven or multiply driven nets. Each of these, and
`make coverage` and `make mutants`, also runs for the L1 data cache, by a
second make call with the cache's lists (`dv/dc/tests.txt`,
`dv/dc/unit/units.txt`, the test plan `dv/dc/README.rst`), and `make
lint-dc`, `make test-dc`, `make elab-dc`, `make coverage-dc`, `make
mutants-dc` and `make synth-dc` run the cache alone. `make formal` covers the
LSU only. `make coverage`
runs the test list again in a Verilator build with line and branch coverage
and fails below 90 % of the RTL's lines or branches (the predictor RAM model
is excluded, and runs of known issues are not counted), or when a cover
point of the test plan (`dv/README.rst`, Section 8) is not hit and not listed
there as unreachable. `make mutants` applies each of the 36 drawn faults
of `dv/mutants/mutants.tsv` (deliberate test bugs, applied to a copy; 30 in
the first draw and 6 later on the store index table) and runs its unit's
test, then the 30 of the cache's table `dv/mutants/dc_mutants.tsv`, and
fails on a survivor. `make formal` runs the SymbiYosys proofs of `dv/formal` (the
scheduling matrix, the ordering checker, the filter and the allocator's free
lists at reduced sizes, the ownership check and the allocator's pick and
count trees at full size) and fails on any failed, undecided or timed-out
proof. `make synth`, `make model` and `make pnr` run outside CI. `make pnr`
is the release step: synthesis and layout under the stock OpenROAD flow at
both corners (`make layout`), the routed netlist proved equal to the RTL by
the equivalence checker (`make equiv-routed`), and `rand_mix` on the
synthesized netlist from X in the simulator, with every control output
checked for X after reset (`make gatesim`).
The tools that run each step are listed in `tools/README.rst`.

## Known issues

The known issues of the L1 data cache come first, each with its reason.

- The cache is not yet connected to the LSU: no system test runs both
  blocks together, so the figures of the cache come from its own testbench
  and the LSU's from its model L1.
- The cache has no formal proofs. `make formal` covers the LSU only, and
  ownership, ordering and progress of the cache rest on its protocol models,
  its bound checkers and its tests.
- The cache's pipeline model checks no liveness: its deadlock property did
  not finish within five minutes and became a cover. The variant of that
  model without the C1 slot check passes, so only the locked load's replay
  half of row C1 is shown necessary there. Row C4 (the write queue) is not
  in either model. The model document lists what each model leaves out.
- The write queue makes one bank request a cycle. A stream in which every
  store writes a row that the queue does not hold (more than four rows in
  rotation) drains at 0.52 stores a cycle (`c4_bank_rows`).
- Only one probe is in flight at a time, and plain loads get no hold after
  their fill, so a peer could in principle take a line between a load's fill
  and its retry again and again. No test shows it.
- The MSHR allocation turns give no bound on the wait of a drain to a
  missing line (`doc/dcache_interface.rst`, Section 5.5). The turn moves on
  also when the requester on turn finds no free MSHR, so while both load
  ports miss to new lines in every cycle, a drain resent at a fixed even
  interval can lose every freed MSHR to the loads, and one thread's load
  misses can hold off the other thread's store. A run of `nas_dc_mshr` alone
  with such traffic (a scratch harness, not in the test list) saw a drain
  wait 6,444 cycles. No test of the list measures this wait.
- The post-fill hold table has 8 entries. With more than 8 holds alive in 32
  cycles it holds every probe for the rest of the oldest hold, which never
  happened in the tests.
- The cache ignores protocol errors on the link, as specified. A Grant
  without data to an MSHR that needs data leaves that MSHR waiting forever.
- `link_d_ready` depends on the D payload through the MSHR's bank lookup
  (an input-to-output path), and `l1inv_valid` on the probe's tag compare in
  the same cycle. Synthesis meets 400 MHz with the cache's own constraints,
  but the LSU's constraints assume these L1 inputs early in the cycle, and
  the two constraint files have not been reconciled. The cache has not been
  through layout.
- From a random two-state start the simulator clears the cache's flops at
  the first rising clock edge in reset, not at once, when the reset
  synchronizer already holds zero. The testbench checks the outputs in reset
  from that edge.

The LSU's known issues follow. The first is a test that stays
in the list, marked `known` in `dv/tests.txt` because it misses the
forwarding target. Its figures are from `make test` (seed 1), simulator
first and Verilator second, and the kinds of its misses are printed by the
test.

- `replay_list_walk` forwards 93.0 % (simulator) and 94.0 % (Verilator) of
  its warm cases, against the 97 % target. The simulator's 37 misses are 26
  L1 reads, 7 drain waits and 4 ordering flushes. Of the 20 misses the
  simulator run prints, 11 are loads at PC `0x80000108` and 6 at
  `0x8000012c` and `0x80000130`, where the in-place reversal starts a new
  pass. The test counts as an L1 read every miss that is neither named by an
  ordering flush nor a drain wait of its own dispatch, which includes a load
  flushed with an older one and dispatched again after its store's ack. The
  causes of these misses were not examined on the design with the bucket
  exemption.
- A wait hint is written only in a cycle in which no dispatch slot reads the
  predictor, and a newer hint of the thread replaces a pending one, so in a
  stream that dispatches a load in most cycles some hints are replaced
  before they are written and their loads wait on the filter again.
- The way and bucket exemptions of the filter are not used while the
  load's thread holds an SC or AMO in the SQ. This keeps a load that
  forwards from a store older than an SC without `aq` from committing a
  value older than the SC's (row T1 of `doc/design_review.rst`), and a load
  of an SC's word from passing the SC, at the cost of drain waits for loads
  that meet the filter near LR/SC sequences.
- The bucket exemption is not used by a load while its table bucket's
  floor is set, or while its thread's word floor holds the load's word.
  Each thread has one word floor, taken by the first word that the table
  drops, so when a thread stores two words over and over in two buckets,
  the second keeps its bucket's floor set. Loads of that bucket (about one
  in 32) then wait for the filter when they meet a count (row C6 of
  `doc/design_review.rst`).
- The table's 16-bit partial tag tells apart every two words of one aligned
  16 MiB region, but words further apart can share table bucket and tag
  (for example `0x80000000` and `0x81000100`). Such words are not told
  apart, which costs a compare or a filter wait but never a wrong value.
- A floor is not lowered when a flush removes the store that set it, and
  stays until the drain passes that tag, so after a flush the table may
  refuse more stores than it needs to.
- A thread contends for a queue for 128 cycles after a take that leaves it
  holding at least its minimum less one. A thread that takes and returns
  one entry near its minimum at least every 128 cycles, without using the
  pool, therefore holds the other thread at half of the queue. A review's
  model put the loss of a thread limited by its entries at about a third of
  its takes (row P10 of `doc/design_review.rst`).
- A thread that stops taking entries for longer than 128 cycles, or for 116
  to 127 cycles when its first new takes are below that level, lets the
  other thread take the pool back, and gets it again only as the other
  thread's entries drain. In a review's model, B with pauses of 150 cycles
  every 600 kept 84.2 % of its solo rate beside A (rows P11 and P12). No
  test of the suite pauses the load thread in this way.
- The SQ unit test draws its words from 16 per thread, so it never varies
  the word-address bits that form the partial tag. A fault in the partial
  tag is found only by the table's unit test and the top-level tests.
- An SC or AMO of one thread waits while the other thread's is running,
  because one sequencer serves both.
- The scheduling matrix, the ordering checker, the filter and the
  allocator's free lists are proved at reduced sizes only (8 LQ entries, 4
  or 6 SQ entries, 32 filter buckets). The ordering proof takes the LQ entry
  state as free inputs, so it does not show that the load queue presents the
  right state, and the coherence flags and the training queue are outside it
  (`dv/formal/README.rst`, Section 6). The allocator proof takes about 170 s
  on a quiet machine and over 6 minutes on a loaded one, and has a limit of
  600 s.
- Branch coverage counts each inclusion of the shared age functions
  (`rtl/include/nas_age_fn.vh`) on its own, and about a third of those
  branches are not taken in every including unit.
- The store-to-load rule for a load with no predicted store: it reads the L1
  even when an older store has its address and data, and is then executed
  again by an ordering flush. Values are correct.
- `make model` checks for 587 s in all, besides compiling the models. Each
  run stays under its five minutes, with the training hold of dispatch fixed at four cycles in the
  model.
- The equivalence checker's control rule is off, because with it on the
  check of the whole design ends with no answer on the reset synchronizer
  (`tools/README.rst`, Section 7.2). A structural check of every clock,
  clear and preset pin takes its place. The netlist test runs without
  delays, on the synthesized netlist only.
- The RAM macro has one Liberty file, used at both layout corners, and the
  final extraction uses one RC model for both. There is no on-chip
  variation derate or hold uncertainty. KLayout DRC, LVS and IR drop are not
  run.
- The half-hour aim of CI is not met. A `.ci/run` from a clean clone with
  an empty HOME, pinned to two cores, passed in 2,220 s. The cache's share is
  about ten minutes, and the LSU's tests and coverage are most of the rest.
  The six windowed fairness tests each run about 120 s to 150 s in each
  Verilator build.
- Some logic is repeated. The address stages of
  `nas_ldpipe_ag` and `nas_sq_operand` share their register pattern, and
  the predictor's training sequence and its hint engine each form the
  trained word (own vector or zero, with the distance bit set). A third is
  done twice rather than written twice: the LQ passes on one hint per
  thread, and the hint engine chooses one per thread again.
- Reference traces are generated outside CI, with the cross compiler and the
  PyPI `spike` package (`dv/tests/cases/README.rst`).
