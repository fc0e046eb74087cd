# Penstemon-TLB

Penstemon-TLB is the translation subsystem of an eight-core CPU that runs
translated x86-64 code. It turns the virtual addresses of each core's fetch
and data pipes into host physical addresses, in host-native mode, in guest
mode with nested x86-64 guest tables over a four-level host stage 2, and in
guest mode with stage 2 off. It is written in Verilog-2005 and runs on one
clock (450 MHz target in ASAP7) and one active-low asynchronous reset.

```
 lookup ports (3 per core)                        invalidation ports
     |        ^ responses                             |      ^ inv_done
     v        |                                       v      |
 +-----------------------------------+          +-----------------+
 | pst_l1tlb, 2 per core             |<========>| pst_sdn         |
 | ITLB 32, DTLB 48, miss queues     |    ||    | batch, epoch    |
 +-----------------------------------+    ||    +-----------------+
     | misses         ^ fills             ||
     v                |                   ||
 +-----------------------------------+    ||
 | pst_xbar                          |    ||
 +-----------------------------------+    ||
     | requests       ^ returns           ||
     v                |                   ||
 +-----------------------------------+    ||
 | pst_l2slice x 4                   |<===||
 | SRAM ways, MSHRs, filters         |    ||
 +-----------------------------------+    ||
     | walk requests  ^ results           ||
     v                |                   ||
 +-----------------------------------+    ||    +-----------------+
 | pst_walk                          |<===||===>| pst_pwc         |
 | 8 walk contexts, step engine      |<-------->| S1WC S2WC NTLB  |
 +-----------------------------------+          +-----------------+
     | reads          | update list
     |                v
     |        +-----------------+
     |        | pst_adupd       |
     |        +-----------------+
     v                v  exclusive pairs
 +-----------------------------------+
 | pst_axi                           |----> AXI4 master
 +-----------------------------------+

 APB4 ---> pst_csr ---> contexts, limits      units ---> pst_ras ---> err_irq
```

## Features

Everything below is in the RTL and exercised by `make test`:

- Per-core ITLB (32 entries, one fetch port) and DTLB (48 entries, two data
  ports), fully associative, two-stage lookup with the hit in the second
  cycle, tags {mode, VMID, PCID or ASID, stage-1 root, global, VPN}, parity
  and duplicated valid bits per entry, and an eight-entry merging miss queue
  per TLB. Replays go oldest first, a freed miss-queue entry goes to the
  oldest waiting miss, and waiting entries are sent round robin.
- A crossbar that hashes misses to the L2 slices with credits and returns
  fills with an early notice, so a fill never delays a hit.
- A four-slice L2 TLB, 1,024 entries and 8 ways per slice in one-port SRAMs,
  probing 4 KiB, 2 MiB and 1 GiB pages at once, with eight merging MSHRs,
  hit-under-miss, parity, tree PLRU and a background scrub. Misses that find
  no MSHR park in age order, and freed MSHRs are kept for them, so every
  lookup is answered within the bound of the specification.
- Eight walk contexts sharing one pipelined step engine: host-native walks,
  x86-64 four-level guest walks nested in a four-level host stage 2, and
  guest walks with stage 2 off; 4 KiB, 2 MiB and 1 GiB pages on both stages;
  precise fault records. The walk timeout also ends a walk whose read or
  update the memory port has not accepted.
- Walk caches: a 64-entry S1WC with IPA tags, path signatures and a
  stage-2 block flag, a 64-entry S2WC and a 64-entry NTLB.
- Hardware A, D and access-flag updates by AXI exclusive read and write
  pairs, with retries, re-walk on a changed descriptor and the per-attempt
  rule of the specification.
- An AXI4 master with 16 IDs, exclusive pairs, poison containment and the
  orphaned-ID rule for late responses.
- A broadcast shootdown of the eight invalidation types with batching under
  one epoch advance, stale-walk marking, the fill epoch rule and the gate on
  old fills.
- RAS: parity on every TLB and walk-cache array, walk timeout, poisoned
  reads, retry exhaustion, an error log, saturating counters that count every
  corrupt entry found, and a level interrupt.
- An APB4 register block with per-core contexts, shadow registers and an
  atomic commit, and the C header `sw/pst_regs.h`.

The specification is `doc/interface.rst`, the architecture
`doc/architecture.rst`, the unit contracts `doc/internals.rst`, the design
review `doc/design_review.rst` and the test plan `doc/test_plan.rst`.

## Repository

| folder | contents |
|---|---|
| `rtl/` | the RTL, one module per file; `rtl/include/` holds the shared localparams, the register map, the invalidation match functions and the permission check; `rtl/pst_full.f` lists the design |
| `sw/pst_regs.h` | the C register header |
| `dv/unit/` | unit testbenches |
| `dv/tb/`, `dv/top/` | the top-level testbench, reference model and tests |
| `dv/sva/` | bound assertion checkers |
| `dv/tests/cases/` | test inputs |
| `formal/` | SymbiYosys proofs |
| `dv/mutants.tsv`, `dv/eqy/` | the mutation table of deliberate test bugs and the equivalence proofs of its survivors |
| `model/` | Murphi models of the shootdown protocol and the slice pipeline, checked with rumur |
| `syn/` | OpenROAD flow configuration, constraints, the ASAP7 SRAM mapping and the synthesis, timing, layout and netlist-check scripts |
| `dv/netlist/` | the reset testbench and file list of the netlist checks |
| `doc/` | specification (`interface.rst`), architecture and unit guides |

## Running

The test command is `make ci`. It runs `make lint`, `make test`, `make elab`,
`make formal` and `make mutants` side by side, and then `make coverage` on
the coverage-instrumented test run, so no test is built or run twice. In
that run the full-size top-level testbench counts cover points only, because
its line and expression instrumentation takes about 30 processor-minutes to
compile; the unit testbenches and the two-core top-level build give the line,
branch and expression figures. It needs Verilator 5.052 (with
`verilator_coverage`), slang, Yosys with the slang frontend, SymbiYosys and
eqy on `PATH`. `.ci/run` checks for them, installs the Debian packages it
uses (ccache among them, through which every testbench and mutant is
compiled) and calls `make ci`, which prints the wall time and processor time
of every target. `PST_JOBS` sets the job count (default `nproc`).

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and the layout build (waivers with reasons in `rtl/lint_waivers.vlt`) |
| `make test` | every unit and top-level test in the `tests.txt` files under `dv/`, on fixed seeds, from random initial state, with assertions on; each testbench configuration is built once, and builds and runs go in parallel |
| `make elab` | Yosys elaboration of both builds, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `make formal` | SymbiYosys proofs under `formal/` |
| `make mutants` | the mutation table `dv/mutants.tsv` applied row by row to copies, each run against its own test in parallel, and the equivalence proofs under `dv/eqy/` |
| `make coverage` | line, branch and expression coverage of the RTL per file, and the test plan's cover points |
| `make model` | rumur model checks under `model/` (needs the `rumur` package; outside CI) |
| `make synth` | synthesis and slow-corner timing of the full-size design (outside CI) |
| `make pnr` | the OpenROAD flow, unit by unit at reduced sizes from the one config and SDC, because the 2-core, 2-slice build is too large to route here (see `doc/synthesis.rst`; outside CI) |
| `make netlist-test` | the two-core smoke test on the generic-gate netlist of the layout build, in Verilator (outside CI) |
| `make netlist-reset` | the netlist of the layout build started from X in Icarus, with every control output checked after reset (outside CI) |

`make test FILTER=walk` runs only the tests whose names contain `walk`.
`syn/synth.sh <unit>` synthesizes and times one unit at its layout-build
size (`l1tlb`, `itlb`, `l2slice`, `xbar`, `walk`, `pwc`, `adupd`, `axi`,
`sdn`, `csr`, `ras`).

## Measured results

Each figure below is printed as a `PERF` line by the named test, which
`make test` runs. The top-level figures are from the full-size build (8
cores, 4 slices, 8 walkers).

| figure | target | measured | test |
|---|---|---|---|
| L1 hit latency | 2 cycles | 2 cycles | `top_perf_l1` |
| L1 hits per port per cycle | 1 | 1.000 | `top_perf_l1` |
| L2-hit fill latency, port idle | 9 cycles | 9 cycles | `top_perf_l2` |
| L2-hit fill latency, hits every cycle on the port | 9 cycles | 9 cycles | `top_perf_l2` |
| nested walks per 100 cycles, 60-cycle memory, warm walk caches, 64 MiB random footprint | 4 | 5.00 | `top_perf_walk` |
| hits per fetch port per cycle during those walks (lowest port) | 1 | 1.000 | `top_perf_walk` |
| single-page invalidation, every lookup port busy, walks in flight | 48 cycles | 9 cycles | `top_perf_inv` |
| eight INVLPGs issued in one cycle | 48 cycles | 16 cycles | `top_perf_inv` |
| nested walks per 100 cycles, walker alone | 4 | 5.32 | `walk_perf` |
| worst lookup answer time, every port missing on faulting and slow pages | the bound of the specification | 39,160 cycles (bound 12,292,333) | `top_bound_stress` |
| the same with a walk limit of 2,000 cycles | the bound of the specification | 9,330 cycles | `top_bound_stress_b` |
| answers of the full-size random test, per run of about 85,000 cycles | none | 22,366 to 39,615 | `top_random`, `_b`, `_c`, `_d` |
| answers of the two-core random test, per run of about 200,000 cycles | none | 53,949 to 92,497 | `top2_random`, `_b`, `_c`, `_d` |

The walk figures are measured with the accessed bits and access flags of the
benchmark's tables set in advance, as `doc/interface.rst` states, so those
walks issue no updates. With those bits clear, so that walks issue hardware
updates, `top_perf_walk` measures 1.70 walks per 100 cycles. That is not the
target's condition.

Other results, from one run of `.ci/run` on a clean clone of this tree with
an empty HOME on the machine's eight cores (all six targets passed):

| check | result | command |
|---|---|---|
| lint, both builds | clean (waivers with reasons) | `make lint` |
| tests | 161 tests, all pass; `dv/known_failures.txt` is empty | `make test` |
| elaboration, both builds | no latch, loop, undriven or multiply driven net, and no register without asynchronous reset outside `rtl/reset_waivers.txt` | `make elab` |
| proofs | `formal/sdn` (shootdown, abc pdr), `formal/nostale` (no stale fill, abc pdr), `formal/walk` (exactly-once return, bounded at depth 23), `formal/xbar` (delivery, credits, fairness, return order and records, unbounded) and `formal/mshr` (ownership unbounded, single answers bounded at 30 and 24 cycles) pass | `make formal` |
| line, branch and expression coverage of the RTL | 99.7 % lines, 99.0 % branches, 98.3 % expressions (every file above 90 %, the least `pst_walk_ctl.v` with 94.7 %), 65 of 65 cover points hit | `make coverage` |
| mutation table, 30 deliberate test bugs | 28 killed, row 16 proved equivalent by `dv/eqy/row16.eqy` and row 28 by `dv/eqy/row28.sby` | `make mutants` |
| CI wall time, eight cores | 27.6 minutes (1,653 s), 202.8 processor-minutes: test 1,498 s (123.8), mutants 1,653 s (67.5), formal 501 s (7.5), elab 279 s (3.2), lint 77 s (0.7), coverage 9 s | `.ci/run` |
| CI wall time, two cores | not measured for this tree; at the 202.8 processor-minutes above it is estimated at about 100 minutes (an earlier tree's whole two-core run took 72.7 minutes for 144.5 processor-minutes) | `.ci/run` |
| slow-corner timing, unplaced, every unit at layout size | every unit meets the 222 ps margin; the least is `pst_pwc` with 226.7 ps | `syn/synth.sh <unit>`, see `doc/synthesis.rst` |
| layout, unit by unit at reduced sizes | `sdn`, `axi`, `csr`, `xbar`, `ras`, `adupd` and `pwc` pass at both corners (table below); `walk` did not finish, `itlb`, `l1tlb` and `l2slice` have no layout | `syn/pnr.sh <unit>` (`make pnr`) |
| reset of the netlist from X in Icarus | passes, 2,665 checks on the two-core netlist (645,170 cells), and fails on a copy with one flop's reset removed | `make netlist-reset` (outside CI) |
| two-core smoke test on the netlist | passes, with the same summary as on the RTL; the C++ compile was run by hand with the script's command | `make netlist-test` (outside CI) |
| registers without asynchronous reset | 192 registers, each waived with its reason in `rtl/reset_waivers.txt`; none holds control state | `make elab` |
| protocol models | the slice configurations of the fill-slot change give their expected result; the whole set was not rerun | `make model` (outside CI) |

Unit layouts, each a separate top at the parameters given, from
`syn/config.mk` and `syn/constraint.sdc` (slack in ps, WC the slow corner,
BC the fast corner, all routed with no DRC or antenna violation):

| unit | parameters | cells | area (um2) | setup WC | hold WC | setup BC | hold BC |
|---|---|---|---|---|---|---|---|
| `sdn` | `NUM_CORES=2`, `NUM_SLICES=2` | 2,410 | 280.3 | 1,009.9 | 27.6 | 1,322.9 | 2.4 |
| `axi` | defaults | 4,515 | 504.8 | 760.6 | 25.3 | 875.8 | 2.8 |
| `csr` | `NUM_CORES=2`, `NUM_SLICES=2`, `NUM_WALKERS=8` | 6,122 | 710.4 | 129.6 | 34.8 | 596.6 | 1.4 |
| `ras` | `NUM_CORES=2`, `NUM_SLICES=2` | 7,781 | 886.3 | 468.6 | 29.9 | 1,057.0 | 0.4 |
| `adupd` | `NUM_WALKERS=8` | 11,647 | 1,473.3 | 72.2 | 23.5 | 545.8 | 0.3 |
| `xbar` | `NUM_CORES=2`, `NUM_SLICES=2` | 13,843 | 1,710.0 | 158.2 | 37.2 | 601.9 | 2.9 |
| `pwc` | 8 entries in each of `S1WC`, `S2WC`, `NTLB` | 27,561 | 3,791.1 | 87.4 | 30.0 | 825.8 | 1.8 |

Each row is measured by `syn/pnr.sh <unit>`, which `make pnr` runs for
every unit. The `sdn`, `axi` and `csr` layouts are of an earlier tree with
the same RTL for those units. The `xbar` and `pwc` layouts are of the RTL
before the crossbar's reset gate and the walk-cache filled bit.
`doc/synthesis.rst` gives the worst paths and the run times.

## Known issues

Each line is a failing test, a missed target, an unbuilt feature or a known
weakness, with its reason.

Failing tests: none. `dv/known_failures.txt` is empty.

Timing, synthesis and layout:

- `make synth` of the full-size design has not finished. With one module per
  kind of unit it was stopped after 95 minutes while mapping `pst_pwc` (17 of
  the modules done), so no full-size cell count, slack, TNS or list of paths
  between units exists. The paths between units are covered only by the port
  budgets of the unit runs (`doc/synthesis.rst`, Port budgets).
- `pst_pwc` meets the 222 ps margin by 4.7 ps only (226.7 ps, `syn/synth.sh
  pwc`), on the path from the broadcast descriptor into the NTLB records.
- The S1WC lookup stage still selects an entry, reads it through a 64-way
  multiplexer, checks its parity and clears it in one cycle.
- The walk caches were made smaller by 13 % of mapped cells (194,530 to
  169,363), not more, because the per-entry compares dominate.
- Module sharing in `syn/synth.sh` relies on a slang option that the
  frontend marks experimental.
- The full-size figures of `pst_csr` and `pst_ras` come from a flow command
  given in `doc/synthesis.rst`, not from a make target. The full-size
  crossbar has not been timed, so the slice-to-crossbar notice budget is
  checked on the two-core, two-slice netlists.
- The walker's worst path (303.1 ps) runs from port to port through the
  timeout arbiter, so its margin rests on the 600 ps port budgets on both
  sides.
- The ITLB's slack moved between synthesis runs of nearly the same RTL
  (428.8 ps and 504.6 ps). The cause was not investigated.
- Unit timing is on unplaced netlists, without wire delay or buffering.
- `walk` has no finished layout (miss after two attempts). At
  `NUM_WALKERS=2` it reached global routing with 40,318 cells, 161.4 ps of
  setup and 5.1 ps of hold slack and no violation; detailed routing was
  stopped once for lack of memory while two other units routed and once for
  time.
- `itlb` (8 entries) was stopped for time during synthesis, and `l1tlb` (8
  entries, one port) and `l2slice` have not been laid out. The reduced slice
  (54,957 cells) stays above the 40,000-cell guide, because its own level
  and its eight way checks do not shrink with the MSHR count, and only six
  4 KiB ways have been tested.
- The DTLB is laid out with one lookup port, because two ports take it to
  56,751 cells even at eight entries.
- The hold slack at the fast corner is under 3 ps in every unit layout (0.3
  ps in `adupd` and 0.4 ps in `ras`, both from an input port), because the
  flow repairs hold to 5 ps and routing takes most of it.
- `syn/pnr.sh` waits for free memory before a unit's detailed route, sized
  by an estimate of 1.5 GB and 0.3 GB per thousand cells; two units that
  start routing at once can still exceed it.
- The walk-cache filled bit and the crossbar's reset gate were added after
  their layouts and were not synthesized. The filled bit adds one gate after
  the parity check, whose paths had at least 287.3 ps of slack unplaced.
- The port delays of the unit layouts are taken from one flop's clock pin,
  so the neighbour's clock insertion delay is assumed equal to the unit's own
  and skew between flops is left to the 50 ps uncertainty.
- The netlist checks ran on the netlist of the RTL before the last three
  RTL changes. The pass of `make netlist-test` is not one clean run of the
  target: its Verilator step came from the script's earlier gcc form and the
  clang compile was run by hand with the command the script now runs.
- `make netlist-test` has not been shown to fail: a netlist copy with one
  PA bit inverted did not finish its full recompile in the time given.
- `make netlist-test` runs only the 10-lookup two-core smoke test, without
  the L1 and no-stale checkers or the fault injectors, from random two-state
  flop values. It needs clang, because gcc needs about 9 GB for some of the
  generated files, and takes about an hour on a shared machine.
- `make netlist-reset` needs 6.0 GB, and cannot find a flop without reset
  whose next value is already known while reset is held, nor an X masked
  further down.
- The reset waivers are argued from the RTL and backed by runs from all-zero,
  all-one and random start values, not proven. The check reads the layout
  build only, and it trusts a flop with an asynchronous load as reset.
- Yosys warns of multiple drivers on the module-level loop integers
  `lvl_idx` and `sel_idx` of `pst_pwc_store` and `ctx_dec` of
  `pst_walk_ctl`. They drive only loop counters.

Design:

- The answer-time bound is loose (about 12.3 million cycles for a data
  lookup in `top_bound_stress`), because the L1 terms replace the crossbar
  hold time by `T_L2`, so the monitor catches a lost or starved lookup, not
  a slow one. The L1 terms are derived from the RTL, not proven.
- The `9 * T_L2` allowance per invalidation and corrupt entry of a data
  lookup (design review row 32) is derived from the RTL and measured in one
  unit test (`l1tlb_dtlb_free_round`), not proven, and no top-level test
  comes near the widened bound.
- `rtl/pst_walk_ctl.v` holds logic that no input reaches: the S2LK wait
  branch, the engine check in the stepping phase, the stale terms of the
  fill phase and the S1WC-fill arbiter, which never has two requesters.
- The walker's held-update and update-timeout paths are reached only in the
  walker unit tests, through a testbench stall, because `pst_adupd` never
  holds back a context that the walker offers.
- `err_irq` falls at the third clock edge after an `IRQ_STATUS` write that
  clears the last enabled class, one edge after an `IRQ_ENABLE` write would
  move it, because the clear reaches the status one cycle later. The
  specification states this.
- A read already in the memory port's two-entry address queue is not
  withdrawn by the walk timeout. It holds an AXI ID until its late response,
  as the specification states.
- A cold nested walk always makes all 24 reads, because stage-2 results reach
  the walk caches only in the fill phase.
- Guest invalidations of one VMID and PCID every 150 cycles keep restarting
  cold nested walks, so lookups of that context make almost no progress. The
  specification allows this, since each restart adds one walk time.
- Parked L2 misses replay one at a time, so a full park queue drains at one
  miss per four cycles.
- A fill that is ready in a broadcast cycle leaves that S0 slot empty, so at
  most one lookup slot is lost per broadcast cycle.
- A miss that arrives after its MSHR's first walk result walks again instead
  of merging, and the same page can then be held in two 4 KiB ways. The L1's
  same-class join can also send two requests for one page from one TLB.
- In the DTLB, while no miss-queue entry is spare beyond the waiting
  replays, a new miss that cannot join becomes a replay and pays at least two
  more cycles. A miss that reaches stage 2 in the fill cycle of its page
  replays, and after a fault or error pays a second miss-queue round trip.
- A walk-cache lookup issued with a descriptor that clears that structure
  answers a miss, and a walk-cache fill in a cycle with a lookup or such a
  descriptor skips the duplicate check, so two copies of an entry can exist
  (capacity only).
- When a descriptor matches the walker's granted context in the grant cycle,
  no result or fill of that kind leaves in that cycle.
- Parity detects single-bit flips. Two flips in one word go undetected.
- An acknowledgment from an agent before the last descriptor of a batch (a
  breach of the unit contract) hangs that batch in `pst_sdn`. The checker
  `pst_sdn_sva` flags it.

Verification:

- CI is estimated at about 100 minutes on two cores (not measured), close to
  the 120-minute limit. Its processor time rose from 131 to 202.8 minutes,
  mostly because the L1 checkers are now bound at the top level (the
  full-size top-level build took 1,402 s against about 330 s), and because
  the crossbar checker `pst_xbar_once_sva` makes the crossbar unit tests
  about 20 times slower. Binding the L1 checkers in the two-core top-level
  build only would recover most of it.
- The L1 checkers now run in every top-level test, and the incremental form
  of their duplicate check ran in the L1 unit tests and in CI only.
- The answer-time monitor counts every invalidation and every L1 flip since
  reset (ITLB flips included) for the `9 * T_L2` term too, so it
  over-counts.
- `top2_spec_timeout_restart` depends on this walker's speed (about 180
  cycles of margin each way), and `top2_spec_ras_sdn` bounds the error
  counters only from above in its invalidation rounds, because the
  specification lets the event be raised or not.
- The crossbar proofs vary only a few bits of each key, ID and record, the
  MSHR answer properties are bounded at 30 and 24 cycles, and MSHR progress
  within the Answer time bound is not proved. A failing MSHR property ends
  as ERROR without a trace in `make formal`, and the crossbar return proof
  took 832 s on a loaded machine against the 1,200 s limit per proof file.
- The expression points of `rtl/pst_walk_ctl.v` that no test reaches need a
  walk of over 1,048,575 cycles (2 points) or a read and an update answer for
  one context in one cycle (8 points), or lie in the logic that no input
  reaches (6 points).
- The netlist checks, the layouts and `make synth` are outside CI, so a
  change can pass CI and break them.
- In the CI test run the full-size top-level build counts cover points only,
  so its tests add nothing to the line, branch and expression figures, which
  come from the unit testbenches and the two-core top-level build.
- The verdicts of coverage-instrumented and plain builds were compared on 14
  unit tests and one mutant only.
- Expression coverage is reported per file but is not a pass condition, and
  plain continuous assignments are measured only with toggle coverage
  (`PST_COVERAGE_TOGGLE=1`), which CI does not run.
- Mutation row 28 is proved equivalent by a SymbiYosys miter at two cores and
  two slices only; at full size the induction did not finish in 31 minutes.
- A mutation row whose line is deleted while an identical line remains is
  applied to that other line, and a row whose text is gone does not fail
  `make mutants`.
- The exactly-once proof of the walker (`formal/walk`) is bounded at depth 23
  with one slice and two MSHR IDs, and its answer bound is not proved. The
  checker `pst_walk_once_sva` uses an end allowance of 24 cycles that the
  specification does not state, and it runs only in the walker unit tests.
- The no-stale-fill proof (`formal/nostale`) has abstract walker, slice,
  crossbar and L1 agents with restricted tag and page bits. Its checker
  `pst_nostale_sva` runs in every top-level test, but a planted stale fill is
  caught only by `top_old_fill_gate` and `top_sdn_ctx_switch`.
- The reference model keeps the older, looser TIMEOUT rules (an elapsed
  walk limit or a configured stall is enough) for tests that declare slow
  memory (`top_axi_stall`, `top_bound_stress`, `top_env`), because the
  specification gives no bound on a walk's length with prompt memory. It ties
  errors to memory events from a window before acceptance that the
  specification does not state.
- The answer-time monitor counts every invalidation and every L1 flip since
  reset, not only those that act on the lookup. At a walk limit of 1,000
  cycles every walk of `top_bound_stress` ends in `TIMEOUT`, so successful
  walks under that stress are covered by `top_bound_stress_b` only.
- The Murphi models are small (one context, two pages, one or two filters
  and MSHRs, no faults or updates; the park model has one MSHR, two park
  slots and no invalidations), and `make model` was not run in full after
  the park and fill-slot changes. `doc/models.rst` lists what they leave out.
- Three AXI memory models exist (`dv/tb/pst_tb_axi_mem.sv` for the top level,
  and one each in the walker and the memory-port unit testbenches).

Later work, not built: five-level guest paging, 16 KiB and 64 KiB host
granules, stage-2 dirty logging, sequential-miss prefetch, per-VMID L2
partitioning and walk cancellation on a pipeline flush.
