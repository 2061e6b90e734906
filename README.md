# Nasturtium-LSU

Nasturtium-LSU is the load-store unit of a two-thread RV64 core under the
RISC-V weak memory model. It holds a 64-entry load queue and a 48-entry store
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
| `rtl/` | Units, include files (`rtl/include`), file lists `nas_lsu.f` (synthesis) and `nas_lsu_sim.f` (adds the RAM model), lint waivers |
| `dv/` | Top-level testbench, bound checkers (`dv/sva`), unit smoke tests (`dv/unit`), reference programs (`dv/tests/cases`), mutants (`dv/mutants`) |
| `doc/` | `interface.rst` (ports and registers), `microarchitecture.rst`, `design_review.rst`, `protocol_models.rst` |
| `model/` | Murphi models of the L1 messages and the ordering pipe |
| `syn/` | Timing constraints, path groups, layout settings (`config.mk`), power grid, layout hooks and the layout summary script |
| `include/` | C register header `nas_lsu_regs.h` |
| `tools/` | Everything specific to the team's simulator, synthesis, router and equivalence checker, with versions (`tools/README.rst`) |

## Features

- Two dispatch slots per cycle with per-thread ready and per-thread room
  codes for each queue, allocated index returned the next cycle, 16 LQ and
  12 SQ entries guaranteed per thread and a shared pool for the rest, split
  between the threads when it runs short.
- Predictor of 1,024 entries per copy on two SRAM macros, indexed by a hash of
  PC and thread and tagged with the thread, trained on each ordering
  violation (dispatch of the thread held until the training is written),
  taught by wait hints from filter waits without holding dispatch, cleared by
  an epoch bump at a programmable interval or on request.
- 64 x 48 load scheduling matrix, oldest-ready select per pipe with thread
  round robin, issue of a thread's oldest ready load within four cycles.
- One store-queue entry read and one address comparison per load pipe per
  cycle, through the one-hot forwarding prediction, and a second store
  compared in the following cycle (forwarding walk): the store that a
  per-thread store index table (32 buckets of four ways, by word address and
  a partial word tag) names, or else the second predicted store.
- Resolution and pre-commit searches of the load queue with recheck marks,
  a 12-store pre-commit search window per thread, searched-store filter of
  128 buckets per thread, coherence search for invalidations and for the
  other thread's drains, ordering-flush requests per thread.
- LR/SC with a per-thread reservation, AMOs (all nine operations, word and
  doubleword) with a locked load at the ROB head, FENCE with predecessor and
  successor sets per thread.
- Misaligned and out-of-range traps, miss, replay and partial-overlap
  handling, in-order pipelined drain per thread with rewind.
- Flush by ROB tag with reclamation in the next cycle, and operands of flushed
  ops dropped.
- Register port with predictor control, epoch interval and event counters.

## Release 1.0

Release 1.0 of the block contains the features of the requirements listed
below, one line each.

- Dispatch of up to two memory ops per cycle, with per-thread ready and room
  and the allocated LQ or SQ index returned in the next cycle.
- A 64-entry LQ and a 48-entry SQ shared by two threads, with 16 LQ and 12
  SQ entries guaranteed to each thread.
- Load operands, store operands and store data accepted out of order, with
  transfers of flushed ops dropped.
- Two load pipes and one store-address pipe, with misaligned and
  out-of-range traps.
- Store-to-load forwarding steered by the store-vector predictor, with at
  most one SQ address comparison per load pipe per cycle and no SQ address
  CAM.
- A second compared store chosen by the per-thread store index table (32
  buckets of four ways with a partial word tag), or else the second
  predicted store.
- Ordering checks by resolution and pre-commit searches of the LQ and the
  searched-store filter, with ordering-flush requests per thread.
- Predictor training on ordering violations, wait hints from filter waits
  that never hold dispatch, and predictor clears by epoch and on request.
- Coherence search for L1 invalidations and for the other thread's drains.
- In-order, pipelined drain of committed stores per thread, with the threads
  taking turns and a rewind after a miss or retry.
- LR and SC with a reservation per thread, the nine AMO operations in word
  and doubleword, and FENCE with predecessor and successor sets.
- Flush by ROB tag, with the flushed entries reclaimed.
- Register port with predictor control, epoch interval and event counters.

The figures of the release revision are given in the following table, each
with the make target that measures it.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Load-to-use on an L1 hit, select to writeback | 4 cycles | TBD | `make test` |
| Load-to-use of a forwarded load | at most 6 cycles | TBD | `make test` |
| SQ address comparisons per load pipe per cycle (the store index table's partial-tag matches, up to four per load, are stated apart and not counted) | at most 1 | TBD | `make test` |
| Warm same-thread forwarding without an ordering flush, `spill_fill`, `rmw_loop`, `list_walk`, `late_data`, `partial_overlap` and `store_distance`, simulator and Verilator | at least 97 % each | TBD | `make test` (`replay_*`) |
| Thread B's committed-load rate while A fills its SQ share with stores to missing lines | at least 85 % of solo | TBD | `make test` (`fairness_store_miss`) |
| Committed-load rate of one thread beside the other thread's wait hints | at least 85 % of solo | TBD | `make test` (`hint_fairness`) |
| Completed and committed stores per cycle, one store a cycle | at least 0.9 | TBD | `make test` (`store_stream`) |
| Oldest load of a thread selected once ready | within 4 cycles | TBD | `make test`, `make formal` |
| RTL line and branch coverage | at least 90 % each | TBD | `make coverage` |
| Test-plan cover points | every point hit or listed as unreachable | TBD | `make coverage` |
| Worst setup slack, slow corner, 2.5 ns, and the named paths with the index table's update, read and choice | 0 ps or more | TBD | `make synth` |
| Cells, area and flops, the store index table's flops among them | none | TBD | `make synth` |
| Layout at 400 MHz, slow and fast corners | every net routed, no router DRC violation, no negative setup, hold, recovery or removal slack | TBD | `make layout` (part of `make pnr`) |
| Routed netlist equal to the RTL | proved | TBD | `make equiv-routed` (part of `make pnr`) |
| Synthesized netlist, one test from X | passes, every control output known after reset | TBD | `make gatesim` (part of `make pnr`) |
| Mutants killed | 30 drawn | TBD | `make mutants` |
| Formal proofs | pass | TBD | `make formal` |
| Protocol models | pass, each run under 5 minutes | TBD | `make model` |
| CI run (`.ci/run` on a clean clone, empty HOME, two cores) | about half an hour | TBD | `.ci/run` |

The known issues of the release, each with its reason, are listed under
[Known issues](#known-issues).

## Building and testing

The test command, run by `.ci/run`, is:

```
make lint test elab coverage formal mutants
```

`make lint` runs Verilator `-Wall` and slang on the RTL and testbench file
lists. `make test` runs the unit smoke tests in the simulator and every line of
`dv/tests.txt` in the simulator and in Verilator, with the bound checkers on.
`make elab` is the elaboration check of the whole design for latches,
combinational loops and undriven or multiply driven nets. `make coverage`
runs the test list again in a Verilator build with line and branch coverage
and fails below 90 % of the RTL's lines or branches (the predictor RAM model
is excluded, and runs of known issues are not counted), or when a cover
point of the test plan (`dv/README.rst`, Section 8) is not hit and not listed
there as unreachable. `make mutants`
applies each of the 30 drawn faults of `dv/mutants/mutants.tsv` (deliberate
test bugs, applied to a copy) and runs its unit's test, and fails on a
survivor. `make formal` runs the SymbiYosys proofs of `dv/formal` (the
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

## Results

The figures below were measured on this revision. Targets are the
requirements' figures.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Load-to-use on an L1 hit, select to writeback | 4 cycles | 4 (min and max, every test) | `make test` |
| Load-to-use of a forwarded load | at most 6 cycles | 4 from the first predicted store, 5 from the second store, predicted or chosen by address (min and max, every test) | `make test` |
| SQ address comparisons per load pipe per cycle (the store index table's partial-tag matches, up to four per load, are not SQ address comparisons and are not counted here) | at most 1 | at most 1 (every test, by event and by counter) | `make test` |
| Warm same-thread forwarding without an ordering flush, aliasing kernels | at least 97 % | cases counted by the trace, simulator and Verilator: `spill_fill` 89.3 % and 92.0 %, `rmw_loop` 99.3 % and 99.1 %, `partial_overlap` 100 % in both, `late_data` 98.3 % and 97.7 %, `list_walk` 93.7 % and 90.8 %, `store_distance` 28 of 28 and 28 of 29 cases | `make test` (`replay_*`, seed 1, simulator and Verilator, each run alone) |
| Same figure, random `mixed` trace (not an aliasing kernel) | none | 85.1 % and 80.7 % | `make test` |
| Thread B's committed-load rate while A fills its SQ share with stores to missing lines | at least 85 % of solo | 92.1 % and 91.7 % (each thread as B, 0.976 loads per cycle alone) | `make test` (`fairness_store_miss`) |
| Completed and committed stores per cycle, one store a cycle | at least 0.9 | 1.000 and 1.000 on each thread | `make test` (`store_stream`) |
| Committed memory ops per cycle, `ld; sd; addi; addi; bne` | none | 0.285 on one thread, 0.568 on two | `make test` (`ld_st_loop`) |
| Each thread reaches its minimum beside the other's maximum | 16 LQ, 12 SQ | reached in every episode, one and two ops a cycle | `make test` (`pool_corner`) |
| Oldest load of a thread selected once ready | within 4 cycles | held in every test (top-level checker), proved at 8 LQ entries with the atomics' holds free | `make test`, `make formal` |
| RTL line and branch coverage | at least 90 % each | 99.6 % of lines, 95.2 % of branches | `make coverage` |
| Test-plan cover points | every point hit or listed as unreachable | 147 of 148 hit, 1 unreachable with its reason (`dv/README.rst`, Section 8) | `make coverage` |
| Worst setup slack, slow corner, 2.5 ns | 0 ps or more | +133.2 ps with the 5 % synthesis margin (LQ training queue) | `make synth` |
| Cells, area, flops | none | 286,951 cells, 48,152 um2, 46,363 flops, 2 SRAM macros | `make synth` |
| Named paths: dispatch D2, select, c2 SQ read and compare, LQ search, flags, oldest-select, flush reclamation, index-table update, read and candidate choice | 0 ps or more | +467.5, +572.4, +278.7, +1361.4, +281.6, +133.2, +331.4, +319.3, +730.7, +699.0 ps | `make synth` |
| Layout at 400 MHz, slow (WC) and fast (BC) corners | every net routed, no router DRC violation, no negative setup or hold slack | 332,024 of 332,024 nets routed, 0 router DRC violations; setup +184.2 ps (WC) and +976.3 ps (BC), hold +50.7 ps (WC) and +17.0 ps (BC) | `make layout` (part of `make pnr`) |
| Reset tree built in layout | recovery and removal met at both corners | 896 buffers and inverters in 32 levels to 20,989 reset pins; recovery +835.8 and +1682.1 ps, removal +200.8 and +100.6 ps (WC and BC) | `make layout` |
| Layout area, cells, power | none | 52,180 um2 at 54 % utilization, 326,966 cells besides fill, decap and tap cells, 2 SRAM macros; 37.6 mW (WC) and 59.2 mW (BC) at the timer's default switching activity | `make layout` |
| Routed netlist equal to the RTL | proved | equivalent, 713 points compared (607 outputs, 106 macro pins), 186 s | `make equiv-routed` (part of `make pnr`) |
| Synthesized netlist, one test from X | passes, every control output known after reset | `rand_mix` seed 1 passes, no unknown control output in 1,766 samples after reset | `make gatesim` (part of `make pnr`) |
| Mutants killed | 30 drawn | 29 killed, 1 waived as equivalent | `make mutants` |
| Formal proofs | pass | 9 of 9 | `make formal` |
| CI run (`.ci/run` on a clean clone, empty HOME, two cores) | about half an hour | 1,452 s: `make test` 716 s, `make coverage` 391 s, `make formal` 184 s, `make mutants` 52 s, the rest 109 s | `.ci/run` restricted to two cores |
| Protocol models | pass, each run under 5 minutes | all pass, the longest run 214 s on 2 cores (606 s for the whole target) | `make model` |

Area and slack by unit are printed by `make synth` in
`build/synth/summary.txt`. The largest units are the store queue (98,074
cells) and the load queue (96,791 cells).

## Known issues

Each known issue is listed with its reason. The first three are failing tests
that stay in the list, marked `known` in `dv/tests.txt`. Their figures are
from `make test` (seed 1), and the misses by PC from single simulator runs
with every miss printed.

- `replay_spill_fill` forwards 89.3 % (simulator) and 92.0 % (Verilator) of
  its warm cases, against the 97 % target. The simulator's 139 misses are 57
  drain waits, 77 L1 reads and 5 ordering flushes. The load at
  `0x800000d4` waits for the drain in 40 instances, because its store at
  `0x800000a8` is evicted from the store index table by the two younger
  stores to other bytes of its word, so training from a filter wait finds no
  way for it. In 44 of the L1 reads the store drained within five cycles of
  the load's first select.
- `replay_list_walk` forwards 93.7 % (simulator) and 90.8 % (Verilator). The
  simulator's 34 misses are 19 L1 reads, 9 drain waits and 6 ordering
  flushes. The largest group is 13 L1 reads at PCs `0x8000012c` and
  `0x80000130` of the in-place list reversal, whose FP names another store
  and which have no FP1, so they do not walk.
- `replay_store_distance` forwards 28 of 29 cases in Verilator, the other
  waiting for the drain, and all 28 in the simulator.
- Loads of a store-heavy stream still meet counts of unrelated stores in the
  searched-store filter and wait for the drain: `fairness_store_miss`'s
  stream commits 0.976 loads per cycle alone (`make test`), against 1.53
  with the earlier four-store search window and 32 buckets. Training from a
  filter wait lowered it from 1.132. The store index table holds no address,
  so a way of another word in the load's bucket trains a distance to an
  unrelated store, and each such training holds the thread's dispatch. With
  the training limited to loads without a prediction the rate stays at
  1.132, and `list_walk` then forwards 91.3 % instead of 93.7 % in the
  simulator (single runs, seed 1).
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
- `make model` takes 606 s on 2 cores in all. Each run stays under its five
  minutes, with the training hold of dispatch fixed at four cycles in the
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
- Reference traces are generated outside CI, with the cross compiler and the
  PyPI `spike` package (`dv/tests/cases/README.rst`).
