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
- Store-to-load forwarding steered by the store-vector predictor (1,024
  entries per copy on two SRAM macros, indexed by a hash of PC and thread),
  with at most one SQ address comparison per load pipe per cycle and no SQ
  address CAM.
- A 64 x 48 load scheduling matrix with oldest-ready select per pipe and
  the threads taking turns.
- A second compared store chosen by the per-thread store index table (32
  buckets of four ways with a partial word tag), or else the second
  predicted store.
- Ordering checks by resolution and pre-commit searches of the LQ, a
  12-store pre-commit window and a searched-store filter of 128 buckets per
  thread, with ordering-flush requests per thread.
- Predictor training on ordering violations, wait hints from filter waits
  that never hold dispatch, and predictor clears by epoch and on request.
- Coherence search for L1 invalidations and for the other thread's drains.
- In-order, pipelined drain of committed stores per thread, with the threads
  taking turns and a rewind after a miss or retry.
- LR and SC with a reservation per thread, the nine AMO operations in word
  and doubleword, and FENCE with predecessor and successor sets.
- Flush by ROB tag, with the flushed entries reclaimed.
- Register port with predictor control, epoch interval and event counters.

The figures below were measured on the release revision. Targets are the
requirements' figures, and each row names the make target that measured it.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Load-to-use on an L1 hit, select to writeback | 4 cycles | 4 (min and max, every test) | `make test` |
| Load-to-use of a forwarded load | at most 6 cycles | 4 from the first predicted store, 5 from the second store, predicted or chosen by the store index table (min and max, every test) | `make test` |
| SQ address comparisons per load pipe per cycle | at most 1 | at most 1 (every test, by event and by counter). The store index table's partial-tag matches, up to four per load, are not SQ address comparisons and are not counted here | `make test` |
| Warm same-thread forwarding without an ordering flush, aliasing kernels (simulator and Verilator, seed 1) | at least 97 % each | `spill_fill` 98.7 % and 98.2 %, `rmw_loop` 98.9 % and 99.2 %, `list_walk` 94.8 % and 93.5 %, `late_data` 99.4 % and 99.3 %, `partial_overlap` 100 % in both, `store_distance` 28 of 28 cases in both | `make test` (`replay_*`) |
| Same figure, random `mixed` trace (not an aliasing kernel) | none | 86.0 % and 86.1 % | `make test` |
| Thread B's committed-load rate while A fills its SQ share with stores to missing lines | at least 85 % of solo | 101.6 % and 98.4 % (each thread as B, 1.132 loads per cycle alone) | `make test` (`fairness_store_miss`) |
| Thread B's committed-load rate beside A's load that leaves a wait hint in every instance | at least 85 % of solo | 93.7 % and 93.6 % in the simulator, 93.5 % and 93.6 % in Verilator (each thread as B, 1.987 loads per cycle alone), B's `disp_ready` never low | `make test` (`hint_fairness`) |
| Completed and committed stores per cycle, one store a cycle | at least 0.9 | 1.000 and 1.000 on each thread | `make test` (`store_stream`) |
| Committed memory ops per cycle, `ld; sd; addi; addi; bne` | none | 0.285 on one thread, 0.567 on two | `make test` (`ld_st_loop`) |
| Each thread reaches its minimum beside the other's maximum | 16 LQ, 12 SQ | reached in every episode, one and two ops a cycle | `make test` (`pool_corner`) |
| Oldest load of a thread selected once ready | within 4 cycles | held in every test (top-level checker), proved at 8 LQ entries with the atomics' holds free | `make test`, `make formal` |
| RTL line and branch coverage | at least 90 % each | 99.7 % of lines, 94.7 % of branches (95 counted runs, before `spill_fill` and `store_distance` were counted) | `make coverage` |
| Test-plan cover points | every point hit or listed as unreachable | 177 of 178 hit, 1 unreachable with its reason (`dv/README.rst`, Section 8) | `make coverage` |
| Worst setup slack, slow corner, 2.5 ns | 0 ps or more | +97.8 ps with the 5 % synthesis margin (AMO ALU), +49.8 ps by the layout estimate | `make synth` |
| Cells, area, flops | none | 299,952 cells, 49,825 um2, 48,144 flops (7,456 of them in the store index table), 2 SRAM macros | `make synth` |
| Named paths: dispatch D2, select, c2 SQ read and compare, LQ search, flags, oldest-select, flush reclamation, index-table update, read and candidate choice | 0 ps or more | +464.8, +629.2, +449.7, +1287.2, +232.8, +315.8, +387.5, +343.2, +623.3, +648.5 ps | `make synth` |
| Layout at 400 MHz, slow (WC) and fast (BC) corners | every net routed, no router DRC violation, no negative setup or hold slack | 356,635 of 356,635 nets routed, 0 router DRC violations; setup +135.3 ps (WC) and +953.6 ps (BC), hold +54.5 ps (WC) and +21.4 ps (BC) | `make layout` (part of `make pnr`) |
| Reset tree built in layout | recovery and removal met at both corners | 895 buffers and inverters in 40 levels to 21,006 reset pins; recovery +737.4 and +1609.2 ps, removal +330.6 and +151.1 ps (WC and BC) | `make layout` |
| Layout area, cells, power | none | 54,717 um2 at 55 % utilization, 351,569 cells besides fill, decap and tap cells, 2 SRAM macros; 38.6 mW (WC) and 60.7 mW (BC) at the timer's default switching activity | `make layout` |
| Routed netlist equal to the RTL | proved | equivalent, 713 points compared (607 outputs, 106 macro pins), 428 s | `make equiv-routed` (part of `make pnr`) |
| Synthesized netlist, one test from X | passes, every control output known after reset | `rand_mix` seed 1 passes, no unknown control output in 1,831 samples after reset | `make gatesim` (part of `make pnr`) |
| Mutants killed | 30 one-line faults, each killed or at most two waived as equivalent | 35 of 36 killed, 1 waived as equivalent (30 in the first draw, 6 later on the store index table) | `make mutants` |
| Formal proofs | pass | 9 of 9 in 416 s on two shared cores, the allocator's free lists 294 s | `make formal` |
| CI run (`.ci/run` on a clean clone, empty HOME, two cores) | about half an hour | passed in 3,873 s on the release RTL, with layout, the protocol models and a second CI run sharing the machine; `make formal` 416 s and `make mutants` 163 s of it. A two-core run of the previous landed revision on a quiet machine took 1,452 s | `.ci/run` restricted to two cores |
| Protocol models | pass, each run under 5 minutes | all pass (the model without the SC exemption reproduces its counterexample), the longest run 252 s, 587 s of checking in all, on 4 cores | `make model` |

Area and slack by unit are printed by `make synth` in
`build/synth/summary.txt`. The largest units are the store queue (106,787
cells) and the load queue (96,977 cells).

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
there as unreachable. `make mutants` applies each of the 36 drawn faults
of `dv/mutants/mutants.tsv` (deliberate test bugs, applied to a copy; 30 in
the first draw and 6 later on the store index table) and runs its unit's
test, and fails on a survivor. `make formal` runs the SymbiYosys proofs of `dv/formal` (the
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

Each known issue is listed with its reason. The first is a test that stays
in the list, marked `known` in `dv/tests.txt` because it misses the
forwarding target. Its figures are from `make test` (seed 1), simulator
first and Verilator second, and the kinds of its misses are printed by the
test.

- `replay_list_walk` forwards 94.8 % (simulator) and 93.5 % (Verilator) of
  its warm cases, against the 97 % target. The simulator's 30 misses are 12
  L1 reads, 13 drain waits and 5 ordering flushes. Of the 20 misses the
  simulator run prints, 10 are loads at PCs `0x8000012c` and `0x80000130`
  where the in-place reversal starts a new pass. On the two-way table such
  loads had a first predicted store naming another store and no second
  predicted store, so they did not walk; this was not examined again on the
  four-way table.
- A wait hint is written only in a cycle in which no dispatch slot reads the
  predictor, and a newer hint of the thread replaces a pending one, so in a
  stream that dispatches a load in most cycles some hints are replaced
  before they are written and their loads wait on the filter again.
- The way exemption of the filter is not used while the load's thread holds
  an SC or AMO in the SQ. This keeps a load that forwards from a store older
  than an SC without `aq` from committing a value older than the SC's (row
  T1 of `doc/design_review.rst`), at the cost of drain waits for loads that
  meet the filter near LR/SC sequences.
- The store index table's partial tag is word-address bits 10 to 5, which
  the bucket hash also folds in. Two words of one bucket that differ only
  in higher bits share a partial tag and are not told apart, which costs a
  compare but never a wrong forward.
- The table's floor is not lowered when a flush removes the store that set
  it, and stays until the drain passes that tag, so after a flush the table
  may refuse more stores than it needs to.
- The SQ unit test never varies word-address bits 5 to 10, so a fault in the
  partial tag is found only by the table's unit test and the top-level
  tests.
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
- The half-hour aim of CI is not shown on this revision: its one `.ci/run`
  took 3,873 s on two cores while layout, the protocol models and another
  CI run used the other cores. No run on a quiet machine was made.
- Some logic is repeated. The address stages of
  `nas_ldpipe_ag` and `nas_sq_operand` share their register pattern, and
  the predictor's training sequence and its hint engine each form the
  trained word (own vector or zero, with the distance bit set). A third is
  done twice rather than written twice: the LQ passes on one hint per
  thread, and the hint engine chooses one per thread again.
- Reference traces are generated outside CI, with the cross compiler and the
  PyPI `spike` package (`dv/tests/cases/README.rst`).
